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
  whose unused direction goes quiet once they are up. Data words are
  scrambled per lane and IDLE and INIT words alternate, so a run of 16 equal
  words marks a stuck lane whatever it is stuck on and whatever the ALIGN
  interval, and a repeated control word is damaged, so a stuck lane never
  hands a second copy of an ACK or NACK to the retry layer. The receiver
  knows the far end's ALIGN interval from the lane-set tag in its ALIGN words,
  places a lost pair where it was due, and finds two missing pairs in a row
  within 2 × `ALIGN_INTERVAL` + 9 words whatever the failing lane carries. A
  damaged lane-set switching pair leaves the lane's data right.
- Multi-lane layer: striping over any number of active lanes through a
  word-interleaved banked gearbox, ALIGN pairs carrying the lane map at an
  interval of at least 40 rows (smaller settings are taken as 40), per-lane
  deskew of 16 words of skew plus a word slipped by clock correction on each
  lane (18 words) released on ALIGN pairs, lanes that join a running set from
  ahead or behind at a mark that carries the ALIGN tag of the set's release,
  control words taken from every slot, and a row former at line rate. The
  lanes of the receive map set the pace of the release, hot spares are kept in
  step without holding them up, and a lane whose ALIGN pair a burst removed
  stays in the set.
- Lane sets: roles (active, hot spare, cold spare, off), directions and one
  ALIGN interval for both directions agreed with the far end by the LSET
  handshake, with repeats, collisions settled by the master bit or, with
  equal master bits, by table and tag, automatic requests on a lane failure,
  automatic requests that add a lane held until the lane is deskewed at the
  accepting end, an automatic request that takes a lane out committed at
  once when it wins a collision, NACK rows on the lanes and hot spares that
  are up while the link is down, LANE_TABLE and LANE_INTERVAL registers with
  the table in force, one-commit promotion of a cold spare or change of
  direction through a warm-up step, and a switch that lowers the frame limit held until
  the frames taken before it have left. A reset of the link domain of either
  end returns both ends to the table of the reset LANE_CFG and interval 64
  under tag 0.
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
  domain. A receive operation queued before its VC was emptied is dropped,
  the advertised credit limit never goes back, and the counts of packets that
  a link reset loses are offered to the link side through a synchronized
  handshake that a user-domain reset does not clear.
- Broadcast channel whose crossing FIFOs re-base after a reset of either
  domain, APB4 registers with shadow commit and outputs driven from flops,
  saturating statistics, a drop count for every packet that a reset of
  either domain at either end loses, also when a second link reset comes
  while the counts of the first are being made, and a level interrupt. The
  APB address is decoded in the setup phase into registered selects.
- Each domain's reset input is registered once, and that flop drives the
  domain's reset tree and the closing of its ports, so no output depends
  combinationally on a reset input.

## Build and test

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Yices,
Python 3 and the IHP SG13G2 PDK under `PDK_ROOT`. ccache, where it is
installed, is used for the test builds. The test command is

```
make lint test elab formal coverage mutants
```

`.ci/run` installs what is missing and runs this command, and prints the time
of each phase. On 6 cores or more, lint and elaboration run beside the tests
at a lower priority and the proofs beside them at the same priority. On fewer
cores they run after the tests, because beside them the proofs starve and
reach their time-out. Builds and
tests run in parallel on the cores that `nproc` reports, and each build is
reduced to its program once it is linked, so that the build folder stays
below 1 GB. The aim is half an hour on 8 cores. On this machine's 8 cores,
`.ci/run` on a clean clone of this revision's code with an empty home folder
took 16 minutes with nothing else loading the machine: 14 minutes on the tests
(5,912 CPU seconds: conversion 484, compilation 3,544 and test runs 1,884;
318 passed, 7 of the 8 tests listed under Known issues failed as listed and
1 of them passed), with lint (103 s), elaboration (102 s) and the proofs (the
slowest 140 s) beside them, then coverage (23 s) and mutants (94 s). A
2-core machine has not been timed. At the 5,900 CPU seconds of this run it
needs about an hour for the tests alone, and about an hour and a half on a
slower host of the same size, which has taken 9,500 CPU seconds for nearly
the same list, within the 120 minutes that CI allows.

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

Every test starts from random initial values. Each build is made with
`--x-initial unique` and `--x-assign unique`, and each test runs with
`+verilator+rand+reset+2` and a seed of its own, taken from its name, which the
runner prints with its result.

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
`top_mlane_recovery_l4` (122 s). In the clean-clone `.ci/run` above, with 326
tests, the runner counted 484 s for conversion, 3,544 s for compilation and
1,884 s for test runs.

## Measured results

Each figure is printed by the named test, which fails when its limit is
missed unless the test is listed under Known issues. Every test runs in
`make test`, and the figures are from the clean-clone run of Build and test.

| figure | target | measured | make target and test |
|---|---|---|---|
| recovery from a damaged word, 40-cycle channel, LANES=1 | 234 link cycles | worst 223 over 66 frame positions, PHY-detected and CRC-only | `make test`: `top_recovery_time_l1` |
| same, LANES=4 with lane skew | 234 link cycles | worst 213 over 834 damaged words | `make test`: `top_recovery_time_l4` |
| same, LANES=4 with lanes alternately at 0 and 16 words of skew | 234 link cycles | worst 223 over 800 damaged words | `make test`: `top_mlane_recovery_l4` |
| recovery from a 2-to-4-word burst on every frame word and around ALIGN pairs, with and without a drop or repeat of a word of the damaged pair, 40-cycle channel | 234 link cycles | worst 200 (LANES=1, 147 trials; 199 with no byte rotation), 214 (LANES=4, 243 trials), 191 (LANES=4 with one active lane and hot spares, 192 trials), 223 (LANES=8, 243 trials), 200 (LANES=8 with one active lane and hot spares, 192 trials) | `make test`: `top_recovery_bursts_l1`, `_l1_rot0`, `_l4`, `_l4_one`, `_l8`, `_l8_one` |
| same, bursts of 2 to 4 words over an ALIGN pair at every skew step, and one active lane with a hot spare | 234 link cycles | worst 223 (LANES=4) and 240 (LANES=8, known issue) over ALIGN pairs; with one active lane and a hot spare 182 (LANES=4) and 192 to 215 (LANES=8), 215 with the active lane the latest lane both ways | `make test`: `top_mlane_pair_burst_l4_a` to `_d`, `_l8`, `top_mlane_spare_lag_*` |
| same, a damaged word that reads as K28.1, between frames before an ALIGN pair and inside a frame | 234 link cycles, link kept up | worst 202 (LANES=4) and 194 (LANES=8) at ALIGN_INTERVAL 64 and 255, the link kept up | `make test`: `top_align_damage_*` |
| same, a burst of 2 to 4 words over both words of the far end's lane-set switching ALIGN pair, skews 0 to 16 | 234 link cycles | worst 207 (LANES=4) and 199 (LANES=8) at ALIGN_INTERVAL 255, 201 (LANES=8) at 64 | `make test`: `top_recovery_switch_pair_l4`, `_l4_b`, `_l8`, `_l8_i64` |
| same, a burst of 2 to 4 words that ends directly before the far end's lane-set switching ALIGN pair or one or two words earlier, with the PHY dropping the pair's first word, skews 0 to 16 | 234 link cycles | worst 210 (LANES=4) and 209 (LANES=8) at ALIGN_INTERVAL 64. At 255, 201 (LANES=4) and 198 (LANES=8) for a burst that ends one or two words before the pair, and 379 (LANES=4) and 350 (LANES=8) for one that ends directly before it (known issue) | `make test`: `top_recovery_switch_slip_l4`, `_l4_b`, `_l4_i255`, `_l4_i255_b`, `_l8`, `_l8_b`, `_l8_i255` |
| same, a damaged word at word 40 of the first interval after the interval is lengthened from 40 to 255 | 234 link cycles, link kept up | worst 194 (LANES=1), 210 (LANES=4) and 197 (LANES=8), the link kept up | `make test`: `top_align_lengthen_*` |
| disconnect of a lane whose two ALIGN pairs in a row arrive as data words, ALIGN_INTERVAL 64 | 2 × `ALIGN_INTERVAL` + 9 words (137) | 71 link cycles after the first such word at LANES 4 and 8 | `make test`: `top_align_missing_l4`, `_l8` |
| same, constant payload, a damaged SOF at LANES=1 and a damaged data word at LANES=4 | 234 link cycles, no lane disconnected | worst 229 (LANES=1), 196 (four lanes), 203 (three lanes and a hot spare) | `make test`: `top_scramble_constant_l1`, `top_scramble_constant_l4` |
| packet whose frame E is replayed into a receiver in recovery with its SOF hidden, by damage to every word of the frame or by a SOF that arrives as an undamaged data word | `RECOVERY_TIMEOUT` (256) + 234 = 490 link cycles from the first damaged word, the next recovery being started by the timeout | worst 390 (LANES=1) and 419 (LANES=4), B's next recovery number 254 to 258 link cycles after its first NACK | `make test`: `top_sof_hidden_l1`, `_l4` |
| single-lane reinitialization after a disconnect | 2,343 link cycles | 357 and 363 at LANES=1, 376 to 415 at LANES 3 to 5 | `make test`: `top_reinit_l1`, `top_mlane_hot_spare_*` |
| payload rate, 4 lanes, one backlogged VC of 256-byte packets, ALIGN drops and repeats on | 90% of 10 Gbit/s | 93.4% | `make test`: `top_mlane_throughput_l4` |
| same with both directions backlogged | 90% | 90.7% each way | `make test`: `top_mlane_throughput_both_l4` |
| hot-spare takeover, loss of lock and a stuck lane, five seeds at LANES 3 to 5 | 312 link cycles | 156 to 192 (loss of lock), 187 to 210 (stuck lane) | `make test`: `top_mlane_hot_spare_l4`, `top_mlane_hot_spare_l4_s1003`, `_l4_s1005`, `_l3_s2002`, `_l5_s2004` |
| hot-spare takeover swept over failure instants (across a frame, an ALIGN interval, an LSET exchange, a replay), loss of lock and lanes stuck on data, control words and IDLE, ALIGN_INTERVAL 40, 64 and 255 | 312 link cycles | worst 268 (LANES=2, 66 trials), 307 (LANES=5, 123 trials), 300 (LANES=8, 123 trials) and 210 (lanes stuck on IDLE, LANES=4, 24 trials); at LANES=3 and 4 every trial meets 312 but the failures during a manual swap's LSET exchange (known issue), trial 14 at LANES=3 (313, the rest at most 307) and five at LANES=4 (314 to 323, the rest at most 257) | `make test`: `top_mlane_takeover_l2`, `_l3`, `_l4`, `_l5`, `_l8`, `top_mlane_takeover_idle_l4` |
| takeover after a failure during a commit, LANES=4, and with one active lane and a hot spare, LANES=2 | 312 link cycles (280 aimed) | worst 182 during a commit, 202 with one active lane | `make test`: `top_mlane_fail_in_commit_l4`, `top_mlane_one_active_l2` |
| longest gap in delivery of a backlogged VC across live changes, less the longest gap that the same traffic has without the change, LANES=4 | 156 link cycles | 85 (reservations), 31 (reservations and priorities in one commit), 7 (lane sets) | `make test`: `top_qos_live_l4` |
| stall of a backlogged VC across a lane-set switch held for a lower frame limit, LANES=8 from two active lanes to one | 156 link cycles | 27 | `make test`: `top_mlane_limit_stall_l8` |
| payload rate at LANES=8, one backlogged VC, maximum skew | 90% (set for 4 lanes) | 64.3% | `make test`: `top_mlane_throughput_l8` (known issue) |
| one-row frames, 16-byte packets, LANES=4 | none | 0.115 frames per link cycle (11.5% of the line rate), bound by the 16-frame retry window | `make test`: `top_qos_throughput_l4` |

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

The default build was synthesized and timed on an earlier revision's RTL,
before the lane-set, NACK, receive-queue, credit, drop-count crossing,
lane-layer and deskew changes, and was not synthesized again. The layout
below is of this revision's LANES=1, VCS=1 build. The LANES=8, VCS=8 figures are from
the previous revision, before the scrambler, the stuck-lane rules, the
registered resets and the module splits, and were not measured again.

| build | cells | area, SRAM macros included | link clock, 12.8 ns | user clock, 10.4 ns |
|---|---|---|---|---|
| default | 129,852 | 4.96 mm2 | 3.51 ns slack (27.4%) | 2.65 ns slack (25.5%) |
| LANES=8, VCS=8 (previous revision) | 250,501 | 9.39 mm2 | 3.37 ns slack (26.3%) | 2.65 ns slack (25.5%) |

The worst user-clock path is the read access of the receive buffer's
two-port SRAM macro (7.41 ns at the slow corner) into the register ahead of
its decoder. The worst link-clock path runs from the transmit buffer's read
state into the drop count of a link reset in the transmitter's loss-counting
unit. The scheduler's pick is formed from eligibility terms registered a
cycle ahead, and no path into it is among the ten worst.

Cells of each unit in the default build, submodules included
(`make timing`):

| unit | cells | unit | cells |
|---|---|---|---|
| `ldg_mlane_rx` | 26,593 | `ldg_link_tx` | 18,174 |
| `ldg_vc_tx_buf` | 17,297 | `ldg_mgmt` | 16,460 |
| `ldg_vc_rx_buf` | 16,750 | `ldg_link_rx` | 9,503 |
| `ldg_mlane_tx` | 5,736 | `ldg_sched` | 5,483 |
| `ldg_lane`, four | 7,861 | `ldg_lane_set` | 2,707 |
| `ldg_bcast` | 1,706 | `ldg_retry_buf` | 1,501 |

The split of the lane set, the retry receiver and the retry transmitter
into modules of one job each kept their cell counts within 2% in unit-level
Yosys counts. The four lanes grew from 4,430 to 7,861 cells with the
scrambler and the stuck-lane rules.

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
(`syn/pdn_check.tcl`). Hold is repaired after global routing with a margin
of 0.4 ns, because no later stage repairs it. The extracted parasitics of
the routed layout have taken up to 0.53 ns of hold slack at output ports that
global routing had counted, more than that margin, so output
ports get 0.6 ns more (`OUTPUT_HOLD_MARGIN`) during that repair. The minimum
output delay is lowered by it before the repair (`syn/output_hold_lower.tcl`)
and restored before the routed design is written and timed
(`syn/output_hold_restore.tcl`). A margin that large on every path ran the
clock-tree repair out of buffers. Setup is
repaired with a 0.2 ns margin. The filler is `sg13g2_fill_1` and `sg13g2_fill_2` alone,
without the platform's decap cells. The filler is placed after detailed
routing, and on a small block laid out with decap filler the kit's KLayout
Metal1 deck flags M1.b (Metal1 space, 0.18 um) where a decap cell's Metal1
meets the router's Via1 landing pad on the next cell's pin.

Port delays are 40% of the period at most and 0.2 ns at least, measured from
a virtual I/O clock of each domain (`link_io_clk`, `user_io_clk`) with a
1.0 ns source latency. The latency stands for the clock tree of the device on
the other side of the port, which is taken to be as deep as this block's. With
ideal I/O edges, the flow had to meet the 0.2 ns minimum input delay against
this block's own 1.1 ns clock insertion with hold buffers, and those buffers
cost more than a nanosecond of setup on the APB inputs at the slow corner.

Every path between the link and user domains, the virtual I/O clocks
included, has a maximum delay of one user period (10.4 ns) with clock latency
left out, and no hold check. This bounds the bits of each Gray count against
each other and the flop arrays read across the crossing against the count that
qualifies them, and it times `o_bc_rx_channel` and `o_bc_rx_data` from the
link-clock broadcast FIFO entries that drive them, less the output delay.

After the flow's final report, `syn/final_report.tcl` writes the worst setup
and hold slack of each clock, the virtual ones included, at each corner from
the flow's own timing, with OpenRCX parasitics, and counts the signal nets that
carry no wire. `scripts/pnr_check.py` then fails the target unless every net is
routed, the router's DRC report lists no violation, the flow's last antenna
check after repair (`drt_antennas.log` and the route log) finds no violating
net or pin, and all sixteen slacks are zero or more at the slow (1.08 V,
125 C) and fast (1.32 V, -40 C) corners. The report also gives the worst
slack of each clock pair across the crossing at each corner, and the check
fails on a negative one, or on no path from `link_clk` to `user_clk`, from
`user_clk` to `link_clk` or from `link_clk` to `user_io_clk`. The SRAM
macros have no -40 C library, so their fast corner is at -55 C. The routed netlist is
`results/ihp-sg13g2/ldg/base/6_final.v` under the work folder
(`build/pnr_LANES1_VCS1`), and the target ends with `make gls` on it.

`make pnr` of this revision's RTL on 8 cores (with a `.ci/run` beside it at a
lower priority) routed every net with no router DRC violation and no antenna
violation after repair, and met setup, hold and every crossing bound at both
corners, so `scripts/pnr_check.py` passed. The target then ran `make gls` on
the routed `6_final.v`: all 48 packets delivered, and every control output of
both ends known from reset on. `make gls` on the netlist of
`make synth SYNTH_PARAMS=LANES=1,VCS=1` passes as well. After the repair that follows global routing,
the worst hold slack was +0.323 ns against the lowered output constraint.

| figure | value |
|---|---|
| die area | 5.39 mm2 |
| core area | 5.19 mm2 |
| utilization | 41%, macros included |
| instances | 74,566 without filler, five macros, 16,992 repair buffers and 93 diodes included |
| signal nets, unrouted | 74,335, none |
| router DRC violations | 0 |
| antenna violations after repair | 0 nets, 0 pins |
| link clock setup, slow and fast corner | +1.430 ns, +6.602 ns |
| user clock setup, slow and fast corner | +1.766 ns, +3.973 ns |
| link I/O clock setup, slow and fast corner | +5.284 ns, +7.192 ns |
| user I/O clock setup, slow and fast corner | +1.179 ns, +4.652 ns |
| link clock hold, slow and fast corner | +0.466 ns, +0.184 ns |
| user clock hold, slow and fast corner | +0.274 ns, +0.180 ns |
| link I/O clock hold, slow and fast corner | +1.422 ns, +0.225 ns |
| user I/O clock hold, slow and fast corner | +1.160 ns, +0.142 ns |
| worst crossing slack, slow corner | +6.277 ns link to user, +3.249 ns user to link, +4.876 ns link to user I/O |
| stage times | synthesis 4 min, floorplan 1 min, placement 10 min, clock tree 4 min, global routing 13 min, detailed routing with antenna repair 89 min, 130 min to the final report |

The worst hold path at each I/O clock runs from a flop straight to its output
through an output buffer (`o_bc_tx_ready` at +0.142 ns, `o_phy_tx_k[0]` at
+0.225 ns, fast corner). The APB inputs reach only the flops that register
the setup phase, each reset input reaches only its reset flop, and no output
depends on a reset input through logic. The worst link-clock setup path runs
inside the receive queue's operation memory, and the worst user-clock setup
path runs from the `i_tx_tvalid` input into the transmit buffer's count of
packet starts.

The flow's final report also lists one net in the lane over the library's
maximum slew (2.98 ns against 2.51 ns, a `sg13g2_nor3_1` driving three
inputs), and clock-tree leaf buffers over a fanout of 8 (up to 22).
`scripts/pnr_check.py` checks neither.

### Proofs, coverage and mutants

`make formal` proves six units: the round-robin arbiter, the retry window
(k-induction, for ACK and NACK numbers of any value), the transmit credit, the
retry receiver's sequence acceptance
(every frame handed to the receive buffer is the next in sequence, none is
handed twice, and ACK and NACK never cover a frame not handed on, for any
stream of frames with duplicates, gaps, wrap, damage and link resets) and the
scheduler's babbling bound (an isolated channel never starts a frame past its
reservation, and an eligible channel that is not isolated is passed over by at
most VCS - 1 frames of its own key), all unbounded, and the asynchronous FIFO
with unrelated clocks and resets of either side bounded at 24 steps.
[doc/verification.rst](doc/verification.rst) lists each property, its
assumptions and sizes. Every property of the six units is also a concurrent
assertion in the unit's RTL, which its unit tests and every top-level test run.
The transmit credit's bound at the receive region needs the far end's region
size and the frames still open, so its assertion is placed in the top-level
testbench beside each end's credit unit (`a_in_region` in
`dv/tb/ldg_tb_credit_check.sv`) and runs in every top-level test. In the
clean-clone run the proofs took 2 s (arbiter), 6 s
(retry window), 3 s (sequence acceptance), 15 s (scheduler), 140 s (credit)
and 31 s (FIFO) beside the tests, against a time-out of 2,400 s each.

`make coverage` counts each line and branch of the RTL once for its module,
covered when any instance in any build reached it, and leaves out the
behavioural SRAM models. The clean-clone run reached 99.6% of the lines (4,397
of 4,416) and 99.4% of the branches (5,199 of 5,230). The test plan's cases are
covergroups in `dv/tb/ldg_tb_cover.sv`, sampled at the ports of both devices
and in the testbench's models, and the run hit all 130 of their bins.

The mutation table `dv/mutants.tsv` holds 34 deliberate one-line faults, drawn
with `shuf` across the units. 32 run in `make mutants`. 31 are killed by their
tests, and row 40, in the lane-set switch, survives. It is equivalent, as `eqy`
proves at LANES 1, 4 and 8, but the two waivers that the mutation rule allows
are used, so it runs as a listed survivor (`survives` in the table) that
`make mutants` reports and does not fail on (see Known issues). Two rows are
waived as equivalent, with the reason in the table. Rows
whose lines were rewritten have left the table and been replaced by new draws.
Rows whose lines moved keep their old and new text at the new file and line,
as the table's header lists.
The Murphi models (`make model`, outside CI) are described in
[doc/model.rst](doc/model.rst).

## Known issues

| item | reason |
|---|---|
| one net in the lane exceeds the library's maximum slew (2.98 ns against 2.51 ns), and clock-tree leaf buffers exceed a fanout of 8 (up to 22) in the layout | `scripts/pnr_check.py` checks neither |
| `top_mlane_takeover_l3` and `top_mlane_takeover_l4` are listed as failing (xfail) | a lane that fails during the LSET exchange of a manual swap misses 312 link cycles. At LANES=4 trials 14 and 74 (322, a lost lock and a stuck lane as B's answer leaves B), 34 (323, as the answer reaches A), 96 (316) and 114 (314, as A's request reaches B) miss it, and at LANES=3 trial 14 (313). In trials 14 and 114 at LANES=4, B's automatic accept comes 75 and 67 link cycles after A's automatic request, and A's switching pair 67 link cycles after that accept. The end that sees the failure holds its automatic request until the far end's switching ALIGN pair of the swap arrives (review row 78). Every other trial of the sweeps meets 312 |
| `top_mlane_takeover_l5` is listed as failing (xfail) | it passes in this revision's run (worst 306), only because its trials' timing moved. The testbench's link model charges a cut copy of a frame that it sees as broken by its word count while the receiver stores the replay, so its count of rows received is one short and its credit check stops the test (review row 79). The receiver's limit is exactly the rows read plus the region |
| a takeover after a failure during a manual swap's LSET exchange reaches 285 to 307 link cycles at LANES 3, 5 and 8 | inside the 312 limit, above the 280 aimed at in the takeover budget (`top_mlane_takeover_l3`, `_l5`, `_l8`). Every trial above 280 in the sweeps is one of these |
| the reset-access cover point counts user edges from the port and accepts the first user edge after it | for a user-domain reset that edge is the one at which the logic leaves reset, where no setup phase is allowed. The tests sample at the second edge, so nothing wrong is hit today, but the bin would accept it |
| `top_mlane_throughput_l8` fails (xfail) | one backlogged VC at LANES=8 with maximum skew reaches 64.3% of the line rate with no retry. Credit binds, not the 16-frame window of review row 15, and each 256-byte packet is one frame of 8 rows charged 9 rows with the row for its error end: a held frame starts about 75 cycles after the far end's FCT that gives it credit, and 16 frames of receive region last about 182 cycles against 132 at full rate. The multi-lane layer takes about 20 cycles of that loop. The 90% target is set for 4 lanes |
| drop counts at overlapping resets of one end are not made, including a user-domain reset that begins within four user cycles after a link-domain reset ends | Lost packets in the specification allows it. The overlap rounds of `vc_tx_link_user_*` and `vc_rx_link_user_*` count 0 and check that nothing is counted twice |
| a packet with an uncorrectable row and an error end of the receiver can count one fewer in DROP_RX_RESET | when a reset empties the buffer after the uncorrectable row was read and before the discard reached the receiver's error end row, or when that row's sideband is itself uncorrectable. Specified in Lost packets and tested by `vc_rx_own_end_*`; a fix would need the link side to know the kind of packet end at the user side's read position |
| counts made before a second link reset are cleared by it | after two link resets 40 link cycles or more apart, DROP_TX_RESET and DROP_RX_RESET hold only the counts not yet made when the second began, as Lost packets specifies. Software that must see every loss reads the counters before a second reset |
| only `top_loss_link_window_a_l4` puts ACKs into the last 24 cycles before the far end's loss of lock | the other link-reset tests destroy those ACKs so that the far end's DROP_TX_RESET is one value, and that test keeps the range the specification allows |
| RETRY keeps a range in `top_bursts_*`, `top_seq_wrap_l1`, `top_recovery_time_*` and `top_qos_stats_l4`, and for a fault that reaches two frames | the replay model of the testbench predicts the directed retry tests exactly (doc/verification.rst lists them) |
| a burst on an ALIGN pair of which the PHY also drops or repeats a word can put the receiver's descrambler out of step until the next pair | `top_recovery_bursts_*` drop or repeat a word of the pair that the burst leaves whole, and every such trial meets 234 link cycles at LANES 1, 4 and 8. `top_mlane_pair_burst_*` drop or repeat the damaged first word of the pair, and one such trial misses 234 (next row) |
| `top_mlane_pair_burst_l8` fails (xfail) | in the phase where the PHY repeats the first word of the pair, a 4-word burst from two words before the pair on lane 0 at skew 0 takes 240 link cycles to the first resent beat against 234. The receiver sees five damaged words in a row where four were sent: it takes the word at P as the first slot of a lost pair and the repeat as the second, so the real second ALIGN word is the first word after the run, and the seed load and the deskew mark come one word early. The lane's data is wrong until its next regular pair, as Scrambling and alternation in the specification allows for a slip of a word that a burst damages. Every other trial of the test meets 234 (worst 223 at LANES=4) |
| `top_recovery_switch_slip_l4_i255`, `_l4_i255_b` and `_l8_i255` fail (xfail) | at ALIGN_INTERVAL 255, a burst of 2 to 4 words that ends directly before the far end's lane-set switching ALIGN pair, with the PHY dropping the pair's first word, takes up to 379 link cycles to the first resent beat against 234 (LANES=4, lane 0 at skew 0, a 2-word burst, the switching pair 84 rows after a regular pair and 169 before the next). 19 of the 39 such trials miss, and the worst at LANES=8 is 350. The receiver takes the last damaged word as the pair's first word, so the lane's word count and descrambler are one word off until its next regular pair, as Scrambling and alternation in the specification allows. In the worst trial B's NACK leaves 34 link cycles after the damage and A sends frame E again at 100, but that copy reaches B before the regular pair and fails its CRC-16 (CRC16_ERR 1), so a second NACK leaves at 206 and the copy sent at 283 is delivered. In every miss the next regular pair came 142 rows or more after the switching pair. Bursts that end one or two words before the pair, and every trial at ALIGN_INTERVAL 64, meet 234 |
| a payload that follows a lane's scrambler output for 16 words forms a run and disconnects a healthy lane | the chance is 2^-480 for random data, and the lane reinitializes with nothing lost. Found by reasoning |
| the far-end-quiet takeover depends on the PHY's loss-of-signal bound of 64 link cycles (budget 282 at K 3 and 294 at K 1, above the 280 aim) | the testbench PHY asserts loss of lock about one cycle after the far end goes quiet, so a slow PHY is not tested |
| if a failure request replaces a commit's request that the far end had already accepted, the two ends can hold different committed sizes | their tables still agree. The lane-set model compares sizes only in runs without such a replacement |
| the lane-set models keep one row in flight per direction, and the rejoin model is cut to one failing lane and no repair | models with more did not finish within five minutes (doc/model.rst). Every lane-set model was run again after the start bound of failure handling was added, and the dead-start model that checks the bound is cut to one dead lane, one row in flight per direction and no repair |
| no test shows that the receive buffer's user side must wait for the taken flag to fall before it raises a drop-count offer | `vc_rx_reopen_*` reset the link domain a few link cycles after the ports open, so that the user side offers the packet ends it took while it still sees the last offer as taken, and they check the counts. A new offer follows the fall of the acknowledge, two link cycles or more after its rise, so in a two-state simulation the link side sees every withdrawn offer even without the wait. A fault that drops the wait passes every `vc_rx_*` test. Found by a fault applied to a copy of the receive read side |
| `ldg_cdc_count`'s step and one-bit assertions fail on random values while the first reset is held | their source-side qualifier is a flop that the reset reaches only after a few cycles. The testbenches switch the design's assertions on once each domain has left its first reset, or after 16 cycles of its clock |
| `ldg_link_rx_store.sv` is 697 lines, past the house style's split at about 600 lines of logic | it grew with the record of which emptying each queued operation came before and the error end rows it writes. Its operation queue and its drop counts are the seams for a split |
| mutant row 40 survives | the fault adds a loop pass that writes outside the lane map, which SystemVerilog drops, and is equivalent, as `eqy` proves at LANES 1, 4 and 8. The two waivers that the mutation rule allows are used by rows 4 and 20, so the row runs in `make mutants` as a listed survivor until a third waiver is allowed |
| the scheduler proof is not run at LANES 8 with 8 VCs | its induction step had not finished after 15 minutes. It is proved at LANES 1 with 3 VCs and LANES 4 with 4 VCs |
| one-row frames go out at 0.115 per link cycle at LANES=4, against 0.646 if the lanes carried nothing else | 16 frames per ACK round trip of about 139 link cycles with the testbench's 40-cycle channel: the 16-frame retry window binds, which the requirements fix. The scheduler and framer take a frame in every cycle in which the last one ends (sched unit tests) |
| after a lane-set switch made while the link is down, frames taken before it leave with the frame limit they were taken with, up to 64 words on one lane | they are already numbered and in the retry buffer. The retry recovery time of such a frame is not measured. The link monitor allows the old limit until a new frame has ended at the new limit, and does not check that a switch made with the link up holds new frames until its switching ALIGN pair is out |
| the stall target for a live change names lane-set and reservation changes, and priority changes are measured the same way | `top_qos_live_l4` holds a change of reservations and priorities in one commit to 156 cycles. Its priority-only steps are held to the wait the scheduling rules allow instead, a looser bound |
| the LANES=1 recovery time has 7 cycles of margin | the worst case, a burst over the SOF, grew from 217 to 227 cycles with the CRC and multi-lane pipeline changes |
| `make model` took 7 minutes at a load of about 33 | the retry model took 272 s of its five minutes and the lane-set models about one minute together. On a lightly loaded host the retry model takes about two minutes. In the run after the start bound was added, at a load of about 25, the retry model did not finish within its five minutes, so that `make model` failed, while every lane-set model passed |
| the RTL is not simulated from unknown values | every test starts from random initial values of its own seed, but Verilator has two states and Icarus cannot read the RTL (`inside` and constant functions that fill arrays). The testbench holds the design's assertions off until the first reset has reached every flop. `make gls` runs the synthesized LANES=1, VCS=1 netlist from unknown values |
