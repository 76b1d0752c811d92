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
  the master bit, automatic requests on a lane failure, and one-commit
  promotion of a cold spare or change of direction through a warm-up step.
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

## Measured results

Each figure is printed by the named test, which fails when its limit is
missed unless the test is listed under Known issues. All of them run in
`make test`.

| figure | target | measured | test |
|---|---|---|---|
| recovery from a damaged word or a 2-to-4-word burst, 40-cycle channel, LANES=1 | 234 link cycles | worst 227 over 66 frame positions, PHY-detected and CRC-only | `top_recovery_time_l1` |
| same, LANES=4 with lane skew | 234 link cycles | worst 204 over 524 damaged words | `top_recovery_time_l4` |
| single-lane reinitialization after a disconnect | 2,343 link cycles | 357 to 362 at LANES=1, 385 at LANES=4 | `top_reinit_l1`, `top_mlane_hot_spare_l4` |
| payload rate, 4 lanes, one backlogged VC of 256-byte packets, ALIGN drops and repeats on | 90% of 10 Gbit/s | 93.4% | `top_mlane_throughput_l4` |
| same with both directions backlogged | 90% | 90.8% and 90.7% | `top_mlane_throughput_both_l4` |
| hot-spare takeover after loss of lock and after a stuck lane, LANES=4 | 312 link cycles | 308 and 296 | `top_mlane_hot_spare_l4` |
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
with `shuf` across the units. 27 run in `make mutants` and each is killed by
its test. Two are waived as equivalent, with the reason in the table, and one
survivor is left out of the run (see Known issues). Rows whose lines were
rewritten have left the table and been replaced by new draws.
The Murphi models (`make model`, outside CI) are described in
[doc/model.rst](doc/model.rst).

## Known issues

| item | reason |
|---|---|
| the stall target for a live change does not say whether a priority change is included | by the scheduling rules a low-priority VC waits after a priority change until the higher ones have spent their buckets, 354 link cycles in `top_qos_live_l4` against 58 before it, so the test holds priority changes to the wait that the rules allow and reservation and lane-set changes to 156 cycles |
| `top_qos_shares_l4` and `top_qos_shares_mixed_l4` fail (xfail) | with three lanes left, a priority-2 VC gets 0.57 to 0.59 of its 1.05 reserved words per cycle while a lower priority gets more, with 256-byte and with 1- to 1,100-byte packets |
| `top_mlane_stripe_l3`, `top_mlane_stripe_l4` and `top_mlane_stripe_l6` fail (xfail) | lane errors and retries with no fault injected at LANES 3, 6 and 8 and at LANES=4 with 16 words of skew; not yet traced to the deskew or the testbench's lane-error reference |
| `top_mlane_recovery_l4` fails (xfail) | with lanes at 0 and 16 words of skew a frame is not delivered within 5,000 cycles after a damaged word |
| `top_mlane_degrade_l4` fails (xfail) | after the change to one active lane a 64-word EOF frame is sent where the frame limit is 32 |
| `top_mlane_one_way_l4` fails (xfail) | a commit that makes a lane one-way is refused |
| `top_mlane_lset_damage_l4` fails (xfail) | the testbench arms its fault too late to damage the refusal word |
| `top_mlane_throughput_l8` fails (xfail) | one backlogged VC at LANES=8 with maximum skew reaches 8.3% of the line rate; not yet traced, and the retry window at LANES=8 (review row 15) can't be judged until it is |
| two automatic lane-set requests with equal master bits refuse each other | the specification requires different master bits at the two ends, but both reset to 0, so software must set one before a lane fails |
| no register shows the lane table in force | a later commit at the accepting end asks for its own LANE_CFG table again |
| `top_loss_edac_correct_*`, `top_loss_edac_fail_*`, `top_loss_rx_stall_*` and `top_loss_rx_sideband_*` fail (xfail) | the testbench looks for 39-bit word codes in the RX buffer, which now stores 40-bit codes with a copy of the packet toggle; they passed before that change, except the sideband case, whose fix is covered only by the `vc_rx` unit tests |
| `top_loss_link_drops_a_l4` fails (xfail) | after a reset of an end's own link domain, whole packets emptied from its transmit buffer and the error end of a partly delivered receive packet are not counted in DROP_TX_RESET and DROP_RX_RESET |
| `top_loss_bcast_user_reset_a_l1` and `top_loss_bcast_user_reset_b_l4` fail (xfail) | the broadcast port was seen ready and valid in the first cycle of a user-domain reset; not yet traced on the merged design |
| `top_loss_link_reset_b_l4` and `top_loss_user_reset_b_l1` fail (xfail) | a far-end DROP_TX_RESET one below the testbench's count, and a 1-byte packet after a user-domain reset; not yet traced to the design or the testbench |
| the loss model matches a delivered packet of fewer than 4 bytes to the head of its queue | it has no complete tag, so after lost packets it can be compared with the wrong one |
| losses at a reset that the specification names no counter for are allowed by the loss tests | complete packets in the receive buffer at a link-domain reset of the same end, and packets in both buffers at a user-domain reset |
| `mlane_l4_align16` fails (xfail) | the unit test drives ALIGN_INTERVAL 16 straight into the multi-lane layer; the register clamps values below 40 to 40, so the top level can't be set this way |
| mutant 12 of `dv/mutants.tsv` survives `retry_l4_v4_s1` and is left out of `make mutants` | the line it follows after the CRC pipeline change is on the link-reset path, which that test no longer tells apart; it needs a directed test or an equivalence proof |
| the LANES=1 recovery time has 7 cycles of margin | the worst case, a burst over the SOF, grew from 217 to 227 cycles with the CRC and multi-lane pipeline changes |
| the replay after a NACK waits until the rest of a cut frame has been moved into the retry buffer | adds up to FRAME_ROWS cycles to a recovery; the measured worst case still meets 234 |
| timing before placement misses the 25% slack aim on both clocks, and the link clock failed at LANES=8, VCS=8 | see Synthesis and timing; not re-run after the receiver and VC-buffer pipeline changes |
| `make model` has not been run to completion on the lane-set model with warm-up | the full model explored about 2 million states without finishing its liveness check in 15 minutes on a loaded machine |
| coverage, formal proofs and `make pnr` | not run yet. The default build is past 40,000 cells, so layout will need reduced sizes or unit-by-unit runs |
| CI time is above the ten-minute aim | each of the nine top-level builds takes several minutes, mostly in Verilator itself at LANES 5 to 8 and in the test program, which compiles as one large coroutine and is therefore compiled without optimization |
