# Tablas-SUL

Tablas-SUL is a load-store link controller for accelerator scale-up. It carries
AXI4 loads, stores and their responses between two dies over one 400 Gb/s link
in each direction, as 256-byte flits on eight credited virtual channels, with
CRC-32 and go-back-N replay. It runs on one clock at 450 MHz.

```
              +--------------------------- tbl_endpoint ----------------------------+
 AXI4 sub x4  |  tbl_axi_out  --requests-->  +----------- tbl_link -----------+     |
 (512 bit) <->|  tags, split,               |  tbl_tx_packer  (queues, DWRR,  |---->| PCS tx
              |  read-data buffers <--resp--|                  slot aligner)  |     | 1,024-bit beats
              |                             |  tbl_tx_commit  (slot 0, CRC)   |     |
 AXI4 mgr  <->|  tbl_axi_in   <--requests-- |  tbl_replay     (512 flits)     |     |
 to HBM       |  merge, limits, staging     |  tbl_rx_check, tbl_rx_unpack    |<----| PCS rx
 (1,024 bit)  |               --responses-> |  tbl_rxbuf      (1,024 rows)    |     |
              |                             |  tbl_credit_ret, tbl_credit_trk |     |
 APB4      -->|  tbl_apb_regs  (weights, caps, counters, interrupts)          |     |
              +---------------------------------------------------------------------+
```

## Features

- Four AXI4 512-bit subordinate ports with 256 read tags each, each tag owning a
  256-byte read-data slot, 1,024 write tags per port, bursts split at 256-byte
  boundaries, INCR, WRAP and narrow transfers. AXI order per ID is restored at
  the responses, so a request never waits for another ID or class, and a write
  whose ID has writes outstanding travels on their class so that one ID's writes
  reach the remote memory in order.
- One AXI4 1,024-bit manager port to local HBM with 256 transactions
  outstanding, per-class limits, and a response staging buffer reserved at
  issue, of which one class holds at most 192 rows. Requests are merged per
  source port and class in up to four open bursts within a 256-byte block, an
  open burst closes after 16 idle cycles, and the write responses of a merged
  burst leave in one row. Read bursts wait in 16 lists, one per source port and
  class, in RAM, and are issued by deficit round robin with the requester's
  port weight, which every read request carries. Consecutive read responses of
  a class share the rows of one source-queue entry.
- Eight virtual channels (a request and a response VC per traffic class),
  16-slot flits with messages packed at any slot offset, and two-level
  deficit-weighted arbitration over classes and ports with two grants per cycle.
  The 20 source queues keep their rows in eight single-port RAM banks, and the
  slot aligner fetches up to three granted rows per cycle.
- A 128 KB receive buffer of per-VC linked lists with 64 reserved slots per VC,
  a 7,552-slot shared pool and per-VC caps.
- Credit return as batched deltas with periodic absolute sync flits and a
  modular accept rule.
- CRC-32 on every flit, a 512-flit replay buffer with go-back-N, NAK and
  timeout, link initialization with epochs and peer-reset detection.
- APB4 registers for weights, caps, limits, timers, error counters and
  interrupts, with a C header in `sw/tbl_regs.h`.
- A switch-port build (`tbl_switch_port`) with eight per-VC message streams each
  way in place of the bridges.

The ports, flit format, registers and ordering rules are specified in
`doc/interface.rst`. The microarchitecture is described in `doc/design.rst`,
the verification plan is `doc/verification.rst`, and the design review table
is `doc/design_review.rst`.

## Building and testing

```
make lint elab test mutants
```

`make lint` runs Verilator with `-Wall` and slang on both builds, `make elab`
checks the whole design for latches, loops and undriven or multiply driven
nets, `make test` runs every unit and top-level test on fixed seeds in both
simulators, and `make mutants` runs the mutant table of `dv/mutants/` against
the unit tests. `.ci/run` runs all four. `make synth` synthesizes and times the
endpoint (see `syn/README.rst`), and `make model` runs the protocol models with
rumur. `make coverage` builds the Verilator tests again with line coverage and
reports lines, branches and the test plan's cover points, and `make formal`
runs the SymbiYosys checks of `dv/formal/`; neither is part of CI yet (see
Known issues). The house tools and their versions are described in
`tools/README.rst`.

On 8 cores, `.ci/run` on a clean clone took about 30 minutes: `make test`
(95 tests) took 1,277 s of wall time and 6,820 s of CPU time with an empty
compiler cache, against an aim of ten minutes, and `make mutants` took 389 s.
The endpoint testbench's Verilator build alone took 1,083 s and 2,201 s of
CPU (310 s generating the model, 774 s compiling it). The runner prints these figures at the end of `make test`. Held to 2 cores
(`taskset -c 6,7`) on a shared, loaded machine, `.ci/run` took 91 minutes, of
which `make test` took 5,000 s; that run was of the 78 tests listed before the
latest link and isolation tests were added.

## Measured results

Every figure below is printed by a test of `make test` (named in brackets) or
by `make synth`, on the tree as committed. The targets are those of the
requirements. Where two figures are given they are the two directions of the
link.

| Figure | Target | Measured |
|---|---|---|
| flit capacity used, random 64-256 B traffic, L = 200, two seeds (`uc1_random_l200`, `_s2`) | >= 90% | 90.9 to 92.9% |
| the same at L = 300 (`uc1_random_l300`, `_s2`) | >= 90% | 87.1 to 89.6% |
| the same at L = 400 (`uc1_random_l400`, `_s2`) | >= 90% | 85.1 to 88.0% |
| the same with IDs changing class every 3 requests, L = 300 (`uc1_class_change`) | >= 90% | 89.9 / 88.5% (90.0 / 89.4% with fixed classes) |
| flit capacity used, saturated 256 B writes of four ports (`uc4_weights_writes`) | | 93.3% |
| link capacity of streamed 64 B writes (`uc1_stream64`) | >= 90% | 94.7 / 94.8% |
| flits with three streamed 64 B writes (`uc1_stream64`) | >= 95% | 14.3 / 14.2% |
| read responses of streamed 64 B reads (`review_hbm_merge`) | >= 90% | 63.7% |
| payload carrying new messages, lossy channel, L = 200 (`uc2_lossy_l200`) | >= 85% | 74.6 / 69.7% |
| the same at L = 400 (`uc2_lossy_l400`) | >= 85% | 58.0 / 56.5% |
| shares of the other ports and VCs with one port's RREADY low (`uc3_rready_l200`, `_l400`) | >= 95% | 92.4 to 106.5%, 88.6 to 107.0% |
| shares of the other ports and VCs with one class stalled at HBM (`uc3_hbm_stall_l200`, `_l400`) | >= 95% | 89.9 to 104.7%, 94.8 to 104.0% |
| stalled VC's peak against its cap of 2,048 plus 64 reserved (`uc3_hbm_stall_l200`, `_l400`) | <= 2,112 | 2,091 |
| port shares of saturated 256 B writes, weights 1:1:2:4, L = 400 (`uc4_weights_writes`) | within 3% of its weight | 13.18, 12.40, 24.81, 49.61% |
| the same at L = 200 (`uc4_weights_writes_l200`) | within 3% of its weight | 13.18, 12.41, 24.80, 49.61% |
| the same with 256 B reads, L = 400 and 200 (`uc4_weights_reads`, `_l200`) | within 3% of its weight | 24.7 to 25.2% each |
| other classes with class 0 stalled at HBM and `CLASS_LIMIT` at reset (`class_stall_staging`) | keep going | 508 to 710 transactions each in 10,000 cycles |
| lone 64 B write to its B response (`merge_lone_write`) | <= 1,944 cycles | 970 to 1,008 cycles |
| standalone credit flits, bidirectional saturation (`uc5_credit_l200`, `_l400`) | <= 1% | 0.05 to 0.12% |
| freed slot to credit at the sender, L = 200 (`uc5_credit_l200`) | <= 264 cycles | 249 cycles |
| the same at L = 400 (`uc5_credit_l400`) | <= 464 cycles | 449 cycles |
| flit capacity used, switch build, L = 200 (`sw_uc1_l200`) | >= 90% | 96.6 / 96.3% |
| the same at L = 400 (`sw_uc1_l400`) | >= 90% | 96.3 / 96.2% |
| payload carrying new messages, switch build, lossy channel (`sw_uc2_lossy_l200`) | >= 85% | 71.5 / 71.4% |
| request VCs' fair share with one stream's ready low, switch build (`sw_uc3_ready_low`) | >= 95% | 65.1 to 71.1% |
| VC shares of the switch build, weights 1:1:2:4, 100,000 cycles (`sw_uc4_weights`) | within 3% of its weight | 14.70, 14.95, 29.69, 40.65% |
| standalone credit flits and freed slot to credit, switch build (`sw_uc5_credit`) | <= 1%, <= 264 cycles | 0.25 to 0.38%, 249 cycles |
| flit capacity used, 64-256 B reads and writes, packer alone (`tx_packer`) | >= 90% | 97.7% |
| flits with three 64 B writes, packer alone (`tx_packer`) | >= 95% | 100% |
| response rows drained per cycle, outbound bridge alone (`axi_out_drain`) | 1 | 0.99 to 1.0 |
| mutants killed, proved equivalent or waived (`make mutants`) | 28 of 28 | 25 killed, 1 proved, 2 waived |
| worst setup slack at 450 MHz, slow corner, units kept apart (`make synth`) | >= 0 ps | -502.4 ps |
| setup slack, estimate after layout (`make synth`) | >= 0 ps | -223 ps |
| registers, area with macros (`make synth`) | | 443,360, 602,197 um2 |

Every data, order and response check of the top-level tests passes, with and
without loss and across resets, except the known failure below. Every sync
flit is checked at the top level against the receiver's freed counts and the
accept rule, and at the end of each lossy test the sender's credit view of
every (VC, pool) equals the receiver's free slots exactly. The slot breakdown
printed by each throughput test names where the remaining capacity goes: in
use case 1 at L = 300 and 400, 10 to 14% of payload slots leave empty while
messages wait behind the packer's latency, and under 0.7% wait for credits.

## Known issues

- Use case 1 meets 90% at L = 200 but reaches 87.1 to 89.6% at L = 300 and
  85.1 to 88.0% at L = 400 (`uc1_random_l300`, `uc1_random_l400` and their
  second seeds). The slot monitor charges 10 to 14% of slots to idle flits sent
  while messages waited behind the packer's latency and under 0.7% to
  credits. `uc1_class_change` reaches 88.5 to 90.0% at L = 300, with and
  without class changes. The second seeds repeat the request streams of
  requesters 0, 2, 4 and 6, of HBM 0 and of one channel direction, because
  the endpoint testbench's seed function gives seeds 1 and 2 the same
  sequence there.
- Streamed 64 B writes fill 94.7% of the link, but only 14% of the data flits
  carry three whole writes, against 95% (`uc1_stream64`): the packer places
  each message at the next free slot, and nothing groups three writes into
  one flit.
- Streamed 64 B reads fill 63.7% of the return link against 90%
  (`review_hbm_merge`). The inbound bridge sends at most one read response row
  per cycle per class, because a source queue takes one row per cycle and a
  row cannot hold the end of one message and the start of the next.
- Weighted issue of reads at the inbound bridge is specified but not built
  (design-review case R6, review cases C6 and C7), so with reads every port
  gets 25% (`uc4_weights_reads`, `_l200`). With writes the weight-1 port 0
  gets 13.18% against 12.5% (5.4% over its share).
- Lossy throughput is 74.6 / 69.7% at L = 200 and 58.0 / 56.5% at L = 400
  against 85% (`uc2_lossy_l200`, `_l400`). Go-back-N bounds it near 82.6% and
  70.4% (design-review finding 2); at L = 400 4.5% of slots in one direction
  also wait for credits.
- Use case 3 misses its 95% share for some ports and VCs: 4 and 5 of 23 shares
  with one port's RREADY low (lowest 88.6%), and 3 and 1 of 9 with one class
  stalled at HBM (lowest 89.9%). The two phases of each test draw different
  random requests, so each share carries a few percent of sampling noise.
- `lossy_replay_credit` fails, listed in `dv/tests/known_failures.txt`. With
  the three-row packer and the reworked inbound bridge its stimulus no longer
  makes a standalone credit flit leave during or right after a replay, and
  the test stops on its own check that the case was reached.
- `credit_flit_single_index` never sees a credit flit with a single pending
  index, because a credit flit is sent only when more than four pairs are
  due; the test checks every credit flit against the freed counts instead.
  The credit pipeline model's case of two draws one cycle apart is covered
  only by the `credit` unit test.
- Switch build: lossy throughput is 71.5 / 71.4% against 85%
  (`sw_uc2_lossy_l200`); with one stream's ready held low, the request VCs 0
  to 3 keep 65.1 to 71.1% of the fair share against 95% (`sw_uc3_ready_low`,
  whose fair share is the baseline total divided by seven, not the endpoint's
  definition); and the weighted shares over 100,000 cycles are 14.70, 14.95,
  29.69 and 40.65% against 1:1:2:4 (`sw_uc4_weights`). The weight-4 VC got
  45.8% with the two-row packer; the cause of the drop has not been found.
- Timing at 450 MHz is missed by 502.4 ps with the units kept apart, in the
  inbound bridge's fetch stage (`u_axi_in.u_fetch`, from the parser's
  remaining count to the head row), then the receive buffer (-221.5 ps), the
  arbiter (-210.7 ps), the response consumer's row queue (-181.3 ps), the
  receive buffer's free lists (-155.7 ps), the credit tracker (-126.0 ps) and
  the request parser (-103.0 ps). The layout estimate misses by 223 ps.
  `syn/README.rst` lists every unit.
- Storage still in flops: the packer's staging stage and held rows, the
  outbound bridge's tag state and write-tag free lists (about 170,000 bits),
  the receive tail rows and row-write queue, the inbound bridge's issue queue
  and its four burst images. `doc/design.rst` gives the reason for each. The
  register count rose to 443,360 with the pipelining for timing.
- `tbl_rxbuf` (715 lines), `tbl_tx_arb` (706), `tbl_axi_in_rsp` (649) and
  `tbl_axi_in_req` (635) are past the size at which the house style splits a
  module. Some neighbours of the response order lists keep short names
  (`al_*`, `rt_*`, `kh_*`, `cx_*`, `bk_*`).
- Four ports of one class that alternate message by message reach 76% of the
  write rate at the inbound bridge alone, because their blocks fill together
  and the bridge opens one burst per cycle (`axi_in` unit test).
- The `axi_out` unit test does not make the ready queue pop a piece in the
  cycle a new piece is linked behind it, so that bypass is untested.
- Mutants: M07 and M25 (reset values of registers read only under a valid
  bit) are waived with their reasons, not proved, and M26 is proved equal by
  a SymbiYosys miter, not by eqy or mcy. M14 left the table because its line
  is gone; M01 to M04, M20 and M24 follow their signals into reworked lines
  with the same operators.
- `make test` takes about 21 minutes on 8 cores against the aim of ten, most
  of it the endpoint testbench's Verilator build, whose test programs form
  one function of about 337,000 lines.
- Not built or not yet run: line and branch coverage, the formal proofs, and
  place and route.
- The protocol models run at reduced sizes (see `model/README.rst`). The epoch
  rule alone produced no counterexample, and the split of a flit's two beats is
  modelled as a lost flit.
