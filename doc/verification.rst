Verification plan
=================

The block is verified at two levels. The hardest units have testbenches of
their own, and the endpoint is tested as a pair of instances joined back to back
through a model of the PCS and the channel. Every testbench is self-checking,
runs on fixed seeds from a random initial state, and ends on a cycle watchdog if
it stops making progress. Expected values come from models written from
``doc/interface.rst``, never from the design. The protocol itself is checked
before its RTL by two Murphi models.

``make test`` builds and runs every test in ``dv/tests/tests.txt`` in the
simulator that its row names (see ``tools/README.rst``) and prints one line per
test and a closing count. A test that is listed in
``dv/tests/known_failures.txt`` still runs. Its failure is reported as known
and does not fail the run, and the README lists it with its reason.

Top-level testbench
-------------------

The testbench in ``dv/tb/`` joins two endpoints through a channel model with a
latency of 200 to 400 cycles in each direction. The channel can corrupt one flit
in N by flipping a bit and can drop bursts of flits, and the testbench can hold
the ready of either PCS low. Each endpoint has four AXI4
requester models that issue random 64 to 256 byte reads and writes with random
IDs, QoS, burst types and backpressure, and an HBM model with random latency
that reorders responses across IDs. Each requester, HBM and channel model draws
from a random stream of its own, seeded from ``+seed`` and the model's number,
so that two seeds give different stimulus in every model.

The reference model is a transaction-level model of the peer's memory and of
the ordering rules of the specification. Every read returns the bytes its peer's
memory holds, every B and R response is checked for ID, status, beat count and
order, and nothing may be lost, duplicated or reordered where the specification
fixes the order. Requesters use their own address ranges, and an address is read
back only after its write has been answered, so every expected value is defined.

The scoreboard keeps one queue of reads and one of writes for every ID of every
port, in request order. An R burst must belong to the oldest read of its ID and a
B response to the oldest write of its ID, whatever class each request travelled
on. Nothing is expected across IDs. A response that overtakes an older request
of another ID is counted as a cover point and never flagged. When a burst
carries the data of a later read of its ID, the error names both reads. The
requesters count the requests made while their ID still had one outstanding on
another class, which is the case where the port must keep order without holding
the request back.

Adding a test
~~~~~~~~~~~~~

A top-level test is a task in a file that the testbench includes, usually a
new ``.svh`` file in ``dv/tb/``. You start it with one dispatch line at the end
of ``tb_endpoint.sv`` or ``tb_switch.sv``, which gives the name that ``+test=``
selects and the call::

    `TBL_TEST("merge_four_ports", test_merge_four_ports(txns))

and you add its row to ``dv/tests/tests.txt``. The row can set the size of the
test with ``+txns=`` and its watchdog with ``+watchdog=``. Each dispatch line
runs its test from an initial block of its own once the testbench has read its
plusargs, and prints the pass or fail line when the task returns. A name that
no line takes fails at once.

Keep one test per dispatch line. The Verilator model inlines every task into
the process that calls it, and a single process that called every test grew a
function of over 300,000 lines, which took most of the build.

Verilator builds
~~~~~~~~~~~~~~~~

``dv/run_tests.py`` builds each Verilator testbench once per run, with line and
branch coverage, and runs every test of that testbench on the same model. The
generated model is split into files of about 20,000 statements, which are
compiled in parallel with ``--build-jobs`` jobs. Files that hold only the
processes of the test programs are compiled at ``-O0``. Optimized, they would
take most of the compile, and they take little of the run time.

The design and the models are compiled at ``-O1``, with gcc's alias queries
capped (``--param=sccvn-max-alias-queries-per-access=50`` and
``--param=dse-max-alias-queries-per-store=16``). ``--opt LIST=LEVEL`` sets
another level for the testbench of one file list, for example
``--opt tb_switch=-Os``. The reasons are given in `Test runs in CI`_.

Measured figures
----------------

======================================  =======  ==============================================
Figure                                  Target   Measured by
======================================  =======  ==============================================
flit capacity used, use case 1          >= 90%   ``uc1_random`` at L = 200, 300 and 400, two
                                                 seeds each, and ``uc1_class_change``
flits with three streamed 64 B writes   >= 95%   ``uc1_stream64``
lossy throughput, use case 2            >= 85%   ``uc2_lossy`` at L = 200 and L = 400
standalone credit flits                 <= 1%    ``uc5_credit`` at L = 200 and L = 400
freed slot to credit at the sender      <= 64 +  ``uc5_credit`` at L = 200 and L = 400
                                        L
each port's share under 1:1:2:4         +-3%     ``uc4_weights_writes`` and ``uc4_weights_reads``
                                                 at L = 200 and L = 400, and
                                                 ``uc4_weights_reads_mixed``
other ports and VCs under isolation     >= 95%   ``uc3_rready`` and ``uc3_hbm_stall`` at
                                                 L = 200 and L = 400
======================================  =======  ==============================================

Use case 4 is also run with saturated 256-byte reads from four ports with
weights 1:1:2:4, where one-slot requests never compete at the weighted arbiter
and the shares are set by the inbound bridge's issue order (the second review's
case R6).

Each test prints its figure beside the target on a line that starts with
``FIGURE``. A figure below its target is printed as ``MISS``, and the test
runner fails a test whose log holds such a line, as it fails a broken check.
A test that misses a target is therefore listed in
``dv/tests/known_failures.txt`` with its figure, and in the README's known
issues. Data, order, response and counter checks fail the test as well.

Measurement window
~~~~~~~~~~~~~~~~~~

The use case 1 and use case 5 tests measure in a window of steady traffic. The
window opens 4L + 1,000 cycles after the requesters start, which covers two
round trips and the HBM latency, and closes when the first requester has made
all its requests, so every port is still busy when it closes. The tests print
the window's length in cycles. The other tests measure from the start of a
phase until every request has been made.

Where the slots go
~~~~~~~~~~~~~~~~~~

A slot monitor is bound into the link of each instance. It charges every
payload slot that the link transmits to one cause, and the tests print, for
each direction, the slots of each cause in the measurement window:

=========================  ==================================================
Cause                      Payload slots
=========================  ==================================================
messages                   slots of new data flits that carry message slots
no message ready           empty while no source had a whole message queued
credits exhausted          empty while every queued message lacked credits
replay window full         empty because the replay buffer had no room
replayed flits             the 15 payload slots of each replayed flit
control flits              the 15 payload slots of each credit, sync and init
                           flit
=========================  ==================================================

An empty slot is charged to the first cause that holds, in the order replay
window full, credits exhausted, no message ready. The six counts must add up to
15 slots per flit, and the flit and message counts must agree with the channel
model's own count to within one flit at each end of the window. Otherwise the
test fails. The peak shared-pool occupancy of each receive buffer is printed
beside them, counted from reset.

An empty slot sent while a whole message was offered to the arbiter is also
charged to the first packer stage, walking back from the commit stage, that
was empty or stalled when the flit was drawn. A part-filled flit that the
aligner closed on idle is charged to the close. At the end of a run the
monitor prints its totals since reset, by cause and by stage, and the packer's
cycles with a message offered: grants per cycle, rows fetched per cycle, the
fetches cut short by a bank conflict or by too few granted rows, and the
cycles in which fetched rows waited for room in the open flit.

=========================  ==================================================
Stage                      Held-back slot charged when
=========================  ==================================================
link down                  the link was down or flushing
commit or replay           the packer had a flit, but a replay round held
                           the commit stage
emit                       the aligner completed its flit in the commit cycle
pack                       fetched rows waited for room in the open flit
fetch                      granted rows waited for the fetch
grant lead                 the arbiter was held by the grant lead
grant                      no granted message waited for the fetch
idle close                 the aligner closed a part-filled flit on idle
=========================  ==================================================

Credit overhead
~~~~~~~~~~~~~~~

``uc5_credit`` runs random reads and writes on every port of both instances at
once, so both directions carry all that the ports can offer. Standalone credit flits are counted against every
flit of the direction that carries them. The monitor's cumulative counts of the
slots freed at each receiver and of the slots credited back to the peer's
sender are matched per (VC, pool) by count. The largest time from a freed slot
to its credit is printed against 64 cycles plus the link latency, and a slot
still uncredited at the end counts with its age. A sender credited with more
slots than its peer has freed fails the test.

Lossy throughput
~~~~~~~~~~~~~~~~

``uc2_lossy`` prints the go-back-N ceiling 1 / (1 + p x RT) beside its
measured figure, where p is the rate of loss events per flit set in the channel
model (one corrupted flit in 1,000 and one burst of 8 dropped in 20,000) and RT
is the round trip of 2L cycles, or L flits. The same ceiling is printed from the
replays the channel saw. The ceiling from the channel's rates is about 83% at
L = 200 and 70% at L = 400, both below the 85% target.

Scenarios
---------

=========================  ================================================================
Test                       Scenario
=========================  ================================================================
``uc1_random``             random reads and writes of 64 to 256 bytes on all ports of both
                           instances, every byte and response checked
``uc1_stream64``           every port streams 64-byte full writes and reads them back
``review_replay_sizing``   reads and writes at L = 400, link use against the 90% target
``review_hbm_merge``       streamed 64-byte writes and reads through the HBM port, every
                           HBM burst inside one aligned 256-byte block
``fixed_burst``            FIXED bursts answered with SLVERR, nothing sent
``same_id_class_change``   one ID per port changing class with every request keeps its
                           order, throughput reported
``reset_first_cycle``      no port accepts a transfer in reset, and every port takes an
                           access in the first cycle after reset
``uc2_lossy``              one flit in 1,000 corrupted, of every type, and bursts of 8
                           flits dropped; nothing lost, duplicated or reordered; error
                           counters consistent with the faults injected. Idle flits are
                           rare at saturation, so 4,000 cycles into the traffic the next
                           idle, data and sync flit is corrupted in each direction that
                           has not lost one of that type yet
``lossy_sync_corrupt``     sync flits corrupted three in a row, eight times, with the
                           traffic running until the eighth run
``lossy_wrap``             sequence numbers and credit counters wrap, with a loss burst
                           at the wrap. The traffic runs until both counters have
                           wrapped with a burst in each direction
``lossy_replay_credit``    a replay starting while a standalone credit flit is due.
                           Instance 0 sends 64-byte writes and instance 1 64-byte reads,
                           and ``CREDIT_CFG`` is 0x00010001. HBM 0 and HBM 1 are held
                           in turn. During each hold the next data flit from that
                           instance is corrupted, and its PCS is held from the data
                           flit after it, which makes the peer send a NAK, until the
                           replay has started. Its HBM is released at the same time,
                           so that its freed slots pile up, and ``SYNC_INTERVAL`` is
                           0xFFFF meanwhile, so that no sync waits in the commit stage.
                           A replay must start with a credit flit due, at least one
                           credit flit must leave during a replay or within four flits
                           after it, and at least one credit flit must be corrupted.
                           The traffic runs until each direction has had such a
                           replay, or for twelve holds
``reset_one_side``         one instance reset under traffic at L = 200 and L = 400, then
                           the initial credit exchange and new traffic
``reset_both``             both instances reset at once and 100 cycles apart
``reset_midflit``          reset between the two beats of a flit, released on an even
                           and on an odd cycle, twice for each instance; the cut flits
                           and both parities are counted
``uc1_class_change``       the traffic of ``uc1_random`` with fixed classes, then with
                           every ID moving to another class every third request
``uc5_credit``             traffic from both instances at once, credit flits and
                           credit delay
``lossy_timeout``          every flit from instance 0 is dropped until both sides time out
                           ``RETRY_LIMIT`` times and fail the link. LINK_STATUS, the
                           interrupt and the counters are checked. At each side's flush,
                           every outstanding request whose pieces its port had all sent
                           must end within 1,024 cycles plus one for each R beat its port
                           returns. The bursts whose last piece had not been sent are the
                           newest the port took, and they are held for the new session and
                           may end either way. Any other request taken after the drops
                           started must end with SLVERR on every beat, and an earlier one
                           returns OKAY beats with the right data or SLVERR. Before the
                           drops start, the IDs of instance 1 change class every second
                           request, and HBM 0 holds the read data of class 1 until the
                           requesters have stopped and no data flit has crossed 0->1 for L
                           + 200 cycles. The reads answered on other classes then wait in
                           their port behind an unanswered class 1 read of their ID, and at
                           least one must end OKAY with its data after the flush. Traffic
                           then runs for 1,000 more cycles before the drops, with instance
                           1 off class 1, because no credit reaches it after the cut. After
                           the channel recovers, both sides are restarted through
                           ``LINK_CTRL`` and new traffic must run clean. Requests taken
                           while the link was down may end either way and are counted.
=========================  ================================================================

Every lossy test must corrupt an idle, a data, a sync and an init flit. In
``lossy_sync_corrupt``, ``lossy_wrap`` and ``lossy_replay_credit`` the next data
flit in each direction is corrupted as the traffic starts, and once the traffic
has stopped, the next idle and sync flit in each direction if no flit of that
type has been corrupted yet.

``restart_under_responses`` restarts one side through ``LINK_CTRL`` eight times
while instance 0 writes and instance 1 reads 64 bytes, so that instance 0
receives one-slot messages on all eight VCs. A flush must fall in the cycle
after one in which a request consumer waits on its receive buffer. Those waits
last one to three cycles, and a ``LINK_CTRL`` write flushes four cycles after
it starts, so a restart is aimed from the receive buffer's state. It is started
when the request consumer waits for a VC whose rows are all in the row-write
queue behind at least three others, because the queue writes at most one row a
cycle. Each restart follows the one before by 800 to 1,600 cycles, and until
two restarts have been aimed, it then waits up to 20,000 cycles for such a wait.

Unit tests
----------

====================  =============================================================
Test                  What it checks
====================  =============================================================
``crc_vectors``       the CRC of both beats against vectors from Python
                      ``zlib.crc32``
``tb_models``         the testbench's own CRC, channel latency, corruption and
                      drops, and the HBM model's data and per-ID order
``tx_packer``         every message once, intact and in source order; kinds and
                      pool bits; no pool or cap exceeded, including two grants on
                      one pool; packing of streamed 64-byte writes; weighted shares.
                      Its ``fill`` case runs a weight-62 VC and a weight-62 port
                      of paced one-slot messages beside long ones, and a paced
                      draw of eight VCs, each against 90% of the link and the
                      weighted max-min shares
``tx_packer_switch``  the same in the switch build, with one source per VC. Its
                      ``stream_limited`` case runs VC 0 at 255 beside seven VCs at
                      3, all with 17-slot messages, and VC 0 must get 97% of what
                      its stream carries
``replay``            flit choice order, slot 0, CRC, go-back-N on NAK and timeout,
                      retry limit, first data flit lost after initialization
``rx_unit``           alignment on the start-of-flit bit, CRC errors, duplicates,
                      one NAK per gap, credit and sync forwarding, message
                      boundaries, link initialization with quiet period, peer reset
                      and stale init-ack
``link_init_pair``    two link controls and receive checkers through a channel,
                      randomly reset, restarted or failed; each session pairs with
                      exactly one peer epoch and recovers in bounded time
``credit``            credit return and tracker through a lossy channel, exact view
                      at sync, the accept rule above half range, sync behind a
                      credit flit, counter wrap during loss bursts
``rxbuf``             per-VC order, occupancy and overflow, the eight-rows-in-one-
                      beat pattern, streams released together, flush, in both
                      consumer configurations
``ram_2p``            the two-port RAM wrapper against a reference array in flops
                      and in each macro, tiled in depth and width, with reads of
                      the entry written in the same cycle
``axi_out``           splitting, tags, read data order per ID, write responses out
                      of order, FIXED, flush, a port holding RREADY low; both
                      trackers popping a piece from the ready queue in the cycle
                      its next piece is linked (a count that must not be zero)
``axi_out_drain``     response rows drained at one row per cycle
``axi_in``            merging within a 256-byte block, class limits, staging,
                      responses and the header mark of every response slot, flush,
                      the write rate of four ports of one class that alternate, a
                      full read list of a class stalled at HBM, and the read queue
                      cases Q1, Q3 and Q5 of the design review. Its
                      ``four_class_writes`` case saturates the link with 256-byte
                      writes of four classes, and the request slots waiting in
                      the receive buffer may grow by at most the 256 reserved
                      slots of the request VCs over 20,000 cycles. It runs at
                      reset weights and at 4:8:16:32, then with HBM taking W beats
                      in 80% of cycles, where one idle write beside a three-class
                      stream must be issued within 31 + 3 x 16 + 64 cycles. Its
                      ``read_order`` case holds one read class with 24 reads of
                      256 bytes on each of four source ports, releases it, and
                      checks that the first read comes from port 0 and that every
                      change of port goes to the next port in index order
``apb_regs``          reset values, access types, W1C, every interrupt source,
                      counters
====================  =============================================================

Corner cases
------------

The corner cases of the requirements and the reviews, with the test that covers
each, are kept in ``doc/design_review.rst``. The lossy-link corner cases have
the top-level tests above, and the counterexamples of the protocol models have
the directed tests below.

Credit view checks
------------------

The lossy, reset and link-protocol tests decode every flit at both ends of each
channel and check the credit loop against the slot monitor's ``freed``,
``returned`` and ``vc_occ`` counts:

* After every flit a side sends, the slots it has reported freed in deltas,
  credit flits and syncs must not exceed the slots it has freed, and no credit
  update may count zero slots.
* The 16 counts of every sync sent must equal the sender's freed counts of one
  cycle in the last 64, and none may be below what its deltas have reported
  already. The specification does not say in which cycle a sync
  samples its counts, so any one cycle is accepted and the largest distance
  from the sample to the flit is printed.
* For every sync that arrives intact, the testbench predicts the accept rule
  for each value from the tracker's returned count at arrival and the slots
  sent on the channel. Within 64 cycles the tracker's returned count must
  equal every accepted value and differ from every rejected one. The
  specification gives no bound for this delay, so 64 cycles is the
  testbench's own.
* At a quiet point at the end of each test (traffic stopped, every response
  taken, then two sync intervals and a round trip), the sender's view of every
  (VC, pool), its size less the slots sent and not returned, must equal the
  receiver's free slots, and every VC must be empty.

The channel model can also forge a sync value with a good CRC, drop the open
init flits of one direction, and count the flits a reset cuts between their
beats and the longest run of lost sync flits.

In the endpoint testbench the channel model also checks the weight field of
every header. A read request must carry its requester's ``PORT_WEIGHT`` byte
for its source port in bits [103:96], from the last write of that register or
the write before it, and a weight of 0 may be sent as 0 or 1. Every other
header must carry zero there, and every header must carry zero in bits
[127:104]. The first wrong fields are printed, and their count fails the test
when it ends.

Link protocol cases
~~~~~~~~~~~~~~~~~~~

Each counterexample of the protocol models (see ``model/README.rst``) has a
directed test at the top level. Every test fails if its case was not reached,
and prints the count of the events that show it.

=============================  =================================================================
Test                           Case and the events counted
=============================  =================================================================
``sync_above_half_range``      instance 0 writes 256 B on class 0 while HBM 1 takes nothing until
                               4,400 shared slots of VC 0 are out, then drains slowly while one
                               flit in 3 toward instance 0 is corrupted; syncs taken with over
                               4,096 slots outstanding on a pair and a count the deltas missed
``sync_while_deltas_pending``  ``CREDIT_CFG`` 0x00FF00FF, a sync every 16 flits and the same HBM
                               holds; syncs whose counts are above what the deltas reported
``sync_behind_credit_flit``    ``CREDIT_CFG`` 0x00010001, a sync every 4 flits and both HBMs held
                               for 300 cycles four times. After each release the PCS of each
                               instance is held until a credit flit is due, with
                               ``SYNC_INTERVAL`` one above the flits drawn since the last
                               sync, so that the first flit after the release is a credit
                               flit and the next a sync; syncs sent right after a credit flit
``credit_flit_single_index``   ``CREDIT_CFG`` 0x00010001, 64 B reads and writes with each port
                               on its own class, and the same HBM holds, for 600 cycles and
                               with the B and R channels of every port held as well. Held
                               writes fill the reserved pools, so requests of all four classes
                               take both pools and more than four pairs can fall due at once.
                               Every credit flit is checked against the freed counts, and
                               those with one pair counted. A credit flit is sent only when
                               more than four pairs are due, and it carries every pending
                               pair, so no register setting makes a single pair legal. It is
                               not required
``sync_frees_in_draw_cycle``   a sync every 4 flits under random traffic and the same HBM holds;
                               syncs with a free in the cycle after their sample
``sync_reject_forged``         three forged sync values 1->0; ``CNT_SYNC`` of instance 0 reads 3,
                               IRQ bit 4 is set, and the tracker keeps its count for those values
``reset_peer_init_in_flight``  instance 1 reset twice, the second time half a latency after
                               instance 0 raised ``PEER_RESET``; init flits of instance 0 sent
                               before the second release and received after it
``reset_release_together``     both resets released in the same cycle; init-ack flits received
                               by a side already up, and no ``PEER_RESET`` or ``LINK_FAIL``
``init_ack_first_seen``        the open init flits 0->1 dropped during bring-up; instance 1 sees
                               only init-ack flits and both sides come up
``first_data_flit_lost``       the first data flit of each direction corrupted; flits acking 0
                               received after it was sent, one replay and one CRC error each
``reserved_pool_two_ports``    ``VC_CAP[0]`` 0, two ports of instance 0 writing 256 B on class 0
                               with HBM 1 stopped and then slow; VC 0 reaches 48 to 64 slots and
                               the sender waits for credit
=============================  =================================================================

Cover points
------------

The testbenches count these events and print the counts. A run that is meant to
reach an event and does not is reported as a failure.

* every flit type sent and received, and every slot kind
* messages that continue into the next flit, and flits with three 64-byte writes
* both pools charged, a VC at its cap, the shared pool empty
* two grants in one cycle, and two grants on one pool in one cycle
* every opcode, partial writes with one and two strobe slots
* WRAP and narrow bursts, FIXED bursts, an ID changing class
* merged HBM bursts, a class at its outstanding limit, staging full
* the row-write queue holding more than four rows
* a NAK, a replay timeout, a replay restarted, a sync rejected

The top-level testbenches count the flit types, the opcodes, the strobe slots,
the bursts, the continued messages and the rejected syncs. The other points are
counted by the bound checker of the unit in which they happen, so the unit
testbenches count them too. Each of these checkers prints its counts once, at
the end of the simulation, on a line that starts with ``COVER`` and the
instance name, so a top-level test prints one line for each of its two
instances. An event that lasts several cycles is counted once, in the cycle it
begins.

=====================================  ======================  ==========================================
Point                                  Checker                 Counted when
=====================================  ======================  ==========================================
every slot kind                        ``tbl_tx_packer_chk``   the smallest of the counts of header, data,
                                                               strobe and empty payload slots in the
                                                               flits the packer hands on
flit with three 64-byte writes         ``tbl_tx_packer_chk``   a flit holds three write headers of 64
                                                               bytes without strobes, each followed by
                                                               its four data slots
both pools charged                     ``tbl_rxbuf_chk``       a VC comes to hold slots of its reserved
                                                               pool and of the shared pool at once
VC at its cap                          ``tbl_tx_packer_chk``   the shared slots of a VC reach its
                                                               ``VC_CAP`` at the sender while the link is
                                                               up
shared pool empty                      ``tbl_tx_packer_chk``   the sender's shared-pool credit reaches
                                                               zero while a VC holds shared slots
two grants in one cycle                ``tbl_tx_arb_chk``      a cycle with two grants
two grants on one pool in one cycle    ``tbl_tx_arb_chk``      both grants of a cycle charge the shared
                                                               pool, or the reserved pool of one VC
merged HBM burst                       ``tbl_axi_in_chk``      a burst is closed with more than one
                                                               message in it
class at its outstanding limit         ``tbl_axi_in_chk``      the outstanding transactions of a class
                                                               reach a nonzero ``CLASS_LIMIT``
staging full                           ``tbl_axi_in_chk``      the staging rows of a class leave no room
                                                               for a two-beat read within its 192 rows
row-write queue over four rows         ``tbl_rxbuf_chk``       the write queue of the receive buffer
                                                               comes to hold more than four rows
NAK                                    ``tbl_replay_chk``      a NAK in the window starts a replay
replay timeout                         ``tbl_replay_chk``      the replay timer expires
replay restarted                       ``tbl_replay_chk``      a NAK or a timeout starts a replay while
                                                               a replay is running
=====================================  ======================  ==========================================

Code coverage
-------------

Every Verilator testbench is built with line and branch coverage, and each
Verilator test of ``make test`` writes its data next to its log in
``build/tests/``. ``make coverage`` runs no test. It merges the data of the last
``make test`` with ``verilator_coverage`` and prints the line and branch figures
of each unit and of the whole design against the target of 90%, the largest
blocks that no test reached, and the count of every cover point of the test
plan, taken from the logs of the same run. You therefore run
``make test coverage``, and CI runs the two steps in that order, so the suite
runs once. The annotated sources of each unit are written to
``build/coverage/<unit>/``, where a line whose points were all missed is marked
with ``%`` and a line with some missed points with ``~``. To report on part of
a run, call ``dv/coverage/report.py`` with ``--only`` and a regular expression
on the test names.

``make coverage`` fails when a Verilator test failed or left no log or no
coverage data, when a test's data is older than the build it ran on, when the
lines or the branches of the whole design fall below 90%, when an exclusion no
longer matches its source, and when a cover point was never reached or is
counted by no testbench. A test listed in ``dv/tests/known_failures.txt`` is
reported by name and does not fail the target. A test that stops on ``$stop``
or ``$fatal`` writes no coverage data, so the lines that only such a test
reaches are missing from the figures. The runner removes the data of every
test it is about to run, so a test that fails leaves no stale data behind. The
figures are printed before the verdict.

What is counted
~~~~~~~~~~~~~~~

Only the files under ``rtl/`` are counted. The testbenches, the bound checkers,
the slot monitor and the RAM models are built without coverage points
(``dv/coverage/coverage.vlt``). Verilator records two kinds of point, and the
report keeps them apart:

==========  ===================================================================
Kind        Point
==========  ===================================================================
line        a run of procedural statements: the body of an ``always``,
            ``initial`` or function block, each arm of an ``if``-``else``
            chain and each item of a ``case`` statement
branch      each outcome of a decision without statements of its own: taken
            and not taken for an ``if`` without ``else``, and both sides of a
            conditional operator, in continuous assignments too
==========  ===================================================================

A point is covered when any test executes it at least once. The points of one
source position are taken together over every instance and every build, so a
line that only the switch-port build uses counts once. Continuous assignments
without a conditional operator carry no point, so six files that hold only
instances and such assignments have none (``tbl_link``, ``tbl_tx_packer``,
``tbl_axi_in``, ``tbl_axi_out_rsp``, ``tbl_endpoint`` and ``tbl_switch_port``).
Toggle, expression and FSM coverage are not collected.

Exclusions
~~~~~~~~~~

Only code that no simulation can execute by design is excluded. The list is
``dv/coverage/exclusions.txt``, where each entry names its file, the texts that
open and close the excluded lines, and the reason.

=============================================  ===============================================
Code                                           Reason
=============================================  ===============================================
``crc_shift`` and ``crc_mask`` in              Both functions are evaluated during elaboration
``tbl_crc32_step``                             to build constant masks, so no simulation
                                               executes them.
the ``default`` arm of the next-state case     The state register leaves reset one-hot and
in ``tbl_link_ctrl``                           every other arm sets exactly one bit, so no
                                               state reaches the default.
the ``clear`` arm of the ring form of          Every instance of the ring form ties ``clear``
``tbl_axi_out_fifo``                           low. Only the shift form is cleared on a flush.
=============================================  ===============================================

Cover points
~~~~~~~~~~~~

``dv/coverage/cover_points.txt`` maps each cover point above to the log line
that counts it, and the report sums each count over the logs of the run.
A point whose count is zero over the whole run was never reached, and a point
that no log line counts cannot be checked. Both fail the target. The flit
types are counted on the channel, in both directions. The counts of the bound
checkers are summed over every instance of every test in the run, the unit
tests included. Verilator runs no ``final`` block after a ``$stop``, so a test
that fails prints no checker counts in that simulator.

The unit tests reach every point that the checkers count. The table gives the
tests that reached each point in single runs in the house simulator. The unit
tests and ``uc1_random_l200``, ``uc2_lossy_l200``, ``lossy_timeout`` and
``pool_empty_at_cap`` ran through ``dv/run_tests.py --sim house``, at a time
when the test list still held house-simulator rows of the first three, and
``review_hbm_merge``, ``class_stall_staging`` and ``uc1_stream64`` ran in the
house simulator with the plusargs of their lines in ``dv/tests/tests.txt``.

=====================================  =================================================
Point                                  Tests that reached it
=====================================  =================================================
every slot kind                        ``tx_packer``, ``tx_packer_switch`` and every
                                       top-level test above
flit with three 64-byte writes         ``tx_packer``, ``tx_packer_switch``,
                                       ``uc1_stream64``, ``review_hbm_merge``,
                                       ``class_stall_staging``, ``uc1_random_l200``,
                                       ``uc2_lossy_l200``
both pools charged                     ``rxbuf`` and every top-level test above
VC at its cap                          ``tx_packer``, ``pool_empty_at_cap``
shared pool empty                      ``tx_packer``, ``tx_packer_switch``,
                                       ``pool_empty_at_cap``, ``class_stall_staging``
two grants in one cycle                ``tx_packer``, ``tx_packer_switch`` and every
two grants on one pool in one cycle    top-level test above
merged HBM burst                       ``axi_in``, ``review_hbm_merge``,
                                       ``uc1_stream64``
class at its outstanding limit         ``axi_in``, ``pool_empty_at_cap``
staging full                           ``axi_in``, ``uc1_stream64``,
                                       ``class_stall_staging``
row-write queue over four rows         ``rxbuf``
NAK                                    ``replay``, ``uc2_lossy_l200``
replay timeout                         ``replay``, ``lossy_timeout``
replay restarted                       ``replay``
=====================================  =================================================

Only the ``rxbuf`` unit test fills the row-write queue past four rows, and only
the ``replay`` unit test starts a replay while another is running. The
top-level tests above did neither. In these runs ``axi_in`` missed its read
rate for one class and ``pool_empty_at_cap`` its pool checks, with the same
errors on the tree before the counts were added. Both still print their counts
in the house simulator, but in Verilator they stop before their ``final``
blocks. Of the tests above, a Verilator run can then count merged bursts only
from ``review_hbm_merge`` and ``uc1_stream64``, staging full only from
``uc1_stream64`` and ``class_stall_staging``, and a class at its outstanding
limit from none while both fail.

Measured coverage
~~~~~~~~~~~~~~~~~

The figures below were printed by ``make coverage`` on the tree as committed,
after ``dv/run_tests.py`` had run the 51 endpoint, 11 switch-port and 12 unit
tests of Verilator into one build folder in three runs. Every test passed and
every test left its data.

===========  ==================  ==================
Unit         Lines               Branches
===========  ==================  ==================
ram          1 of 1              2 of 2
link_ctrl    15 of 15            14 of 14
rx           62 of 62            80 of 80
rxbuf        157 of 157          106 of 106
credit       95 of 95            42 of 44
tx_packer    216 of 216          256 of 256
replay       13 of 13            34 of 34
axi_in       229 of 230          522 of 524
axi_out      182 of 182          302 of 302
apb_regs     31 of 31            44 of 44
sw_egress    15 of 15            38 of 38
all          1,016 of 1,017      1,440 of 1,444
             (99.9%)             (99.7%)
===========  ==================  ==================

Counted per instance, as ``verilator_coverage`` counts them, the figures are
99.1% of 3,281 line points and 99.2% of 4,456 branch points. The points that
no test reached are these:

=====================================  ===========================================
Point                                  Kind
=====================================  ===========================================
``tbl_axi_in_rsp``, line 559           line, an ``else if`` arm of two lines
``tbl_credit_ret``, line 290           branch, the saturated count of a credit
                                       pair
``tbl_credit_ret``, line 167           branch, the age counter held at its maximum
``tbl_axi_in_req``, lines 491 and 502  branch, the ``else`` of each condition
=====================================  ===========================================

Every cover point of the test plan was counted and reached.

Cost
~~~~

Coverage points cost little where the testbench dominates the time and more in
the small unit testbenches. The table gives CPU seconds on the shared 8-core
machine at a load of 30 to 70, where repeated runs differ by up to 40%. Both
builds of a testbench ran at the same time, and the runs alternated.

=====================================  ========  ========
Step                                   Plain     Coverage
=====================================  ========  ========
``tb_tx_packer`` model generation      9.4       8.2
``tb_tx_packer`` compile, one job      116       172
``tx_packer`` run, median of six       10.5      13.7
``tb_endpoint`` model generation       338       262
``tb_endpoint`` compile, two jobs      2,391     2,289
``uc1_random_l200`` run, two each      17.4,     19.0,
                                       21.8      19.2
=====================================  ========  ========

The endpoint build and its runs show no cost above the noise. Most of the
endpoint build goes to the test programs, which carry no points. The unit
testbenches cost about 50% more to compile and 30% more to run, which is far
less than a second set of builds and runs, so ``make test`` builds with
coverage always and ``make coverage`` only merges and reports.

Protocol models
---------------

``model/`` holds two Murphi models, run by ``make model`` with rumur outside CI.
What each model checks, its sizes, what it leaves out and what it found is given
in ``model/README.rst``.

Formal proofs
-------------

``make formal`` checks properties of the credit loop, the receive buffer's
free lists and the replay buffer with SymbiYosys. Each harness in
``dv/formal/`` wraps the unchanged RTL of its units at reduced sizes, set
through the units' parameters, and drives their inputs with free values under
a few assumptions. The target prints the method, depth and time of every task
and fails when a check fails, ends undecided or passes its time limit, and
when a task cannot be started. The tasks run two at a time.

Credit loop
~~~~~~~~~~~

The harness joins the credit tracker of one side to the credit return unit and
the pool occupancy unit (``tbl_rxbuf_occ``) of the other, at 2 VCs, 6-bit
counters and 4-bit deltas. The receiver's pools hold 24 reserved slots per VC
and 40 shared slots, and the init flit advertises exactly these sizes. Between
the units the harness places:

* a sender that debits any (VC, pool) pair by 1 to 19 slots, at most twice a
  cycle, and only within the credits the tracker offers;
* a data path that delivers up to 8 slots of one pair in a beat, only slots
  that were sent, and two consumers that free any number of held slots in any
  cycle;
* a flit source that draws a data, idle, credit or sync flit at any cycle but
  the one after a draw, with the credit settings free to change;
* a channel that keeps the credit fields and sync values of up to 2 flits in
  order, and delivers or loses each of them.

The property is that, for every VC, the credits the tracker offers plus the
slots in flight plus the slots held never exceed the reserved pool, that the
same holds for the shared pool summed over the VCs, and that the occupancy
unit never reports an overflow. The sync rule of the tracker is part of the
loop, since the tracker checks each sync value against its outstanding count.

The harness also carries the invariants for k-induction: the tracker's
returned and outstanding counts add up to the slots sent, the freed count plus
the registered frees equals the slots freed, the reports in flight fit between
the tracker's returned count and the receiver's reported count, a sync value
in flight is never behind the tracker's returned count, the counts of the next
slot-0 fields and credit flit never exceed the pending counts, and the
occupancy unit's counts plus its input stages equal the slots held. These
invariants did not close the proof. K-induction at depth 1 did not finish
within 4 minutes with yices or 7 minutes with bitwuzla, nor within 10 minutes
at one VC, and property directed reachability did not finish within 10
minutes, so ``make formal`` runs the loop as a bounded check, in which the
invariants are checked too. The eighth cycle of the bounded check did not
finish within 6 minutes, so the depth is 7 cycles. In 7 cycles the sender
takes the init flit and debits, slots arrive and are freed, and the frees
reach the receiver's counts, but no report reaches the channel. A freed slot
needs about 10 cycles to come back to the tracker, so the bound covers no
credit return, no loss and no sync, and it falls short of the round trip and
sync interval that the proof should cover. The return path is reached by the
covers and checked by the simulations.

Two covers show that the loop can recover. In the first, a sync flit returns
slots to a pair whose delta was lost. In the second, after a sync, the
tracker's outstanding count of a pair equals the slots that pair uses.

Free lists
~~~~~~~~~~

The harness drives one free list (``tbl_rxbuf_free``) of 32 rows with random
allocations while a row is free and random releases of held rows, and follows
one row chosen freely at reset. It asserts that the followed row is never
handed out while held, that a free row is either still unused or queued at
exactly one place, the place where it was released, and that the free count
plus the rows held is always the bank size. Since the followed row is any row,
no row is ever held twice or lost. The proof is unbounded. A cover reaches a
row handed out, released and handed out again while its release is still
being written.

Replay
~~~~~~

The harness drives the replay buffer (``tbl_replay``) at 4-bit sequence
numbers (32 flits) and 4-bit beats. The commit side stores the two beats of a
flit on consecutive cycles, starts a flit only while there is room and no
replay ran in the cycle before, and takes a replayed flit only when one is
offered. Acks, NAKs and the timer settings are free, and the link stays up
without a flush. The harness keeps a copy of every stored flit and asserts
that a flit on offer equals the copy stored under its sequence number, lies in
the window of unacked flits, and follows the flit taken before it in the same
pass by exactly one. A pass ends only when its last unacked flit has been
taken. The proof is unbounded. A cover reaches a flit taken again in a pass
that a NAK restarted.

Results
~~~~~~~

These are the tasks that ``make formal`` runs. A bounded check starts from
reset and covers every input sequence up to its depth in cycles. The times
come from one run of ``make formal`` on a shared 8-core machine under a load
average of about 25, which took 178 s in all. Each task has a time limit of
5 or 10 minutes.

=================  ========================================  =====================  ======================
Task               Sizes                                     Method                 Result
=================  ========================================  =====================  ======================
``credit_loop``    2 VCs, 6-bit counters, 4-bit deltas,      bounded, 7 cycles      pass, 178 s
``bmc``            a channel of 2 flits
``credit_loop``    as above                                  cover, 16 cycles       both reached, the last
``cover``                                                                           in cycle 12, 38 s
``rxbuf_free``     32 rows                                   k-induction, depth 2   pass, 21 s
``prove``
``rxbuf_free``     as above                                  cover, 12 cycles       reached in cycle 3, 3 s
``cover``
``replay``         6-bit sequence numbers, 4-bit beats       k-induction, depth 8   pass, 78 s
``prove``
``replay``         as above                                  cover, 24 cycles       reached in cycle 13, 3 s
``cover``
=================  ========================================  =====================  ======================

Left out
~~~~~~~~

* Link initialization and flush. ``lc_flush`` is held low and the init flit is
  taken once, so a peer reset under traffic is covered only by the top-level
  tests and the Murphi models.
* The packer, the consumers and the rest of the receive buffer. They are
  replaced by free inputs that keep to the units' contracts, and the VC caps
  are not modelled, because a cap only narrows what the sender may debit.
* Channel depth. Two flits in the channel stand for the 200 to 400 cycles of
  the real one.

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

The loop property spans both ends of a link, so no single bound checker can
hold it. In simulation it is checked through its parts:

=========================================  ============================================
Checked in the harness                     Assertion in simulation
=========================================  ============================================
returned plus outstanding equals the       ``a_debits_kept`` in the tracker checker
slots sent
offered credits plus outstanding count     ``a_reserved_offer`` and ``a_shared_offer`` in
fit the pool                               the tracker checker
freed plus registered frees equals the     ``a_frees_kept`` in the credit return checker
slots freed
every freed slot is reported or pending    ``a_reports_kept`` in the credit return
                                           checker
reported counts within the pending counts  ``a_field_0_count``, ``a_field_1_count`` and
                                           ``a_payload_count``
distinct slot-0 fields, one-hot picks      ``a_fields_distinct``, ``a_first_onehot``,
                                           ``a_second_onehot``, ``a_picks_differ``
occupancy counts plus the slots in the     ``a_occ_kept`` and ``a_shared_kept`` in the
input stages equal the slots held          occupancy checker
free count plus rows held is the bank      ``a_bank_rows_conserved`` in the receive
size                                       buffer checker
no held row handed out again               ``a_alloc_free_row`` in the receive buffer
                                           checker
flit on offer equals its stored copy       ``a_replay_copy`` in the replay checker
                                           (a 32-bit fold of each beat)
flit on offer inside the unacked window    ``a_replay_in_window`` in the replay checker
flits of a pass taken in sequence order    ``a_replay_in_order`` in the replay checker
=========================================  ============================================

The receiver's overflow flag feeds ``CNT_PROTOCOL``, which the isolation tests
require to stay at zero. It is not asserted in the receive buffer checker,
because the unit test drives the buffer past its pools on purpose.

Isolation and weighted sharing
------------------------------

These top-level tests check that a stalled consumer holds back only its own
traffic and that saturated ports of one class share the link by their port
weights. Each test programs its registers on both instances after the link is
up and prints them before any traffic starts. The testbench counts the bytes of
every port as 64 bytes for each W or R beat taken, so these tests use
full-width beats only. The slots of each VC are the slots that the receive
buffer fed by it frees (the slot monitor's ``freed`` counts). Receive-buffer
occupancy comes from the slot monitor bound into ``tbl_link`` (``peak_vc``,
``vc_occ`` and ``peak_shared``), and ``CNT_PROTOCOL`` must stay at zero
throughout.

A VC holds at most its cap in the shared pool plus its 64 reserved slots, so a
``peak_vc`` above ``VC_CAP + 64`` or a ``peak_shared`` above 7,552 fails every
test in this group. Data, order, responses and the final memory contents are
checked against the reference model once the stall is released, as in use
case 1. A share below its target is printed as ``MISS`` and fails the test.

Caps are chosen per test, because one cap cannot serve both a single busy VC
and isolation (see the closing remark of the first review in Design review).
Four testbench controls serve these tests: the HBM model can hold the B and R
responses of chosen classes, a requester model can start every INCR burst at a
multiple of its own size, it can keep its random requests off one class (an ID
drawn on that class moves to one of the other three, the same one for every
request of that ID), and it can restart its request stream from a seed. After a
restart the ready draws of its B and R channels come from a generator of their
own, and each line search makes all four of its draws, so that the stream gives
the same requests whatever the timing of the responses. You run the tests like
the other top-level tests, for example with
``dv/run_tests.py --only 'uc3|uc4|pool_|class_stall'``.

.. list-table::
   :header-rows: 1
   :widths: 20 8 30 42

   * - Test
     - L
     - Registers (both instances)
     - Scenario and pass condition
   * - ``uc3_rready_l200``, ``uc3_rready_l400``
     - 200, 400
     - reset values: ``VC_CAP`` 7,552, ``CLASS_LIMIT`` 256, weights 1
     - Port 0 of instance 0 holds ``RREADY`` low while the other seven ports
       run random 64 to 256 B reads and writes. It must run out of read tags
       (``ARREADY`` low for at least half the window). Each other port must
       move at least 95% of its fair share in 60,000 cycles.
   * - ``uc3_hbm_stall_l200``, ``uc3_hbm_stall_l400``
     - 200, 400
     - ``VC_CAP`` 2,048 on every VC, ``CLASS_LIMIT`` 64 on every class
     - Port p of instance 0 sends class p. Port 0 streams 256 B writes, and
       ports 1 to 3 run random reads and writes. HBM 1 holds every response of
       class 0 until VC 0 has filled to its cap. Ports 1 to 3 (VCs 1 to 3 and
       5 to 7) must each move at least 95% of their fair share in 60,000
       cycles.
   * - ``uc4_weights_writes``, ``uc4_weights_writes_l200``
     - 400, 200
     - ``PORT_WEIGHT`` 0x04020101
     - The four ports of instance 0 send saturated 256 B aligned full writes
       on class 0. Each port's share of the W bytes in 100,000 cycles must be
       within 3% of its weighted share. The cycles in which each port was
       held back are printed, to show that every port was saturated.
   * - ``uc4_weights_reads``, ``uc4_weights_reads_l200``
     - 400, 200
     - ``PORT_WEIGHT`` 0x04020101
     - The same with 256 B aligned reads and their R bytes, reported against
       the same target.
   * - ``uc4_weights_reads_mixed``
     - 200
     - ``PORT_WEIGHT`` 0x04020101 on instance 0, 0x01010204 on instance 1
     - The reads of ``uc4_weights_reads`` with the responder's own weights
       at 4:2:1:1. A read request carries its requester's weight, so the
       shares must still follow 1:1:2:4.
   * - ``weight_vcs_at_peer_l100``
     - 100
     - ``VC_WEIGHT_LO`` 0x20100804
     - Port p of instance 0 sends saturated 256 B aligned full INCR writes
       of one ID on class p, and HBM 1 takes every beat at once and answers
       within 20 cycles. After 3,000 cycles, the write data that HBM 1 takes
       from each source port (by AXI ID) over 10,000 cycles must be within 3%
       of the port's weighted max-min share, a port carrying at most one
       64 B beat a cycle (6.67, 13.33, 26.67 and 53.33%).
   * - ``class_stall_isolation``
     - 200
     - ``VC_CAP`` 1,024 on VC 0, ``CLASS_LIMIT`` 4 on class 0
     - Port 0 of instance 0 streams 64 B reads on class 0, and the other
       seven ports run random 64 to 256 B reads and writes on classes 1 to 3.
       HBM 1 holds every response of class 0 until port 0 has at least 249
       class 0 reads that are taken and not at HBM 1, so that its read list
       leaves fewer than eight entries free (design-review case Q2). The
       seven other ports and VCs 1 to 3 and 5 to 7 into both instances must
       each keep at least 95% of their fair share in 60,000 cycles, and VC 0
       must stay within its cap. Unlike the other tests of this group, a share
       below target fails the test, and so do two fair-share runs more than
       one point apart.
   * - ``class_stall_staging``
     - 200
     - reset values: ``CLASS_LIMIT`` 256
     - HBM 1 never answers class 0. Port 0 reads 256 B on class 0, and ports 1
       to 3 run random reads and writes on classes 1 to 3. Once the class 0
       reads held at HBM 1 stop growing, each of ports 1 to 3 must complete
       reads and writes within 10,000 cycles (design-review case C8).
   * - ``pool_empty_at_cap``
     - 200
     - ``VC_CAP`` 7,497 on VC 0 and 55 on VC 1, 7,552 elsewhere,
       ``CLASS_LIMIT`` 16, 16, 64 and 64
     - HBM 1 holds classes 0 and 1. Port 0 streams 256 B writes (17 slots) on
       class 0 and port 1 64 B writes (5 slots) on class 1 until both VCs sit
       at their caps and the shared pool peaks at exactly 7,552. Reads would
       not do for VC 1, because the inbound bridge takes every read request
       out of the receive buffer into its read queues. Ports 2 and 3
       then run random traffic on classes 2 and 3 and must complete
       transactions within 10,000 cycles through their reserved pools.
   * - ``pool_contention``
     - 200
     - ``VC_CAP`` 4,096 on VCs 0 and 1, 7,552 elsewhere
     - Ports 0 and 1 of instance 0 send up to 150 aligned 256 B full writes
       each on class 0, and ports 2 and 3 on class 1. HBM 1 takes nothing
       until the shared pool is within 34 slots of full, and then an address
       or beat in 3% of cycles for 8,000 cycles, so both VCs contend for every
       freed write. Both VCs must take shared-pool slots in that time, and the
       sender must leave payload slots empty for want of credit. New writes
       stop when the window ends.

The fair share of a port in use case 3 is the number of bytes it moves over
the same window from the same request streams with the stalled port (or class)
idle, or answered in ``class_stall_isolation``. The fair share of a VC is the
slots it carries in that run. A stall that holds only the stalled port's tags
and its VC's cap leaves the others as if that port were idle, so this is the
share the other ports and VCs must keep. Before each run every requester
restarts its stream from the same seed, so the runs with and without the stall
offer the same requests, and only their timing differs. The run without the
stall is made twice, and the fair share is the mean of the two. Each test
prints how far apart the two runs are for every share it checks, in points of
their mean, and the window is long enough only when every share of the two
runs agrees within one point. ``uc3_rready`` prints the shares of
the seven other ports and of all eight VCs in each direction, and
``uc3_hbm_stall`` those of ports 1 to 3 and of VCs 1 to 3 and 5 to 7. The
weighted share in use case 4
is the port's weight over the sum of the weights (1/8, 1/8, 1/4 and 1/2), and a
port meets the target when its share is within 3% of that value, relative to
it.

The two grants per cycle of the arbiter cannot be seen at the top level, so
``pool_contention`` shows only that both VCs were granted from a nearly empty
pool without an overflow. Two grants on one pool in one cycle are left to the
``tx_packer`` unit test.

Inbound write merging
---------------------

These tests cover the write responses of the inbound bridge and its merging of
writes into HBM bursts (design-review cases C3 and C4). They run with every
register at its reset value. Requesters stream 64-byte full writes on class 0,
where write ``i`` of a port goes to byte ``64i`` of its own range with ID
``i mod 8``.

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - Test
     - L
     - Scenario and pass condition
   * - ``merge_lone_write``
     - 400
     - Port 0 of instance 0 sends one write followed by nothing, and later
       one write followed only by reads of its port and class. Each B
       response must return within 2L plus the HBM model's largest latency
       plus 1,024 cycles of the write's W beat.
   * - ``merge_four_ports``
     - 200
     - Ports 0 to 3 of instance 0 write the same 64 addresses three times over,
       interleaved on class 0, so that the 256 B blocks of four sources meet
       at the peer's request VC and an address is rewritten while its earlier
       write is still in flight. Every B response is checked for order per
       ID, and the memory and a read of every address must hold the last
       write.
   * - ``merge_peer_reset``
     - 200
     - HBM 1 holds AWREADY low and keeps taking W beats while ports 0 to 3
       stream writes. Once a write address waits at HBM 1 and a beat has been
       taken ahead of it, instance 0 is reset. AWREADY is released after
       instance 1 has seen the peer reset. The same addresses are then written
       and read back in the new session, and every write's data is checked
       in the HBM model and by the reads. A beat left from the old session
       pairs with a new address and fails the HBM model's WLAST check and the
       data compare.

The specification gives no bound on the time to a B response, so
``merge_lone_write`` uses 1,024 cycles for the bridge. It gives the peer-reset
rule only for a burst whose address is valid at the HBM port. Whether a burst
whose W beat has been taken ahead of its address must complete is not stated,
and ``merge_peer_reset`` reports whether that case was reached.

Inbound bridge rates
--------------------

These tests measure how fast the inbound bridge of instance 1 serves the
requests of instance 0, and how long a read of a busy class can wait there.
They run at L = 200 with the HBM model taking an address or beat in every
cycle and returning read data without gaps. Requesters stream requests on
class 0, where request ``i`` of a port goes to byte ``i`` times the stride of
its own range with ID ``i mod 8``. Every byte and response is checked against
the reference model as in use case 1, and a missed target fails the test.

A flit carries 15 payload slots in two cycles. A read response is one header
slot and one data slot for each 16 bytes, so the return link carries at most
1.5 responses of 64 B a cycle. The tests print the read responses sent on the
return link per cycle and the R beats of each requesting port. One 512-bit
port takes one R beat a cycle, so a single port can fill at most 66.7%,
60.0% and 56.7% of the return link with 64, 128 and 256 B responses. The tests
print that ceiling next to their figure. A port also has only 256 read tags,
and each is held for a round trip of at least 2L plus the HBM latency, so one
port of 64 B reads fills at most about 40% of the return link at L = 200. The
single-port rows therefore cannot reach their target whatever the bridge does,
and the ``_four_ports`` rows measure the bridge itself.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Scenario and pass condition
   * - ``read_stream_64``, ``read_stream_128``, ``read_stream_256``
     - Port 0 of instance 0 streams 8,000, 4,000 or 2,000 reads of 64, 128 or
       256 B at consecutive addresses. The read responses must use at least
       90% of the flit capacity of the return link in the measurement window.
       The ``_four_ports`` rows run the same streams from ports 0 to 3.
   * - ``read_unmerged_one_port``
     - Port 0 of instance 0 streams 8,000 reads of 64 B, 256 B apart, so that
       no two share a 256-byte block (design-review case Q1). HBM 1 must take
       one burst for each read, and the read responses per cycle on the
       return link must reach at least 90% of the link's 1.5.
   * - ``write_four_ports_alternate``
     - Ports 0 to 3 of instance 0 each stream 3,000 full writes of 64 B. The
       link must carry writes of different ports one after another (the
       write headers that follow one of another port are counted and must
       not be zero), and the writes must use at least 90% of the flit
       capacity from instance 0.
   * - ``write_four_classes_mixed_l200``, ``_s2``, ``write_one_class_mixed_l200``
     - At L = 200, ports 0 to 3 of instance 0 each keep eight writes queued,
       INCR bursts of 128 or 256 B drawn at random (every strobe set), each
       at a 256-byte block of its own, so that nothing merges. Port p sends
       on class p (on class 0 in ``write_one_class_mixed_l200``). HBM 1 takes
       every beat at once and answers within 20 cycles. Over 30,000 cycles
       after 4,000, the writes must use at least 90% of the flit capacity
       from instance 0, and every write must complete with OKAY and its data.
   * - ``read_wait_bound``
     - ``VC_CAP`` 512 on VC 0 and ``CLASS_LIMIT`` 8 on class 0, and the HBM
       model answers every burst after 40 cycles, so that the class's
       transaction indices are freed one at a time. Ports 1 to 3 of instance 0
       stream 64 B full writes 256 B apart, so that each opens a burst of its
       own, faster than the class can issue them. After the ramp-up, port 0
       sends one 64 B read on class 0 (design-review case Q3). The read must
       end within 2,024 cycles of its AR, while the writes go on for eight
       times as long. Writes must be waiting in VC 0 of instance 1 when the
       read is sent, and HBM 1 must take writes of class 0 while it waits.

The specification gives no bound on the wait of a read, so ``read_wait_bound``
uses one built from the settings above. The read crosses the link twice (2L).
Its request VC can hold 115 writes ahead of it, (512 + 64) / 5 slots, and the
class issues them eight at a time, so they take 14 rounds of the HBM latency.
A fifteenth round is the read's own access. The 1,024 cycles allowed for the
bridge in ``merge_lone_write`` are added for the bridge's own queues and
turnarounds.

Switch-port build
-----------------

The switch-port testbench (``dv/tb/tb_switch.sv``) joins two ``tbl_switch_port``
instances through the same channel model as the endpoint, with a latency of 200
to 400 cycles in each direction. Each instance has a source and a sink model on
every one of its eight VC streams and the APB model. The slot monitor is bound
into both link instances, and the bound checkers of the link units are listed
in ``dv/tb/tb_switch.f``.

A source builds random messages of its VC's class: read and write requests on
VCs 0 to 3, read and write responses on VCs 4 to 7, with 4 to 16 data slots
(64 to 256 bytes) and partial writes with one or two strobe slots. Every header
field is defined and every slot of a message is set as the specification asks.
Slots above ``nslots`` carry random data. Each source and sink draws from a
random stream of its own, seeded from ``+seed``, its instance and its VC, so
that two seeds give different traffic on every VC. A source inserts random gaps between
beats and holds a beat until it is taken. A sink takes beats with random
backpressure, and you can hold its ready low on demand. It checks the framing
of every beat (``sop``, ``eop``, one to eight slots, full beats before the last)
and rebuilds each message.

The reference model keeps, for each sending instance and VC, the messages the
link has taken whole, in order. Every message a sink rebuilds must be the oldest
one still expected on the same VC from the peer, slot for slot. The pool bit of
the header (bit 5) is left out of the compare, because the sender writes the
pool it charged into it. At the end of a test every message taken must have
arrived. A reset lets the model lose the messages that either side took before
the reset, and those that the survivor took before it raised ``PEER_RESET``.
Messages taken after that must arrive, in order, in the new session.

While ``rst_n`` of an instance is low, the testbench checks on every cycle that
``sw_tx_ready``, ``sw_rx_valid``, ``pready`` and ``pcs_tx_valid`` are all low.
The testbench releases ``rst_n`` between clock edges. In ``sw_reset_first_cycle``
every source offers a message beat through the reset, and the APB read is set
up at the first rising edge after the release. Every beat must be taken, and
the read must complete with no wait state, by the second rising edge, which
ends the first full cycle out of reset. When one instance is reset alone, the
release is timed so that a beat 0 from the peer reaches it at the first rising
edge.

Tests
~~~~~

========================  ====================================================================
Test                      Scenario
========================  ====================================================================
``sw_uc1_l200``           random messages on all eight VCs of both instances at L = 200,
                          every message checked, flit capacity used and the slot breakdown
``sw_uc1_l400``           the same at L = 400
``sw_uc2_lossy_l200``     one flit in 1,000 corrupted, of every type, and bursts of 8 flits
                          dropped, with nothing lost, duplicated or reordered and the error
                          counters consistent with the faults injected, then a phase with
                          ``CREDIT_CFG`` at 0x00040002 so that a credit flit is corrupted
                          in each direction
``sw_uc3_ready_low``      VC 2 of instance 1 holds its ready low while the other VCs run at
                          saturation, with ``VC_CAP[2]`` of the sender set to 512
``sw_uc4_weights``        saturated VCs 0 to 3 with ``VC_WEIGHT_LO`` set to 1:1:2:4
``sw_uc5_credit``         saturation on all VCs in both directions
``sw_reset_alone``        register reset values, then each instance reset alone with no
                          traffic, with clean traffic after each reset
``sw_reset_midtraffic``   each instance reset in turn under traffic, the initial credit
                          exchange, then clean traffic
``sw_reset_first_cycle``  a beat on every stream, an APB read and a PCS beat in the first
                          cycle after reset, for both instances together and each alone
``sw_reset_first_cycle``  the same with 100 messages per VC between the resets, so that
``_m100``                 the peer reset falls at another point of the survivor's
                          receive streams
``sw_reset_open_msg``     every receive stream of instance 0 held on a beat inside a message
                          while instance 1 is reset, then released. The waiting beats must
                          stay valid and the open messages must arrive whole
========================  ====================================================================

Figures
~~~~~~~

The flit capacity used is the share of payload slots that the slot monitor
counts as new message slots, over a window that closes when the first source
has sent its messages. The other payload slots are printed by cause.

In ``sw_uc3_ready_low`` a first window runs the other seven VCs of instance 0
at saturation with every sink ready and the source of VC 2 idle. As in the
endpoint's use case 3, the fair share of a VC is the message slots it delivers
in that window. VC 2 then starts with its sink held, and each running VC must
deliver at least 95% of its fair share in a window of the same length. The
stalled VC's occupancy
(``peak_vc``) must not exceed its reserved pool plus its cap (576 slots), and
must reach the cap, or the test fails.

In ``sw_uc4_weights`` a VC's share is its part of the message slots delivered
on VCs 0 to 3 over a window of 100,000 cycles. It must be within 3% of its
weight's part (12.5%, 12.5%, 25% and 50%), relative to that part, as in the
endpoint's use case 4.

In ``sw_uc5_credit`` the standalone credit flits are counted against all flits
on the direction that carries them. The freed-slot-to-credit delay is measured
for each (VC, pool) pair: the cycle at which the receiver's ``freed`` count
reaches a value is matched to the cycle at which the sender's ``returned``
count reaches it. The largest delay is compared with 64 cycles plus the
latency. A freed count that is never returned after the traffic stops fails
the test.

====================================  =========  ==========================
Figure                                Target     Measured by
====================================  =========  ==========================
flit capacity used                    >= 90%     ``sw_uc1_l200``,
                                                 ``sw_uc1_l400``
lossy throughput                      >= 85%     ``sw_uc2_lossy_l200``
running VCs under one stalled VC      >= 95%     ``sw_uc3_ready_low``
                                      of fair
                                      share
each VC's share under 1:1:2:4         +-3% of    ``sw_uc4_weights``
                                      the share
standalone credit flits               <= 1%      ``sw_uc5_credit``
freed slot to credit at the sender    <= 64 + L  ``sw_uc5_credit``
====================================  =========  ==========================

A figure that misses its target is printed as ``MISS`` and fails the test, as
data, order, framing, reset and protocol checks do. You can change
the number of messages per VC with ``+msgs=N`` and the measured window with
``+window=N``.

Faults from the peer
~~~~~~~~~~~~~~~~~~~~

Some receive cases need a peer that sends what the design never sends. The
channel model makes them by rewriting flits of one direction in flight. It
holds beat 0 of a flit until beat 1 has passed, applies the rewrite to the
whole flit and computes its CRC again, so the receiver sees a good flit. Every
rewrite is off unless a test turns it on:

* A malformed message: the first header of a given VC and tag gets another
  data-slot count and partial bit, and one later slot of the message can be
  marked as a strobe slot. The slot count on the wire stays that of the message
  sent, so the flit stays within the credits.
* Other buffer sizes in the init flits, so that the sender's credits exceed
  the receiver's buffer.
* The pools of chosen VCs swapped in headers and in every credit field, delta,
  credit flit and sync flit alike. The sender then charges one pool while the
  receiver charges the other, and each side's credit counts stay consistent
  with its own view.

The fault tests use messages that the test builds, with a fixed shape per VC,
in place of the sources' random ones, and run at L = 20. A VC's expected share
is its weighted max-min share of the message slots that the peer took in the
window, as the share reference of `Weighted shares at random weights`_ divides
them, with each stream carrying at most what one beat a cycle gives (5 slots a
cycle for 10-slot messages). Where every stream can carry its weight's part,
that is the weight's part. A share must be within 3% of its expected share,
relative to it, as in ``sw_uc4_weights``, and a weight of 0 counts as 1. Each
line also gives the expected share at the full link. Unlike the figures above,
a miss fails these tests.

=================================  =================================================================
Test                               Scenario and checks
=================================  =================================================================
``sw_weight_zero_vc2``             VCs 0 to 3 kept full with 10-slot write requests,
                                   ``VC_WEIGHT_LO`` 0x01000101, slots counted at the peer over
                                   6,000 cycles after 2,000 of warm-up: 25% each
``sw_weight_zero_vc1``             the same with 0x01010001
``sw_weight_zero_vc6``             VCs 4 to 7 kept full with 10-slot read responses,
                                   ``VC_WEIGHT_HI`` 0x01000101: 25% each
``sw_weight_equal_17``             VCs 0 to 3 at weight 1 with 17-slot write requests, 40,000
                                   cycles: 25% each
``sw_weight_64``                   ``VC_WEIGHT_LO`` 0x40404040, 10-slot messages: 25% each
``sw_weight_100_200_50_25``        ``VC_WEIGHT_LO`` 0x1932C864, 10-slot messages: 26.67, 53.33,
                                   13.33 and 6.67%
``sw_weight_3_2``                  VCs 0 and 1 at 3 and 2, 10-slot messages, 20,000 cycles: 60 and
                                   40%
``sw_weight_255_3``                all eight VCs kept full with 10-slot messages, VC 0 at 255 and
                                   VCs 1 to 7 at 3, 10,000 cycles: VC 0 gets what its stream
                                   carries, and the others split the rest equally (66.67 and
                                   4.76% at the full link)
``sw_weight_255_3_17``             the same with 17-slot messages, which one stream carries at
                                   17/3 slots a cycle
``sw_weight_255_3_17_kept_full``   the weights of ``sw_weight_255_3``, the link brought up after
                                   they are written, all eight streams topped up to six waiting
                                   17-slot messages every cycle, L = 20, 60,000 cycles after 3,000:
                                   at least 90% of the flit capacity, and each share within 3% of
                                   its weighted max-min share (75.70 and 3.47% at 7.48 slots a cycle)
``sw_weight_62_kept_full_l100``    ``VC_WEIGHT_HI`` 0x0101013E (VC 4 at 62, the others at 1) written
                                   before the link comes up, L = 100. Every cycle VC 4's stream is
                                   topped up to six waiting 1-slot write responses, VC 0's to six
                                   11-slot write requests and VC 2's to six 4-slot write requests.
                                   Over 30,000 cycles after 3,000, at least 90% of the flit
                                   capacity, and each share within 3% of its weighted max-min share
                                   (VC 4 one slot a cycle, VCs 0 and 2 the rest equally)
``sw_weight_change``               the traffic of ``sw_weight_255_3`` for 12,000 cycles, then
                                   ``VC_WEIGHT_LO`` 0x01010101 and ``VC_WEIGHT_HI`` 0x80808080
                                   written under it. The window of 60,000 cycles opens 2L + 100
                                   cycles after the write: 0.194% for each of VCs 0 to 3 and
                                   24.81% for each of VCs 4 to 7
``sw_read_charge_s1``              weights at reset, VC 0 kept full with 1-slot read requests whose
                                   response sizes are drawn from 2 to 17 slots, VC 4 with 1-slot
                                   write responses, 10,000 cycles. The charge that the peer takes
                                   on each VC (slots, or a read request's response size) is divided
                                   as the slots are above, a stream giving one message a cycle, so
                                   VC 4 must get half of the charge or else one message a cycle
``sw_read_charge_s3``              the same on seed 3
``sw_weight_128_1_fill``           VC 0 at 128 and VC 1 at 1, 5-slot messages, 20,000 cycles. One
                                   stream fills at most two thirds of the link, so at least 90% of
                                   the flit capacity must be used
``sw_malformed_length``            a read response whose header asks for 6 data slots, with 2
                                   behind it and then the header of a good 5-slot message
``sw_malformed_strobe_extra``      a partial write request of 4 data slots with 2 strobe slots
``sw_malformed_strobe_full``       a full write request of 3 data slots with a strobe slot
``sw_malformed_strobe_short``      a partial write request of 10 data slots with 1 strobe slot
``sw_rx_overrun``                  instance 1 holds the ready of VCs 6 and 7 while instance 0 sends
                                   411 and 88 messages of 17 slots on them, charged to the shared
                                   pool at the receiver (8,483 slots against 8,192), then releases
                                   them
``sw_restart_flush``               instance 0 sends 9- to 17-slot messages at half the link rate to
                                   sinks that are always ready, and ``LINK_CTRL`` bit 0 is written on
                                   a random instance every 800 to 1,600 cycles, with ``INIT_QUIET``
                                   at 128
``sw_cap_lowered``                 VC 2 of instance 1 stops while instance 0 sends 60 messages of 17
                                   slots on it, then ``VC_CAP[2]`` of instance 0 is set to 100
=================================  =================================================================

The window of ``sw_weight_change`` opens after 2L + 100 cycles so that it
holds no message granted under the old weights, and it is not shorter because
a weight-1 VC gets 1/516 of the slots there. That is about 873 slots in 60,000
cycles at the full link, and its 3% allowance of about 26 slots is less than
three messages. In ``sw_weight_255_3`` and ``sw_read_charge`` the allowance of
the smallest share is over ten messages in 10,000 cycles. The seeds of
``sw_read_charge`` draw the response sizes.

Each malformed case is followed at once by a good 5-slot message on the same
VC. The receiver must count ``CNT_PROTOCOL`` = 1, deliver the good message
alone, and free the malformed message's slots, so that the next sync flit
reports every slot sent on every (VC, pool) pair as freed.

In ``sw_rx_overrun`` every message delivered must be one that was sent, in
order and whole. The receive buffer and the two held streams keep at most
8,192 + 2 x 40 = 8,272 slots, so at least 13 messages of 17 slots cannot fit,
and at most the 55 messages past the shared pool (444 of 17 slots fit its
7,552) may be dropped.
``CNT_PROTOCOL`` must count every dropped message and at most the 55.

In ``sw_restart_flush`` the sinks check the framing of every beat, the
messages each side took before its flush may be lost, and every later one must
arrive in order. In ``sw_cap_lowered`` no slot of VC 2 may be sent while the
peer holds VC 2's messages, and after the release every shared grant on VC 2
must keep the sender's shared slots in use within the cap of 100. Every test
fails on any bound assertion.

Weighted shares at random weights
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sw_share_random`` draws its stimulus once from its seed. Four to eight VCs
of instance 0 are busy, each with a weight of 1 to 255 and one message length
of 1 to 17 slots (write requests of 2 to 17 slots on request VCs, write
responses of 1 slot or read responses of 2 to 17 on response VCs). Most
sources are kept full. The one or two heaviest are paced at 20 to 80% of their
weighted part of the link, so they offer less than their share and must leave
the rest to the others. The test prints every drawn value before traffic starts.

The expected shares come from a transaction-level reference in
``dv/tb/tbl_tb_share_ref.sv``. It divides a capacity by weighted max-min
fairness (a weight of 0 counts as 1) among sources that each carry at most a
limit. A source's limit is its pace, or else what its stream carries at one
beat per cycle (``n / ceil(n / 8)`` slots per cycle for ``n``-slot messages),
and the link carries 7.5 payload slots per cycle. The model self-test
``tb_models`` checks the reference against cases worked by hand.

The window is the 100,000 cycles of use case 4 and opens 4L + 1,000 cycles
after the sources start. The capacity divided is what the link carried in the
window, so the share check does not depend on the link's use. Each VC's share
of the message slots must be within 3% of its fair share, relative to that
share, as in the tests above. Where the sources offer at least the link's 7.5
slots per cycle, at least 90% of the flit capacity must be used (use case 1).
The reference assumes that the arbiter's two grants per cycle are enough, so
the test fails if the drawn sources need more than two messages per cycle at
their fair shares.

The seeds are 1 to 6 in order. Seed 36 is added because it draws three
weights above 200, which seeds 1 to 6 draw only once. The stimulus that each
seed draws is:

=========================  ===  ====  =======  =======  ===========================
Test                       L    VCs   Weights  Lengths  Paced VCs (weight, slots per
                                                        cycle)
=========================  ===  ====  =======  =======  ===========================
``sw_share_random_s1``     200  6     1-224    3-17     VC 3 (224, 1.748)
``sw_share_random_s2``     200  8     4-110    5-16     VC 4 (110, 1.634)
``sw_share_random_s3``     200  8     3-127    2-16     VC 6 (127, 0.880)
``sw_share_random_s4``     400  5     1-62     1-17     VC 4 (62, 0.570), VC 1 (13,
                                                        0.383)
``sw_share_random_s5``     200  8     1-106    2-15     VC 0 (106, 1.306), VC 1 (81,
                                                        0.599)
``sw_share_random_s6``     300  6     2-55     7-16     VC 3 (49, 2.112), VC 0 (55,
                                                        0.646)
``sw_share_random_s36``    200  8     6-248    1-14     VC 3 (248, 1.232)
=========================  ===  ====  =======  =======  ===========================

Link fill beside short messages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests fix a stimulus of the same kind by hand, measure 30,000 cycles
after 4,000, and check at least 90% of the flit capacity and every share
within 3% of its weighted max-min share, with the messages checked in order
and whole.

==========================  ======================================================
Test                        Stimulus
==========================  ======================================================
``sw_fill_short_w62_l400``  the draw of ``sw_share_random_s4`` fixed: L = 400,
                            ``VC_WEIGHT_LO`` 0x01010D01, ``VC_WEIGHT_HI``
                            0x0102013E, VC 4 one-slot write responses paced at 0.57
                            a cycle with at most four waiting, VC 1 17-slot write
                            requests paced at 0.383 slots a cycle, VCs 0, 6 and 2
                            with 11-, 9- and 4-slot messages kept full
``sw_fill_short_w62_l100``  L = 100, weights at reset except VC 4 at 62, VC 4 as
                            above, VCs 0 and 2 with 11- and 4-slot write requests
                            kept full
``sw_share_paced_223``      L = 200, VC weights 17, 1, 63, 1, 38, 4, 2, 223,
                            messages of 10, 12, 3, 5, 12, 16, 11 and 1 slots, VC 7
                            paced at 0.25 and VC 2 at 0.514 slots a cycle, the
                            others kept full
==========================  ======================================================

The endpoint has tests of the same kind. ``four_class_writes_l100`` runs two
endpoints at L = 100 with ports 0 to 3 of instance 0 each keeping eight 256-byte
writes queued, port p on class p, and HBM 1 taking every beat at once. It
checks at least 90% of the flit capacity from 0 to 1, the memory contents and
every B response. ``four_class_writes_w4_8_16_32_l100`` does the same with
``VC_WEIGHT_LO`` 0x20100804 and checks each VC's share within 3% of its
weight's. ``weight_port_paced_62`` keeps VC 0 alone busy, with ``PORT_WEIGHT``
0x0101013E: port 0 sends 16-byte reads paced at 0.57 a cycle, ports 1 to 3
keep 17-, 11- and 4-slot writes queued, and it checks at least 90% of the flit
capacity and each port's share of the charge within 3% of its weighted
max-min share. ``weight_port_paced_62_full`` writes full 64-byte beats
(17-, 9- and 5-slot messages).

Corners of re-timed units
-------------------------

Units that were re-timed for layout keep their ports cycle for cycle, and
these tests aim at the corners where a missed hazard of a changed pipeline
would show. Each uses the scoreboard and reference model of the top-level
testbench, and each fails if its corner is never reached.

==============================  ================================================================
Test                            Stimulus and required corner
==============================  ================================================================
``rsp_ready_patterns_l20``,     reads and writes of every burst length to 64 IDs while every
``_l200``                       port's ``RREADY`` and ``BREADY`` run high, stall for 1, 2 and
                                3 to 64 cycles, toggle every cycle and go random; stalls of
                                each length on R and B
``rxbuf_tail_rows_l20``,        ``VC_CAP`` of 0, 24, 200 and 7,552 and messages of 1 to 19
``_mixed_l200``                 slots, with the far memory stopped twice; messages that end
                                one slot into a row, long messages starting late in a row,
                                back-to-back messages of different VCs that both end in part
                                rows, and each VC's peak within its reservation and cap
``rowram_all_sources_l20``      random traffic on all eight ports; full flits and flits that
                                carry messages of three or more VCs
``trk_out_of_order_l20``,       four IDs per port on changing classes with memory latency of 1
``_l200``                       to 1,000 cycles; responses that overtake older requests of
                                other IDs
==============================  ================================================================

In the inbound bridge's unit test, ``axi_in_held_rows`` holds the link's take
of the response source low for 1 to 9 cycles while rows are offered, over
single reads, groups of reads that end in a part row and every class in turn,
and checks that a held row stays offered and unchanged, header marks
included. It requires at least 200 held cycles and ten of each kind of hold.
It passes on the response unit before and after its re-timing.

Test runs in CI
---------------

``.ci/run`` runs ``make lint``, ``make elab``, ``make test``, ``make coverage``,
``make formal`` and ``make mutants`` in that order and prints the wall time and
the CPU time of each step. CI gives the whole run two hours on a 2-core
machine, so the six steps must stay within about 9,000 CPU seconds, which
leaves room for scheduling losses.

``make test`` runs one process per CPU. The runner starts first the task that
heads the longest chain of estimated times, so the endpoint testbench's model
generation starts at once and its longest tests start as soon as its build is
done, while the other CPU runs the house simulator's tests and the smaller
builds. The estimates are the times of the last run, kept in ``times.json`` in
the build folder. On a clean clone they are 300 s for each build step and a
third of the wall limit for each test.

CPU time by step
~~~~~~~~~~~~~~~~

The table gives the CPU seconds (user and system) of each step, each measured
once on the shared 8-core machine. The ``make test`` figure before the change
is from a clean clone at a load of 2 to 4. Every other figure was measured at a
load of 20 to 48, which can inflate CPU time by up to 40%.

=============  =================  ===========  ===========
Step           Measured by        Before       After
=============  =================  ===========  ===========
lint           ``make lint``      31           31
elab           ``make elab``      5            5
test           ``make test``      17,937       6,752
coverage       ``make coverage``  6            6
formal         ``make formal``    168          168
mutants        ``make mutants``   1,278        1,278
total                             19,425       8,240
=============  =================  ===========  ===========

The steps other than ``make test`` were not changed. ``make lint``,
``make elab``, ``make formal`` and ``make mutants`` were each run once, and
their figures stand for both columns. ``make coverage`` took 6 s of wall time
before the change, which stands in for both columns. After the change it was
not timed again.

The figure of ``make test`` after the change is that of one run of
``.ci/run`` on a clean clone at a load of 3.6 at its start, with 180 test runs
(1,117 s of wall time on 8 cores, while a synthesis and two layouts ran
beside it).

At the sum of about 8,200 CPU seconds, a 2-core machine needs about
4,100 s of wall time without scheduling losses, which fits in the two hours
and within the 9,000 CPU seconds. The run was not timed on 2 cores. The long Verilator tests of the endpoint
testbench (the four ``uc3`` tests at about 410 s each, the five ``uc4`` tests
at 215 to 240 s and ``class_stall_isolation`` at 434 s) and ``make mutants``
are what is left.

The last ``.ci/run``, on a clean clone with 202 test runs, took about 10,400
CPU seconds (``make test`` 8,744, ``make mutants`` 1,539) at a load of 8 to
17, with unit layouts running beside it. That is above the 9,000 CPU seconds
of the budget. How much of it the load added was not measured.

Compiler optimization
~~~~~~~~~~~~~~~~~~~~~

Verilator writes the design as a few functions of up to 20,000 statements
each, and the endpoint model holds about 100 MB of such code. On one endpoint
file of 3.1 MB, holding one function, gcc spent 27 of its 53 seconds at
``-Os`` in alias queries. With the queries capped as above the file compiled
in 28 seconds, and its code stayed the same size (76.9 against 77.1 kB). At
``-O1`` it compiled in 32 seconds, or 20 with the cap, and its code grew to
179 kB. Each of these single-file compiles read the headers as text, which
adds about 10 seconds.

The larger code of ``-O1`` did not slow the models down. Run side by side on
the same machine, ``uc1_random_l200`` took 35.2 and 36.7 CPU seconds on the
``-O1`` endpoint model against 38.3 and 38.5 on the ``-Os`` model, and 33.3 on
the capped ``-O1`` model against 35.2. Every line that the test prints was the
same on each model, apart from the run times. At ``-O0`` the models compile in
less time but run 2 to 15 times slower. The table gives CPU seconds, each from
one run.

===========================  ======  ======  ======  ========
CPU seconds                  -Os     -O1     -O1     -O0
                                             capped
===========================  ======  ======  ======  ========
``tb_endpoint`` compile      4,182   1,838   1,517
``tb_switch`` compile        1,608   599     491     396
14 unit testbench compiles   2,730           1,579   963
``uc1_random_l200``          36.2    38.7    32.1
``uc4_weights_reads``        221     259
``uc3_rready_l200``          411     489
``sw_uc2_lossy_l200``        9.8     7.5     6.0     52.8
``sw_weight_64``             18.8    18.7    14.4    over 133
``sw_uc4_weights``           48.4    44.1    37.8
30 unit tests, Verilator     136             125     786
===========================  ======  ======  ======  ========

The ``-Os`` column is from the ``make test`` before the change, at a load of 2
to 4. The other columns were measured at a load of 25 to 48. The capped
``-O1`` figures of the switch and unit testbenches are from the one full
``make test`` after the change, and the rest from builds and tests run alone.
The ``uc3`` and ``uc4`` runs on the ``-O1`` model took 17 to 19% more than the
``-Os`` figures, but at that far higher load, and they were not repeated side
by side. The ``-O0`` run of ``sw_weight_64`` was stopped after 133 CPU
seconds.

Dropped house-simulator runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The house simulator runs every unit test, among them the tests of
``tb_credit``, ``tb_rxbuf``, ``tb_rx_frame`` and ``tb_replay``, which run the
concurrent assertions that restate the formal properties. Of the top-level
tests it runs ``fixed_burst`` and ``pool_empty_at_cap`` on the endpoint
testbench and ``sw_uc1_l200`` and ``sw_reset_first_cycle`` on the switch
testbench. ``fixed_burst`` runs seed 2 there, which no Verilator row runs.

The house-simulator runs of the top-level tests below took over 100 s each, and
were taken off the test list. Each of these tests still runs in Verilator with
the same bound checkers and assertions, and its Verilator row is unchanged. The
times are from the ``make test`` before the change.

==========================  ==========  ===========
Test                        Wall (s)    CPU (s)
==========================  ==========  ===========
``class_stall_isolation``   1,417       1,296
``reset_midflit``           358         326
``uc2_lossy_l200``          258         234
``uc1_random_l200``         248         208
``reset_first_cycle``       238         210
``lossy_timeout``           145         187
==========================  ==========  ===========

Together they took 2,461 CPU seconds. ``class_stall_isolation`` is a listed
known failure.

The house-simulator rows of the ``axi_out`` unit tests have a wall limit of
900 s. ``axi_out`` took 300 CPU seconds in 254 s of wall time on 8 cores,
against a limit of 300 s, and on 2 cores its threads share the CPUs with
another test. In the one full run after the change, ``axi_out_weights``
reached the old limit at a load of 48.

