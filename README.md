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
  or a far-end restart, quiet time and reinitialization.
- Multi-lane layer: striping over the active lanes through a gearbox, ALIGN
  pairs carrying the lane map, per-lane deskew of up to 16 words released on
  ALIGN pairs, control words taken from every slot, a row former at line
  rate. The lane set applies the committed roles (static). Changing the lane
  table at run time needs the LSET handshake, which is not built yet.
- Retry layer: frames of up to 256 bytes with CRC-16, control words with
  CRC-8, 6-bit sequence numbers, a 16-frame retry buffer in one-port SRAM with
  SECDED, cumulative ACK, NACK with a 4-bit recovery number and repeats, ACK
  and recovery timeouts, credit in receive-buffer rows with rate-limited FCT.
- Frame scheduler with priorities, round-robin, token-bucket reservations,
  64-slot time schedule and babbling isolation.
- VC buffers in two-port SRAM with SECDED on every word and on the sideband,
  error-end flush after an uncorrectable row, and pointer re-basing after a
  reset of either clock domain.
- Broadcast channel, APB4 registers with shadow commit, saturating statistics
  and a level interrupt.

## Build and test

You need Verilator 5, slang, Yosys with `read_slang`, Python 3 and the IHP
SG13G2 PDK under `PDK_ROOT`. The test command is

```
make lint test elab
```

`.ci/run` installs what is missing and runs the same command.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | register-header check, unit tests and top-level tests (`dv/tests.list`) |
| `make elab` | Yosys elaboration of each shipped build, failing on latches, loops and bad nets |
| `make mutants` | the mutation table `dv/mutants.tsv`, each fault applied to a copy |
| `make model` | the Murphi models of the retry protocol and the lane-set handshake |
| `make synth` | synthesis of the default build with the OpenROAD flow (`syn/`) |

## Measured results

Each figure is printed by the named test, which fails when its limit is
missed. All of them run in `make test`.

| figure | target | measured | test |
|---|---|---|---|
| recovery from a damaged word or a 2-to-4-word burst, 40-cycle channel, LANES=1 | 234 link cycles | worst 227 over 66 frame positions, PHY-detected and CRC-only | `top_recovery_time_l1` |
| same, LANES=4 with lane skew | 234 link cycles | worst 204 over 524 damaged words | `top_recovery_time_l4` |
| single-lane reinitialization after a disconnect, LANES=1 | 2,343 link cycles | 357 to 362 | `top_reinit_l1` |
| payload rate, 4 lanes, one backlogged VC of 256-byte packets | 90% of 10 Gbit/s | not measured yet | none |
| hot-spare takeover after a lane failure | 312 link cycles | not measured yet | none |
| stall of a VC across a live lane-set or reservation change | 156 link cycles | not measured yet | none |

### Synthesis and timing

`make synth` synthesizes the default build with the OpenROAD flow, and
`make synth SYNTH_PARAMS=LANES=8,VCS=8` the largest one. `make timing` (with the
same `SYNTH_PARAMS`) times the netlist with OpenSTA at the slow corner
(1.08 V, 125 C) before placement, with ideal clocks, and prints the cells of each
unit, each clock's worst slack and its top paths. The reset ports are left out
of timing, because their nets are buffered only in layout. The aim is 25% of
each period as slack, which leaves room for placement, wires and the clock
tree. Neither target is part of CI.

| build | cells | area, SRAM macros included | link clock, 12.8 ns | user clock, 10.4 ns |
|---|---|---|---|---|
| default | 112,827 | 4.72 mm2 | 2.01 ns slack (15.7%) | 0.63 ns slack (6.1%) |
| LANES=8, VCS=8 | 219,078 | 9.03 mm2 | -4.57 ns slack | 0.38 ns slack (3.7%) |

In both builds the worst link-clock paths run from the deskew FIFOs' read
state to the lane map and ALIGN tag registers and the deskew read pointers in
`ldg_mlane_rx`. The worst user-clock paths are the two-port SRAM read (7.45 ns)
followed by the SECDED decode into `ldg_vc_rx_read`, and then the APB read data,
which is decoded from `paddr` in the same cycle while the constraints give each
port 40% of the period. Every path of the retry layer and the statistics keeps
more than 25% of the link period in both builds (worst 4.26 ns, the DROP_TX_RESET
count in `ldg_link_tx`). The LANES=8, VCS=8 figures were taken on the RTL before
the change that carries ACK and FCT words in frame rows, and neither build yet
has the register ahead of the SECDED decoder in the VC buffers.

Cells of each unit in the default build, submodules included (`make timing`):

| unit | cells | unit | cells |
|---|---|---|---|
| `ldg_mlane_rx` | 27,042 | `ldg_link_tx` | 16,850 |
| `ldg_mgmt` | 16,341 | `ldg_vc_rx_buf` | 12,713 |
| `ldg_vc_tx_buf` | 12,389 | `ldg_link_rx` | 9,560 |
| `ldg_mlane_tx` | 5,181 | `ldg_lane`, four | 4,536 |
| `ldg_sched` | 3,620 | `ldg_bcast` | 1,686 |
| `ldg_retry_buf` | 1,429 | `ldg_lane_set` | 1,406 |

The random-traffic tests deliver about 84% of the line rate at LANES 1 and 4
with 70% sink readiness (`top_clean_l1`, `top_clean_l4`). That is not the
throughput target, which needs one backlogged VC and a ready sink.

The mutation table `dv/mutants.tsv` holds 30 deliberate one-line faults, drawn
with `shuf` across the units. 28 run in `make mutants` and each is killed by its
test. Two are waived as equivalent, with the reason in the table. The Murphi
models (`make model`, outside CI) are described in [doc/model.rst](doc/model.rst).

## Known issues

| item | reason |
|---|---|
| payload rate, takeover and stall targets not measured | the top-level tests of one backlogged VC, hot-spare takeover and live lane-set changes are not written yet |
| lane-set changes, hot and cold spares and one-way lanes tested only in the unit test | the LSET handshake and failure handling pass `laneset_*`, but no top-level test changes the lane set or fails a lane beside a spare |
| scheduler reservations, time slots, babbling isolation and broadcast babbling tested only in the unit test | no top-level QoS test yet |
| `top_loss_link_drops_a_l4` fails (listed as xfail) | after a reset of an end's own link domain, its DROP_TX_RESET and DROP_RX_RESET read 1 and 0 where it dropped about ten transmit packets and ended one receive packet in error; the losses themselves are as specified |
| `top_loss_link_reset_b_l4`, `top_loss_far_reset_l4`, `top_loss_bcast_link_reset_a_l4` and `top_loss_user_reset_b_l1` fail (listed as xfail) | a far-end DROP_TX_RESET or DROP_RX_RESET one below the testbench's count, a missing packet that had been sent in full, and a 1-byte packet after a user-domain reset; not yet traced to the design or the testbench |
| `top_loss_bcast_user_reset_a_l1` and `top_loss_bcast_user_reset_b_l4` fail (listed as xfail) | the broadcast port shows ready and valid in the first cycle of a user-domain reset |
| the loss model matches a delivered packet of fewer than 4 bytes to the head of its queue | it has no complete tag to name it, so after lost packets it can be compared with the wrong one |
| losses at a reset that the specification names no counter for are allowed by the loss tests | complete packets in the receive buffer at a link-domain reset of the same end, and packets in both buffers at a user-domain reset |
| `top_bursts_l4_s23` and `top_bursts_l4_s24` fail (listed as xfail) | at LANES=4, RX_ERROR differs from the testbench reference by one after a 2-word burst on one lane; not yet known whether the design or the reference is wrong |
| `mlane_l4_align16` fails (listed as xfail) | with ALIGN_INTERVAL below 33 a lane joining a running set can lock onto the wrong ALIGN pair. The specification requires 40 or more, but the register does not enforce it |
| the scheduler makes no pick in the cycle after a take | back-to-back one-row frames go out at most every other cycle |
| a bucket is charged when its frame ends | an isolated VC can run past its reservation by about one frame |
| the replay after a NACK waits until the rest of a cut frame has been moved into the retry buffer | adds up to FRAME_ROWS cycles to a recovery; the measured worst case still meets 234 |
| a lane-set commit that arrives while a manual request is pending is dropped | management waits for every answer, so this needs a user-domain reset in the middle of a commit |
| promoting a cold spare or turning a lane to receive takes two commits | the first makes it a hot spare with both directions |
| recovery time on a degraded link (one active lane of four) not measured | frames are limited to 32 words per active lane, but no test fails lanes at the top level yet |
| the retry window is about one round trip at LANES=8, not two | the retry buffer is fixed at 16 frames; the effect on throughput is not measured yet |
| `top_loss_rx_sideband_l1` and `top_loss_rx_sideband_l4` fail (listed as xfail) | with uncorrectable sidebands in the last row of a packet and the first row of the next, the flush takes the next packet's first row and the rest of that packet is delivered as a good packet |
| the broadcast FIFOs are emptied only when both domains are reset | a reset of one domain alone keeps their contents, and resets that overlap by less than a few cycles are not supported |
| coverage, formal proofs and `make pnr` | not run yet. The default build is past 40,000 cells, so layout will need reduced sizes or unit-by-unit runs |
| timing before placement misses the 25% slack aim on both clocks, and the link clock fails at LANES=8, VCS=8 | the deskew release to the lane map in `ldg_mlane_rx`, the SRAM read and SECDED decode in `ldg_vc_rx_read` and the APB read data are not yet pipelined (see Synthesis and timing) |
| the LANES=1 recovery time has 7 cycles of margin | the worst case, a burst over the SOF, grew from 219 to 227 cycles with the multi-lane changes merged last |
| `make lint test elab mutants` takes about 25 minutes on 8 cores, above the ten-minute aim | the two top-level builds take 5 to 9 minutes each because Verilator compiles the test program as one large coroutine, and there are 68 unit-test builds |
