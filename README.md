# Ledger-MLI

Ledger-MLI is a multi-lane link interface for spacecraft data handling. It
joins a local device to a remote one over one to eight 3.125 Gbit/s lanes,
carries up to eight virtual channels, recovers from transient errors by retry,
and keeps hot and cold spare lanes. The block ends at a 32-bit-per-lane PHY
interface with 8b/10b coding in the PHY. On the user side it has one
AXI4-Stream port per virtual channel in each direction, a broadcast port and an
APB4 management port. The default build has four lanes and four virtual
channels.

```
            user clock (96 MHz)            |              link clock (78.125 MHz)
                                           |
 AXI TX x VCS --> ldg_vc_tx_buf ===========|==> ldg_sched --> ldg_link_tx --> ldg_mlane_tx --> ldg_lane x LANES --> PHY TX
                  (2-port SRAM, SECDED)    |                   |  ^  retry buffer              ^
 broadcast -----> ldg_bcast ===============|===================+  |  (1-port SRAM)             | ldg_lane_set
                                           |                      | ACK NACK FCT                v
 AXI RX x VCS <-- ldg_vc_rx_buf <==========|================ ldg_link_rx <-- ldg_mlane_rx <-- ldg_lane x LANES <-- PHY RX
                  (2-port SRAM, SECDED)    |
 APB4, IRQ <----> ldg_mgmt ================|==> configuration, status, statistics
```

The specification of everything seen at the ports and registers is
[doc/interface.rst](doc/interface.rst). The C register map is
[sw/ldg_regs.h](sw/ldg_regs.h).

## Features as built

- Lane layer: standby start, three-step INIT handshake with lane number and
  link-reset flag, comma alignment in any byte position, error counting over a
  programmable window, disconnection on threshold, loss of lock, a stuck lane
  or a far-end restart, quiet time and reinitialization, and one-way lanes
  whose unused direction goes quiet once they are up.
- Multi-lane layer: striping over any number of active lanes through a
  word-interleaved banked gearbox, ALIGN pairs carrying the lane map, per-lane
  deskew of up to 16 words released on ALIGN pairs, control words taken from
  every slot, and a row former at line rate.
- Lane sets: roles (active, hot spare, cold spare, off) and directions agreed
  with the far end by the LSET handshake, with repeats, collisions settled by
  the master bit or, with equal master bits, by table and tag, automatic
  requests on a lane failure, a LANE_TABLE register with the table in force,
  and one-commit promotion of a cold spare or change of direction through a
  warm-up step.
- Retry layer: frames of up to 256 bytes with CRC-16 computed in a word stage
  and a combine stage, control words with CRC-8, 6-bit sequence numbers, a
  16-frame retry buffer in one-port SRAM with SECDED, cumulative ACK, NACK with
  a 4-bit recovery number and repeats, ACK and recovery timeouts, and credit in
  receive-buffer rows with rate-limited FCT. Waiting ACK and FCT words ride in
  free slots of frame rows.
- Frame scheduler with priorities, round-robin, token-bucket reservations
  charged when a frame starts, a 64-slot time schedule, babbling isolation and
  a pick in every cycle.
- VC buffers in two-port SRAM with one row SECDED codec shared with the retry
  buffer, the packet toggle kept in every word, an error-end flush after an
  uncorrectable row, and pointer re-basing after a reset of either clock
  domain.
- Broadcast channel whose crossing FIFOs re-base after a reset of either
  domain, APB4 registers with shadow commit, saturating statistics and a level
  interrupt.

## Build and test

You need Verilator 5, slang, Yosys with `read_slang`, Python 3 and the IHP
SG13G2 PDK under `PDK_ROOT`. ccache, where it is installed, is used for the
test builds. The test command is

```
make lint test elab
```

`.ci/run` installs what is missing and runs the same command and `make
mutants`, printing the time of each phase. Builds and tests run in parallel on
the cores that `nproc` reports.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | register-header check, unit tests and top-level tests (`dv/tests.list`) |
| `make elab` | Yosys elaboration of each shipped build, failing on latches, loops and bad nets |
| `make mutants` | the mutation table `dv/mutants.tsv`, each fault applied to a copy |
| `make model` | the Murphi models of the retry protocol and the lane-set handshake |
| `make synth` | synthesis with the OpenROAD flow (`syn/`), `SYNTH_PARAMS=LANES=8,VCS=8` for the largest build |
| `make timing` | OpenSTA on the synthesized netlist: cells per unit, worst slack and top paths per clock |

The top-level testbench is built once for each of nine parameter sets that
sweep LANES from 1 to 8, VCS from 1 to 8 and both buffer depths across their
ranges. Each test runs from a process of its own in the testbench module, so
that Verilator and gcc handle many small coroutines rather than one large one.
The steps that the tests share (APB access, resets, link bring-up, counter
checks, traffic control and fault injection) are methods of two classes
declared in the testbench module, because Verilator copies a module task into
every process at every call site. The files that hold only test processes are
compiled at `-O0` (`dv/tb/ldg_tb_top.mk`).

`scripts/run_tests.py` converts and compiles each build as separate jobs in
one pool of `-j` slots, starts each test as soon as its own build is done, and
starts the longest work first. It takes its estimates from `times.json` in the
build folder, which each run updates.

## Measured results

Each figure is printed by the named test, which fails when its limit is
missed unless the test is listed under Known issues. All of them run in
`make test`.

| figure | target | measured | test |
|---|---|---|---|
| recovery from a damaged word or a 2-to-4-word burst, 40-cycle channel, LANES=1 | 234 link cycles | worst 227 over 66 frame positions, PHY-detected and CRC-only | `top_recovery_time_l1` |
| same, LANES=4 with lane skew | 234 link cycles | worst 204 over 524 damaged words | `top_recovery_time_l4` |
| same, LANES=4 with lanes alternately at 0 and 16 words of skew | 234 link cycles | worst 222 over 790 damaged words | `top_mlane_recovery_l4` |
| single-lane reinitialization after a disconnect | 2,343 link cycles | 357 to 362 at LANES=1, 385 at LANES=4 | `top_reinit_l1`, `top_mlane_hot_spare_l4` |
| payload rate, 4 lanes, one backlogged VC of 256-byte packets, ALIGN drops and repeats on | 90% of 10 Gbit/s | 93.6% | `top_mlane_throughput_l4` |
| same with both directions backlogged | 90% | 91.0% each way | `top_mlane_throughput_both_l4` |
| hot-spare takeover after loss of lock and after a stuck lane, LANES=4 | 312 link cycles | 308 and 301 | `top_mlane_hot_spare_l4` |
| stall of a backlogged VC across a reservation change and across lane-set changes, LANES=4 | 156 link cycles | 68 (reservations), 8 (lane sets) more than without the change | `top_qos_live_l4` |
| one-row frames, 16-byte packets, LANES=4 | none | 11.7% of line rate | `top_qos_throughput_l4` |

The random-traffic tests deliver about 84% of the line rate at LANES 1 and 4
with 70% sink readiness (`top_clean_l1`, `top_clean_l4`).

### Synthesis and timing

`make synth` synthesizes the default build with the OpenROAD flow, and
`make synth SYNTH_PARAMS=LANES=8,VCS=8` the largest one. `make timing` (with
the same `SYNTH_PARAMS`) times the netlist with OpenSTA at the slow corner
(1.08 V, 125 C) before placement, with ideal clocks, and prints the cells of
each unit, each clock's worst slack and its top paths. The reset ports are left
out of timing, because their nets are buffered only in layout. The aim is 25%
of each period as slack. Neither target is part of CI.

The figures below were taken with these targets on a revision before the
register ahead of the SECDED decoder in the VC buffers and before the last
pipeline changes of the multi-lane receiver. They have not been re-run on this
revision.

| build | cells | area, SRAM macros included | link clock, 12.8 ns | user clock, 10.4 ns |
|---|---|---|---|---|
| default | 112,827 | 4.72 mm2 | 2.01 ns slack (15.7%) | 0.63 ns slack (6.1%) |
| LANES=8, VCS=8 | 219,078 | 9.03 mm2 | -4.57 ns slack | 0.38 ns slack (3.7%) |

In both builds the worst link-clock paths then ran from the deskew FIFOs' read
state to the lane map, the ALIGN tag and the read pointers in `ldg_mlane_rx`,
and the worst user-clock paths were the two-port SRAM read followed by the
SECDED decode in `ldg_vc_rx_read`, and the APB read data. Every path of the
retry layer and the statistics kept more than 25% of the link period.

Cells of each unit in the default build, submodules included (`make timing`,
same revision):

| unit | cells | unit | cells |
|---|---|---|---|
| `ldg_mlane_rx` | 27,042 | `ldg_link_tx` | 16,850 |
| `ldg_mgmt` | 16,341 | `ldg_vc_rx_buf` | 12,713 |
| `ldg_vc_tx_buf` | 12,389 | `ldg_link_rx` | 9,560 |
| `ldg_mlane_tx` | 5,181 | `ldg_lane`, four | 4,536 |
| `ldg_sched` | 3,620 | `ldg_bcast` | 1,686 |
| `ldg_retry_buf` | 1,429 | `ldg_lane_set` | 1,406 |

The transmit gearbox and the row former's gearbox are now banks with one
write and one read port each. The previous flop-array gearboxes were 16,605 and
32,345 cells in `make synth` of the default build. The banked ones have not
been counted by `make synth` on their own. A unit-level Yosys count at the slow
corner, outside the make targets, gave 3,712 and 5,053 cells at LANES=4.

The mutation table `dv/mutants.tsv` holds 30 deliberate one-line faults, drawn
with `shuf` across the units. 28 run in `make mutants` and each is killed by
its test. Two are waived as equivalent, with the reason in the table. Rows
whose lines were rewritten have left the table and been replaced by new draws.
The Murphi models (`make model`, outside CI) are described in
[doc/model.rst](doc/model.rst).

## Known issues

| item | reason |
|---|---|
| the stall target for a live change does not say whether a priority change is included | by the scheduling rules a low-priority VC waits after a priority change until the higher ones have spent their buckets, 354 link cycles in `top_qos_live_l4` against 58 before it, so the test holds priority changes to the wait that the rules allow and reservation and lane-set changes to 156 cycles |
| `top_qos_shares_l4` fails (xfail) | the shares with four and three lanes now match the reference, but with two lanes left (1.61 words per cycle) the priority-3 VC gets 1.216 of its 1.391 reserved words per cycle and the priority-2 VC 0.395 where 0.220 is expected. In 4,000-cycle parts of the window the scheduler started 117 frames (vc 3 at its full 1.39 words per cycle) and later only 82, while vc 3 sat at its bucket cap for 994 cycles, so the link itself slowed after the second failure and vc 3 could not use its reservation then. The cause of the slowdown is not yet traced |
| `top_mlane_degrade_l4` fails (xfail) | after the change to one active lane a 64-word EOF frame is sent where the frame limit is 32. The frame is taken with the two-lane limit before the accept, and it leaves after the switching ALIGN rows. New frames now take the smaller limit from the accept on, which does not cover it. The switch would have to wait for frames queued with a larger limit, or the specification allow them |
| `top_mlane_throughput_l8` fails (xfail) | one backlogged VC at LANES=8 with maximum skew reaches 69.6% of the line rate with no retry. Credit binds, not the 16-frame window of review row 15: a held frame starts about 75 cycles after the far end's FCT that gives it credit, and 16 frames of RX region last about 182 cycles against 132 at full rate. The Targets table sets 90% at 4 lanes only |
| `top_loss_link_drops_a_l4` and `top_loss_link_drops_b_l1` fail (xfail) | after a reset of an end's own link domain, whole packets emptied from its transmit buffer and the error end of a partly delivered receive packet are not counted in DROP_TX_RESET and DROP_RX_RESET (`_a_l4`: 4 and 0 where 12 and 3 are due, `_b_l1`: 4 and 0 where 11 and 4 are due). In `_a_l4` the far end's DROP_TX_RESET is also 6 where 8 lost packets had unacknowledged frames |
| `top_loss_link_reset_b_l4` fails (xfail) | after a link-domain reset of B, A's DROP_TX_RESET is 5, while 6 of A's packets are lost and due a count: 5 with frames on the line not acknowledged, and packet 24 of VC 2, which never reached the line and was not sent after the link came back |
| a packet whose last row left the transmit buffer in the few cycles before a reset of the own link domain, with its end word not yet at the PHY port, is lost without a count | the transmit buffer counts by the rows it has handed to the framer and sees nothing later in the pipeline |
| losses at a reset that the specification names no counter for are allowed by the loss tests | complete packets in the receive buffer at a link-domain reset of the same end, and packets in both buffers at a user-domain reset |
| `mlane_l4_align16` fails (xfail) | the unit test drives ALIGN_INTERVAL 16 straight into the multi-lane layer; the register clamps values below 40 to 40, so the top level can't be set this way |
| the LANES=1 recovery time has 7 cycles of margin | the worst case, a burst over the SOF, grew from 217 to 227 cycles with the CRC and multi-lane pipeline changes |
| the replay after a NACK waits until the rest of a cut frame has been moved into the retry buffer | adds up to FRAME_ROWS cycles to a recovery; the measured worst case still meets 234 |
| timing before placement misses the 25% slack aim on both clocks, and the link clock failed at LANES=8, VCS=8 | see Synthesis and timing; not re-run after the receiver and VC-buffer pipeline changes |
| the lane-set models leave out a lane failure during a commit | a model with both did not finish its liveness check within five minutes, so `make model` checks a commit model and a failure model (see doc/model.rst); the unit tests cover the combination |
| the retry model takes 199 s of its five minutes on a host with a load average of about 30 | it takes about two minutes on a lightly loaded host |
| coverage, formal proofs and `make pnr` | not run yet. The default build is past 40,000 cells, so layout will need reduced sizes or unit-by-unit runs |
| CI time is above the ten-minute aim | the nine top-level builds dominate. Moving the shared test steps into classes cut the generated C++ of the LANES=4 build from 41 to 30 MB, of which 16 MB is the two device instances, and Verilator converts the LANES=8 build in 52 s. The full CI has not been timed since |
