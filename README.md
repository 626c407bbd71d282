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
  the responses, so a response waits only for the earlier requests of its own
  ID, and a write whose ID has writes outstanding travels on their class so that
  one ID's writes reach the remote memory in order. A class that the far side
  stops taking stops a port only once that class's requests fill the port's
  queue to the link. The port then takes no further AW, W or AR, because
  requests leave an AXI channel in order, while ports without requests of that
  class go on. The tag fields, next-tag links and write-tag free lists are kept
  in two-port register files (`tbl_ram_2p`).
- One AXI4 1,024-bit manager port to local HBM with 256 transactions
  outstanding, per-class limits, and a response staging buffer reserved at
  issue, of which one class holds at most 192 rows. Requests are merged per
  source port and class in up to four open bursts within a 256-byte block, an
  open burst closes after 16 idle cycles, and the write responses of a merged
  burst leave in one row. Read bursts wait in 16 lists, one per source port and
  class, in RAM, and are issued by deficit round robin with the requester's
  port weight, which every read request carries. A read header is taken only
  while its source port's list has room, so a class stalled at HBM holds only
  its own request VC. Consecutive read responses of a class share the rows of
  one source-queue entry, and every source row carries a header mark per slot.
- Eight virtual channels (a request and a response VC per traffic class),
  16-slot flits with messages packed at any slot offset, and two-level
  deficit-weighted arbitration over classes and ports with two grants per
  cycle, ordered by service counters that hold each source's charge divided
  by its weight.
  The 20 source queues keep their rows in eight single-port RAM banks, and the
  slot aligner fetches up to three granted rows per cycle.
- A 128 KB receive buffer of per-VC linked lists with 64 reserved slots per VC,
  a 7,552-slot shared pool and per-VC caps. A message reaches its consumer only
  once it is whole and well formed. A malformed message, or one that finds no
  room, is dropped whole and its slots are credited back to the sender.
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
make lint elab test coverage formal mutants
```

`make lint` runs Verilator with `-Wall` and slang on both builds, `make elab`
checks the whole design for latches, loops and undriven or multiply driven
nets, and `make test` runs every unit and top-level test on fixed seeds in both
simulators. The Verilator testbenches are built once, with line and branch
coverage, and `make coverage` reports the lines, branches and cover points of
that run against the test plan's 90% floors. `make formal` runs the SymbiYosys
proofs of `dv/formal/`, and `make mutants` runs the mutant table of
`dv/mutants/` against the unit tests. `.ci/run` runs all six. `make synth`
synthesizes and times both builds at full size. `make pnr`, run after it,
lays the design out unit by unit, because the endpoint is far past the
40,000 cells that one layout run can take: every module that holds logic is a
row of `syn/pnr/units.txt`, laid out alone with the parameter values its
build gives it, from one configuration and the build's constraints, and
proved equal to its RTL. It then runs one top-level test and a reset check
from unknown state on each build's synthesized netlist (both in
`syn/README.rst`). `make model` runs the protocol models with rumur.
The house tools and their versions are described in `tools/README.rst`.

The endpoint testbench runs each test from an initial block of its own. The
Verilator models are compiled at `-O1`, and the house simulator runs every
unit test and a set of top-level tests (`doc/verification.rst` lists the
top-level tests it leaves to Verilator, with the reason). On a clean clone on
8 cores, `.ci/run` passed in 2,940 s, with unit layouts running beside it. Its
`make test` ran 202 test runs in 1,639 s wall and 8,744 s of CPU, 3,260 s of
it building, `make lint` took 33 s, `make formal` 91 s of CPU and
`make mutants` 1,539 s of CPU. The six steps took about 10,400 s of CPU on
that loaded machine, which gives an estimate of about 5,200 s on a 2-core
machine against CI's two hours. The 2-core time has not been measured.

## Measured results

Every figure below is printed by a test of `make test` (named in brackets), by
`make synth` or by `make pnr`, on the tree as committed. The top-level tests
run in Verilator; where a test also runs in the house simulator and the two
give different figures, both are given (`syn/README.rst` says which layout
was run apart from the others). The targets
are those of the
requirements. Where two figures are given they are the two directions of the
link.

| Figure | Target | Measured |
|---|---|---|
| flit capacity used, random 64-256 B traffic, L = 200, two seeds (`uc1_random_l200`, `_s2`) | >= 90% | 91.51 / 93.00%, 93.68 / 94.46% |
| the same at L = 300 (`uc1_random_l300`, `_s2`) | >= 90% | 88.53 / 87.82%, 90.17 / 89.22% |
| the same at L = 400 (`uc1_random_l400`, `_s2`) | >= 90% | 87.12 / 88.09%, 90.13 / 88.97% |
| the same traffic at L = 400 in the credit and replay-sizing tests (`uc5_credit_l400`, `review_replay_sizing`) | >= 90% | 87.12 / 88.09%, 86.26 / 90.27% |
| the same with IDs changing class every 3 requests, L = 300 (`uc1_class_change`) | >= 90% | 89.60 / 92.18% (89.61 / 89.22% with fixed classes) |
| flit capacity used, saturated 256 B writes of four ports, weights 1:1:2:4 (`uc4_weights_writes`) | none in this test | 98.20% |
| link capacity of streamed 64 B writes (`uc1_stream64`) | >= 90% | 93.55 / 93.55% |
| flits with three streamed 64 B writes (`uc1_stream64`) | >= 95% | 100.0 / 100.0% |
| link capacity of streamed 64 B writes merged at the HBM port, 0->1 (`review_hbm_merge`) | >= 90% | 89.64% |
| flits with three streamed 64 B writes, 0->1 (`review_hbm_merge`) | >= 95% | 100.0% |
| return link capacity used by the read responses of the streamed 64 B reads, 1->0 (`review_hbm_merge`) | >= 90% | 92.80% |
| return link used by reads of one size from four ports of one class, 64, 128 and 256 B, L = 200 (`read_stream_*_four_ports`) | >= 90% | 99.80, 79.94, 75.56% |
| the same from one port (`read_stream_64`, `_128`, `_256`) | >= 90% | 28.74, 45.63, 42.10% |
| the same, one port of unmerged 64 B reads (`read_unmerged_one_port`) | >= 90% | 18.67% |
| link used by writes of four ports of one class that alternate message by message (`write_four_ports_alternate`) | >= 90% | 83.07% |
| payload carrying new messages, lossy channel, L = 200 (`uc2_lossy_l200`) | >= 85% | 77.82 / 75.22% (go-back-N ceiling 82.64%) |
| the same at L = 400 (`uc2_lossy_l400`) | >= 85% | 61.01 / 59.52% (ceiling 70.42%) |
| shares of the other ports and VCs with one port's RREADY low, L = 200 and 400 (`uc3_rready_l200`, `_l400`) | >= 95% | 98.30 to 102.52%, 99.10 to 101.11% |
| shares of the other ports and VCs with one class stalled at HBM (`uc3_hbm_stall_l200`, `_l400`) | >= 95% | 92.14 to 104.28%, 93.18 to 101.47% |
| shares of the other classes, class 0 stalled at HBM with `CLASS_LIMIT` 4 (`class_stall_isolation`) | >= 95% | 99.29 to 105.12% |
| agreement of the two unstalled runs that set the fair share (`uc3_hbm_stall_l200`, `_l400`, `uc3_rready_l200`, `_l400`, `class_stall_isolation`) | within 1 point | 3.88, 1.85, 2.08, 0.86, 0.71 points |
| stalled VC's peak against its cap of 2,048 plus 64 reserved (`uc3_hbm_stall_l200`, `_l400`) | <= 2,112 | 2,091 |
| port shares of saturated 256 B writes, weights 1:1:2:4, L = 400 and 200 (`uc4_weights_writes`, `_l200`) | within 3% of its weight | 12.50, 12.50, 25.00, 50.00% |
| port shares of saturated 256 B reads, weights 1:1:2:4, L = 400 and 200 (`uc4_weights_reads`, `_l200`) | within 3% of its weight | 12.50, 12.50, 24.99 to 25.00, 49.99 to 50.00% |
| the same with the responder's own `PORT_WEIGHT` at 4:2:1:1 (`uc4_weights_reads_mixed`) | within 3% of its weight | 12.50, 12.50, 25.01, 50.00% |
| other classes with class 0 stalled at HBM and `CLASS_LIMIT` at reset (`class_stall_staging`) | keep going | 585 to 637 reads or writes per port in 10,000 cycles |
| standalone credit flits, bidirectional saturation (`uc5_credit_l200`, `_l400`) | <= 1% | 0.12 to 0.30% |
| freed slot to credit at the sender, L = 200 (`uc5_credit_l200`) | <= 264 cycles | 249 cycles |
| the same at L = 400 (`uc5_credit_l400`) | <= 464 cycles | 449 cycles |
| flit capacity used, switch build, L = 200 (`sw_uc1_l200`) | >= 90% | 99.12 / 99.37% in Verilator, 98.98 / 99.30% in the house simulator |
| the same at L = 400 (`sw_uc1_l400`) | >= 90% | 99.08 / 99.15% |
| payload carrying new messages, switch build, lossy channel (`sw_uc2_lossy_l200`) | >= 85% | 74.34 / 72.42% |
| request and response VCs' fair share with one stream's ready low, switch build (`sw_uc3_ready_low`) | >= 95% | 95.40 to 102.30% |
| VC shares of the switch build, weights 1:1:2:4, 100,000 cycles (`sw_uc4_weights`) | within 3% of its weight | 12.44, 12.60, 25.18, 49.78% |
| standalone credit flits and freed slot to credit, switch build (`sw_uc5_credit`) | <= 1%, <= 264 cycles | 0.20 to 0.25%, 249 cycles |
| VC shares with one VC at weight 0 and three at weight 1, switch build (`sw_weight_zero_vc2`, `_vc1`, `_vc6`) | 25% each, within 3% of it | 24.98 to 25.02% |
| VC shares at weights 100:200:50:25, 10-slot messages, switch build (`sw_weight_100_200_50_25`) | 26.67, 53.33, 13.33, 6.67% | 26.66, 53.32, 13.35, 6.67% |
| VC shares at weights 3:2, 10-slot messages, switch build (`sw_weight_3_2`) | 60, 40% | 60.00, 40.00% |
| VC shares, VC 0 at weight 255 and seven VCs at 3, switch build (`sw_weight_255_3`) | 66.85% (what its stream carries), 4.74% each | 66.27%, 4.81 to 4.82% each |
| the same after a weight change to 1, 1, 1, 1, 128, 128, 128, 128 under traffic (`sw_weight_change`) | 0.194% each, 24.81% each | 0.191 to 0.196%, 24.80 to 24.82% |
| VC 4's share of the charge beside one-slot read requests on VC 0 charged their response size, switch build (`sw_read_charge_s1`, `_s3`) | half of the charge or all its stream gives | 1.000 messages a cycle, all its stream gives; VC 0 0.500 read requests a cycle |
| VC shares at the far side, VC weights 4:8:16:32, L = 100 (`weight_vcs_at_peer_l100`) | 6.67, 13.33, 26.67, 53.33% | 7.10, 14.18, 28.46, 50.26% |
| the same at the requester, L = 20 (`weight_ratio_vcs`) | 6.67, 13.33, 26.67, 53.33% | 7.20, 14.42, 28.86, 49.52% |
| write data per cycle at HBM, four classes of saturated 256 B writes, inbound bridge alone (`axi_in_four_class_writes`) | the link's 112.9 B | 112.9 B at reset weights and at 4:8:16:32 |
| flit capacity used, VC 0 at weight 128 and VC 1 at 1, 5-slot messages, switch build (`sw_weight_128_1_fill`) | >= 90% | 99.80% |
| VC shares at weights of 1 to 255 and message lengths of 1 to 17 slots drawn from a seed, 4 to 8 VCs, switch build (`sw_share_random_s1` to `_s6`, `_s36`) | within 3% of the weighted max-min share | met on all 7 seeds |
| flit capacity used beside a paced weight-62 VC of one-slot messages, switch build, L = 400 and 100 (`sw_fill_short_w62_l400`, `_l100`) | >= 90%, each share within 3% of its weighted max-min share | 98.34%, 93.51%, every share met |
| the same with a paced weight-223 VC in a fixed draw of eight VCs, L = 200 (`sw_share_paced_223`) | >= 90%, each share within 3% | 95.02%, every share met |
| VC 0's share at weight 255 beside seven VCs at 3, 17-slot messages, switch build (`sw_weight_255_3_17`) | 81.74% (what its stream carries) | 57.72% |
| VC 0's share at weight 255 beside seven VCs at 3, all kept full with 17-slot messages, L = 20 (`sw_weight_255_3_17_kept_full`) | 75.70% (what its stream carries), 3.47% each | 53.80%, 6.60% each |
| flit capacity used beside VC 4 at weight 62 kept full with 1-slot messages and two weight-1 VCs of 11- and 4-slot writes, L = 100 (`sw_weight_62_kept_full_l100`) | >= 90%, VC 4 all it offers | 55.25%, VC 4 23.48% of the slots where its offer is 24.13% |
| flit capacity used, four classes of 128 and 256 B writes, L = 200 (`write_four_classes_mixed_l200`, `_s2`) | >= 90% | 84.29%, 84.41% |
| the same with one class (`write_one_class_mixed_l200`) | >= 90% | 90.36% |
| flit capacity used, four classes of saturated 256 B writes, L = 100, VC weights at reset and 4:8:16:32 (`four_class_writes_l100`, `four_class_writes_w4_8_16_32_l100`) | >= 90% | 99.80% (112.7 B a cycle at HBM), 96.76% (107.3 B) |
| VC shares in the second of those (`four_class_writes_w4_8_16_32_l100`) | within 3% of its weight | 6.80, 13.50, 26.99, 52.71% |
| flit capacity used with port 0 at weight 62 sending paced 16 B reads beside three ports of writes on one VC (`weight_port_paced_62`, `_full`) | >= 90% | 52.03%, 60.58% |
| flit capacity used in the same tests | >= 90% | 98.19 to 99.81% |
| malformed messages, each followed by a good one: count, delivery, credit (`sw_malformed_*`, `rx_frame_malformed*`) | CNT_PROTOCOL 1, nothing of it delivered, the good one intact, slots credited | met in all four cases |
| port shares with port 0 at weight 0 and three ports at 1, 128 B writes (`weight_zero_port`) | 25% each, within 3% of it | 24.99 to 25.00% |
| port shares at weights 4:8:16:32, 256 B writes (`weight_ratio_ports`) | 6.67, 13.33, 26.67, 53.33% | 6.68, 13.34, 26.65, 53.32% |
| read responses per cycle, 64 B reads of one class, inbound bridge alone (`axi_in`) | 1.5 | 1.487 in Verilator, 1.485 in the house simulator |
| mutants killed, proved equivalent or waived (`make mutants`) | 30 of 30 | 27 killed, 1 proved equivalent (M26), 2 waived (M07, M25) |
| lines and branches covered, both builds (`make coverage`) | >= 90% | 99.6% of lines, 99.5% of branches, every cover point hit |
| worst setup slack at 450 MHz, slow corner, before layout, endpoint and switch port (`make synth`) | >= 0 ps | -202.3 ps, -170.3 ps |
| setup slack, estimate after layout, endpoint and switch port (`make synth`) | >= 0 ps | +115 ps, +20 ps |
| registers, macros, area with macros, endpoint (`make synth`) | | 400,440, 232, 634,440 um2 |
| the same, switch port (`make synth`) | | 179,636, 64, 286,515 um2 |
| units laid out with every net routed, no DRC violation, no negative slack at both corners and the routed netlist proved equal (`make pnr`) | every unit | 50 of the 51 units pass; the endpoint's row store misses setup by 89.2 ps and hold by 13.4 ps |
| synthesized netlist of each build: one top-level test, and reset from unknown state with every control output known (`make pnr`) | pass | pass in both builds (endpoint: 98 reads and 94 writes checked; 0 of 15 and 0 of 7 control outputs unknown) |

Every data, order and response check of the top-level tests passes, with and
without loss and across resets. Every sync flit is checked at the top level
against the receiver's freed counts and the accept rule, and at the end of
each lossy test the sender's credit view of every (VC, pool) equals the
receiver's free slots exactly. The slot monitor charges every payload slot
that leaves empty while a message waits to the packer stage that was short
(grant, fetch or emit).

## Known issues

The tests that miss a target they measure, and the new tests that fail, are
listed in `dv/tests/known_failures.txt` with their reasons, so that CI runs
them without failing. Their figures are those of the measured results above.

- Use case 1 misses 90% of the flit capacity at L = 300 and 400
  (`uc1_random_l300`, `_s2`, `uc1_random_l400`, `_s2`; the same traffic in
  `uc5_credit_l400` and `review_replay_sizing`) and at L = 300 with classes
  that change every three requests and with fixed classes
  (`uc1_class_change`); L = 200 meets it. The slot monitor charges the empty
  slots to the emit, fetch and grant stages. Streamed 64 B writes miss 90% on
  0->1 (`review_hbm_merge`). `uc1_class_change` and `review_hbm_merge` met
  their targets before the service-counter arbiter and the four-row source
  stage were built together. Not analysed.
- Payload carrying new messages on the lossy channel misses 85% at L = 200
  and 400 (`uc2_lossy_l200`, `_l400`) and in the switch build
  (`sw_uc2_lossy_l200`). Go-back-N at the channel's loss rate bounds it below
  85%; the endpoint tests print the bound beside the figure.
- With one class stalled at HBM, some shares of the other ports and VCs are
  below 95% of their fair shares (`uc3_hbm_stall_l200`, `_l400`). The fair
  share is taken from two unstalled runs of the same request streams, which
  must agree within one point and do not in `uc3_hbm_stall_l200`, `_l400`
  and `uc3_rready_l200`, so all three fail that check although the last
  meets every share.
- A VC at weight 255 beside seven at 3, all with 17-slot messages, gets far
  less than its stream carries and the weight-3 VCs far more
  (`sw_weight_255_3_17`, `sw_weight_255_3_17_kept_full`, and
  `tx_packer_switch_stream_limited` in the packer testbench). This missed before the second-grant rule was changed too.
  While the heavy VC writes a message it is not in the near reference, so
  the light VCs pair up on the second grant and take its grant room. With
  10-slot messages (`sw_weight_255_3`) the shares are met.
- Beside a VC at weight 62 kept full with one-slot messages, the link runs
  at about half its capacity while two weight-1 VCs have whole messages and
  credit (`sw_weight_62_kept_full_l100`). The heavy VC is the first pick
  nearly every cycle, and while another whole message waits behind its offer
  it holds the second grant back from every source that is not near its
  counter.
- Four classes of 128 and 256 B writes between two endpoints fill about 84%
  of the link at L = 200, where one class fills 90%
  (`write_four_classes_mixed_l200`, `_s2`). At the far side the inbound
  parser leaves its VC after a header that closes a burst waits for room in
  the write data queue, and that VC's slots stay in the receive buffer until
  it returns, so the sender waits for credit.
- Weighted VC shares at weights 4:8:16:32 miss at the endpoint's far side
  and at the requester (`weight_vcs_at_peer_l100`, `weight_ratio_vcs`). The
  inbound bridge now writes four classes at the link's rate in its own
  testbench, and the four-class tests at L = 100 meet 90% and their shares,
  but in the order that the transmit arbiter now sends, the far side writes
  VC 3 slower than it arrives. Its shared pool then runs full behind VC 3 and
  the link waits for VC 3's credit. Not analysed further.
- With one port at weight 62 sending paced 16-byte reads beside three ports
  of writes on one request VC, the link runs far below 90% and the read port
  far below its share (`weight_port_paced_62`, `_full`). The far side's
  shared pool fills behind VC 0, so the link waits for credit and the reads
  wait behind the writes. The port-level second-grant rule meets this case
  in the packer testbench, where credit does not run out.
- One class of 128 B or 256 B reads from four ports fills less than 90% of
  the return link (`read_stream_128_four_ports`, `_256_four_ports`), because
  a response source takes one row per cycle. The second row lane of response
  sources is drafted and reviewed in `doc/design.rst` but not built. One
  requesting port cannot fill the return link at all: a 512-bit port takes
  one R beat a cycle and holds 256 read tags, so `read_stream_64`, `_128`
  and `_256` fail by design of the test.
- Four ports of one class that alternate message by message miss 90% of the
  link (`write_four_ports_alternate`).
- Review cases Q1 (one port of unmerged 64 B reads issues at most 0.5 bursts
  per cycle, `read_unmerged_one_port`) and Q3 (a read of a class at
  `CLASS_LIMIT` waits behind writes of its class) are not fixed. Their
  drafts were reviewed (cases D1 to D3 of the design review) and changed,
  but not built. Behind a switch several peers can together fill one port's
  read list (Q6), which `doc/interface.rst` states as a limit.
- Timing at 450 MHz is missed before layout in both builds (`make synth`;
  the worst units are named in `syn/README.rst`), though the layout
  estimate meets it. A unit's figure moves by up to about 300 ps between
  runs after changes elsewhere. Because each unit is laid out against the
  port budgets, a path that crosses a unit without registers (the slot map,
  the completion steering, the event merge, the debit gate and the read
  qualifiers) is timed only by `make synth`.
- `make formal` proves the receive buffer's free list (32 rows) and replay
  order (6-bit sequence numbers) by k-induction, but the credit loop at 2 VCs
  and 6-bit counters only to a depth of 7 cycles, which is short of a credit
  round trip and a sync interval. k-induction and property directed
  reachability did not finish.
- `make pnr` does not pass. The endpoint's transmit row store
  (`tbl_tx_rowram`) misses setup at the slow corner and hold at the fast
  corner, on the paths from its staged-row inputs through the bank pick to
  its 32 RAM macros, which cross the die and carry the write data's hold
  buffers. Seven floorplans were tried (`syn/README.rst`). A register ahead
  of the RAMs, which changes the unit's port timing, is not built. Every
  other unit passes, the receive buffer's gather with 1.8 ps and the inbound
  response unit with 12.5 ps of setup slack at the slow corner, so a small
  change to either may bring a miss back.
- The gate-level top-level tests read no state inside the netlist. The
  testbench's monitors that peek into the RTL are bound to stand-in scopes
  there (`dv/gate/`), so only tests that check nothing through them can run
  at gate level.
- `CNT_PROTOCOL` counts cycles, so two malformed or dropped messages in one
  cycle count once.
- `.ci/run` has not been timed on a 2-core machine. Its CPU time gives an
  estimate of about 5,200 s there, within CI's two hours, but its 10,400
  CPU seconds, measured under load, are above the 9,000 that
  `doc/verification.rst` budgets.
- M07 and M25, reset values of registers read only under a valid bit,
  survive and are waived with their reasons, not proved.
- The protocol models run at reduced sizes (see `model/README.rst`). The epoch
  rule alone produced no counterexample, and the split of a flit's two beats is
  modelled as a lost flit.
