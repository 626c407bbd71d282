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

On 8 cores, `.ci/run` on a clean clone took about 29 minutes: `make test`
(96 tests) took 1,206 s of wall time and 7,364 s of CPU time with an empty
compiler cache, against an aim of ten minutes, and `make mutants` took
490 s. The endpoint testbench's Verilator build alone took 945 s and
2,106 s of CPU (402 s generating the model, 543 s compiling it). The runner
prints these figures at the end of `make test`. The last run held to 2 cores
(`taskset -c 6,7`, on a shared and loaded machine, with the 78 tests of an
earlier tree) took 91 minutes; the current tree has not been timed on 2 cores.

## Measured results

Every figure below is printed by a test of `make test` (named in brackets) or
by `make synth`, on the tree as committed. The targets are those of the
requirements. Where two figures are given they are the two directions of the
link.

| Figure | Target | Measured |
|---|---|---|
| flit capacity used, random 64-256 B traffic, L = 200, two seeds (`uc1_random_l200`, `_s2`) | >= 90% | 91.19 to 93.17% |
| the same at L = 300 (`uc1_random_l300`, `_s2`) | >= 90% | 89.41 to 90.67% |
| the same at L = 400 (`uc1_random_l400`, `_s2`) | >= 90% | 86.87 to 89.58% |
| the same with IDs changing class every 3 requests, L = 300 (`uc1_class_change`) | >= 90% | 91.05 / 90.88% (89.97 / 90.06% with fixed classes) |
| flit capacity used, saturated 256 B writes of four ports (`uc4_weights_writes`) | | 93.3% |
| link capacity of streamed 64 B writes (`uc1_stream64`) | >= 90% | 99.44 / 99.39% |
| flits with three streamed 64 B writes (`uc1_stream64`) | >= 95% | 100.0 / 100.0% |
| read responses of streamed 64 B reads, return link capacity (`review_hbm_merge`) | >= 90% | 92.96% |
| payload carrying new messages, lossy channel, L = 200 (`uc2_lossy_l200`) | >= 85% | 75.22 / 69.23% |
| the same at L = 400 (`uc2_lossy_l400`) | >= 85% | 60.26 / 58.32% |
| shares of the other ports and VCs with one port's RREADY low (`uc3_rready_l200`, `_l400`) | >= 95% | 90.97 to 116.40%, 92.61 to 108.50% |
| shares of the other ports and VCs with one class stalled at HBM (`uc3_hbm_stall_l200`, `_l400`) | >= 95% | 94.56 to 105.16%, 96.83 to 98.97% |
| stalled VC's peak against its cap of 2,048 plus 64 reserved (`uc3_hbm_stall_l200`, `_l400`) | <= 2,112 | 2,091 |
| port shares of saturated 256 B writes, weights 1:1:2:4, L = 400 and 200 (`uc4_weights_writes`, `_l200`) | within 3% of its weight | 13.18, 12.40, 24.81, 49.61% |
| port shares of saturated 256 B reads, weights 1:1:2:4, L = 400 and 200 (`uc4_weights_reads`, `_l200`) | within 3% of its weight | 12.50, 12.50, 25.00, 49.99 to 50.00% |
| the same with the responder's own `PORT_WEIGHT` at 4:2:1:1 (`uc4_weights_reads_mixed`) | within 3% of its weight | 12.50, 12.50, 24.99, 50.00% |
| other classes with class 0 stalled at HBM and `CLASS_LIMIT` at reset (`class_stall_staging`) | keep going | 546 to 648 reads or writes per port in 10,000 cycles |
| lone 64 B write to its B response (`merge_lone_write`) | <= 1,944 cycles | 970 to 1,008 cycles |
| standalone credit flits, bidirectional saturation (`uc5_credit_l200`, `_l400`) | <= 1% | 0.03 to 0.08% |
| freed slot to credit at the sender, L = 200 (`uc5_credit_l200`) | <= 264 cycles | 249 cycles |
| the same at L = 400 (`uc5_credit_l400`) | <= 464 cycles | 449 cycles |
| flit capacity used, switch build, L = 200 (`sw_uc1_l200`) | >= 90% | 96.63 / 96.26% |
| the same at L = 400 (`sw_uc1_l400`) | >= 90% | 96.25 / 96.18% |
| payload carrying new messages, switch build, lossy channel (`sw_uc2_lossy_l200`) | >= 85% | 71.47 / 71.38% |
| request and response VCs' fair share with one stream's ready low, switch build (`sw_uc3_ready_low`) | >= 95% | 95.64 to 102.31% |
| VC shares of the switch build, weights 1:1:2:4, 100,000 cycles (`sw_uc4_weights`) | within 3% of its weight | 14.70, 14.95, 29.69, 40.65% |
| standalone credit flits and freed slot to credit, switch build (`sw_uc5_credit`) | <= 1%, <= 264 cycles | 0.25 to 0.38%, 249 cycles |
| flit capacity used, 64-256 B reads and writes, packer alone (`tx_packer`) | >= 90% | 97.8% |
| flits with three 64 B writes, packer alone, with and without gaps in the supply (`tx_packer`) | >= 95% | 100% |
| read responses per cycle, one port of 64 B reads, inbound bridge alone (`axi_in`) | 1.5 | 1.49 |
| response rows drained per cycle, outbound bridge alone (`axi_out_drain`) | 1 | 0.99 to 1.0 |
| mutants killed, proved equivalent or waived (`make mutants`) | 30 of 30 | 27 killed, 1 proved, 2 waived |
| worst setup slack at 450 MHz, slow corner, units kept apart (`make synth`) | >= 0 ps | -301.7 ps |
| setup slack, estimate after layout (`make synth`) | >= 0 ps | -136 ps |
| registers, area with macros (`make synth`) | | 473,747, 647,400 um2 |

Every data, order and response check of the top-level tests passes, with and
without loss and across resets. Every sync
flit is checked at the top level against the receiver's freed counts and the
accept rule, and at the end of each lossy test the sender's credit view of
every (VC, pool) equals the receiver's free slots exactly. The slot breakdown
printed by each throughput test names where the remaining capacity goes: in
use case 1 at L = 300 and 400, 9 to 12% of payload slots leave empty while
messages wait behind the packer's latency, and under 0.6% wait for credits.

## Known issues

- Use case 1 reaches 89.41 to 90.67% at L = 300 (one of four directions below
  90%) and 86.87 to 89.58% at L = 400 (`uc1_random_l300`, `uc1_random_l400`
  and their second seeds). The slot monitor charges 9 to 12% of slots to idle
  flits sent while messages waited behind the packer's latency and under 0.6%
  to credits.
- Lossy throughput is 75.22 / 69.23% at L = 200 and 60.26 / 58.32% at L = 400
  against 85% (`uc2_lossy_l200`, `_l400`). Go-back-N bounds it near 82.6% and
  70.4% (design-review finding 2).
- Use case 3 misses its 95% share for some ports and VCs: 3 of 23 shares at
  L = 200 and 2 of 23 at L = 400 with one port's RREADY low (lowest 90.97%),
  and 4 of 9 with one class stalled at HBM at L = 200 (lowest 94.56%; none at
  L = 400). The two phases of each test draw different random requests, so
  each share carries a few percent of sampling noise.
- With saturated 256 B writes the weight-1 port 0 gets 13.18% against 12.5%
  (5.4% over its share, `uc4_weights_writes`, `_l200`).
- The inbound bridge sends 128 and 256 B read responses of one class at 62%
  and 66% of line rate (`axi_in`), because a response source takes one row per
  cycle and a group of responses holds at most 19 slots. Two rows per cycle
  per response source would be needed.
- The review of the read queues (`doc/design_review.rst`, cases Q1 to Q6)
  found cases that are not fixed yet: a read can wait as long as writes of
  its class keep taking every freed transaction index (Q3), a class stalled
  at HBM with a low `CLASS_LIMIT` can stop the parser and every request VC
  (Q2), and one port of unmerged reads issues at most 0.5 bursts per cycle
  (Q1). None of them is reached by a test yet.
- Switch build: lossy throughput is 71.47 / 71.38% against 85%
  (`sw_uc2_lossy_l200`), and the weighted shares over 100,000 cycles are
  14.70, 14.95, 29.69 and 40.65% against 1:1:2:4 (`sw_uc4_weights`). The
  weight-4 VC's source queue runs dry while the link is 99% busy: its two-row
  staging stage is full in about 30% of cycles, so it loses its quantum.
- Timing at 450 MHz is missed by 301.7 ps with the units kept apart, in the
  source queue's walk over the headers of a grouped row, then the inbound
  parser (-265.5 ps), its fetch stage (-251.8 ps) and the outbound response
  row queue (-131.3 ps). The layout estimate misses by 136 ps.
  `syn/README.rst` lists every unit.
- Storage still in flops: the packer's staging stage and held rows, the
  outbound bridge's tag state and write-tag free lists (about 170,000 bits),
  the receive tail rows and row-write queue, the inbound bridge's issue queue,
  burst images and the two head bursts of each read queue. `doc/design.rst`
  gives the reason for each.
- `tbl_axi_in_req` (696 lines) and `tbl_axi_in_rsp` (610) are past the size at
  which the house style splits a module. The read and write trackers keep the
  short register names `al_*_q` and `rt_*_q`.
- Four ports of one class that alternate message by message reach 76% of the
  write rate at the inbound bridge alone, because their blocks fill together
  and the bridge opens one burst per cycle (`axi_in` unit test).
- The `axi_out` unit test does not make the ready queue pop a piece in the
  cycle a new piece is linked behind it, so that bypass is untested.
- Mutants: M07 and M25 (reset values of registers read only under a valid
  bit) are waived with their reasons, not proved, and M26 is proved equal by
  a SymbiYosys miter, not by eqy or mcy. M11 and M14 left the table because
  their lines are gone, and M31 and M32 were added by a later draw.
- `make coverage` and `make formal` are not part of CI. A second set of
  coverage builds does not fit the two-hour CI run on 2 cores, and
  `make coverage` has not been run in full on this tree. Run in pieces on the
  tree before the latest merges, it gave 942 of 942 lines and 1,269 of 1,274
  branches. The checks of `make formal` are bounded and shallow: the credit
  loop holds for 6 cycles from reset, too few for a freed slot to return to
  the sender, and the receive buffer's free list for 24. k-induction did not
  finish, and the RTL has no parameters for fewer VCs or narrower counters,
  so the credit check runs at 8 VCs with traffic on 2 and 13-bit counters
  rather than at 2 VCs and 6-bit counters. Replay order is not proved.
- `make test` takes about 21 minutes on 8 cores against the aim of ten, most
  of it the endpoint testbench's Verilator build.
- Place and route has not been run.
- The protocol models run at reduced sizes (see `model/README.rst`). The epoch
  rule alone produced no counterexample, and the split of a flit's two beats is
  modelled as a lost flit.
