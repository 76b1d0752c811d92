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
  deskew of 16 words of skew plus a word slipped by clock correction on each
  lane (18 words) released on ALIGN pairs, lanes that join a running set from
  ahead or behind, control words taken from every slot, and a row former at
  line rate.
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
  charged when a frame starts, buckets emptied above zero when reservations
  or priorities change, a 64-slot time schedule, babbling isolation and a pick
  in every cycle.
- VC buffers in two-port SRAM with one row SECDED codec shared with the retry
  buffer, the packet toggle kept in every word, an error-end flush after an
  uncorrectable row, and pointer re-basing after a reset of either clock
  domain.
- Broadcast channel whose crossing FIFOs re-base after a reset of either
  domain, APB4 registers with shadow commit and outputs driven from flops,
  saturating statistics, drop counts for every packet a reset of either end
  loses that the specification names a counter for, and a level interrupt.

## Build and test

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Yices,
Python 3 and the IHP SG13G2 PDK under `PDK_ROOT`. ccache, where it is
installed, is used for the test builds. The test command is

```
make lint test elab formal coverage mutants
```

`.ci/run` installs what is missing and runs this command, with lint,
elaboration and the proofs beside the tests at a lower priority, and prints the
time of each phase. Builds and tests run in parallel on the cores that `nproc`
reports. On this machine's 8 cores `.ci/run` on a clean clone took 24.6
minutes with a synthesis running beside it. An earlier clean-clone run of the
same phases without it took 19.5 minutes to the end of the coverage phase, and
its mutants 2.2 minutes more. Both are above the ten-minute aim (see Known
issues).

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | register-header check, unit tests and top-level tests (`dv/tests.list`), each built with line coverage |
| `make elab` | Yosys elaboration of each shipped build, failing on latches, loops and bad nets |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make coverage` | lines and branches of the RTL reached by the last `make test`, failing below 90% |
| `make mutants` | the mutation table `dv/mutants.tsv`, each fault applied to a copy |
| `make model` | the Murphi models of the retry protocol and the lane-set handshake (outside CI) |
| `make synth` | synthesis with the OpenROAD flow (`syn/`), `SYNTH_PARAMS=LANES=8,VCS=8` for the largest build (outside CI) |
| `make timing` | OpenSTA on the synthesized netlist: cells per unit, worst slack and top paths per clock (outside CI) |

The top-level testbench is built once for each of nine parameter sets that
sweep LANES from 1 to 8, VCS from 1 to 8 and both buffer depths across their
ranges. Each test runs from a process of its own in the testbench module, so
that Verilator and gcc handle many small coroutines rather than one large one.
The steps that the tests share (APB access, resets, link bring-up, counter
checks, traffic control and fault injection) are methods of two classes
declared in the testbench module, because Verilator copies a module task into
every process at every call site.

`scripts/run_tests.py` converts and compiles each build as separate jobs in
one pool of `-j` slots, starts each test as soon as its own build is done, and
starts the longest work first. It takes its estimates from `times.json` in the
build folder, which each run updates.

Before a build is compiled, the C++ files that Verilator wrote for it are
joined into compilation units of about 3 MB of optimized or 5 MB of
unoptimized code. Every file would otherwise spend about a second loading the
precompiled header, and a top-level build has more than a hundred files. The
files that hold only initial processes (the test processes of every
testbench) are compiled with the slow code at `-O0`, because they spend their
time waiting on events. Where a build has fewer than three units of one kind,
those units read the headers directly instead of precompiling them. The first
build fills the compiler cache with the Verilator runtime while the others
wait, so that the runtime is compiled once rather than by every build that
starts at the same time. Each build prints its CPU time, and the run ends with
the CPU seconds of conversion, compilation and test runs.

The figures below are from `make test` on 8 cores with other work loading the
machine to between 13 and 29, which inflates both CPU and wall time. The full
run of the earlier flow (one compilation per generated file, unit-testbench
processes at `-Os`) could not be completed at that load, so it is compared on
the builds measured both ways.

| `make test` | earlier flow | this flow |
|---|---|---|
| full run, CPU | not measured | 5,514 s |
| full run, wall | not measured | 2,865 s |
| full run, peak size of the build folder | not measured | 947 MB |
| LANES=4 top-level build, conversion and compilation CPU | 513 s (480 s without the runtime) | 291 s (runtime from the cache) |
| eleven unit builds and their tests, CPU | 578 s | 348 s |

Of the 5,514 s the runner counts 480 s for conversion, 4,243 s for
compilation and 782 s for test runs. All 168 tests ran, 160 passed and 8
failed as listed known issues. The nine
top-level builds took 2,823 CPU s and the 71 unit builds 1,900 CPU s. The
longest runs were `top_recovery_time_l4` (146 s) and `top_mlane_recovery_l4`
(122 s).

## Measured results

Each figure is printed by the named test, which fails when its limit is
missed unless the test is listed under Known issues. All of them run in
`make test`, and the figures are from the clean-clone run above.

| figure | target | measured | test |
|---|---|---|---|
| recovery from a damaged word or a 2-to-4-word burst, 40-cycle channel, LANES=1 | 234 link cycles | worst 227 over 66 frame positions, PHY-detected and CRC-only | `top_recovery_time_l1` |
| same, LANES=4 with lane skew | 234 link cycles | worst 215 over 990 damaged words | `top_recovery_time_l4` |
| same, LANES=4 with lanes alternately at 0 and 16 words of skew | 234 link cycles | worst 222 over 790 damaged words | `top_mlane_recovery_l4` |
| single-lane reinitialization after a disconnect | 2,343 link cycles | 357 and 376 at LANES=1, 385 at LANES=4 | `top_reinit_l1`, `top_mlane_hot_spare_l4` |
| payload rate, 4 lanes, one backlogged VC of 256-byte packets, ALIGN drops and repeats on | 90% of 10 Gbit/s | 93.4% | `top_mlane_throughput_l4` |
| same with both directions backlogged | 90% | 91.0% each way | `top_mlane_throughput_both_l4` |
| hot-spare takeover after loss of lock and after a stuck lane, LANES=4 | 312 link cycles | 308 and 301 | `top_mlane_hot_spare_l4` |
| stall of a backlogged VC across live changes, more than without the change, LANES=4 | 156 link cycles | 69 (reservations), 16 (reservations and priorities in one commit), 6 (lane sets) | `top_qos_live_l4` |
| payload rate at LANES=8, one backlogged VC, maximum skew | 90% (set for 4 lanes) | 69.6% | `top_mlane_throughput_l8` (known issue) |
| one-row frames, 16-byte packets, LANES=4 | none | 0.115 frames per link cycle (11.5% of the line rate) | `top_qos_throughput_l4` |

The random-traffic tests deliver 83 to 88% of the line rate at LANES 1 and 4
with 70% sink readiness (`top_clean_l1`, `top_clean_l4`).

### Synthesis and timing

`make synth` synthesizes the default build with the OpenROAD flow, and
`make synth SYNTH_PARAMS=LANES=8,VCS=8` the largest one. `make timing` (with
the same `SYNTH_PARAMS`) times the netlist with OpenSTA at the slow corner
(1.08 V, 125 C) before placement, with ideal clocks, and prints the cells of
each unit, each clock's worst slack and its top paths. The reset ports are left
out of timing, because their nets are buffered only in layout. The aim is 25%
of each period as slack.

The default build was synthesized and timed on this revision. The
LANES=8,VCS=8 figures were taken on a merge made earlier in this revision's
work, which had the decode stage of the transmit buffer and the APB outputs
from flops, but not the last changes of the lane-set unit, the scheduler and
the multi-lane receiver's join rule.

| build | cells | area, SRAM macros included | link clock, 12.8 ns | user clock, 10.4 ns |
|---|---|---|---|---|
| default, this revision | 116,381 | 4.78 mm2 | 0.27 ns slack (2.1%) | 2.65 ns slack (25.5%) |
| default, earlier merge | 115,435 | 4.77 mm2 | 3.73 ns slack (29.1%) | 2.65 ns slack (25.5%) |
| LANES=8, VCS=8, earlier merge | 227,272 | 9.16 mm2 | 1.94 ns slack (15.2%) | 2.65 ns slack (25.5%) |

The worst user-clock path of every build is the read access of the receive
buffer's two-port SRAM macro into the register ahead of its decoder. The worst
link-clock path runs from the transmit buffer's read state through its
VC-ready logic and the framer's take into the scheduler's pick. The
scheduler's last changes (buckets emptied at a change of settings, the debt
floor and the broadcast cap) lengthened that path from 9.1 ns to 12.3 ns in
the default build, of which 7.7 ns are now in the scheduler, so the default
build now misses the aim
on the link clock, and the LANES=8 build, not yet re-run, is expected to fail
it (see Known issues).

Cells of each unit in the default build of this revision, submodules included
(`make timing`):

| unit | cells | unit | cells |
|---|---|---|---|
| `ldg_mlane_rx` | 26,513 | `ldg_link_tx` | 16,801 |
| `ldg_mgmt` | 16,182 | `ldg_vc_tx_buf` | 14,239 |
| `ldg_vc_rx_buf` | 12,840 | `ldg_link_rx` | 9,443 |
| `ldg_mlane_tx` | 5,218 | `ldg_sched` | 5,123 |
| `ldg_lane`, four | 4,430 | `ldg_lane_set` | 2,415 |
| `ldg_bcast` | 1,706 | `ldg_retry_buf` | 1,409 |

The transmit gearbox is 3,942 cells and the receive row former, its gearbox
included, 7,331, against 16,605 and 32,345 for the flop-array gearboxes they
replaced.

### Proofs, coverage and mutants

`make formal` proves the round-robin arbiter, the retry window and the
transmit credit unbounded, and the asynchronous FIFO with unrelated clocks and
resets of either side bounded at 24 steps. [doc/verification.rst](doc/verification.rst)
lists each property and its assumptions. The last clean-clone run took 349 s
for the proofs, beside the tests.

`make coverage` counts each line and branch of the RTL once for its module,
covered when any instance in any build reached it, and leaves out the
behavioural SRAM models. The clean-clone run reached 98.8% of the lines (3,259
of 3,297) and 98.6% of the branches (3,834 of 3,890). The test plan's own cover
points are not yet written as covergroups.

The mutation table `dv/mutants.tsv` holds 30 deliberate one-line faults, drawn
with `shuf` across the units. 28 run in `make mutants` and each is killed by
its test. Two are waived as equivalent, with the reason in the table. Rows
whose lines were rewritten have left the table and been replaced by new draws.
The Murphi models (`make model`, outside CI) are described in
[doc/model.rst](doc/model.rst).

## Known issues

| item | reason |
|---|---|
| CI takes 22 to 25 minutes on 8 cores, against the ten-minute aim | the nine top-level builds dominate, and every build now carries line coverage. The two device instances are generated twice in each top-level build (about 16 MB of C++ at LANES=4), because the tests reach into the RAM models by hierarchical path, which Verilator's hierarchical mode does not allow. A 2-core machine has not been timed |
| `top_mlane_throughput_l8` fails (xfail) | one backlogged VC at LANES=8 with maximum skew reaches 69.6% of the line rate with no retry. Credit binds, not the 16-frame window of review row 15: a held frame starts about 75 cycles after the far end's FCT that gives it credit, and 16 frames of receive region last about 182 cycles against 132 at full rate. The 90% target is set for 4 lanes |
| `top_mlane_degrade_l4` fails (xfail) | after the change to one active lane a 64-word EOF frame is sent where the frame limit is 32. The frame is taken with the two-lane limit before the accept and leaves after the switching ALIGN rows. New frames take the smaller limit from the accept on, which does not cover it. The switch would have to wait for frames queued with a larger limit, or the specification allow them |
| `top_mlane_one_way_l4` and `top_qos_reconfig_l3_v3` fail (xfail) | RX_ERROR of lane 2 is 1 where the testbench's lane-error reference counts 2, and in the second test end A counts one retry. Both passed on the branches of the deskew change and of the channel model's clock-correction change, and fail on their merge; not yet traced to the deskew join rule or to the reference |
| `top_reinit_l1` fails (xfail) | after two reinitializations with three abandoned frames, the testbench's credit model ends end A VC 3 ten rows short (1,013 of 1,023), while the transmitter's own limit and charge show all 1,023 returned. The test passed before the channel model's clock-correction change, which changed its random sequence; the model's accounting of abandoned frames is suspected |
| `top_loss_link_drops_a_l4` fails (xfail) | after a reset of A's link domain, the far end's DROP_TX_RESET is 6 where 8 lost packets had unacknowledged frames |
| `top_loss_link_reset_b_l4` fails (xfail) | after a link-domain reset of B, A's DROP_TX_RESET is 5, while 6 of A's packets are lost and due a count: 5 with frames on the line not acknowledged, and packet 24 of VC 2, which never reached the line and was not sent after the link came back |
| a packet whose last row left the transmit buffer in the few cycles before a reset of the own link domain, with its end word not yet at the PHY port, is lost without a count | the transmit buffer counts by the rows it has handed to the framer and sees nothing later in the pipeline |
| losses at a reset that the specification names no counter for are allowed by the loss tests | complete packets in the receive buffer at a link-domain reset of the same end, and packets in both buffers at a user-domain reset |
| `mlane_l4_align16` fails (xfail) | the unit test drives ALIGN_INTERVAL 16 straight into the multi-lane layer; the register clamps values below 40 to 40, so the top level can't be set this way |
| the link clock misses the 25% slack aim: 0.27 ns of slack (2.1%) in the default build of this revision, and 1.94 ns (15.2%) at LANES=8, VCS=8 on an earlier merge | the transmit buffer's VC-ready logic, the framer's take and the scheduler's pick form one path, which the scheduler's last changes lengthened from 9.1 ns to 12.3 ns. The scheduler's eligibility terms need a register stage ahead of the pick. The LANES=8 build has not been timed on this revision |
| one-row frames go out at 0.115 per link cycle at LANES=4, against 0.646 if the lanes carried nothing else | not yet traced; the target list sets no figure for short packets |
| the stall target for a live change names lane-set and reservation changes, and priority changes are measured the same way | `top_qos_live_l4` holds a change of reservations and priorities in one commit to 156 cycles (16 measured). Its priority-only steps are held to the wait the scheduling rules allow instead, a looser bound (vc 0 waited 354 and 425 cycles against 1,213 allowed) |
| the LANES=1 recovery time has 7 cycles of margin | the worst case, a burst over the SOF, grew from 217 to 227 cycles with the CRC and multi-lane pipeline changes |
| the replay after a NACK waits until the rest of a cut frame has been moved into the retry buffer | adds up to FRAME_ROWS cycles to a recovery; the measured worst case still meets 234 |
| the lane-set models leave out a lane failure during a commit | a model with both did not finish its liveness check within five minutes, so `make model` checks a commit model and a failure model (see doc/model.rst); the unit tests cover the combination |
| the retry model takes 199 s of its five minutes on a host with a load average of about 30 | it takes about two minutes on a lightly loaded host |
| no top-level test leaves both master bits at zero | the lane-set unit tests cover equal master bits |
| the test plan's cover points are not written as covergroups, and `make pnr` has not been run | the default build is past 40,000 cells, so layout will need reduced sizes or unit-by-unit runs |
