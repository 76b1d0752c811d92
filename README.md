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
| recovery from a damaged word or a 2-to-4-word burst, 40-cycle channel, LANES=1 | 234 link cycles | worst 217 over 66 frame positions, PHY-detected and CRC-only | `top_recovery_time_l1` |
| same, LANES=4 with lane skew | 234 link cycles | worst 213 over 614 damaged words | `top_recovery_time_l4` |
| single-lane reinitialization after a disconnect, LANES=1 | 2,343 link cycles | 357 to 362 | `top_reinit_l1` |
| payload rate, 4 lanes, one backlogged VC of 256-byte packets | 90% of 10 Gbit/s | not measured yet | none |
| hot-spare takeover after a lane failure | 312 link cycles | not measured yet | none |
| stall of a VC across a live lane-set or reservation change | 156 link cycles | not measured yet | none |

`make synth` maps the default build to 147,499 cells with a synthesized area
of 5.23 mm2, SRAM macros included. Timing of the synthesized netlist at the two
clocks has not been run yet.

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
| resets of one clock domain alone tested only in the VC buffer unit tests | the top-level reset tests, the far-end reset in mid-frame and EDAC faults at the top level are not written yet |
| `top_bursts_l4_s23` and `top_bursts_l4_s24` fail (listed as xfail) | at LANES=4, RX_ERROR differs from the testbench reference by one after a 2-word burst on one lane; not yet known whether the design or the reference is wrong |
| `mlane_l4_align16` fails (listed as xfail) | with ALIGN_INTERVAL below 33 a lane joining a running set can lock onto the wrong ALIGN pair. The specification requires 40 or more, but the register does not enforce it |
| the scheduler makes no pick in the cycle after a take | back-to-back one-row frames go out at most every other cycle |
| a bucket is charged when its frame ends | an isolated VC can run past its reservation by about one frame |
| the replay after a NACK waits until the rest of a cut frame has been moved into the retry buffer | adds up to FRAME_ROWS cycles to a recovery; the measured worst case still meets 234 |
| a lane-set commit that arrives while a manual request is pending is dropped | management waits for every answer, so this needs a user-domain reset in the middle of a commit |
| promoting a cold spare or turning a lane to receive takes two commits | the first makes it a hot spare with both directions |
| recovery time on a degraded link (one active lane of four) not measured | frames are limited to 32 words per active lane, but no test fails lanes at the top level yet |
| a user-domain reset during a multi-frame packet is not tested | the receive side discards the rest of such a packet until a first frame, but no test drives it yet |
| the retry window is about one round trip at LANES=8, not two | the retry buffer is fixed at 16 frames; the effect on throughput is not measured yet |
| an uncorrectable sideband during a receive-buffer flush can take the next packet's first row | the flush cannot tell which packet such a row belongs to; not tested |
| the broadcast FIFOs are emptied only when both domains are reset | a reset of one domain alone keeps their contents, and resets that overlap by less than a few cycles are not supported |
| coverage, formal proofs, timing after `make synth`, and `make pnr` | not run yet. The default build is past 40,000 cells, so layout will need reduced sizes or unit-by-unit runs |
| `make lint test elab mutants` takes about 25 minutes on 8 cores, above the ten-minute aim | the two top-level builds take 5 to 9 minutes each because Verilator compiles the test program as one large coroutine, and there are 68 unit-test builds |
