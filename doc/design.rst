Microarchitecture
=================

This page describes how the block is built inside: the units, their pipelines
and storage, and the interfaces between them. What is seen at the ports is
specified in ``interface.rst``. Every unit runs on ``clk`` and is reset by
``rst_n``. The shared widths, field positions and reset values are the
localparams of ``rtl/include/tbl_defs.vh`` and ``rtl/include/tbl_regs.vh``.

Units
-----

=========================  ==============================================================
Module                     Contents
=========================  ==============================================================
``tbl_link``               the link layer shared by both builds
``tbl_tx_packer``          source queues (``tbl_tx_srcq``), row store (``tbl_tx_rowram``),
                           arbiter (``tbl_tx_arb``, its pick in ``tbl_tx_arb_pick``) and
                           slot aligner (``tbl_tx_align``)
``tbl_tx_commit``          flit choice, slot 0, CRC pipeline, PCS output
``tbl_replay``             512-flit replay buffer, acks, NAK, timeout, go-back-N
``tbl_rx_check``           start-of-flit alignment, CRC check, slot 0 decode, sequence
``tbl_rx_unpack``          slot VCs and message boundaries across flits
``tbl_rxbuf``              per-VC row lists in four banks (``tbl_rxbuf_msg``,
                           ``tbl_rxbuf_gather``, ``tbl_rxbuf_wq``, ``tbl_rxbuf_list``,
                           ``tbl_rxbuf_bank`` with ``tbl_rxbuf_free``,
                           ``tbl_rxbuf_rsp``, ``tbl_rxbuf_occ``)
``tbl_credit_ret``         freed and reported counts, batching, credit and sync flits
``tbl_credit_trk``         consumed and returned counts at the sender
``tbl_link_ctrl``          initialization, quiet period, epochs, peer reset
``tbl_axi_out``            four AXI subordinate ports (``tbl_axi_out_port`` and its
                           splitters and trackers) and the response consumer
                           (``tbl_axi_out_rsp``)
``tbl_axi_in``             HBM manager: fetch, parse and merge, burst images, issue,
                           transaction table, response staging
``tbl_apb_regs``           register file, counters and interrupts
``tbl_sw_egress``          switch build: one per VC, rows to message beats
``tbl_ram_sp``             single-port RAM wrapper over the ASAP7 fakeram macros
``tbl_ram_2p``             two-port RAM wrapper over the ASAP7 register file macros
``tbl_crc32_step``         CRC-32 of one beat, each bit a parity over a constant mask
=========================  ==============================================================

The credit tracker, the credit return unit, the pool occupancy unit, the free
lists and the replay buffer take their sizes as parameters, whose defaults
come from the shared definitions in ``rtl/include/tbl_defs.vh``. Only the
formal harnesses set other values:

======================  ===========================================================
Unit                    Parameters
======================  ===========================================================
``tbl_credit_trk``      ``NUM_VC``, ``CNT_W``, ``DELTA_W``
``tbl_credit_ret``      ``NCONS``, ``NUM_VC``, ``CNT_W``, ``DELTA_W``
``tbl_rxbuf_occ``       ``NCONS``, ``NUM_VC``, ``CNT_W``, ``RES_SLOTS``, ``SHARED_SLOTS``
``tbl_rxbuf_free``      ``DEPTH``
``tbl_replay``          ``SEQ_W``, ``BEAT_W``
======================  ===========================================================

The VC fields of the ports stay 3 bits wide, and a unit built for fewer VCs
reads only their low bits.

Transmit path
-------------

A bridge writes each message into its source queue as rows of eight slots. The
first row starts with the header, every row but the last is full, and the last
row is marked. The endpoint has 20 sources: source 4p+c is AXI port p in class c
on request VC c, and sources 16 to 19 carry the inbound bridge's responses on
VCs 4 to 7. The switch build has one source per VC.

Each source owns 16 row slots in a row store of eight single-port banks
(``TBL_SQ_ROWS``, ``TBL_SQ_BANKS``). Slot s of source q is placed in bank
(s + q) mod 8, so the two consecutive rows of a source that the aligner reads in
one cycle are always in different banks. An accepted row first enters a stage
of four rows in flops, in the entry of its slot modulo four, and is written to
its bank in a cycle in which no fetch reads that bank. The depth of a source
queue must therefore be a multiple of four. Each source offers the two oldest
rows of its stage that are not yet stored. They lie in consecutive banks, one
of even and one of odd parity. Each bank takes one staged row per cycle,
chosen round robin over the sources, so the row store can take both rows of a
source in one cycle, in either order. A stage that fell behind while the fetch
held its banks then catches up at up to two rows per cycle, while the source
adds at most one. A source is ready while its slots and its stage have room
for one more row.

A take only marks the row's stage entry as stored. In the next cycle the
stored rows at the head of the stage leave it, at most two, and a stored row
behind a row that is not yet stored stays until that row is stored too. Rows
thus leave the stage in slot order, and the fetch never sees a gap. A message
becomes eligible once its last row has left the stage, so two messages of one
source can become eligible in the same cycle. Only the descriptors, the slot
kinds and the pointers stay in flops. The descriptor is registered as the
last row arrives and written a cycle later, no later than it can be counted,
so the descriptor write waits neither for the bank choice nor on the source's
header decode.

The takes of the row store and the fetches of the aligner settle late in the
cycle. The stage count, its pointers, the descriptor count and ready
therefore follow the stored marks, which are registers, and the takes reach
only the marks. The fetch pointers are selected by the number of rows
fetched from values formed in registers, and the row count takes the fetched
rows a cycle late, so a freed slot counts toward ready one cycle after its
fetch.

The arbiter works from registered credit levels. For the message each source
offers in the next cycle it keeps one bit per pool and cap that says whether
the pool still covers the message after k more grants of 19 slots, taken from
the tracker's view minus the grants it has not seen yet. The source queues pop
their descriptors one cycle after the grant, from the registered grants, so
the offer depends on whether the source is granted now. The levels are
therefore registered for both offers, and the pick selects between them by the
source's own last grant. The grants still in flight on each pool and cap are
kept as thermometer bits, and the levels are monotone, so the level at that
count is an AND-OR of the registers.

Up to two messages are granted per cycle, and both debit the tracker in the
grant cycle. The sources are ordered by service counters (below): by the
counter of their VC, between the ports of one VC by the counter of their port,
and on equal counters by source number. The first grant goes to the first
source in that order that can take a grant. The second goes to the first source
after it that can take a second grant and whose counters are near the lowest
of the sources that could take a first grant in the last cycle, that is less
than 32 slots of service above them at that VC's or port's weight. The two
grants of a cycle are then two messages from the front of the order, and a VC
whose weight is low does not ride along with one whose weight is high. A
source that only writes its next message is not a reference, because it keeps
its low counter (below) and no other source would be near it.

The second grant may also go to the first such source, near or not, when every
source ahead of it that can take a grant offers a message of one row and holds
no other whole message. The first pick then has nothing more to send, so the
second is the grant that an arbiter of one grant per cycle would make next.
This keeps the link full beside a high-weight VC of one-slot messages, which
would otherwise take the only grant of many cycles. A first pick of several
rows keeps this grant back, because its next message may be whole a cycle
later and would then find the grant room taken. While the aligner holds at
most one granted row that it has not fetched, the second grant may go to any
source after the first, so that a source that cannot fill the link alone (one
grant a cycle, one row a cycle into its queue) leaves the rest of the flit to
the others. Such grants are charged like any other. The charge of a read
request therefore places reads in the order by their response size but does
not cap them while the link has room, for example beside a VC of one-slot
messages.

A second grant on one pool needs room for both at their largest size, and a
source that can take a second grant can also take a first. The order is kept
in registers, one bit for each pair of VCs and each pair of ports of one VC,
so each pick is an AND-OR of the credit bits and registered bits. The grant
registers gather the source, size, rows, VC and pool behind each pick, and
each grant's charge is also registered on its VC's own bits for the counters.
The pick lives in ``tbl_tx_arb_pick``.

Each VC has a service counter, and so has each source of a request VC in the
endpoint, for its port within the VC. A grant adds its charge times the
inverse weight to the counter of its VC and to that of its port. The charge
is the message's slots, and for a read request its response size (one slot
plus its response data). The counters are deficits normalized by weight with
the sign reversed: a source that has had less than its weighted share of the
charge has the lower counter and comes first, so the sources share the link
in proportion to their weights.

====================  ==============================================================
Quantity              Value
====================  ==============================================================
inverse weight        round(32768 / w), a weight of 0 taken as 1 (32768 at weight 1)
counter width         26 bits, compared by the sign of their difference
level bound           2,097,152 (64 slots of service at weight 1) either side of the
                      service level
near span             32 slots of service at the weight of the lowest counter that
                      could take a first grant in the last cycle
weight in force       two cycles after ``cfg_vc_weight`` or ``cfg_port_weight``
                      changes
order lag             a grant shows in the order two cycles after it is made, a hold
                      or lift three cycles after it
====================  ==============================================================

The service level of a group (the VCs, or the ports of one VC) is the largest
counter that has been granted. In each cycle a counter below the level is
lifted to the level when its source is idle or its weight has just changed, so
a source that was idle, stalled or served at its old weight does not bank
service. Every other counter is held within the level bound on either side of
the level, which keeps all counters of a group well within half the counter
range. A source is backlogged, and is not lifted, while it offers a whole
message or is writing one. A VC whose stream cannot carry its weight share
therefore stays below the level while it writes its next message and is served
as soon as that message is whole, and the others share the rest of the link by
their weights. At the VC level a whole message that its VC's credit has not
covered since the last cycle does not count, so a VC stalled by its consumer is
lifted with the idle ones, unless its own cap still covers it. A VC that waits
only for the shared pool's total keeps its place. Grants made before a new
weight is in force are charged at the old weight. The order and near bits are
formed from each counter with its grants added but before it is held or lifted,
which keeps the level compare off their path. Each product of charge and
inverse weight is taken as two multiples of the inverse weight, one per octal
digit of the charge, from the odd multiples that are registered with the
inverse weights. The two multiples are not summed ahead of these compares, so
each compare takes a single carry, which is formed by a parallel prefix. The
next counter is summed from the counter and from the level while the level
compare is made, and the compare only selects between them. Because of the
order lag, a source that reaches the front may take one more grant than its
counter allows, which is charged and so evens out. A flush clears every
counter.

The aligner fetches up to three granted rows per cycle in grant order, each from
its own bank. Rows of one source lie in consecutive banks, so only a row of
another source can share a bank with an earlier row of the same fetch, and that
row is then read in the next fetch. Each source queue shows the slots and kinds
of its three oldest rows for this. Three rows are needed because half of the
messages of mixed reads and writes are one slot long and fill a row of their
own. With 64 to 256 B reads and writes in both directions a row then carries
about four slots, and two rows per cycle would barely cover the 7.5 slots per
cycle of the link.

The bank outputs are read in the cycle after the fetch, and the pool bit is
written into each header as the rows leave the banks. When the pack stage
cannot take the rows, the aligner copies them into its own flops in that cycle
and reads them from there until they are taken, because a staged row may be
written to the same bank meanwhile. No property of the RAM macro beyond read
data in the cycle after a read is needed.

The open flit holds up to ``TBL_PK_ACC_SLOTS`` (23) slots beside the flit that
waits for the commit stage. Three rows are taken whenever a flit can leave, and
the leftover then always fits. The aligner places the slots at the fill point
of the open flit and hands the flit to the commit stage when it is full or when
nothing has been eligible for ``TBL_CLOSE_WAIT`` cycles. The offsets of the
second and third row are registered beside the fill point, formed for every
outcome of the take and the emit, so the row shifters start from flops.

A flit closed on idle always ends at a message boundary, so gaps in a stream
of 64 B writes never move the writes within later flits. Only a message of
another size does: a 64 B write with a partial strobe takes six slots and
moves every later write by one slot until four more such writes or an idle
close bring it back.

The arbiter grants only while the granted rows that are not yet fetched stay
within ``GRANT_LEAD_ROWS``, so messages wait in their source queues, where the
arbiter still sees every source's backlog and the weights hold under
saturation. A lead that is too short starves the fetch of grants.

===================  ==============  ========================================
Build                Grant lead      Open message at a flush
===================  ==============  ========================================
endpoint             8 rows          dropped, the bridges restart it
switch port          6 rows          kept (``KEEP_OPEN_MSG``), see below
===================  ==============  ========================================

In the packer unit tests of ``make test``, 64 to 256 B reads and writes in both
directions use 99.70% of the link in the endpoint's configuration
(``tx_packer``) and 99.87% in the switch port's (``tx_packer_switch``), and the
weighted shares of those tests stay within 0.02 points of their targets. Streamed 64 B
writes fill every flit with three whole writes, also once their supply is
steady again after gaps that closed flits early. The fill cases
(``tx_packer_fill``, ``tx_packer_switch_fill``) offer one-slot messages on a
VC at weight 62 beside VCs of long messages kept full, and check that at least
90% of the link is used and that every share is within 3% of its weighted
max-min share.

The commit stage builds one flit per two beats from registered inputs only. In
the commit cycle it picks the flit type, builds slot 0, draws the credit
fields, takes the packer's or replay engine's flit and writes one of three flit
entries. The next two cycles run the CRC over beat 0 and beat 1, and beat 0,
now holding the CRC, then leaves before beat 1. New data flits are written into
the replay buffer beat by beat as they are committed.

=================================  =========================
Step                               Cycles
=================================  =========================
source row to flit at the packer   7 or more
packer flit to first PCS beat      4 (5 when no commit slot)
NAK received to first replay beat  9
=================================  =========================

Receive path
------------

The checker registers each PCS beat, holds beat 0, and folds each beat into
its own CRC instance. A beat with the start-of-flit bit restarts the flit. The
next stage decodes slot 0, checks the sequence number, merges the credit
fields of slot 0 and of a credit flit into 16 lanes, and registers every
result, three cycles after beat 1. The unpacker follows in two more stages per
beat and gives each slot its VC, its pool and the start and end of its message.
The first stage judges every slot of the beat and works out the length and
strobe counts that the beat's last message carries into the next beat. The
counts are registered without the check that the message's slots fit, and the
second stage applies that check when it updates the carried message, which
keeps the count arithmetic off the slot checks.

A message found bad inside one beat loses all its slots of that beat. When the
message was carried in from an earlier beat, the second stage sets
``up_abort`` and the receive buffer takes back the slots it already holds.
The slots that follow a bad message up to the next header are dropped with it,
and the unpacker stays in that discard state across beats, so a malformed
message is counted once. Every dropped slot is counted in ``up_drop_cnt``
against the (VC, pool) pair of the last header before it. While the receive
buffer raises ``rb_room_low``, every message that starts is dropped whole, the
carried one is aborted, and ``ev_nofit`` is set.

Receive buffer
--------------

The receive buffer (``tbl_rxbuf``) stores the payload slots of accepted data
flits until a consumer reads them. Each VC keeps a linked list of 8-slot rows.
Incoming slots are first gathered in a tail row per VC, held in flops. A full
row moves to a 16-entry row-write queue and from there to one of four
single-port banks of 256 rows of 1,024 bits. Each bank keeps its own free list
and the successor pointers of its own rows. The bank grants, the row writes,
the free lists and the banks are placed in ``tbl_rxbuf_bank``, the lists
of each VC, their successor pointers and the consumers' requests in
``tbl_rxbuf_list``, and the open message, the dropped-slot credits and the room
flag in ``tbl_rxbuf_msg``. ``tbl_rxbuf`` itself holds only these units. The bank inputs (enable, write,
address and write row) are registered, so a bank runs the access it was
granted one cycle later, and the row it reads goes to the consumers straight
from the bank outputs. Each VC keeps its head row and the row after it in
registers, so a read moves the head without a lookup, and only the new next
row is looked up, at the VC that the group requests. A new link is written a
cycle after its row, and a lookup in that cycle takes it from the link
register. A VC whose row after the head is the row written in the cycle
before also takes it from the link register, so the next-row registers do not
wait for the choice of the written row.

Writing slots
~~~~~~~~~~~~~

Every beat with ``up_valid`` set appends its valid slots, in slot order, to the
slot stream of the VC named in ``up_slot_vc``. The buffer has no ready signal,
so the sender's credits must cover every slot.

Slot i of a VC's stream (counted from the last flush or reset, without the
slots taken back by aborts) is kept at position i mod 8 of its row, and every
response returns the row in place.

Messages are contiguous in the slot stream, so at most one message is open at
the end of a beat. The buffer keeps its VC, pool, slot count and the tail
position of its first slot. A slot becomes visible to its consumer in the
cycle after the last slot of its message is written. Rows that hold slots of
the open message are pushed into the row-write queue held, after every other
row of their beat, so the held rows are always the newest entries. A held row
is not written to a bank, and it joins its VC's queue count when the message
completes. The whole messages that share the first held row with the open
message are not visible until then either.

An abort (``up_abort``) takes the open message back in the cycle of its beat.
The row-write queue drops its held rows, the VC's tail count returns to the
position of the message's first slot, and when that row was already queued
the slots ahead of that position are copied back from it into the tail row.
The beat's own slots then follow from that position. The aborted slots are
freed from the pool occupancy.

The buffer returns the slots it never delivers as ``rb_drop_cnt``, one 5-bit
count for each (VC, pool) pair, registered, made of the slots the unpacker
dropped and the slots of an aborted message. The link adds them to the
consumers' frees in the credit return, so every slot the sender charged is
credited once.

Reading slots
~~~~~~~~~~~~~

Consumer group g may read only its own VCs: VCs 4g to 4g+3 when NCONS is 2,
and VC g when NCONS is 8. The buffer uses only the low bits of ``cn_req_vc``
that select a VC inside the group.

``rb_vc_avail[v]`` is registered. In cycle t it is set exactly when VC v holds
a visible slot that was not taken by a request accepted before cycle t. A request should only be raised for a VC whose bit is set, and
it must be held with a stable VC until ``cn_req_ready`` is set.

A request accepted in cycle t is answered in cycle t+2.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``rb_rsp_vc``
     - the VC of the request
   * - ``rb_rsp_first``
     - i mod 8, where i is the stream index of the first slot not yet taken
   * - ``rb_rsp_count``
     - min(8 - first, slots visible in cycle t and not yet taken), at least 1
   * - ``rb_rsp_row``
     - the row with the returned slots at positions first to first + count - 1;
       other positions hold no defined value

``cn_req_ready`` is combinational and depends on every group's request. It is
low while the VC has no slot to give, while the VC's next row waits in the
row-write queue, while another group is granted the same bank (round robin per
bank), and while the bank is taken by a row write. Each group can be answered
once per cycle.

Freeing slots and pool occupancy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a consumer has read whole messages it returns their slots with
``cn_free_valid``, ``cn_free_vc``, ``cn_free_pool`` and ``cn_free_cnt``. One report may carry the
slots of several whole messages of one (VC, pool), up to 31 slots.
Occupancy is counted per (VC, pool): slots are charged to the pool given in
``up_slot_pool`` and released by the frees. ``ev_overflow`` is a one-cycle
pulse in cycle t+3 for a beat in cycle t that adds slots to a pool that is then
over its size: more than 64 slots in the reserved pool of that VC, or more than
7,552 slots in the shared pools of all VCs together. Frees of cycle t are
applied together with the beat of cycle t. An overflow is a protocol error of
the sender and is only reported.

Row writes and banks
~~~~~~~~~~~~~~~~~~~~

A full tail row enters the row-write queue in the cycle after its last slot
arrives, and one queued row can be written per cycle. The gather registers the
completed rows of every beat and the queue registers the entry each one takes,
and the rows are copied into their entries a cycle later, so the late push
drives only the entry selects. A row still in that stage is read from it. The row normally waits
for a bank that no consumer reads in that cycle and takes the first such bank
with a free row after the bank written last. With Q rows queued and S slots in
the tail rows, the row is written ahead of the readers once 8Q + S >= 64: it
takes the next bank with a free row and that bank's reader waits one cycle.
Because one beat adds at most one row to Q + S / 8, the rows that are not held
never number more than 8, also when all four banks are read back to back (which
happens when stalled streams are released in the switch build). A held row at
the head is written only in the cycle its message completes, so held rows are
not covered by that bound. Only one message is open on the link at a time, and
a message of at most 19 slots holds at most three rows before its last beat (18
or 19 slots from tail position 6 or 7), so the queue has 16 entries and never
holds more than 11 rows. The checker asserts both the bound of 11 and that no
row is ever refused.

``rb_room_low`` is registered and set while eight times the free rows of the
four banks is less than 8Q + S + 16. It reaches the unpacker's second stage one
cycle later, so the beats of two cycles (16 slots) still arrive after it rises.
Every row the queue takes therefore has a free row in a bank. A sender within
its credits never sets it: the pools hold 1,008 rows of slots, and the head
row of each VC holds at most 7 slots already read, so 8 x free - (8Q + S) stays
at 72 or more.

Flush and reset
~~~~~~~~~~~~~~~

``lc_flush`` empties the buffer in the cycle it is set: the beat, the frees and
the drop counts of that cycle are dropped, the open message and the held rows
are cleared, and every count restarts from zero. A request
accepted in that cycle is still answered, with the data it took. While
``rst_n`` is low every output is 0.

Figures
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Request to response
     - 2 cycles
   * - Last slot of a message to ``rb_vc_avail``
     - 1 cycle
   * - Beat to ``rb_drop_cnt``
     - 1 cycle
   * - Beat to ``ev_overflow``
     - 3 cycles
   * - Rows
     - 1,024 (4 banks of 256)
   * - Row-write queue
     - 16 rows (11 used at most)

Switch-port egress
~~~~~~~~~~~~~~~~~~

Each VC stream has its own ``tbl_sw_egress``, which reads its VC's rows into a
ring of 32 slots and cuts them into message beats. A row is requested only
while the slots in the ring plus 8 for each row in flight stay at or below 24,
so a response always fits. A message is started only once the ring holds all
of its slots, and its slots are freed in one request when its last beat
leaves the ring.

At a flush the ring keeps the rest of a message already started and drops
everything behind it. The rows returned in the flush cycle and the one after
were requested before the flush and are dropped. The kept message is finished
on the stream, but its free is not sent, because the flush has already
emptied the buffer. A beat held on the stream output is not withdrawn.

The switch-port source queues are built with ``KEEP_OPEN_MSG`` set. At a flush
such a queue keeps the one or two rows of a message whose last row has not
arrived, and holds ``wr_ready`` low in the flush cycle, so the rest of the
message can follow in the new session. Kept rows that are still staged lose
their stored marks and are written again to the same slots, which also covers
a row that the row store takes in the flush cycle. The endpoint's queues drop
those rows, because its bridges restart the message themselves.

Credits
-------

The credit return unit keeps per (VC, pool) a freed count and a reported
count. Frees are registered, pending counts become due by threshold or timer,
and the two oldest due pairs are chosen by a comparison matrix of registered
ages. A credit flit is made due when more than four pairs are due, and it then
carries every pending pair. Sync flits are due every ``SYNC_INTERVAL`` flits,
not counting sync and init flits, and set every reported count to the value
they carry.

The tracker registers the credit information of each good flit for one cycle
and applies it in flit order. It keeps per pair the returned count and the
outstanding count, so the sync accept rule needs no stored consumed count. Its
outputs are registered from next-state values. The reserved view is the pool
size minus the outstanding count and this cycle's debit, so it shows debits
one cycle later and returns two cycles later. The shared pool is a running
count, which lags returns by two more cycles than the per-VC outputs but never
lags debits.

Outbound bridge
---------------

Each AXI port (``tbl_axi_out_port``) has a read splitter, a write splitter, an
emitter, a read tracker and a write tracker. The splitters cut bursts into
pieces at once and never wait for earlier pieces of the same ID. The emitter
writes one message at a time into the source queue of the piece's class and
takes the piece's tag with its header row. A write piece's class is its QoS
class unless its ID has writes outstanding (see below). The header takes the
port's ``PORT_WEIGHT`` byte and ``DIE_ID`` from flops that load every cycle
except while a row waits for its source, so a register write never changes a
presented row and reaches the next header one cycle later. The inbound
bridge's emitters hold ``DIE_ID`` the same way.

The response consumer (``tbl_axi_out_rsp``) is shared by the four ports and
has one module per pipeline stage:

=========================  ==============================================================
Module                     Stage
=========================  ==============================================================
``tbl_axi_out_rsp_scan``   row requests per response VC, decode of every slot as a
                           header, chains of message starts, five-row queue
``tbl_axi_out_rsp_parse``  the head row against its VC's open message, bank clashes,
                           completion lanes (one per row slot)
``tbl_axi_out_rsp_bank``   bank rows of the read-data buffers, the VC's open RAM row
``tbl_axi_out_rsp_free``   freed slots per VC and pool, summed into reports
=========================  ==============================================================

The scan stage picks the response VC it asks the receive buffer for a cycle
ahead, round robin after the VC last taken, so the request leaves from flops.
When the VC picked has no row left, it asks for the lowest available VC
instead. A request is not withdrawn in a flush cycle, and its answer is
dropped with the other answers to requests made before the flush. The five-row queue
keeps its head row in a register of its own and the four rows behind it in a ring, so
the parse stage reads the head row from fixed flops and a pop changes only the head.
The scan stage decodes each slot's length field (where its message ends, what it
takes of the row and which banks it writes) and walks the chains of message starts
from the receive buffer's output, before its own input register. Only the bank
clashes and the cut are left between that register and the queue.

Response order
~~~~~~~~~~~~~~

Both trackers restore AXI order with ``tbl_axi_out_order``. The open pieces of
each ID form a list in request order, linked through a next-tag array, with a
tail tag and a non-empty flag per ID. The head of a list is released into a
ready queue once it is answered, and only a head is released, so the queue
never holds more than one piece per ID (64 entries). A head is released in one
of four ways:

- the completion lane that answers it, if it was marked as waiting;
- the retirement of the piece before it, if it was already answered;
- its own allocation, when it needs no answer (a FIXED burst, or a piece taken
  in a flush cycle);
- a walker that visits one tag per cycle and releases waiting heads that a
  flush completed.

Each release of a cycle is ranked one-hot among the releases of its group of
four sources, and these ranks, the group totals and the tags are registered. In
the next cycle each rank is moved by the one-hot sum of the groups ahead, the
tags are packed into up to 11 places in rank order, and each queue entry takes
the place at its own distance from the write pointer, which it keeps in a
register. A piece therefore reaches the queue head one cycle after its
release. The queue head is kept in a register, loaded with the entry after it
on a pop, so a tracker reads the head's tag state from flops. A tracker always retires the piece it took last from
the queue, so the piece after it is looked up when it is taken and kept in a
register. Because nothing is searched, a class whose answers
stall holds back only the IDs whose next piece it carries, and no request
waits for another class.

Tag state in two-port RAM
~~~~~~~~~~~~~~~~~~~~~~~~~

The tracker arrays that are written at one entry and read at another in the
same cycle are kept in ``tbl_ram_2p``, which builds each of them as follows:

=============================  ============  ===========  ==========  ========================
Array (per port)               Size          Written at   Read for    Built from
=============================  ============  ===========  ==========  ========================
read tag fields                256 x 26      allocation   next head   2 ``fakeregfile_128x64``
read next-tag links            256 x 8       append       head        flops (2,048 bits)
write tag fields               1,024 x 7     allocation   next head   8 ``fakeregfile_128x64``
write next-tag links           1,024 x 10    append       next head   8 ``fakeregfile_128x64``
write tag free list            1,024 x 10    retire       allocation  8 ``fakeregfile_128x64``
=============================  ============  ===========  ==========  ========================

The read tag fields are the beat address, size, beat count, ID and last bit,
and the write tag fields are the ID and last bit. The done, status and waiting
bits stay in flops, because a flush sets all of them in one cycle and up to
eight completion lanes write them at once. The read tag free list (256 x 8 bits)
stays a flop FIFO.

The ready queue loads its head register with the entry that the pop selects.
The same value is the read address of the tag field and link RAMs in every
cycle, so in the next cycle their outputs hold the state of the head, also
while a head waits for several cycles. A tag's fields are written in its
allocation cycle, and its earliest release is registered, so the tag reaches
the head a cycle after the write at the earliest and the field RAMs need no
forwarding. A link written to the entry being read is forwarded by the order
logic, which compares the write with both candidates of the head ahead, so the
late pop only selects. A link written in the cycle in which the head is popped
is taken from the write. The read tracker's links (2,048 bits) stay in flops
and are read at the head register. The late pop reaches the RAM read address,
which adds the macro's setup time to the pop path. A flush frees no tag and leaves the free lists alone, because the
pieces it completes keep their tags until they retire.

The write tag free list (``tbl_axi_out_tag_pool``) writes every retired tag to
its RAM and reads tags back into a stage of three flops, which hands them out.
The RAM is read at an address held in a flop whenever the stage and the read in
flight hold fewer than three tags, so the late allocation never reaches the
macro and the list hands out one tag per cycle. Tags leave in no particular
order. A retired tag can be handed out again three cycles after its retirement
at the earliest.

Write class per ID
~~~~~~~~~~~~~~~~~~

The write splitter keeps an open flag and a 2-bit class for each of the 64
IDs. The emitter sets both when it sends a write header, and the write tracker
clears the flag when it retires the last piece on the ID's order list (the
list's tail retires and no piece of the ID is appended in that cycle). A send
in the cycle the flag is cleared leaves it set. The order list learns of a new
piece a cycle after its header is sent, so a tail that retires in that cycle
does not clear the flag either.

Each of the two piece buffers reads its ID's flag and class a cycle ahead into
a flop, taking in that cycle's send and clear, and the piece goes on the stored
class while the flag is set and on its QoS class otherwise. The emitter takes
the class from that flop, so the lookup adds no logic between ``src_ready``
and the tag allocation. Once a write is presented to a source queue, the
emitter holds its class until the row is taken, because a clear in between
would otherwise move it to another source. A flush leaves the flags alone, and
the retirement of the pieces it completed clears them.

The read tracker takes the queue head when its current piece ends and streams
the piece's beats from the read-data buffer. R bursts of different IDs may
interleave at piece boundaries. The write tracker takes one piece per cycle
into a retire register, folds its status into the worst status of its ID, and
queues the B response with the burst's last piece. Write tags come from a free
list, like read tags, so tags are reused in any order.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Pieces released per ID
     - one every second cycle at most
   * - Pieces taken from the ready queue per port
     - one per cycle
   * - Waiting heads released after a flush
     - within 256 cycles (reads) and 1,024 cycles (writes)

Inbound bridge
--------------

The inbound bridge (``tbl_axi_in``) drains the request VCs of the receive
buffer, turns the request messages into HBM bursts and sends one response
message per request back through the response sources 16 to 19. It is built
from eight units in pipeline order.

``tbl_axi_in_fetch`` asks the receive buffer for rows of the request VCs and
keeps up to four rows per VC in flops, together with a decode of every slot as
a header, which is made as the row lands. The parser's head row is held in its
own register. The rows it may change to (the next row of the same VC, or the
head row of the next VC with rows) are selected from flops while the parser
runs, so the parse result only chooses between two rows and enables the load.
A row that lands in the cycle it is needed is taken from the buffer's response
directly, and that choice is also made ahead of the parse result.

``tbl_axi_in_req`` parses up to two headers per cycle from one VC and merges
them into the open bursts of ``tbl_axi_in_open`` (see below). In its
``tbl_axi_in_decide``, two copies of ``tbl_axi_in_take`` make the join, open
and close decisions for each of the eight slots where the first header may
start, from flops, together with the state the parser carries into the next
cycle. The copies differ only in the room for a write open, which comes late
from ``tbl_axi_in_txn``. The position of the first header, added from the open
message's remaining count, selects one slot of each copy, and the room then
chooses between the two. The decode gives the position of each header's next
header one-hot, and whether it lies in the row, so the second header of every
start slot is selected without a wide multiplexer or a compare with the row's
end, and the match of each open burst's class with the parser's VC is kept in a
flop that is set for the next VC as the parser moves.

``tbl_axi_in_steer`` works out the burst position of every slot of the row from
the header positions alone, and the decisions only gate its data bits. The
parser stays on a VC for 16 cycles while other VCs have rows, and leaves it at
a message boundary from a cycle in which it parses, so a turn costs no cycle.
It parses through a flush, because every result that leaves it is either gated
by the flush or dropped by it. ``tbl_axi_in_img`` takes the parser's slot
positions one cycle later and writes the data and strobe slots into the
2,048-bit image of their burst. A closing burst leaves the parser with its
message list as it stood before the cycle, because only the first header can
append to a burst that closes in the same cycle, and the image stage adds that
message.

Closed write bursts enter the issue queue of ``tbl_axi_in_issue`` as they
close. Closed read bursts wait in the read queues of ``tbl_axi_in_rdq`` (see
below), and ``tbl_axi_in_rdarb`` picks one of them per cycle by port weight.
The issue queue holds up to four bursts and drives the AW, W and AR channels
from its head entry. Write data is queued apart, two bursts deep, because reads
carry none. ``tbl_axi_in_txn`` gives each burst one
transaction index (two for a two-beat read), keeps per-class counts against
``CLASS_LIMIT``, and links the transactions of each HBM ID and direction into
a list, so responses are matched in the order each ID was issued. The R and B
channels are registered before the ID selects a list, and ``CLASS_LIMIT`` is
registered before it is compared, so a new limit applies one cycle later. The
bursts already counted against the old limit (those in the issue queue and the
open write bursts, which reserve at opening) are issued as they are, because
a presented address cannot be withdrawn and a queued one is not checked again.

Each transaction keeps a 2-bit code per beat: the first beat's code is written
to both halves, and a second beat's code replaces the high half. A one-beat
burst then answers for either half of the block, and every message of a
two-beat burst takes the code of the halves its data slots lie in.

``tbl_axi_in_rsp`` writes read beats into the staging RAM at the row of their
transaction index (``tbl_axi_in_rsp_stage``), picks one list per cycle whose
oldest transaction has completed, reads its descriptor
(``tbl_axi_in_rsp_desc``) and hands it to the emitter of its class. The emitter
carries both beat codes with the transaction, and the row builder picks a
message's code from its start slot and length, the larger of the two when the
message crosses slot 8. A write burst has one B code, which every message of
the burst takes.

Merging
~~~~~~~

The parser keeps up to four open bursts, each of one source port and class.
A header looks up the burst of its port and class and joins it when it is of
the same kind (read or full write) and source die, starts at the burst's end
slot and lies in the burst's aligned 256-byte block, and the burst holds fewer
than 16 messages. A header that cannot join closes its source's burst and
opens a new one in the same place, so the write bursts of one port and class
reach the issue queue, and its read bursts their read queue, in VC order. A header of a source without a burst opens one in
a free place, or else closes the burst in the next place in turn and takes it.
Partial writes open a burst of their own and are never joined.

A burst that no header has touched for 16 cycles (``TBL_IN_MERGE_WAIT``) is
closed from flops alone, except the burst of a message still in progress. A
header of that source may open its next burst in the same cycle. A full burst
stays open until its source's next header or the timer closes it. At most one
burst is closed and one opened per cycle, and a header that needs a second one
waits for the next cycle.

The timer gives way to the headers. It closes an idle write burst only while the
write data queue and the close stage are empty, so a header that closes a burst
in the next cycle still finds room. A header close needs room for one burst, and
two closes in consecutive cycles would otherwise stall the second header, which
makes the parser leave its VC. While the headers themselves wait for write data
room, HBM is the limit and the stall costs nothing, so a write burst idle for 31
cycles then needs room for one burst only. After 255 idle cycles room for one
burst is enough in any case. An idle read burst is closed whenever the issue
queue has room for it. A header of a source without a burst takes a free place,
else the place of a burst idle for 16 cycles or more, else the next place in
turn. The idle limits are kept as flags beside the counts, so the timer and the
choice of place read flops only.

Each write burst reserves its transaction index at its opening, and the
reservation counts against its class at once. A read burst reserves nothing
until the read queues issue it. A class may hold at most 192 of the 256
staging rows (``TBL_IN_CLASS_ROWS``), counting one for each write reserved and
the rows of its issued transactions, so a class whose responses stall leaves
64 rows to the others whatever ``CLASS_LIMIT`` says. A flush drops every open
burst and returns its reservation. A burst already at the head of the issue
queue completes its handshakes, so no beat is left half presented.

Read queues
~~~~~~~~~~~

A closed read burst is placed in one of 16 lists, one per source port and
class, and holds no transaction index and no staging row while it waits. The
head burst of each list and the burst behind it are kept in flops. The rest of the list is kept in a
single-port RAM of its source port (256 bursts of 366 bits), linked by next
pointers, with a free list per port in flops. A burst whose list is empty goes
straight into the head. A burst that arrives takes its port's RAM in its cycle,
because the image stage cannot hold it back. When the head is issued, the burst
behind it moves up, and the RAM refills the free place with a read in the same
cycle. A list that has room for the read that lands in the next cycle is also
refilled in any cycle in which its port's RAM is free.

The read queues give the parser the free entries of each port's RAM. The parser
opens a read burst of a port only while the port has more free entries than it
has read bursts open or closing, so each burst it can still close has a place.
A read header that finds no room is not taken, and the parser leaves its VC
after that cycle, as it does for a write that finds no transaction index, so
only the VC of the header's own class waits and the reads of other ports go on.
A header that joins an open burst needs no room. One peer has at most 256 reads
of a port outstanding, so with a single peer a port's list can hold nearly all
of them. Behind a switch several peers can together send more reads of a port
than its RAM holds, and a full port then holds the VC of every class that sends
it a read (case Q6).

The pick is made a cycle ahead of the issue. Classes are taken in turn, and
within a class the ports share by deficit round robin on response data slots.
Every backlogged port of a class is credited 16 slots per weight unit whenever
none of them has a positive deficit, a port keeps its turn while its deficit
lasts, and each issued burst is charged its data slots. The weight is the one
in the header of the latest burst of the list, and a list that empties loses
its deficit. A deficit above one quantum of the list's weight can only follow a
lowered weight, and it is cut to that quantum, so a list whose weight falls
keeps at most one round at the new weight. A class is picked only while it is below its limit, its staging rows
have room for two more and two transaction indices are free. The list picked in the
previous cycle is picked again only when a second burst stands behind its head
or lands in that cycle.

The picked burst enters the issue queue in a cycle in which no write enters
it, when the queue keeps room for the bursts the parser may still close, and
when its class still fits. The parser's check of a write open counts a picked
read as already issued, so the two never take the last index or row of a class
together. One list can issue a burst in every cycle, so one port of merged
64-byte reads reaches line rate. Once a list has backed up into the RAM, an
arriving burst takes the RAM ahead of the refill in every cycle it arrives, so
one port of unmerged 64-byte reads, each in a block of its own, is issued at
0.18 bursts per cycle while they keep arriving (``axi_in``, review case Q1).
A read of a class that stays at ``CLASS_LIMIT`` waits while writes of the class
keep opening, because a freed index is taken by the parser's write open one
cycle before the read's pick can use it. In the ``axi_in`` case with
``CLASS_LIMIT`` 8 and writes retiring one at a time, a read waited 619 cycles
in Verilator and 299 in the house simulator, while 93 and 45 writes that
arrived behind it were issued (review case Q3).

Read queue changes under review
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two changes below answer review cases Q1 and Q3. They were reviewed from
the documents, and the text below holds the fixes of that review's findings
(cases D1 to D3 of the design review). Neither change is built.

Two banks per port
   Each port keeps its 256 entries in two single-port banks of 128, each with
   its own free list. An arriving burst takes a bank with a free entry,
   preferring the bank that no refill reads in that cycle, and when the only
   bank with room is the one a refill wants, the refill waits a cycle. A next
   pointer holds a bank bit beside a 7-bit index, so a list runs across both
   banks. The parser opens the read bursts of a port on the free entries of
   both banks together, at least eight of them, and the read queues give the
   parser that total per port, so all 256 entries can be used. One peer has
   at most 256 reads of a port outstanding, so the queues still never fill
   with one peer, and a stalled class cannot take the room of another class
   of its port. While both banks have room, one list can be refilled in every
   cycle while bursts arrive, and one port of unmerged 64-byte reads is issued
   at one burst per cycle, the rate of the HBM address channel. The return link
   would take 1.5 such responses per cycle, which one address per cycle cannot
   give without merging. The banks need 16 macros of 256 x 256 bits in place
   of 8, half of each unused. A two-port RAM per port would give the same rate
   with one write and one read in every cycle, but from the register-file
   macros of 128 x 64 bits it needs 12 of them per port.

   When a refill reads the last entry of a list in the RAM in the cycle that a
   burst of the same list arrives, the new entry becomes the list's RAM head at
   once, because the next pointer of the entry being read is not written yet.
   A flush clears the landing reads as today, and both free lists of a port
   are refilled in the cycle after it.

Reads ahead of writes in a full class
   The read queues raise a registered wait bit for class c while a list of the
   class offers a head burst with a positive deficit, the staging rows of the
   class have room for that burst, and the class has no transaction index left
   under ``CLASS_LIMIT``. While the bit is set, the parser opens no write of
   class c. Writes are never held for staging rows, because the rows of a
   class fill whenever its responses back up, for example behind a port that
   holds ``RREADY`` low, and holding the writes of every other port then would
   break their share. Holding writes of a class that is already over a lowered
   limit costs nothing, because they could not open either. The next retire of
   the class then leaves its index to the read: the class check passes one
   cycle after the retire, the read is picked, and it enters the issue queue
   in the cycle after. The bit falls when a read of the class is taken. The
   pick asks for the rows of the head burst (one or two) in place of two.

   To keep writes from waiting behind a steady run of reads in turn, each class
   keeps a turn bit. When both a read and a write of a full class wait, the
   freed indices go to them in turn, so neither waits for more than one
   transaction of the other. Writes of other classes are never held, so a read
   that waits for a free index of the whole table, not of its class, is not
   helped by this change.

   The bound to be given to users, with its condition, is that while a read of
   class c heads its list, is next in its class and has the staging rows it
   needs, and while the whole table has a free index beyond those its class
   may take, at most one write of class c opens ahead of it. The read then
   takes an index no later than the second retire of its class. A test of the
   bound must hold both conditions. In the ``axi_in`` case they hold, the
   indices before the read went to writes, and the read must be issued within
   16 cycles of the first retire after it arrived, with HBM always ready.

Response emitters
~~~~~~~~~~~~~~~~~

Each class has its own emitter with three stages. A descriptor queue of four
entries is filled one cycle ahead. The read stage asks the staging banks for the
transaction's beats, and a transaction leaves it in the cycle its last beat is
granted. A two-entry queue then holds transactions whose beats are landing or
have landed, and the send stage builds one source row per cycle from a
2,048-bit image (``tbl_axi_in_rsp_row``). Three images per class are used in a
ring, so the staging read of one transaction overlaps the sending of the one
before. The read stage asks for beats only while an image is free, counted
from flops.

The send stage works one cycle ahead. It forms its next state first and
builds the next row, its header marks, slot count and end of message from
that state into registers, so the source row leaves from flops. Whether a
class waits to retire also comes from a flop, loaded with the next cycle's
retire pick. The next row is built as if no flush came in, so the row fields
in the cycle after a flush may differ from those of a flushed emitter, while
the source valid is low.

A write transaction is answered with up to eight write responses in one row,
one header in each slot. The descriptor keeps the start slot of every merged
message, so the headers are built without adding lengths. The source queue
marks every slot of such a row as a header.

Read responses are sent as message groups. The emitter starts the next read
response in the free slots behind the end of the current one, so a row holds
the end of one response and the start of the next. The next response is the
following message of the same transaction or, after its last message, the
first message of the oldest landed transaction of the class. A group is one
source queue entry, and the arbiter charges its slots to one VC and pool like
any other entry. The emitter ends the group before a response that would take
it past ``TBL_MSG_MAX_SLOTS`` (19) slots, so the arbiter's credit bits stay
valid, and every row of a group but the last is full. Three 64-byte responses
then fill two rows, so a class sends 7.5 slots per cycle, the link's rate.

A row of a group may hold the end of one response and the start of the next,
and the headers of up to four short responses, and it completes at most one
transaction, because the four classes
share one retire per cycle. The emitter never waits for a response to start a
group. When the next response has not landed, the row leaves without it, and
a row that waits for its source stays unchanged. At a flush the open group is
dropped with its source queue, and its transactions are retired without being
sent, as an open message is.

The receiver charges each message to the pool in its own header, so every
header of a group must carry the pool of the grant. The emitter places every
header itself, so it marks each header slot of the row it sends (``src_hdr``,
one bit per slot). A write row marks every slot, and a read row marks slot 0
when a response starts there and the slot of the next response when one is
placed behind the current one. The source queue keeps the marks as slot kinds,
written a cycle after the row is accepted, and takes slot 0 of the first row
of every entry as a header whether it is marked or not. The outbound bridge and
the switch ingress put one message in each entry, so their marks are tied low.
The aligner writes the pool bit into every slot marked as a header, in every
row it fetches.

The list pick is made a cycle ahead of the take. The list taken in the same
cycle stays a candidate only when it has a second completed transaction. The
descriptor RAM is split over four banks by transaction index, and lists whose
head sits in another bank than the next descriptor write are preferred. A take that
meets a write to its bank in the same cycle is dropped and made again later.

Rates
~~~~~

The figures below are those of the ``axi_in`` unit test in Verilator, seed 1,
with 64-byte requests arriving at 7.5 slots per cycle and HBM and the
response sources always ready. Line rate is 1.5 requests per cycle.

=====================================================  ============  =============
Stream                                                 Issued        Answered
=====================================================  ============  =============
writes, one port and class                             1.48 / cycle  1.49 / cycle
writes, four classes in runs of three                  1.41 / cycle  1.41 / cycle
writes, four ports of one class in runs of three       1.49 / cycle  1.47 / cycle
writes, four ports of one class alternating            1.13 / cycle  1.12 / cycle
reads, one port and class                                            1.49 / cycle
reads, four classes                                                  1.82 / cycle
reads, four ports of one class alternating                           1.47 / cycle
128-byte reads, one port and class                                   0.52 / cycle
256-byte reads, one port and class                                   0.29 / cycle
=====================================================  ============  =============

Grouped 64-byte read responses reach line rate in one class. Larger reads are
held to one row per cycle and to the 19 slots of a group, and the unit test
measures 4.7 slots per cycle for 128-byte responses (62% of the link) and 4.9
for 256-byte responses (65%).
When four ports of one class alternate message by message, their write blocks
fill together and each needs a close and an open within a few cycles, which
the one close and one open per cycle cannot keep up with.

In the same test, four ports that keep 256 reads of 256 bytes outstanding in
one class, with weights 1:1:2:4 in their headers, get 12.50, 12.50, 25.01 and
49.99% of the response bytes over 20,000 cycles. At most one request slot
waits in the receive buffer meanwhile, so the request VCs keep draining with
about 900 reads queued.

Four classes of saturated 256-byte writes, one port each, sent in the order in
which the sender's arbiter interleaves them, are written to HBM at the link's
rate of 112.9 B per cycle, both with the VC weights at reset and with 4:8:16:32
(``axi_in_four_class_writes``). The parser then never waits for write data
room, and the slots waiting in the receive buffer stay within the reserved slots
of the request VCs.

Proposed change
~~~~~~~~~~~~~~~

The change below has been reviewed but is not built yet, so the rest of this
chapter still describes the design as built. The ``axi_in`` unit test reaches
the case and lists it as a known issue until the change is built.

**Close and open rate.** When four ports of one class alternate message by
message, their 256-byte blocks fill together, so four bursts close within
about three cycles. Each close waits for room in the write data queue, which
holds two bursts, and the header behind it waits with it. The bridge then
reaches about 76% of the write rate (``axi_in``, four ports of one class
alternating). In the proposed design a burst whose block is full (end slot 16)
or that holds 16 messages is closed from flops in the next cycle in which the
issue queue has room, ahead of the idle timer, like a timer close. The header
of the source's next block then only opens a burst and never waits for queue
room. To keep the parser going while full bursts wait for room, the write data
queue holds four bursts instead of two. The figure to reach is 90% of line rate
in the same test.

Storage
-------

=============================  =====================================  ==============
Storage                        Organization                           Kind
=============================  =====================================  ==============
replay buffer                  1,024 x 1,024 bits, inputs registered  16 macros
receive buffer                 4 banks of 256 x 1,024 bits            16 macros
read-data buffers              4 ports x 4 banks of 256 x 512 bits    32 macros
response staging               4 banks of 64 x 1,024 bits             16 macros
inbound descriptors            4 banks of 64 x 365 bits               8 macros
inbound burst images           4 bursts of 2,304 bits                 flops
inbound read queues            4 ports x 256 x 366 bits               8 macros
inbound read queue heads       16 x 2 x 366 bits                      flops
inbound read queue links       4 ports x 256 x 8 bits                 two-port RAM, flops
inbound read queue free lists  4 ports x 256 x 8 bits                 flops
inbound request rows           4 VCs x 4 rows of 1,024 bits           flops
inbound write data             2 bursts of 2,304 bits                 flops
inbound response images        4 classes x 3 images of 2,048 bits     flops
source queue rows              8 banks of 40 x 1,024 bits             32 macros
source queue stages            20 x 2 rows of 1,024 bits              flops
packer held fetch              3 rows of 1,024 bits                   flops
packer open flit               23 slots of 128 bits                   flops
receive tail rows              8 rows of 1,024 bits                   flops
receive row-write queue        16 rows of 1,024 bits                  flops
receive bank write row         1 row of 1,024 bits                    flops
commit flit entries            3 x 2,048 bits                         flops
read tag fields                4 ports x 256 x 26 bits                8 register files
read tag flags and links       4 ports x 256 x 12 bits                flops
write tag fields and links     4 ports x 1,024 x 17 bits              64 register files
write tag flags                4 ports x 1,024 x 4 bits               flops
write tag free lists           4 ports x 1,024 x 10 bits              32 register files
=============================  =====================================  ==============

The figures are those of the endpoint. In the switch build the source queue
banks hold 16 rows each and there are 8 stages.

Four arrays of the link layer over 4,096 bits stay in flops because the
single-port macros cannot serve their accesses:

- The source queue stages can all be written in one cycle, one row from every
  source, while a bank takes one row per cycle.
- A tail row is written slot by slot at any position on every beat, and the
  macros have no write mask.
- The row-write queue can take rows of several VCs in one cycle and gives one
  row to the banks in the same cycle.
- A commit flit entry is written whole in the commit cycle while the CRC stage
  and the output stage read the other entries in the same cycle.

The trackers' done, status and waiting bits stay in flops because a flush sets
every one of them in a single cycle and up to eight completion lanes write them
at once. Their other tag state is in two-port RAM (see the outbound bridge).

The other arrays of the outbound bridge stay in flops for these reasons:

- The response row queue holds five rows of 1,433 bits. The parse stage reads its
  head from flops in every cycle, and the four rows behind it would fill 4 of the
  32 words of the smallest register file, so the 32 macros that the width needs
  would take more area than the flops.
- The ready queue of each tracker takes up to 11 entries in one cycle.
- The R output queue (4 x 521 bits), the read tag free list (256 x 8 bits), the
  tails, classes and worst status per ID (64 entries each), the saved open RAM
  rows (4 x 512 bits) and each write piece buffer (2,304 bits) are not over
  4,096 bits. A piece buffer is also written beat by beat at any position and
  read whole.

The inbound request rows are written as they land and read by the parser's
next-row selection in the same cycle, so they stay in flops. The burst images
are written slot by slot at any position, by up to eight row slots in one
cycle, and the closing burst is read whole in the same cycle, which the macros
cannot do without a write mask. The oldest burst of write data drives the W
channel straight from its flops while the image stage writes the other one.
Every response image is read whole by the row shifter in every cycle and
written by the staging read, so neither fits a single-port RAM without a
second copy.

Each head of the read queues is read by the issue stage in the cycle it may be
replaced by an arriving burst or a refill, so the heads stay in flops. The
next pointers of each port are kept in a two-port RAM (``tbl_ram_2p``), which
an append writes at the tail while a refill reads at another entry. Its read
lands a cycle later, so each list keeps the entry after its RAM head in flops,
and a refill looks up the entry after the new head as it reads the burst. When
the RAM head is also the tail, an append writes that entry directly, because
the lookup of the refill before it read a link not yet written. At 2,048 bits
per port, the wrapper keeps the next pointers in flops. The free lists stay
in flops because the flush writes every entry of them in one cycle.

Two-port RAM
~~~~~~~~~~~~

``tbl_ram_2p`` has one write port and one read port, both on ``clk``, so an
entry can be written while another is read in the same cycle. An array of up
to 4,096 bits is kept in flops. A larger array is tiled in depth and width over
one of the ASAP7 1R1W register files, chosen by its depth:

==============  ======================  ==============
Depth           Macro                   Area (um2)
==============  ======================  ==============
up to 32        ``fakeregfile_32x46``   82.4
33 to 64        ``fakeregfile_64x64``   229.3
over 64         ``fakeregfile_128x64``  275.2
==============  ======================  ==============

==============  =========  ==========  ============================================
Port            Direction  Width       Description
==============  =========  ==========  ============================================
``wr_en``       in         1           write ``wr_data`` to entry ``wr_addr``
``wr_addr``     in         ``AW``      entry written
``wr_data``     in         ``WIDTH``   data written
``rd_en``       in         1           read entry ``rd_addr``
``rd_addr``     in         ``AW``      entry read
``rd_data``     out        ``WIDTH``   data of the read of the cycle before
==============  =========  ==========  ============================================

A read has a latency of one cycle. The data of a read with ``rd_en`` asserted
is on ``rd_data`` in the next cycle, and only in that cycle, because the
macros do not hold their output through a cycle without a read. The flop form
happens to hold it, but you must not rely on that. A read of the entry written
in the same cycle returns the new data. The macros leave that case undefined,
so the wrapper registers a hit flag and a copy of the write data and selects
them at its output. With ``BYPASS`` set to 0 the wrapper leaves out that
forwarding, and a read of the entry written in the same cycle is undefined. A
user that sets it must never make such a read, or must forward the write
itself. The simulation models in ``dv/models`` give X for both
undefined cases, so a design that depends on either fails in simulation.

The macros' write enables and read enables are active high. Their write masks
are tied high, and pad columns past ``WIDTH`` are written as zero and never
read. ``rd_data`` comes from the macro output register (218 ps after the clock
in the macro's Liberty) through the row multiplexer and the bypass multiplexer,
so it should be registered after little further logic.

Proposed changes
----------------

The change below is a draft for review. It is not built, and every figure and
rule elsewhere on this page still describes the design as it is.

A second row lane for response sources
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A source queue takes at most one row per cycle. A response source sends one
row per cycle, and a group of 19 slots or less ends in a part row. One class of
128-byte reads then gets 62% and one class of 256-byte reads 66% of the link
(``axi_in``), where line rate needs 7.5 slots per cycle. The stage and the row
store already drain two rows of a source per cycle.

The change gives a response source a second row lane (``src_valid2``,
``src_row2``, ``src_nslots2``, ``src_hdr2``). The second row is valid only with
the first, belongs to the same entry and follows it in slot order, so at most
one entry ends per cycle and at most one descriptor is written. The emitter
fills the second lane from the same image with a second shifter, so a group of
three rows leaves in two cycles: 9 slots per cycle for 128-byte reads and 8.5
for 256-byte reads. A source with the second lane is ready while its stage and
its slots have room for two rows.

The case a reviewer should work is a two-row write into a queue with exactly
two free slots, beside a one-row write into a queue with one free slot, which
waits because ready needs room for two rows. The target is that of the
requirements: at least 90% of the return link for reads of one size (64, 128
and 256 B) from one port in one class at L = 200.
