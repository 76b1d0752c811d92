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
  word-interleaved banked gearbox, ALIGN pairs carrying the lane map at an
  interval of at least 40 rows (smaller settings are taken as 40), per-lane
  deskew of 16 words of skew plus a word slipped by clock correction on each
  lane (18 words) released on ALIGN pairs, lanes that join a running set from
  ahead or behind at a mark that carries the ALIGN tag of the set's release,
  control words taken from every slot, and a row former at line rate.
- Lane sets: roles (active, hot spare, cold spare, off) and directions agreed
  with the far end by the LSET handshake, with repeats, collisions settled by
  the master bit or, with equal master bits, by table and tag, automatic
  requests on a lane failure, automatic requests that add a lane held until
  the lane is deskewed at the accepting end, a LANE_TABLE register with the
  table in force, one-commit promotion of a cold spare or change of direction
  through a warm-up step, and a switch that lowers the frame limit held until
  the frames taken before it have left.
- Retry layer: frames of up to 256 bytes with CRC-16 computed in a word stage
  and a combine stage, control words with CRC-8, 6-bit sequence numbers, a
  16-frame retry buffer in one-port SRAM with SECDED, cumulative ACK, NACK with
  a 4-bit recovery number and repeats, ACK and recovery timeouts, and credit in
  receive-buffer rows with rate-limited FCT. Waiting ACK and FCT words ride in
  free slots of frame rows.
- Frame scheduler with priorities, round-robin, token-bucket reservations
  charged when a frame starts, buckets emptied above zero when reservations
  or priorities change, a 64-slot time schedule, babbling isolation and a pick
  in every cycle, formed from eligibility terms registered a cycle ahead.
- VC buffers in two-port SRAM with one row SECDED codec shared with the retry
  buffer, the packet toggle kept in every word, an error-end flush after an
  uncorrectable row, and pointer re-basing after a reset of either clock
  domain.
- Broadcast channel whose crossing FIFOs re-base after a reset of either
  domain, APB4 registers with shadow commit and outputs driven from flops,
  saturating statistics, a drop count for every packet that a reset of
  either domain at either end loses, and a level interrupt.

## Build and test

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Yices,
Python 3 and the IHP SG13G2 PDK under `PDK_ROOT`. ccache, where it is
installed, is used for the test builds. The test command is

```
make lint test elab formal coverage mutants
```

`.ci/run` installs what is missing and runs this command, and prints the time
of each phase. On 6 cores or more, lint, elaboration and the proofs run beside
the tests at a lower priority. On fewer cores they run after the tests,
because beside them the proofs starve and reach their time-out. Builds and
tests run in parallel on the cores that `nproc` reports, and each build is
reduced to its program once it is linked, so that the build folder stays
below 1 GB. On this machine's 8 cores `.ci/run` on a clean clone of this
revision's code took 31.2 minutes while a layout run (for its first 16
minutes) and three syntheses shared the machine: tests 28.3 minutes (7,291
CPU seconds), with lint, elaboration and the proofs beside them (the slowest
proof took 18.6 of its 20 minutes), coverage 14 s and mutants 2.7 minutes.
The previous revision took 18.9 minutes on the unloaded machine. Both are
above the ten-minute aim (see Known issues). Pinned to 3 cores of the loaded
machine, a run of an earlier state of this revision took 77 minutes. A
2-core machine has not been timed; at about 7,300 CPU seconds it needs more
than an hour.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | register-header check, unit tests and top-level tests (`dv/tests.list`), each built with line and covergroup coverage |
| `make elab` | Yosys elaboration of each shipped build, failing on latches, loops and bad nets |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make coverage` | lines and branches of the RTL reached by the last `make test`, failing below 90%, and the test plan's covergroup bins, failing on a bin never hit |
| `make mutants` | the mutation table `dv/mutants.tsv`, each fault applied to a copy |
| `make model` | the Murphi models of the retry protocol and the lane-set handshake (outside CI) |
| `make synth` | synthesis with the OpenROAD flow (`syn/`), `SYNTH_PARAMS=LANES=8,VCS=8` for the largest build (outside CI) |
| `make timing` | OpenSTA on the synthesized netlist: cells per unit, worst slack and top paths per clock (outside CI) |
| `make pnr` | layout of the LANES=1, VCS=1 build with the OpenROAD flow, then a check of routing, router DRC and slack (outside CI) |
| `make gls` | the netlist test: two synthesized LANES=1, VCS=1 netlists back to back in Icarus, started from unknown values, checking every control output known after reset and a packet exchange (outside CI, `GLS_NETLIST` picks the netlist) |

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
compilation and 782 s for test runs, over the 168 tests of the list at that
time. The nine top-level builds took 2,823 CPU s and the 71 unit builds 1,900
CPU s. The longest runs were `top_recovery_time_l4` (146 s) and
`top_mlane_recovery_l4` (122 s). In the clean-clone `.ci/run` above, with 194
tests, the runner counted 540 s for conversion, 4,908 s for compilation and
1,843 s for test runs.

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
| hot-spare takeover after loss of lock and after a stuck lane, LANES=4 | 312 link cycles | 308 and 301 (313 to 334 at four swept seeds, see Known issues) | `top_mlane_hot_spare_l4` |
| stall of a backlogged VC across live changes, more than without the change, LANES=4 | 156 link cycles | 69 (reservations), 18 (reservations and priorities in one commit), 5 (lane sets) | `top_qos_live_l4` |
| stall of a backlogged VC across a lane-set switch held for a lower frame limit, LANES=8 from two active lanes to one | 156 link cycles | 31 | `top_mlane_limit_stall_l8` |
| payload rate at LANES=8, one backlogged VC, maximum skew | 90% (set for 4 lanes) | 69.6% | `top_mlane_throughput_l8` (known issue) |
| one-row frames, 16-byte packets, LANES=4 | none | 0.115 frames per link cycle (11.5% of the line rate), bound by the 16-frame retry window | `top_qos_throughput_l4` |

The random-traffic tests deliver 83 to 88% of the line rate at LANES 1 and 4
with 70% sink readiness (`top_clean_l1`, `top_clean_l4`).

### Synthesis and timing

`make synth` synthesizes the default build with the OpenROAD flow, and
`make synth SYNTH_PARAMS=LANES=8,VCS=8` the largest one. `make timing` (with
the same `SYNTH_PARAMS`) times the netlist with OpenSTA at the slow corner
(1.08 V, 125 C) before placement, with ideal clocks, and prints the cells of
each unit, each clock's worst slack and its top paths. The trees driven by the
registered resets are left out of timing, because they are buffered only in
layout. The aim is 25% of each period as slack.

Both builds were synthesized and timed on this revision's RTL.

| build | cells | area, SRAM macros included | link clock, 12.8 ns | user clock, 10.4 ns |
|---|---|---|---|---|
| default | 123,811 | 4.88 mm2 | 4.24 ns slack (33.1%) | 2.65 ns slack (25.5%) |
| LANES=8, VCS=8 | 250,501 | 9.39 mm2 | 3.37 ns slack (26.3%) | 2.65 ns slack (25.5%) |

The worst user-clock path of both builds is the read access of the receive
buffer's two-port SRAM macro (7.41 ns at the slow corner) into the register
ahead of its decoder. The worst link-clock path of both builds runs from the
transmit buffer's read state into the framer's drop count of a link reset. The scheduler's pick is formed from
eligibility terms registered a cycle ahead, and no path into it is among the
ten worst of either build.

Cells of each unit in the default build, submodules included
(`make timing`):

| unit | cells | unit | cells |
|---|---|---|---|
| `ldg_mlane_rx` | 26,572 | `ldg_link_tx` | 17,899 |
| `ldg_vc_tx_buf` | 16,990 | `ldg_mgmt` | 16,255 |
| `ldg_vc_rx_buf` | 15,922 | `ldg_link_rx` | 9,584 |
| `ldg_mlane_tx` | 5,272 | `ldg_sched` | 5,095 |
| `ldg_lane`, four | 4,430 | `ldg_lane_set` | 2,600 |
| `ldg_bcast` | 1,706 | `ldg_retry_buf` | 1,409 |

The transmit gearbox is 3,942 cells and the receive row former, its gearbox
included, 7,331, against 16,605 and 32,345 for the flop-array gearboxes they
replaced.

### Layout

`make pnr` lays out the whole top level with the OpenROAD flow for IHP SG13G2,
from the same `syn/config.mk` and `syn/constraints.sdc` as `make synth`. The
default build synthesizes to 123,811 cells, past the 40,000 at which the
layout may be done at a reduced size, so `make pnr` lays out LANES=1, VCS=1
(`PNR_PARAMS`), the smallest build of the whole top level. It still holds the
five SRAM macros of the buffers.

The die is sized for 35% core utilization, macros included. The macros are
placed by `syn/macro_place.tcl` in a row along the bottom edge and a row
along the top, with a 20 um halo and their pins facing the core, and the
I/O pins are kept to the left and right edges beside the rows. Each macro
brings all its signal pins out on one edge, and the flow's own macro placer
faced two of them at each other across one halo channel, where global
routing could not escape their pins. The power grid
(`syn/pdn.tcl`) is the platform's ring, Metal1 rails and TopMetal1 and
TopMetal2 stripes, with Metal5 stripes over each macro that join its VDD!,
VDDARRAY! and VSS! straps on Metal4 to the TopMetal1 stripes. The flow stops
after the grid is built if a supply shape is left unconnected
(`syn/pdn_check.tcl`). Hold is repaired with a margin of 0.2 ns.

Port delays are 40% of the period at most and 0.2 ns at least, measured from
a virtual I/O clock of each domain (`link_io_clk`, `user_io_clk`) with a
1.0 ns source latency. The latency stands for the clock tree of the device on
the other side of the port, which is taken to be as deep as this block's. With
ideal I/O edges, the flow had to meet the 0.2 ns minimum input delay against
this block's own 1.1 ns clock insertion with hold buffers, and those buffers
cost more than a nanosecond of setup on the APB inputs at the slow corner.

After the flow's final report, `syn/final_report.tcl` writes the worst setup
and hold slack of each clock, the virtual ones included, at each corner from
the flow's own timing, with OpenRCX parasitics, and counts the signal nets that
carry no wire. `scripts/pnr_check.py` then fails the target unless every net is
routed, the router's DRC report lists no violation, the flow's last antenna
check after repair (`drt_antennas.log` and the route log) finds no violating
net or pin, and all sixteen slacks are zero or more at the slow (1.08 V,
125 C) and fast (1.32 V, -40 C) corners. The SRAM macros have no -40 C
library, so their fast corner is at -55 C. The routed netlist is
`results/ihp-sg13g2/ldg/base/6_final.v` under the work folder
(`build/pnr_LANES1_VCS1`), and the target ends with `make gls` on it.

The last `make pnr` of this revision, on 8 cores shared with other jobs, had
routed every net with no router DRC violation, and its antenna check after
repair found no violation (75 diodes inserted), but it was still in the final
report when these figures were taken. The slacks below are therefore the
flow's own after global routing (worst over both corners for each check), and
the slacks with OpenRCX parasitics and the netlist test of the routed netlist
are not yet measured.

| figure | value |
|---|---|
| die area | 5.20 mm2 |
| core area | 5.01 mm2 |
| utilization after global routing | 37.8%, macros included |
| cells after global routing | 59,891, five macros and 2,283 hold buffers included |
| synthesis cells | 51,211 |
| link clock setup, slow corner | +0.52 ns |
| user clock setup, slow corner | +2.29 ns |
| link I/O clock setup (outputs), slow corner | +5.51 ns |
| user I/O clock setup (outputs), slow corner | +0.17 ns |
| link clock hold, fast corner | +0.18 ns |
| user clock hold, fast corner | +0.20 ns |
| link I/O clock hold, fast corner | +0.50 ns |
| user I/O clock hold, fast corner | +0.49 ns |
| router DRC violations | 0 |
| antenna violations after repair | 0 nets, 0 pins |
| stage times | synthesis 2 min, floorplan 1 min, placement 22 min, clock tree 2 min, global routing 14 min, detailed routing 133 min |

The APB inputs reach only the flops that register the setup phase, each
reset input reaches only its reset flop, and no output depends on a reset
input through logic. The worst link-clock path runs
from the registered link reset through the scheduler's isolation logic to
`o_bc_isolated`. The worst user-side path runs from the registered user reset
through its buffer tree and the broadcast FIFO's closing gate to
`o_bc_tx_ready`. Of its 7.1 ns arrival, 3.0 ns are four buffers of the reset
tree, which the flow sized for load rather than speed because the path met.

The flow's checks after global routing also list seven pins over their
maximum slew, six of them SRAM macro clock pins at up to 0.87 ns against the
macro library's 0.38 ns, and 550 clock-tree leaf buffers over a fanout of 8.
`scripts/pnr_check.py` checks neither.

### Proofs, coverage and mutants

`make formal` proves the round-robin arbiter, the retry window and the
transmit credit unbounded, and the asynchronous FIFO with unrelated clocks and
resets of either side bounded at 24 steps. [doc/verification.rst](doc/verification.rst)
lists each property and its assumptions. The last clean-clone run took 1,119 s
for the proofs beside the tests on the loaded machine, and the run before it
282 s on the unloaded one.

`make coverage` counts each line and branch of the RTL once for its module,
covered when any instance in any build reached it, and leaves out the
behavioural SRAM models. The clean-clone run reached 99.3% of the lines (3,477
of 3,503) and 99.0% of the branches (4,098 of 4,141). The test plan's cases are
covergroups in `dv/tb/ldg_tb_cover.sv`, sampled at the ports of both devices
and in the testbench's models, and the run hit all 129 of their bins.

The mutation table `dv/mutants.tsv` holds 30 deliberate one-line faults, drawn
with `shuf` across the units. 28 run in `make mutants` and each is killed by
its test. Two are waived as equivalent, with the reason in the table. Rows
whose lines were rewritten have left the table and been replaced by new draws.
The Murphi models (`make model`, outside CI) are described in
[doc/model.rst](doc/model.rst).

## Known issues

| item | reason |
|---|---|
| CI takes 19 minutes on the unloaded 8 cores and 31 minutes on the loaded ones, against the ten-minute aim | the nine top-level builds and their line and user coverage dominate. The two device instances are generated twice in each top-level build, because the tests reach into the RAM models by hierarchical path, which Verilator's hierarchical mode does not allow. A 2-core machine has not been timed on this revision (see Build and test) |
| the retry-window proof took 1,119 s of its 1,200 s time-out in the last clean-clone run | the machine was loaded by a layout run and three syntheses; the run before it took 282 s for all proofs. On a slower or busier machine the proof could reach its time-out, which fails CI |
| `top_mlane_throughput_l8` fails (xfail) | one backlogged VC at LANES=8 with maximum skew reaches 69.6% of the line rate with no retry. Credit binds, not the 16-frame window of review row 15: a held frame starts about 75 cycles after the far end's FCT that gives it credit, and 16 frames of receive region last about 182 cycles against 132 at full rate. The multi-lane layer takes about 20 cycles of that loop. The 90% target is set for 4 lanes |
| `top_mlane_hot_spare_l4_s1003`, `top_mlane_hot_spare_l4_s1005`, `top_mlane_hot_spare_l3_s2002` and `top_mlane_hot_spare_l5_s2004` fail (xfail) | at these seeds the takeover after loss of lock or a stuck lane takes 313 to 334 link cycles against the 312 of the target. The listed seed of `top_mlane_hot_spare_l4` gives 308 and 301. Not traced |
| a stuck lane repeats its last word until it is disconnected, and a repeated ACK or NACK can be taken again | found by reasoning, not tested. An old ACK that a stuck lane repeats is ignored while it lies behind the retry window, but if A moves on by 48 frames or more before the lane is disconnected (two ALIGN intervals, so with short frames and a long ALIGN_INTERVAL) the ACK falls inside the window again and would acknowledge frames the far end may not have received. A repeated NACK with an older recovery number would cause a needless replay |
| `top_mlane_join_manual_l4` and `top_mlane_join_manual_l8` fail (xfail) | the testbench aims a manual switch at a row offset after the joining lane's ALIGN pair and lands within about 5 rows of it, so ten tries miss some offsets (12 at LANES=4, 6, 14, 17, 18 and 20 at LANES=8). No trial found an error |
| the specification does not say from which instant the 24 cycles of the ACK rule count at the far end of a link reset, nor which data rows the far end decodes after its first lane loses lock | the loss tests count them from the far end's first loss of lock and apply them to data rows too, so the far end's DROP_TX_RESET and its open VCs are ranges over that window |
| drop counts at resets that overlap are not all made | when both domains of one end are reset at overlapping times, or a second link reset comes while the counts of the first are still being made, some lost packets are not counted. A packet that the receiver had already ended with a counted error end counts again if a reset empties it before that beat is taken. The specification states these limits (Lost packets), and no test provokes them |
| RETRY is checked against a range in every test, never an exact value | the link monitor does not model replays |
| one-row frames go out at 0.115 per link cycle at LANES=4, against 0.646 if the lanes carried nothing else | 16 frames per ACK round trip of about 139 link cycles with the testbench's 40-cycle channel: the 16-frame retry window binds, which the requirements fix. The scheduler and framer take a frame in every cycle in which the last one ends (sched unit tests) |
| after a lane-set switch made while the link is down, frames taken before it leave with the frame limit they were taken with, up to 64 words on one lane | they are already numbered and in the retry buffer. The retry recovery time of such a frame is not measured. The link monitor allows the old limit until a new frame has ended at the new limit, and does not check that a switch made with the link up holds new frames until its switching ALIGN pair is out |
| the stall target for a live change names lane-set and reservation changes, and priority changes are measured the same way | `top_qos_live_l4` holds a change of reservations and priorities in one commit to 156 cycles. Its priority-only steps are held to the wait the scheduling rules allow instead, a looser bound |
| the LANES=1 recovery time has 7 cycles of margin | the worst case, a burst over the SOF, grew from 217 to 227 cycles with the CRC and multi-lane pipeline changes |
| the replay after a NACK waits until the rest of a cut frame has been moved into the retry buffer | adds up to FRAME_ROWS cycles to a recovery; the measured worst case still meets 234 |
| the lane-set models leave out a lane failure during a commit, and the transmit queue, and the rejoin model is cut to one failing lane, no repair and one row in flight | a model with both did not finish its liveness check within five minutes, so `make model` checks a commit model, a failure model and a rejoin model (see doc/model.rst); the unit tests cover the combination. The hold of a switch that changes the frame limit is covered by the lane-set unit tests only |
| `make model` took 7 minutes at a load of about 33 | the retry model took 272 s of its five minutes and the lane-set models about one minute together. On a lightly loaded host the retry model takes about two minutes |
| the RTL is not simulated from unknown values | Icarus cannot read it (`inside` and constant functions that fill arrays), and Verilator has two states. `make gls` runs the synthesized LANES=1, VCS=1 netlist from unknown values instead |
| `make pnr` has not passed | the layout run of the LANES=1, VCS=1 build, on the RTL before this revision's changes to the reset drop counts and the lane sets, did not finish, so the routed figures (router DRC, unrouted nets, slack with OpenRCX parasitics) and the netlist test of the routed netlist are not measured. It was stopped in the first iteration of detailed routing to free the machine for the final test run, because it could not finish before this revision was landed. A first attempt failed in global routing, with congestion between two receive-buffer macros that the flow's placer had put pin edge to pin edge, and the macros are now placed by `syn/macro_place.tcl`. In the second run global routing left no overflow on 59,005 nets, and the flow's timing after global routing gave 0.009 ns of worst setup slack and 0.200 ns of worst hold slack (margin 0.2 ns) over both corners, with no antenna violation. The setup margin is thin. In an OpenSTA run on the placed design, before clock tree synthesis, every failing setup path started at a reset port: `i_link_rst_n` reaches the scheduler and the lanes through the commit valid of `ldg_cdc_bundle`, and `i_user_rst_n` reaches `o_rx_tkeep`, `o_rx_tuser`, `o_bc_rx_valid` and `o_tx_tready` through combinational gating that closes the ports in reset |
