Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and who were given only the requirements and the plan. Each finding below
came with a concrete failing case. The plan was fixed for every finding, and each
has a test or run that covers it. The second table holds the cases of a later
review of the plan and the requirements, in which nothing was run. The third
holds the review of four later changes to the architecture, and the fourth the
review of the read queues and grouped read responses. The fifth holds the
review of the planned move of the outbound tag state into two-port RAM, the
sixth the review of the changes drafted for two of the read queues' cases, and
the seventh the review of the room check of the read lists and the close and
open rate. These were made from the documents and the requirements alone. The
eighth holds the review of the drafted two-row source queue, and the ninth that
of three packer changes, which worked cases in the packer's unit testbench as
well. The tenth holds the review of a new refill rule for the transmit arbiter
and of whole-message framing in the receive path, worked from the documents
and the drafted changes, with the arbiter's cases also run in a cycle model of
the drafted rule. The eleventh holds the review of a second arbiter rule, whose
cases were run in the packer's unit testbench on a build of the drafted rule.
The twelfth holds the review of a third arbiter rule, which orders the sources
by weighted service counters, worked by hand and in a cycle model of the
drafted rule. The thirteenth holds the review of a drafted second-grant rule
for the transmit arbiter, and the fourteenth that of a drafted idle-close rule
for the inbound bridge's write bursts. The fifteenth holds the review of the
changes made so that every unit layout passes. Each says for each case whether
the design has been changed.

Test names refer to ``dv/tests/tests.txt``. A model is run by ``make model``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At a channel latency of 400 cycles, a 128-flit replay buffer and a
       2,560-slot receive buffer cover round trips of only 256 and 341 cycles,
       so the link cannot pass 40 to 75% of its capacity.
     - high
     - Replay buffer of 512 flits with 10-bit sequence numbers, receive buffer
       of 1,024 rows of 8 slots (8,064 credited slots), 13-bit credit counts.
     - ``uc1_random`` and ``review_replay_sizing`` at L = 200 and 400
   * - 2
     - Go-back-N with one corrupted flit in 1,000 resends a whole round trip per
       error, which bounds lossy throughput near 70% at L = 400 and 82% at
       L = 200, under the 85% target.
     - high
     - None is possible within go-back-N. The figure is measured and listed as a
       known miss.
     - ``uc2_lossy_l200`` and ``uc2_lossy_l400`` (throughput printed beside the
       target)
   * - 3
     - Two grants in one cycle to 17-slot messages of two VCs charged to a
       shared pool with 20 credits left send 34 slots and overflow the
       receiver. Two ports of one VC against its reserved pool or cap, and
       back-to-back grants while the debit lags, do the same.
     - high
     - Eligibility from registered state minus the grants in flight, debit in
       the grant cycle, and two grants on one pool or cap only when the
       registered credit covers both at their largest size.
     - ``tx_packer`` (directed contention case), receive buffer
       overflow assertion, ``tbl_credit_pipe`` model
   * - 4
     - A half-range modular compare rejects every sync once a VC has more than
       4,096 slots outstanding, so credits lost with corrupted flits are never
       restored.
     - high
     - A sync value S is accepted when (S - R) mod 8192 <= (C - R) mod 8192.
     - ``credit`` (above half range), ``sync_above_half_range``,
       ``tbl_link_msgs`` model
   * - 5
     - A sync flit that also carries a delta, or a sync right behind a credit
       flit whose updates are still being applied, over-credits the sender by up
       to 510 slots. A credit flit that reports one pair in slot 0 and in its
       payload reports it twice.
     - high
     - Sync and init flits carry no slot-0 credit fields, a credit flit's
       updates come from one selection, and the tracker applies credit
       information in flit order.
     - ``credit`` (sync while deltas pend, sync after a credit flit),
       ``sync_while_deltas_pending``, ``sync_behind_credit_flit``,
       ``credit_flit_single_index``, ``tbl_link_msgs`` model
   * - 6
     - After one side is reset under traffic, the old peer's flits still in the
       channel and their credit fields are taken by the reset side.
     - high
     - A side that initializes ignores every flit until the peer's init, and
       counters restart at init. Init flits carry no credit fields.
     - ``reset_one_side_l200``, ``reset_one_side_l400``,
       ``reset_peer_init_in_flight``, ``tbl_link_msgs`` model, ``rx_unit``
       (link control)
   * - 7
     - Init-ack flits still in the channel reach a side that has just come up,
       which takes them as a peer reset, and so on forever. A single corrupted
       init-ack keeps the peer down.
     - high
     - Only an init flit with init-ack clear means a peer reset, init-ack flits
       are ignored while up, and a side comes up on any good flit with the
       link-up bit set.
     - ``reset_both``, ``reset_release_together``, ``init_ack_first_seen``,
       corrupted init flits in every lossy test, ``tbl_link_msgs`` model,
       ``rx_unit`` (link control)
   * - 8
     - A reset between beat 0 and beat 1 of a flit, or one that ends on an odd
       cycle, leaves the receiver pairing beats one off, so every flit fails its
       CRC.
     - high
     - A start-of-flit bit on every PCS beat. The receiver aligns on it and drops
       a half-assembled flit.
     - ``reset_midflit``, ``rx_unit`` (mid-flit restart)
   * - 9
     - Eight 1-slot messages on eight VCs whose tail rows hold 7 slots fill
       eight rows in one beat. With one tail row per VC and four single-port
       banks, slots are lost.
     - high
     - A row-write queue of 8 rows, free lists per bank, writes to banks that no
       consumer reads, and an assertion that the queue never overflows.
     - ``rxbuf`` (directed pattern under consumer reads)
   * - 10
     - With 256 tags per port for every transfer and 32 KB of read data per
       port, 256-byte reads reach 512 in flight and 64-byte writes at 90% of the
       link need 1,418, so use cases 1 and 4 miss.
     - high
     - Each read tag owns a 256-byte read-data slot (64 KB per port). Writes take
       no read tag and are tracked in order per port, 1,024 pieces per port.
     - ``review_replay_sizing`` (reads at L = 400), ``uc4_weights_writes``,
       ``uc4_weights_reads``
   * - 11
     - One HBM port takes one address and one beat per cycle, so streamed 64-byte
       transfers arriving at 1.5 per cycle are held to about 67% of the link.
     - medium
     - The inbound bridge merges address-contiguous requests of one source and
       class that are adjacent in their VC into bursts of up to 256 bytes.
     - ``review_hbm_merge``, ``uc1_stream64``
   * - 12
     - Credit compare, two picks and the counter update in one cycle over 20
       sources take about 3.7 ns against 2.22 ns.
     - high
     - Registered eligibility bits, a conservative second grant and deficits
       with overdraft, so the pick is register to find-first to register.
     - ``make synth`` (the arbiter meets 450 MHz with +4.9 ps; see ``syn/README.rst``)

One remark needs no change to the design. No single cap suits both one busy VC
at 90% of the link (a cap of at least about 5,700 slots) and isolation with the
other VCs at 95% of their share (at most about 2,500). Caps are registers, and
each test states the caps it programs.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Behind a switch, write responses matched by order per (port, class) are
       given to the wrong write when two destinations answer out of order, and a
       response header without dies cannot be routed back to one of two
       requesters using the same port and tag.
     - high
     - Source and destination dies and a tag in every request and response.
       Write responses are matched by their 10-bit write tag.
     - ``axi_out`` (write responses out of order)
   * - R2
     - A side reset shortly after the link came up takes the peer's init-ack
       flits still in the channel, comes up at once, and accepts the old
       session's data, so about 155 flits are lost silently.
     - high
     - After every reset or restart a side ignores all received flits for a
       quiet period longer than the round trip (``INIT_QUIET``).
     - ``rx_unit`` (stale init-ack after reset), ``link_init_pair``, ``tbl_link_msgs`` model
   * - R3
     - In the switch build, consumers released together read all four banks
       every cycle, so the row-write queue finds no free bank, fills, and an
       acknowledged row is lost.
     - high
     - A waiting row write takes priority on one bank with a free row, and that
       bank's consumer waits for the cycle.
     - ``rxbuf`` (released streams)
   * - R4
     - With acks starting at zero and freeing every flit up to the acked number,
       a corrupted first data flit is freed before it arrives and the link fails
       after the retry limit.
     - high
     - The ack is the next expected sequence number, starting at 0, and frees
       only the flits before it.
     - ``replay`` (first data flit lost), ``tbl_link_msgs`` model
   * - R5
     - Merging contiguous requests across an aligned 256-byte block makes HBM
       bursts that cross a 4 KB boundary, which AXI4 forbids.
     - medium
     - Merge only requests that lie in one aligned 256-byte block.
     - ``axi_in``, ``review_hbm_merge`` (4 KB check in the HBM model)
   * - R6
     - Saturated 256-byte reads from four ports with weights 1:1:2:4 each get 25%
       of the bytes, because one-slot requests never compete at the weighted
       arbiter and queue in order at the remote request VC.
     - high
     - Read headers are queued per source port and class at the inbound bridge
       and issued by deficit-weighted arbitration on response bytes with the
       port weights.
     - built: closed read bursts are issued by deficit round robin on their
       response slots with the weight carried in their headers; ``axi_in``
       (weighted reads), ``uc4_weights_reads`` and ``uc4_weights_reads_l200``
       (12.49 to 50.01% against 12.5, 12.5, 25 and 50%, run in the house
       simulator)

Review of the ordering, merging and source-queue changes
--------------------------------------------------------

The reviewed changes are: AXI order restored per ID at the responses of the
outbound bridge instead of holding a request whose ID changes class; merging
of writes per source port and class with several write responses per cycle at
the inbound bridge; deficit-weighted issue of reads at the inbound bridge; and
the packer's source queues moved from flops into single-port RAM. All four are
built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Port 0 writes A to address X on ID 5 in class 0, then B to X on ID 5 in
       class 3 without waiting for B. Class 0 is at its limit at the peer, so B
       reaches the remote memory first and X ends as A, although both B
       responses return OKAY in order.
     - high
     - A write whose ID has writes outstanding travels on their class, whatever
       its QoS. Reads keep the reordering at the response side.
     - built; the write class checker bound in ``axi_out`` (assertion
       ``a_same_class``), ``same_id_class_change``
   * - C2
     - A FIXED burst takes no tag, so its SLVERR response can overtake an
       earlier request of the same ID that is still outstanding.
     - medium
     - A FIXED burst takes a place in its ID's list and is answered in turn.
     - built; ``fixed_burst`` (no directed case of a FIXED burst behind an
       outstanding request of its ID yet)
   * - C3
     - A lone write followed only by reads of the same source is held in an
       open merge burst that nothing closes, so its B never returns.
     - high
     - Close an open burst when its block is full, when the next write of its
       source and class cannot join it, or after a few idle cycles.
     - built: a burst closes when its next request cannot join or after 16
       idle cycles; ``axi_in`` (lone write), ``merge_lone_write``
   * - C4
     - A peer reset decoded after W beat 0 of a merged burst is presented but
       before its AW, drops the burst and leaves the HBM pairing that beat with
       the next session's first AW.
     - high
     - A burst whose AW or any W beat has been presented completes both
       channels, and its B is dropped.
     - built; ``merge_peer_reset``
   * - C5
     - Behind a switch, writes of two dies from the same port number and class
       merge, and the combined response goes to one die only.
     - high
     - Key open bursts and combined responses by source die, port and class.
     - built: open bursts are keyed by source die, port and class; not
       tested, because the endpoint has a single peer
   * - C6
     - With reads held per source port and class, a shallow queue fills at
       L = 400 (about 600 of the peer's 1,024 read tags wait as headers), the
       fetch stops and issue falls back to VC order.
     - high
     - Hold every read header that can wait (1,024) in RAM, with one list per
       source port and class.
     - built: closed read bursts wait in one list per source port and class,
       256 per port in single-port RAM with the heads in flops, and hold no
       transaction index or staging row; ``axi_in`` (weighted reads, which
       checks that the request VCs keep draining with about 900 reads
       waiting)
   * - C7
     - Weighted read issue with the responder's own port weights charges the
       requester's ports with the wrong weights when the two dies are
       programmed differently.
     - medium
     - Carry the requester's port weight in the read header.
     - built: bits [103:96] of a read request carry the requester's
       ``PORT_WEIGHT`` byte of its port, and the inbound bridge uses it;
       ``axi_out`` (header field), ``axi_in`` (weights taken from the headers)
   * - C8
     - With ``CLASS_LIMIT`` at its reset value of 256, one class whose response
       stream stalls takes every staging row, and the reads of other classes
       stop.
     - medium
     - Bound the staging rows per class and reset ``CLASS_LIMIT`` below 256.
     - built: one class holds at most 192 staging rows, and ``CLASS_LIMIT``
       still resets to 256; ``axi_in`` (class stalled), ``class_stall_staging``
   * - C9
     - Four ports streaming 64-byte reads in one class need 2.7 single-port
       accesses per cycle on one response source queue held in two banks.
     - medium
     - Spread each source's rows over all banks.
     - built: eight banks shared by all sources, with consecutive rows of a
       source in different banks; not measured at the top level
   * - C10
     - A row still waiting to be written to its bank is counted toward its
       message's eligibility, so a grant reads the bank's old contents.
     - medium
     - A message becomes eligible only once its last row is in the RAM.
     - built; ``tx_packer``
   * - C11
     - Forty banks of five rows each, built from 64-row macros, need 160
       macros for 205,000 bits.
     - low
     - Share macros between sources.
     - built: eight banks of 40 rows in 32 macros; area not measured since
   * - C12
     - The ordering table still says that an ID moving to another class waits,
       so a reference model written from it fails a correct design.
     - low
     - Rewrite the ordering table for per-ID order at the responses.
     - built; ``doc/interface.rst`` ordering table, ``same_id_class_change``

Review of the read queues and grouped read responses
----------------------------------------------------

The reviewed changes are: read bursts waiting in 16 lists per source port and
class and issued by deficit round robin with the requester's port weight, and
read responses of a class grouped into source-queue entries of up to 19 slots.
The review found the cases below after both were built. Q5 is fixed in the
design and Q6 is stated in the interface. Q1 and Q3 are reached by the
``axi_in`` test, which lists them as known issues, and their changes are
drafted in the design but not built. Q4 turned out to be a fault of the text
only. Two contradictions in the documents (the order
of a read and a write of one port and class, and the number of responses in a
row of a group) were corrected.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - One port sends unmerged 64-byte reads in separate blocks, so its list
       backs up into RAM. Each burst then takes the port's single-port RAM
       twice (its write on arrival and its refill read), so the port issues
       at most 0.5 bursts per cycle, a third of the link.
     - medium
     - Two RAM banks per port, each arrival placed in the bank that the next
       refill does not read.
     - not fixed; ``axi_in`` (unmerged reads of one port) measures 0.18
       bursts per cycle and lists it as a known issue
   * - Q2
     - With a class stalled at HBM and a low ``CLASS_LIMIT``, one port's reads
       of that class fill its list until fewer than eight entries are free.
       The parser then opens no read of any port and stops on the read header,
       so every request VC stops, writes of other classes included.
     - medium
     - Check the free entries of the header's own port against that port's
       open read bursts.
     - fixed; ``axi_in`` (full read list of a class stalled at HBM) and
       ``class_stall_isolation`` at the top level
   * - Q3
     - ``CLASS_LIMIT`` 8 and writes of the class opening one per cycle: each
       freed transaction index is taken by the next write, and a read, which
       is picked only when two indices are free, waits as long as the writes
       last.
     - medium
     - Hold back write opens of a class while a read of it waits one index
       short, and check the head burst's own beat count.
     - not fixed; ``axi_in`` (a read among writes at ``CLASS_LIMIT`` 8)
       measures a wait of 785 to 2,017 cycles and lists it as a known issue
   * - Q4
     - With ``CLASS_LIMIT`` 1, a legal value, no read of that class is ever
       issued, because the pick asks room for a two-beat read.
     - medium
     - None needed in the design. The pick asks for one transaction below
       the class limit, two staging rows and two free indices; only the text
       of the read queues said two transactions, and it was corrected.
     - not a fault of the design (checked against the RTL)
   * - Q5
     - A weight lowered from 255 to 1 just after its list was credited keeps
       that list's turn for up to 255 more 256-byte responses.
     - low
     - Clamp a list's deficit to 16 times its new weight when it changes.
     - built: a deficit above 16 times the list's weight is cut to it;
       ``axi_in`` (weight lowered after its list was credited)
   * - Q6
     - Behind a switch the read lists are keyed by port and class, not by
       source die, so two dies can hold more than the 256 entries of a port
       and two dies' weights for one port share one list.
     - low
     - Key the lists by die as well, or state the limit per peer.
     - the limit and the shared weight are stated in the interface, and the
       lists are still keyed by port and class; not tested, because the
       endpoint has a single peer

Review of the tag state in two-port RAM
---------------------------------------

The reviewed change is the move of the outbound trackers' tag fields, next-tag
links and free lists into ``tbl_ram_2p``. It was reviewed as a plan and is
built with the fixes of T2 and T3.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The link goes down with 1,024 write tags of a port outstanding. A free
       list in RAM cannot take every tag back in the flush cycle, so the first
       AW after the flush gets no tag in its first cycle.
     - high
     - None. A flush frees no tag at once: the pieces it completes keep their
       tags until they retire in AXI order, and a read piece answered before
       the flush still reads its data from its tag's slot. A fresh-tag counter
       or free list reset by the flush would hand out tags still in use. Tags
       come back one per retirement, as they do with the flops.
     - not a fault of the plan; ``axi_out`` has a flush in mid-traffic, and no
       test yet makes an access in the first cycle after a flush
   * - T2
     - The late pop of the ready queue reaches the RAM read address and adds
       the macro's setup time to the pop path, which may miss 450 MHz.
     - medium
     - The pop path missed by up to 508 ps in ``tbl_axi_out`` synthesized
       alone, through the forwarding compares on the late read address. The
       link write is now compared with both candidates of the head ahead, the
       field RAMs need no forwarding, and the read links stay in flops read at
       the head register.
     - synthesis of ``tbl_axi_out`` alone (no RAM path fails)
   * - T3
     - A head that stays at the head for several cycles while its beats wait
       would take its fields from a read of an earlier cycle, and the macros
       do not hold their output after a cycle without a read.
     - low
     - The tag state RAMs are read in every cycle.
     - ``axi_out`` (port 3 holds RREADY low), ``uc3_rready_l200``

Review of the drafted read queue changes
----------------------------------------

The reviewed changes are the two banks per port drafted for Q1 and the reads
ahead of writes drafted for Q3. The fixes below are worked into the drafts in
the design, and neither change is built yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Class 0 of port 0 stalls at HBM. Its arrivals go to the bank that no
       refill reads, so while the class 1 lists of port 0 are refilled from
       bank B, class 0 fills bank A. Bank A falls under eight free entries
       with fewer than 256 reads of the port outstanding, the parser stops the
       port's reads, and the class 1 reads of port 0 and the VC behind them
       wait until class 0 moves again.
     - high
     - An arrival takes any bank with room, and a refill of that bank waits a
       cycle when the arrival needs it. The parser opens a port's reads on the
       free entries of both banks together, which the read queues give it per
       port, as the parser's check for Q2 needs.
     - not built; no test yet. ``axi_in`` (unmerged reads of one port) reaches
       Q1 but not this case.
   * - D2
     - One port holds ``RREADY`` low, the responses of its class back up and
       the class's staging rows fill. A wait bit raised for missing staging
       rows then holds every write of that class from every other port, which
       breaks their share in use case 3.
     - high
     - Raise the wait bit only when the read has its staging rows and waits
       for a transaction index of its class, and never hold writes for
       staging rows.
     - not built; to be run with ``uc3_rready_l200`` once built
   * - D3
     - A read that waits for a free index of the whole table, not of its
       class, is not helped, because writes of other classes are never held,
       so an unconditional bound on the wait is false.
     - medium
     - Give the bound in the interface with its condition (the read has its
       staging rows and the table has a free index beyond its class), and
       test it only under that condition.
     - not built; ``axi_in`` (a read among writes at ``CLASS_LIMIT`` 8) holds
       the condition and checks a wait of at most 16 cycles, listed as a known
       issue until the change is built

Review of the read-list room and the close and open rate
--------------------------------------------------------

The reviewed changes are the room check of the read lists per source port
(case Q2) and the close of full bursts from flops with a deeper write data
queue, as drafted in the design. The review worked the cases below from the
documents and showed no fault. The room check is built. The close and open
rate change is not built yet, so its cases have no test yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Single peer, and one port's 256 read tags all held by a class stalled
       at HBM. The port's list holds them, the reads of other ports and the
       writes of other classes go on, and only the stalled class's VC waits.
     - none
     - None needed.
     - ``axi_in`` (full read list of a class stalled at HBM, with more reads
       than one peer's tags)
   * - R2
     - A read header that would join an open burst of a port with no spare
       entry needs no new entry.
     - none
     - None needed. The check gates only opens, so a join is never held.
     - not tested on its own
   * - R3
     - A held read header costs the parser one cycle at each visit of its VC,
       bounded by the 16-cycle turn.
     - low
     - None needed.
     - not measured yet
   * - R4
     - Several peers behind a switch can still fill a port (case Q6).
     - low
     - Stated in the design.
     - not tested
   * - R5
     - A full burst waits for queue room while a flush arrives. The held
       close must be dropped with the burst.
     - none
     - To be checked when the change is built.
     - not built
   * - R6
     - The idle-timer close and the full-block close of one burst fall in the
       same cycle. Exactly one close must leave.
     - none
     - To be checked when the change is built.
     - not built
   * - R7
     - Bursts of 16 messages of 16-byte writes, which fill the message list
       before the block.
     - none
     - To be checked when the change is built.
     - not built

Review of the two-row source queue
----------------------------------

The reviewed change is the drafted source queue that takes two rows per cycle
and drains two staged rows of one source per cycle. The review showed no
fault. The stage of four rows and the row store's two takes per source are
built. The second row lane of the response sources is not built, so S3 has no
test yet. The packer unit tests count each built case and fail when one is
not reached.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A flush while the second of two staged rows is written and the first is
       not. The written row's slot must be freed with the queue, and no
       descriptor counted.
     - none
     - None needed. The flush clears the stored marks with the stage.
     - ``tx_packer``, ``tx_packer_switch``
   * - S2
     - A kept open message (``KEEP_OPEN_MSG``) across a flush with four staged
       rows.
     - none
     - None needed. Kept rows that are still staged are written again to
       their slots.
     - ``tx_packer_switch``
   * - S3
     - A two-row write into a queue with two free slots, and a one-row write
       into a queue with one free slot, which waits because ready needs room
       for two rows. A queue of odd depth must not deadlock.
     - none
     - To be checked when the second lane is built.
     - not built
   * - S4
     - A fetch of a row whose older neighbour is still staged. The descriptor
       must not count until every older row is in the row store.
     - none
     - None needed. A stored row stays in the stage until every older row
       is written, and its descriptor counts only then.
     - ``tx_packer``, ``tx_packer_switch`` (a last row stored behind a staged
       row, and the source queue checker's fetch check)
   * - S5
     - Two descriptors counted in one cycle reach the arbiter's head, next and
       second-next descriptors.
     - none
     - None needed.
     - ``tx_packer``, ``tx_packer_switch``

Review of three packer changes
------------------------------

The reviewed changes are a nine-tier candidate order, in which a class that one
quantum does not lift keeps its ports in tier order, a second grant taken from
a later tier when the first grant's tier has no other candidate, and a spare
flit register behind the packer's output. The review showed no fault, and it
ran weights of 1:1:2:4 over ports and over classes in the packer's unit
testbench with messages of 1 to 19 slots (12.50 to 12.52, 25.00 to 25.03 and
49.94 to 50.00%). The spare flit register was only read. All three changes were
built, and then taken out again before they reached the released design,
because with the nine-tier order ``lossy_timeout`` leaves seven reads of one
port open 1,619 cycles after the link fails. The cause of that failure is not
found.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A second grant from a later tier lets a source be granted twice before
       its own debit shows. Its debt is bounded by one quantum and two
       messages of 19 slots, and the long-run share still follows its weight.
     - none
     - None needed.
     - ``tx_packer`` (port weights), run by the review
   * - P2
     - A flush in the cycle in which a grant or a flit in the spare register is
       held.
     - none
     - Not run. A ``tx_packer`` phase that flushes while both are held is
       needed before the changes come back.
     - not tested
   * - P3
     - Read requests, which take one slot on the link but are charged one slot
       plus their response, make up half of the unit test's random messages.
       The weight-4 port then gets 37 to 46% of the slots against 50%, with or
       without the three changes.
     - medium
     - Not found yet. It may be the arbiter or the testbench, which gives each
       source one message per cycle.
     - not tested at the top level

Review of the arbiter refill and the receive framing
----------------------------------------------------

The reviewed changes are a new refill rule for the transmit arbiter, with a
weight of 0 taken as 1 and a second grant from any tier while the grant lead
runs short, and whole-message framing in the receive path, which shows a
message to its consumer only once it is whole, drops a malformed message or one
that finds no room whole, and credits its slots. The cases below were worked
from the documents and the drafted changes. The arbiter's cases were also run
in a cycle model of the drafted rule, which is not the RTL and is not kept in
the repository. Of the arbiter change only the weight of 0 taken as 1 was
built, because the new refill and second grant, with the fixes of W1 and W2,
failed weighted cases of the packer's existing unit test in the endpoint
configuration. W1 and W2 therefore apply to a rule that is not in the design,
and the second grant of the design is still taken from the first grant's tier
only. The receive framing change was built with the fixes given in the table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - VC weights 100, 200, 50 and 25, each VC kept full with 5-slot
       messages, one a cycle. Once VC 1 is the only positive source it takes
       a first grant every cycle and cannot fill the link, so the grant lead
       runs short. The second grant then goes to the worst tier, where VC 3
       sits as soon as its debt passes one quantum. VC 3 takes every borrowed
       grant, its debt reaches the floor of -4,096 and is forgiven, and it
       ends far above its 6.67%. Ports of one VC with 64-byte writes behave
       the same.
     - high
     - Take the second grant of a short lead in the forward order, so that a
       source within one quantum of a positive level borrows first. Not
       built. With the second grant of the design the case leaves part of
       the link empty instead.
     - to be written: a switch testbench case with these weights and 5-slot
       messages, each share within 3% of its weight over 40,000 cycles
   * - W2
     - VC 0 at weight 128 and VCs 1 and 2 at weight 1, 5-slot messages. Both
       borrowers end at the floor in the same tier, so the index decides, and
       VC 2 takes nearly all of the third of the link that VC 0 cannot use.
       With VC 0 at 200, three VCs at weight 1 and 10-slot messages the middle
       VC gets almost nothing, because first grants go to the lowest index and
       second grants to the highest.
     - high
     - Break ties among the sources below the positive class tiers with a
       pointer that moves past each grant made to such a source. At the floor
       the borrowers then share equally, whatever their weights. Not built.
     - to be written: switch testbench cases with weights 128, 1, 1 and
       5-slot messages, and 200, 1, 1, 1 and 10-slot messages, the weight-1
       VCs within 3% of each other and at least 90% of the link used
   * - F1
     - VCs 1 to 7 hold 7 slots in their tail rows. A 10-slot message on VC 0
       starts at tail position 7, so two rows of it are queued but held. Its
       last slot opens a beat whose other seven slots are 1-slot messages on
       VCs 1 to 7. The beat completes seven rows, the queue has room for six
       because a held head is never written, and one row is lost although
       every message is within its credits. A message that completes three
       of its rows by its last beat (three held rows, or 17 slots from tail
       position 7) needs one row more than the queue holds, even when its
       held head is written in that beat.
     - high
     - A held head is written in the cycle its message completes, and the
       queue has 16 entries. One message is open on the link at a time and
       holds at most three rows, so the queue never holds more than 11 rows,
       which the checker asserts.
     - ``rx_frame_held2``, ``rx_frame_held3`` and ``rx_frame_held2_last``
       (the message's own last row completes in that beat).
   * - F2
     - Two malformed messages of different (VC, pool) pairs in one beat. All
       their slots are credited to the first one's pair, so from the next sync
       on the sender's view of one pair is above the receiver's free space and
       that of the other below it, for the rest of the session. A pair with no
       other slot outstanding shows 66 slots of room in a 64-slot pool.
     - medium
     - Built as proposed. Each dropped or aborted slot is credited to the
       pair of its own header, and the sixteen sums per pair reach the credit
       return as frees.
     - ``rx_unit`` (random malformed traffic, freed slots checked per
       pair at every beat), ``rxbuf``, and every ``rx_frame_`` test, which
       compares the freed count of each pair with the slots the peer charged,
       among them ``rx_frame_malformed_random`` with one message in five
       malformed. Whether any test places two malformed messages of
       different pairs in one beat was not checked.
   * - F3
     - ``CNT_PROTOCOL`` counts one per cycle. A beat that aborts the carried
       message and drops the next one, or that holds two malformed messages,
       counts one for two lost messages.
     - low
     - Not changed in the counter. The interface now says that the counter
       counts cycles with one or more such events.
     - none, the counter is unchanged
   * - F4
     - A data slot outside any message right after a good message. The
       drafted change credits dropped slots, but does not say to which pair
       it credits this one, so a sender cannot be checked against the sync
       rule.
     - low
     - The interface now says that every slot of a malformed message, stray
       slots included, is freed to the VC and pool of the last header before
       it. A stray slot ahead of the first header of a session has no such
       header, and the interface frees it to VC 0, pool 0. The unpacker
       clears its carried VC and pool at a flush as at reset.
     - ``rx_unit`` and ``rx_frame_malformed_random`` (random malformed
       traffic, credit of every pair checked), and
       ``rx_frame_stray_after_restart`` (a stray slot opening the session
       after a restart).
   * - F5
     - The held mask is placed on the row-write queue's push ahead of the
       order sums. The row completion arrives late in the cycle, and the queue
       already misses 450 MHz by 50.2 ps before layout (``make synth``).
     - medium
     - The order mask now comes from registered outputs of the unpacker
       only, the VC whose message is open at the end of the beat, and the
       exact held flag only loads registers.
     - ``make synth``: with the 16-entry queue of F1 the queue is the
       endpoint's worst unit before layout (-168.1 ps, 779 failing
       endpoints, against -50.2 ps before the change), listed in the README's
       known issues

Review of the second arbiter rule
---------------------------------

The reviewed rule refills a group of deficits (all VCs, or the ports of one VC)
when a source of the group is backlogged and no backlogged source of the group
has a positive level. A source is backlogged while it offers a whole message or
is writing one. The floor is -4,096 slots, sources of one tier are ordered
round robin, and while the aligner holds at most one granted row that it has
not fetched, the second grant may come from a later tier. The cases below were
run in the packer's unit testbench, in both configurations, on a build of the
rule made from its description, with streams kept full, the link taking a flit
every second cycle and credits returned after 20 to 40 cycles. That build is
not the design's RTL and is not kept in the repository. The existing phases of
the unit test and its weight cases of the endpoint pass on it. The rule was
then built into the design with the fixes of V3, V4 and V6 and the first fix of
V2, and the same cases were run on the design's RTL. Each row gives the
design's figures. V1 and V5 are not changed. V7 was found on that build and
is mended by keeping a source whose own cap covers its message backlogged.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - Switch build, 10-slot messages, one VC at weight 255 beside VCs at
       weight 1. A 10-slot stream alone carries two thirds of the link, but
       beside other streams the weight-255 VC gets 50.0 to 55.6% under every
       rule tried, because its two-row stage is full in about one cycle of
       four while the fetch reads its bank. Weights 3:2 (the weight-3 VC needs
       0.9 rows a cycle) and 100:200:50:25 (0.8 rows a cycle for VC 1) with
       10-slot messages therefore stay at 50:50 and at about 50% for VC 1,
       while 3:2 with 16-slot or 5-slot messages gives 60:40.
     - high
     - None in the arbiter. The two-row source queue among the proposed
       changes of the design page removes the limit. Not changed. With the
       new rule the switch testbench gives 50.00 and 50.00% at 3:2, and 25.31,
       50.10, 12.72 and 11.87% at 100:200:50:25.
     - ``sw_weight_3_2``, ``sw_weight_100_200_50_25`` and
       ``tx_packer_switch_weights``, all known failures, and the case
       "weights 3:2, 16-slot" of ``tx_packer_switch_weights``, which passes
   * - V2
     - Switch build, VC weights 1, 2, 1 and 4, 16-slot messages, and the
       consumer of VC 2 stalls. VC 2 has a whole message, so it counts as
       backlogged, and after the next refill its level is positive. No VC
       refill happens from then on, the other VCs sink to the floor and share
       33.33% each where 1:2:4 gives 14.29, 28.57 and 57.14%. With equal
       weights and VC 2 stalled half of the time, the others get 25.5% against
       29% today.
     - high
     - At the VC level, a source whose whole message neither its reserved
       pool nor its own cap has covered for more than a cycle does not count
       as backlogged. A source held back only by the shared pool's total still
       counts (see V7). At the port level every port of a VC sees the same
       pools, and the rule stays as drafted. The design has the first form
       of this fix (see V7) and gives 14.34, 28.66 and 57.00%, and 28.97 to
       28.99% beside the VC stalled half of the time.
     - ``tx_packer_switch_weights``, case "VC 2 credit held" (the other
       VCs within 3% of 1:2:4)
   * - V3
     - As V2, but the source of VC 2 stops after the first row of a message.
       A message being written counts as backlogged for as long as it stays
       unfinished, so the refill stops for good and the other VCs share
       33.2 to 33.5% each.
     - high
     - A message being written counts only while its rows arrive, for
       example while a row was taken in the last two cycles. The design counts
       it while a row was taken in the last cycle or waits in the stage, and
       gives 14.28, 28.55 and 57.10%.
     - ``tx_packer_switch_weights``, case "VC 2 stopped in mid-message"
   * - V4
     - Switch build, weights 200:1:1:1 with 10-slot messages. If the round-robin
       pointer moves to the last grant of a cycle, the same-tier second grant,
       which is the last candidate in the rotated order, is the pointer's own
       source, so the pointer never moves and the middle weight-1 VC gets
       nothing. If it moves to the first grant outside tier 0, weights 128:1:1
       with 5-slot messages give the two weight-1 VCs 58.33 and 41.67% of the
       rest, because the port bits of a source alone on its VC move it between
       tiers 6 and 7.
     - high
     - Move the pointer to the first grant of the cycle outside tier 0, and
       take the port bits of a source alone on its VC as positive. The design
       has both and gives 50.17 and 49.83%, and 33.33% each.
     - ``tx_packer_switch_weights`` (cases 128:1:1 and 200:1:1:1)
   * - V5
     - Switch build, weights 128:1:2 with 5-slot messages. The weight-128 VC
       carries its whole stream, and the rest should go 1:2 to the other two,
       but both borrow far more than their quanta in every round of the
       weight-128 VC, sit at the floor, and share equally (57.14 and 42.86%, or
       50.03 and 49.97% with the fix of V4). In the switch testbench the
       same cause gives 21.33, 18.87, 20.11 and 39.68% under weights 1:1:2:4
       (``sw_uc4_weights``), where the weight-4 VC is held near 40% by V1,
       against 14.70, 14.95, 29.69 and 40.65% before the new rule.
     - high
     - Not found. A refill of the levels at or below zero while the lead is
       short gives 33.34 and 66.66%, but refilled borrowers then turn positive
       and share tier 0 with the weight-128 VC, which in 128:1:1 falls to half
       of its stream. The borrowers need an order of their own, apart from the
       sign bits that make tier 0.
     - ``tx_packer_switch_weights``, case "weights 128:1:2, 5-slot" (known
       failure), and ``sw_uc4_weights``, which prints its shares but does not
       check them
   * - V7
     - The first fix given for V2 dropped every source whose credit did not
       cover its message. With reserved pools of 0 and a shared pool of 60
       slots, weights 1, 2 and 4 then give 83.94, 13.80 and 2.26%, against
       14.28, 28.55 and 57.17% today. The one VC just granted is the only
       backlogged one and is refilled at once, so all three stay in tier 0,
       where the pointer does not move and the lowest index wins.
     - high
     - Keep a source backlogged while its own cap covers its message, as
       given under V2. The design does so now and gives 14.23, 28.73 and
       57.04% (2.56, 89.99 and 7.46% before), and the cases of V2 and V3 are
       unchanged.
     - ``tx_packer_switch_weights``, case "weights 1:2:4, shared pool of 60"
       (shares only, because the pool holds the link to about 15%)
   * - V6
     - The next value of the round-robin pointer depends on the second grant
       when the first is in tier 0, and a second grant from a later tier is
       two wide AND-OR levels behind the credit bits, followed by a 20-bit
       prefix OR into the pointer, which feeds every pair order of the next
       cycle. No timing figure is given for that cone.
     - medium
     - Update the pointer a cycle later from the registered grants, and give
       the unit's figure for the path through the second grant at the
       endpoint's and the switch's source maps. The design moves the pointer a
       cycle late. No figure is given yet.
     - ``make synth`` for the flat figure, and a unit synthesis at both
       source maps, to be run

Review of the weighted service counter arbiter
----------------------------------------------

The reviewed rule drops the deficits, tiers, refill, floor and round-robin
pointer of the transmit arbiter. Each VC keeps a service counter, and so does
each port within a request VC. A grant adds its charge (its slots, or a read
request's response size) times the inverse weight round(2^15/w) to the counter
of its VC and of its port, a weight of 0 taken as 1. Sources are ordered by VC
counter, then by port counter within one VC, with ties broken by index. The
counters are 26 bits wide and compared by the sign of their difference. A
counter that is not backlogged and lies below the lowest backlogged counter of
its group is pulled up to it. The first grant goes to the first eligible source
in the order, and the second to the next source on any VC that can take a
second grant, without the lead-short rule. The order lags a grant by three
cycles, and a written weight reaches its inverse register within 13 cycles.

The cases were worked by hand and run in a cycle model of the drafted rule,
which is not the RTL and is not kept in the repository. The model has two
grants per cycle, a link of 7.5 slots per cycle behind a grant room of 24
slots, switch streams of one beat per cycle (a 10-slot message every two
cycles, 16 rows per source) and endpoint ports that write a 17-slot message
every four cycles. Its reserved and shared pools get their credit back a fixed
time after the grant. Credit batching, sync flits and the aligner's row fetch
are not modelled, and no timing figure was estimated for the rule or for the
fixes. The project's testbenches and the packer's unit test were not run on
the rule, which has not been built. The fixes in the table were tried in the
same model. With all of them every case of the first table below is within
3% of its expected share. The fixes of W1 to W3 were also run with a lag of
four cycles and gave the same verdicts. The design has not been changed. The
rows W1 to W7 are those of the table below, not those of the tenth table.

Shares are of payload slots, or of write data at the endpoint, measured after
a warm-up of 2,000 to 3,000 cycles. The expected share is the weighted max-min
share, with a switch stream of 10-slot messages able to carry two thirds of
the link and an endpoint port 56.7%.

.. list-table::
   :header-rows: 1
   :widths: 34 16 26 24

   * - Case
     - Expected (%)
     - Drafted rule (%)
     - With the fixes of W1 to W4 (%)
   * - Switch, VCs 0 to 3 at 100, 200, 50 and 25, 10-slot messages, 40,000
       cycles
     - 26.67, 53.33, 13.33, 6.67
     - 28.55, 50.00, 14.31, 7.14
     - 26.66, 53.32, 13.35, 6.67
   * - Switch, VCs 0 and 1 at 3 and 2, 20,000 cycles
     - 60, 40
     - 50.00, 50.00
     - 60.00, 40.00
   * - Switch, VC 0 at 255 and VCs 1 to 7 at 3, 60,000 cycles
     - 66.67, and 4.76 each
     - 50.00, and 7.11 to 7.23, until no grant is made from cycle 6,209 on
       (W1)
     - 66.67, and 4.76 each
   * - The case above, then weights 1, 1, 1, 1, 128, 128, 128 and 128, for
       the next 60,000 cycles
     - 0.194 each for VCs 0 to 3, 24.81 each for VCs 4 to 7
     - nothing sent
     - 0.196, and 24.80 to 24.81 (0.200 to 0.202, and 24.52 to 24.99,
       without the fix of W4)
   * - Endpoint, port p on class p, VC weights 4, 8, 16 and 32, 256-byte
       writes, 30,000 cycles
     - 6.67, 13.33, 26.67, 53.33
     - 7.14, 14.28, 28.58, 50.00
     - 6.66, 13.34, 26.66, 53.34
   * - Switch, equal weights, VC 0 with 1-slot read requests charged 2 to 17,
       VC 4 with 1-slot write responses, 40,000 cycles
     - VC 4 at least half of the charge, or one message per cycle
     - VC 4 0.999 messages per cycle, and 0.847 (12.05% of the charge) when
       the grants are limited to 1.5 per cycle
     - VC 4 1.000 messages per cycle in both
   * - Switch, equal weights, VCs 0 to 3, VC 2 held at its cap of 512 by its
       consumer for 10,000 cycles, then 2,000 cycles after its release
     - 25 each after the release
     - 25.00, 24.93, 25.07, 25.00
     - 25.00, 25.00, 25.07, 24.93
   * - Reserved pools of 0, shared pool of 60 slots, weights 1, 2 and 4
     - 14.29, 28.57, 57.14
     - 14.30, 28.57, 57.13
     - 14.30, 28.57, 57.13
   * - The first case with a flush every 5,000 cycles
     - as the first case
     - 28.53, 49.93, 14.35, 7.19
     - 26.66, 53.30, 13.36, 6.68
   * - Endpoint, ports 0 to 3 on request VC 0 at port weights 1, 2, 4 and 8,
       one 5-slot write per port and cycle, 30,000 cycles
     - 6.67, 13.33, 26.67, 53.33
     - 7.16, 14.27, 28.57, 50.00, with 17,013 cycles in which no grant is
       made although a source is eligible
     - 6.67, 13.33, 26.67, 53.33
   * - Switch, 5-slot messages, weights 0 and 1, 0 and 2, 0 and 255
     - 50 and 50, 33.33 and 66.67, 33.33 and 66.67
     - 50.00 and 50.00 in all three
     - as expected

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A backlogged VC that cannot be granted is passed over and does not
       advance, so the counters of the others run away from it without bound.
       This happens while a stream-limited VC writes its next message and
       while a VC waits for the shared pool with its own cap covering it. With
       VC 0 at 255 and VCs 1 to 7 at 3, VC 0 falls behind by about 3,260 per
       cycle and reaches 2^25 near cycle 10,300. The pairwise order is then
       cyclic, every candidate has another ahead of it, no grant is made and
       the counters never change again, so the link sends only idle flits.
       The model stops granting at cycle 10,268 with the fix of W3 and at
       6,209 without it. The same cause spreads the counters by 348 half
       ranges in 40,000 cycles of the read-request case, by 16 half ranges in
       20,000 cycles when the shared pool is held empty and the VCs run on
       their reserved pools, and leaves 17,013 cycles without a grant in the
       endpoint case with port weights 1, 2, 4 and 8. The width argument of the rule holds
       only for a VC that is granted whenever it is lowest.
     - high
     - Keep a service level per group (the largest counter granted so far)
       and hold every counter at most a fixed lag below it, 2^21 in the
       model. The spread then stays below 0.08 half ranges and no share
       changes. Built: every counter is held within 2^21 of its group's
       service level.
     - ``sw_weight_255_3`` (12,000 cycles, not 100,000) and ``sw_weight_change``,
       and the arbiter checker's assertions that a first grant is made
       whenever a source can take one and that every counter stays within
       2^24 of the level
   * - W2
     - The pull-up takes the lowest backlogged counter, which is the lagging
       counter of a stream-limited VC (W1). With VC 0 at 255 and VCs 1 to 7
       at 3, and the fix of W3 so that the link still runs at cycle 8,000,
       VC 7 idle from cycle 3,000 to 8,000 returns at the level of VC 0. It
       takes 33% of the link, everything that VC 0 leaves, for about
       750 cycles while VCs 1 to 6 get nothing, against 4.76% each.
     - high
     - Pull a counter that is not backlogged up to the service level of W1.
       VC 7 then gets 4.79% from its return. Built.
     - not written: ``sw_weight_idle_return``, one VC idle for 5,000 cycles
       beside a stream-limited VC, each share within 3% over the 1,000 cycles
       after its return. The arbiter checker asserts that a backlogged
       counter is never lifted
   * - W3
     - The second grant goes to the next source in the order whatever its
       counter. With one source per VC (the switch build, or one port per
       class at the endpoint), a VC gets at most one grant per cycle, and
       every cycle in which the aligner has room grants the two lowest VCs.
       No such VC can pass half of the grants, and two VCs split 50:50
       whatever their weights. See the first, second, third, fifth, ninth,
       tenth and last cases of the first table. Review V1 gives the same
       ceilings for the design's switch testbench (50.00 and 50.00% at 3:2,
       50.10% for the weight-200 VC), so they may not come from the source
       queue alone.
     - high
     - Make the second grant only while the aligner's lead is short (at most
       8 slots in the model), or when the candidate's counter is not below
       the first grant's counter plus that grant's product. The latter can be
       registered per pair beside the order bits. This keeps the lead-short
       signal that the rule drops. Built with both conditions: a second grant
       needs a counter within 16 slots of service of the lowest backlogged
       one, or a short lead.
     - ``sw_weight_3_2``, ``sw_weight_100_200_50_25``, ``weight_ratio_vcs``
       and ``tx_packer_switch_weights``
   * - W4
     - A VC that starts level with the others (after a weight write, a flush,
       or a return at the service level) takes a message in each cycle its
       stream offers one until its first charge reaches the order three
       cycles later. At weight 1 beside weight 128 that is two or three
       messages where its share is one in about 690 cycles. In the case of
       the weight write, with the fixes of W1 to W3, VCs 0 to 3 get 0.200%
       against 0.194% (3.2% above) over the 60,000 cycles after the write,
       while the same weights from reset give 0.193%. Loading all 12 inverse
       registers at once instead of one per cycle gives 0.196 to 0.200%.
     - medium
     - Bring each VC's own products into its order one cycle after the grant,
       for example by adding its grants in flight to its side of each pair
       compare. With a lag of one cycle the model gives 0.196%. Partly
       built: a grant shows in the order two cycles after it is made, and a
       VC whose weight has just changed is lifted to the service level.
     - ``sw_weight_change``, the weight write of the first table, each share
       within 3% over the 60,000 cycles after the write, and
       ``tx_packer_weight_change``
   * - W5
     - The rule cannot meet the first three cases while a switch source of
       10-slot messages beside other busy sources takes only about 0.75 rows
       per cycle into its queue, as review V1 found. In the model, with each
       switch stream taking three rows in four cycles and the fixes of W1 to
       W3, the weight-200 VC gets 50.00% against 53.33% (6.25% below), the
       VCs at 3 and 2 get 50.00 and 50.00%, and the VC at 255 gets 50.00%
       against 66.67%.
     - high
     - Mend the row rate of the switch source queue with the arbiter. Built:
       each source queue stages four rows and the row store takes the two
       oldest of one source in one cycle.
     - ``sw_weight_3_2``, ``sw_weight_100_200_50_25``, ``tx_packer_row_rate``
       and ``tx_packer_switch_row_rate``
   * - W6
     - The rule weighs both levels that the plan names, the VCs and the ports
       within a request VC, and charges as before. It keeps no quantum and no
       round, and it orders by compare rather than by sign, so it is not
       deficit round robin as the plan's unit table and its statement that
       deficits may go negative describe it. A weight-normalized service
       counter is a deficit with its sign reversed, but whether that meets the
       requirements' "deficit-weighted arbitration across ports and classes"
       is for the project lead to decide. No failing case.
     - low
     - Reword the plan and the design page once the lead accepts the reading.
       The reading is accepted: the counters are deficits normalized by
       weight, and the design page describes the rule as built.
     - none
   * - W7
     - The interface says that a new weight takes effect within a few cycles.
       Under the rule it reaches the inverse registers within 13 cycles and
       the order three cycles later, and grants made before that are charged
       at the old weight. A testbench cannot check the bound until it is
       given, and the reset value of the inverse registers (32,768, the
       inverse of the reset weight 1) is not stated.
     - low
     - Give the bound in cycles and the reset value in the interface. Done:
       the interface gives the cycle from which a new weight is charged.
     - ``sw_weight_change``, whose window opens after the bound

Review of the ready reference and second-grant rule
---------------------------------------------------

The reviewed rule changes three things in the transmit arbiter, at the VC level
and at the port level alike. The near reference is the lowest counter among the
sources that could take a first grant in the cycle before, in place of the
lowest backlogged one. The near span is 16 slots of service at that source's
weight plus 16 at the candidate's own weight. A source may take the second
grant, near or not, when no source ahead of it that can take a first grant
holds a whole message behind the one it offers. The short-lead rule stays.

The cases were worked in a cycle model of the packer, written from the RTL and
not kept in the repository. It has the service counters with their lag, level,
lift and hold, the near and short-lead rules, the grant room, the aligner's
three-row fetch with the row-store banks, a flit every second cycle, streams of
one row per cycle and paced sources as the switch testbench paces them. Credits
are modelled only in the pool cases. On today's rule it gives 86.02 and 76.37%
for two switch inputs in which a VC at weight 62 sends paced 1-slot messages
beside VCs at weight 1 and 2 (86.45 and 76.77% in the switch testbench), and it reproduces the figures of a second grant from any
source and of a short lead at two rows, except the 4.97% of the VCs at weight 3
beside one at 255, where it gives 4.76%. Share errors behind a stream-limited
VC may therefore be larger in the RTL than in the model. With the rule, the
model gives 99.59 and 99.24% for those inputs, and every reference case of the
previous review within 3%. The rule was then built with the changes given in
the Fix column, and the covering tests were run on the built design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Switch, VC 0 at 255 and VCs 1 to 7 at 3, every stream kept full with
       17-slot messages. VC 0 is granted as soon as each message is whole, so it
       never holds a second one, and the last part of the rule lets a weight-3
       VC follow every grant of VC 0. The followers take grant room that VC 0's
       next message needs. The model gives VC 0 71.09% against the 75.56% that
       its stream carries, and each weight-3 VC 4.12 to 4.17% against 3.49%.
       Today's rule gives both exactly. Restricting that part of the rule to a
       first grant of one row meets this case and the others in the model.
     - high
     - Partly. The second grant behind sources that have nothing more is
       allowed only where each of them offers a one-row message. In the RTL
       this case misses before and after the change, so the model is milder
       here than the design. VC 0 gets well under what its stream carries.
       While VC 0 writes a message it is not in the near reference, so the
       weight-3 VCs can pair up and take its grant room. A source that is
       writing a message is not kept in the reference. Listed as a known
       issue.
     - ``sw_weight_255_3_17`` (fails, listed), and
       ``tx_packer_switch_stream_limited`` (fails, listed)
   * - R2
     - Switch, VC weights 17, 1, 63, 1, 38, 4, 2 and 223, messages of 10, 12,
       3, 5, 12, 16, 11 and 1 slots, VC 7 paced at 0.25 and VC 2 at 0.514
       slots per cycle, the other VCs kept full. The weighted max-min shares
       need 1.02 grants per cycle. The wider span pairs two messages of several
       rows where one alone covers the link, the lead fills, and VC 7's 1-slot
       messages then wait and leave alone. The model gives 89.07% of the flit
       capacity against 91.68% today and 98.73% with a second grant from any
       source. Without the wider span it gives 92.32%.
     - high
     - Done. The span widened by the candidate's own weight is not built. The
       near span is 32 slots of service at the reference's weight.
     - ``sw_share_paced_223``, and ``tx_packer_fill`` and
       ``tx_packer_switch_fill``
   * - R3
     - Endpoint, only VC 0 busy, port 0 at port weight 62 with 1-slot read
       requests charged 2 and paced at 0.57 per cycle, ports 1 to 3 with 17-,
       11- and 4-slot writes. Today's rule gives 89.36% of the flit capacity in
       the model, so the port level has the fault of the VC level, and the rule
       gives 99.52%. The drafted figures cover only the VC level.
     - medium
     - Done. The rule applies to the ports of a request VC as to the VCs.
       At the top level this case misses on another cause, the far side's
       shared pool filling behind VC 0, listed as a known issue.
     - ``weight_port_paced_62`` and ``_full`` (fail, listed), and
       ``tx_packer_fill``
   * - R4
     - ``sw_read_charge``: VC 4 is granted in every cycle and never holds a
       second whole message, so VC 0's read requests follow it in every cycle.
       The model gives VC 0 1.00 read requests per cycle against 0.50 today,
       with VC 4 at one message per cycle in both. The test still passes, but
       VC 0 then asks for about 9.5 response slots per cycle against the 7.5 of
       the return link, so the response-size charge no longer holds reads back
       while the forward link has room.
     - low
     - Accepted. With the one-row restriction VC 0 stays at 0.5 read requests
       a cycle. The design description says that the read charge orders reads
       but does not cap them while the link has room.
     - ``sw_read_charge_s1`` and ``_s3``, with VC 0's rate given beside VC 4's
   * - R5
     - The last part of the rule adds a 20-wide AND-OR over the registered order
       per source beside the first pick, and the wider span turns a constant
       word of the near compare into an adder row. Review V6 still has no figure
       for the path through the second grant.
     - medium
     - Done. The arbiter laid out alone meets 450 MHz at both source maps
       (``make pnr``). In ``make synth`` its worst paths end at the near
       registers, which miss before layout like the rest of the arbiter.
     - ``make synth``, and a unit synthesis of ``tbl_tx_arb`` at the endpoint's
       and the switch's source maps, before and after
   * - R6
     - The new registers of the sources that could take a grant must clear at
       reset and at a flush, with every near bit set while none is set, as with
       no backlogged source today. No failing case was found at a weight change
       (0.20% and 24.76 to 24.85% in the model, against 0.19 and 24.81%).
     - low
     - Done. The registers clear at reset and at a flush, and every near bit
       is set while none is set. The checker builds its reference of the
       one-row rule from the source queue's descriptor ports.
     - ``sw_restart_flush``, ``sw_weight_change``, ``tx_packer_weight_change``
       and the arbiter checker
   * - R7
     - The interface says only that the switch port arbitrates across the VCs
       with the VC weights. The tests and this review use weighted max-min with
       the link kept full and a tolerance of 3% of each share, which the
       interface does not state. No failing case.
     - low
     - Done. The interface states weighted max-min sharing with the link kept
       full, each share within 3%.
     - none

Review of the deferred idle close of the inbound bridge
-------------------------------------------------------

The reviewed rule closes an idle write burst by the timer only while the write
data queue is empty and no close is pending, so that a header that closes its
source's burst in the next cycle always finds room. The idle count is widened
to 8 bits, and a burst idle for 255 cycles is closed under today's rule (room
for one burst). Header closes, reads and the one close per cycle are unchanged.
The cases were worked by hand from the RTL and the drafted rule, and nothing
was simulated for this review. The drafted rule was measured only in the inbound
bridge's unit testbench, where it brings four classes of 256-byte writes to
112.9 B per cycle at weights 1:1:1:1 and 4:8:16:32. The rule was then built with
the changes given in the Fix column.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - HBM takes W in 80% of cycles, class 0 sends saturated 256-byte writes and
       port 1 sends one 64-byte write in class 1. The write data queue then
       always holds a burst, so the class-1 burst waits 255 cycles where the
       interface promises that a lone request is issued within 16 cycles. The
       same holds with HBM always ready when W is offered more than one beat
       per cycle. With ``CLASS_LIMIT[1]`` at 1, every further class-1 write of
       another port waits for that index, so class 1 moves about one write per
       260 cycles where it moved one per 40, because of another class's load.
       A deferral of a few cycles (room for two up to idle 20, then room for
       one) would bound the loss.
     - medium
     - Done. Room for one burst is enough after 31 idle cycles while headers
       wait for write-data room, and after 255 in any case. The bound is
       stated in the interface. The ``CLASS_LIMIT[1]`` half of the case is not
       tested.
     - ``axi_in_four_class_writes``, whose third phase takes W in 80% of
       cycles and checks that one idle write beside a three-class stream is
       issued within the bound
   * - S2
     - Ports 0 to 3 of class 0 each leave an idle write burst while class 1
       keeps the write data queue busy. The idle bursts now stay in all four
       places, so a header of a fifth source must close the burst of the next
       place in turn, which needs room for one. It waits and the parser leaves
       its VC, the stall the rule removes for a source's own burst. The place
       in turn may hold an active burst, whose merging then ends early. Use case
       1 has 16 sources on four places. Preferring a burst idle for 16 cycles or
       more as the one to close would avoid both.
     - medium
     - Done. A new source takes a free place, then a place whose burst has
       been idle for 16 cycles or more, then the next place in turn.
     - ``uc1_random_l200``, ``uc1_random_l200_s2``, ``review_hbm_merge``,
       ``write_four_ports_alternate``, and the rates of ``axi_in`` for four
       classes in runs of three and four ports of one class alternating
   * - S3
     - The rate is measured only in the unit testbench, which feeds the VCs in
       runs of 16 times the weight in slots, so idle bursts there are longer
       than behind the service-counter arbiter. A deferred timer close lands
       in a cycle in which the queue is empty, and a header close in each of
       the next two cycles then meets one burst queued and one pending, so the
       claim that the parser can only lose fewer cycles is not shown. At
       4:8:16:32 the waiting slots in the unit testbench still grow by 120 in
       20,000 cycles.
     - medium
     - Done. The top-level tests of four classes at L = 100 pass at both
       weight sets. At 4:8:16:32 the far side still writes VC 3 slightly
       slower than it arrives, listed as a known issue.
     - ``weight_vcs_at_peer_l100``, ``weight_ratio_vcs``, a top-level test of
       four classes of saturated 256-byte writes at L = 100, at reset weights
       and 4:8:16:32 (at least 90% of the flit capacity), and
       ``axi_in_four_class_writes`` at both weight sets
   * - S4
     - The drafted checker property (a closed write burst always finds room in
       the write data queue) holds on today's design as well, so it cannot
       catch a wrong timer rule, and the cover point of the 255-cycle fallback
       fires in no drafted test except the one of S1.
     - low
     - Done. The checker asserts the timer rule (``a_idle_close``) and counts
       the closes that used the fallback, which the unit test's phase with W
       taken in 80% of cycles reaches.
     - the bridge checker, with an assertion of the timer rule itself and of
       the bound, and the ``axi_in`` case of S1

Review of the layout repairs
----------------------------

The reviewed changes re-time or re-place the units whose layouts missed in
``make pnr``, and move the logic that lay between units into units of their
own. One change alters the cycle timing at unit ports and was reviewed from its
draft: the receive buffer's staged rows are registered in the tail-row gather
instead of the row-write queue. Nothing changes at the receive buffer's own
ports. The others were reviewed from their commits, with the flow settings of
the rows and the shared layout files checked for anything that eases a
constraint or a check. The inbound response unit's change was also compared
cycle by cycle with the design before it. The cases were worked by hand from
the RTL, and nothing was laid out for this review. The layout figures below
are those of ``make pnr-unit`` runs of the changed rows, read from their
reports.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RXBUF-1
     - If the row-write queue's checker builds its expected entries from the
       queue's own stage selects, it can no longer fail for a fault in those
       selects, for example a select registered from the entry one above.
     - must fix
     - Done. The checker keeps its own one-cycle copy of the entry selects and
       compares each entry with the registered row pushed into it. A run on a
       copy of the queue with a shifted stage select was not made.
     - ``rxbuf``, ``rx_frame_held2``, ``_held3``, ``_held2_last`` and
       ``rx_frame_malformed_random``, with the bound checker
   * - RXBUF-2
     - The queue gains paths from its staged-row input to its head and held
       rows, which the port budgets time as input to output in 888 ps, on a
       die set by its pins.
     - must fix
     - Done. The head and held selects are formed from registers, so the
       input meets one AND-OR. The queue meets setup at WC with 57.5 ps to
       spare and the gather with 1.8 ps.
     - ``make pnr`` (``tbl_rxbuf_wq``, ``tbl_rxbuf_gather``), and the head and
       held row assertions of the queue checker
   * - RXBUF-3
     - The gather takes 8,192 more registers on short paths from ``up_slots``,
       each of which needs about the clock tree's delay in hold buffers at the
       fast corner.
     - note
     - Done with the hold repair unchanged. The gather has 240,446 cells after
       layout, against 209,079, and 29.0 ps of hold slack at BC.
     - ``make pnr`` (``tbl_rxbuf_gather``)
   * - RXBUF-4
     - The checker is bound to the input that the change renames.
     - note
     - Done.
     - ``make lint``, ``make elab``, ``rxbuf``
   * - RXBUF-5
     - The description of the row-write queue and the layout figures of the
       gather and the queue must follow the change.
     - note
     - Done in the design description and the synthesis page.
     - none
   * - RXBUF-6
     - The flat netlist is unchanged, so the receive buffer's figures of
       ``make synth`` should move only between the gather and the queue.
     - note
     - Done. In ``make synth`` of the merged design the receive buffer's
       worst unit is its VC lists, at -1.4 ps in the endpoint and -30.9 ps in
       the switch port (it was the receive buffer at -336.2 ps there).
     - ``make synth``, both builds
   * - RSP-1
     - The inbound response unit builds each row, its header marks, slot count
       and end of message a cycle ahead and sends them from flops. The change
       was made as one that keeps the ports cycle for cycle, without a draft.
     - note
     - Compared. At the unit's ports the rows, slot counts, header marks,
       message ends, retires and list takes of every cycle match the design
       before it in five runs of the inbound bridge's unit test (``axi_in``
       and its ``merged_status``, ``limit_held``, ``read_order`` and
       ``four_class_writes`` cases, seed 1, Verilator). The traces hold no
       cycle in which a row is offered while ``ib_src_ready`` is low, so a
       held row was not compared. The new unit case holds rows for 1 to 9
       cycles and passes on the design before and after the change, and a
       trace of the unit's ports over it and the default case is the same in
       both, held cycles included. With a balanced clock tree the unit's
       layout meets setup at WC with 114.2 ps to spare.
     - the ``axi_in`` rows and ``axi_in_held_rows``
   * - RSP-2
     - The response unit now takes whether a class waits to retire from a
       flop loaded with the next cycle's pick, and builds the next row as if
       no flush came in. The second changes the row, header marks, slot count
       and end of message that the unit drives in the cycle after a flush,
       while its valid is low, which no consumer reads. This was not reviewed
       independently.
     - note
     - Checked from the consumer's loads (the source queue loads
       these fields only when it takes a row) and by a copy of the unit
       before the change run beside it in the unit test, which showed no
       difference on control outputs or valid rows over 19 runs. The unit
       meets setup at WC with 12.5 ps to spare and has no failing endpoint
       in ``make synth``.
     - the ``axi_in`` rows, ``axi_in_held_rows``, ``rsp_ready_patterns_l20``,
       ``_l200`` and ``restart_under_responses``
   * - FLOW-1
     - A ``flow.NAME=VALUE`` word of a row is read after every setting of
       ``syn/pnr/config.mk``, so a row can replace any of them, for example
       ``SDC_FILE``, ``HOLD_SLACK_MARGIN``, ``POST_CTS_TCL`` (the second hold
       repair) or the Liberty files of a corner, and ``syn/pnr/report.py``
       does not show which words a row sets. No row uses one of these.
     - must fix
     - Done. ``make pnr-unit`` refuses a row that sets the design, netlist,
       constraints, utilization, corners, their Liberty files or the second
       hold repair, or a hold margin under 20 ps. The report lists each row's
       settings and fails a layout made for another row.
     - a ``make pnr-unit`` run of a row with such a word, which must fail
   * - FLOW-2
     - The switch port's row store takes a macro fence, a clock pin at the
       middle of the bottom edge and a clock tree built without regard to the
       data paths
       (``CTS_ARGS=-no_timing``). The default tree options that this replaces
       are always on in the router's tree builder, so nothing is eased. The
       fence is given in absolute microns of today's die, which follows the
       cell area, so an RTL change can move the die edge past it. The option
       ``-no_timing`` belongs to the router alone and now stands in
       ``syn/pnr/units.txt`` rather than in ``tools/``.
     - note
     - Partly done. The option is now named by the row word ``cts=balanced``,
       which ``tools/pnr.mk`` turns into the router's option. With a 50 ps
       hold margin and a second hold repair after global routing the switch
       port's row store passes (setup 105.8 ps at WC, hold 10.9 ps at WC and
       12.6 ps at BC). The fence is still in absolute microns. The endpoint's
       row store still misses, after five floorplans were tried (see the
       synthesis page).
     - ``make pnr`` (``tbl_tx_rowram``, ``switch.tbl_tx_rowram``)
   * - FLOW-3
     - The outbound trackers take a macro halo of 10 um, the write tracker a
       core utilization of 40%, and a hook that moves each register-file macro
       by at most a track and a half so that its pins lie between two M5
       tracks. These are floorplan settings and ease no check. With the halo
       alone the read tracker routed clean, but its equivalence proof ran out
       of time,
       because synthesis joined the ready queue's distance registers, which
       differ by constants. The queue now keeps one write pointer, which
       keeps the ports cycle for cycle, because each entry's distance was its
       index less that pointer.
     - note
     - Done in the RTL and the rows. The read tracker passes, with 225.2 ps
       of setup slack at WC and 17.5 ps of hold at BC, and the write tracker
       with 448.3 ps and 27.8 ps.
     - ``make pnr`` (``tbl_axi_out_rtrk``, ``tbl_axi_out_wtrk``), the
       ``axi_out`` rows
   * - FLOW-4
     - The port budgets of two units do not add up to one cycle, and a unit
       without registers (the slot map, the completion steering, the event
       merge, the debit gate, the read qualifiers, and the queue's new
       staged-row paths) is given 888 ps between
       two others that each assume their neighbour spends 667 ps. The unit
       layouts therefore do not time the paths that cross such a unit, and
       ``make synth`` of the whole build remains their only timing.
     - note
     - Accepted. Stated here.
     - ``make synth``
   * - FLOW-5
     - The gate-level checks added to ``make pnr`` make it fail unless both
       builds pass, also when the netlist is missing. Nothing in them eases a
       layout check.
     - note
     - Accepted.
     - ``make pnr``
