Tablas-SUL interface specification
==================================

Tablas-SUL moves AXI4 loads and stores between two dies, or between a die and a
scale-up switch, over one 400 Gb/s link in each direction. It runs on one clock
(``clk``, 450 MHz) with one active-low asynchronous reset (``rst_n``). Traffic is
carried in 256-byte flits over eight credited virtual channels (VCs): a request
VC and a response VC for each of four traffic classes. Every flit is protected
by a CRC-32 and by go-back-N replay. The receiver keeps a shared receive buffer
with a reserved pool per VC and a shared pool, and returns credits to the sender
as deltas with periodic absolute resynchronization.

Two builds share the link layer. The endpoint build (``tbl_endpoint``) has four
AXI4 subordinate ports on which local requesters issue remote loads and stores,
and one AXI4 manager port on which requests from the peer reach local memory
(HBM). The switch-port build (``tbl_switch_port``) replaces both bridges with
eight per-VC message streams in each direction toward a switch crossbar.

This document gives everything that is seen at the ports and registers. The
numbers in it are the ones tests must use.

Clock and reset
---------------

Every port is synchronous to the rising edge of ``clk``. ``rst_n`` is
asynchronous on assertion and must be released synchronously to ``clk``. While
``rst_n`` is low, every ready and valid output of the block is low, so no port
accepts or offers a transfer. In the first cycle after ``rst_n`` rises, every
AXI subordinate port accepts its first transfer and an APB access can start.
``pready`` and ``sw_tx_ready`` are high from the second cycle. Requests taken
before the link is up are held until it is up.

A reset of one instance while its peer runs is seen by the peer as a peer reset
(see `Link initialization`_). Reset values of the registers are given in the
register map.

Endpoint ports
--------------

The four subordinate ports are packed into flat vectors. Port ``p`` of a field
of width ``W`` is the slice ``[W*p+W-1:W*p]``.

AXI4 subordinate ports (remote loads and stores)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================  =====  =========  ==============================================
Signal             Dir    Width      Meaning
=================  =====  =========  ==============================================
``s_axi_awvalid``  in     4          write address valid, one bit per port
``s_axi_awready``  out    4          write address ready
``s_axi_awid``     in     4 x 6      write ID
``s_axi_awaddr``   in     4 x 48     byte address in the destination's space
``s_axi_awlen``    in     4 x 8      beats minus one
``s_axi_awsize``   in     4 x 3      bytes per beat, 1 to 64
``s_axi_awburst``  in     4 x 2      FIXED (0), INCR (1), WRAP (2)
``s_axi_awqos``    in     4 x 4      traffic class is ``awqos[3:2]``
``s_axi_awuser``   in     4 x 8      destination die
``s_axi_wvalid``   in     4          write data valid
``s_axi_wready``   out    4          write data ready
``s_axi_wdata``    in     4 x 512    write data
``s_axi_wstrb``    in     4 x 64     byte strobes
``s_axi_wlast``    in     4          last beat of the burst
``s_axi_bvalid``   out    4          write response valid
``s_axi_bready``   in     4          write response ready
``s_axi_bid``      out    4 x 6      write response ID
``s_axi_bresp``    out    4 x 2      OKAY, SLVERR or DECERR
``s_axi_arvalid``  in     4          read address valid
``s_axi_arready``  out    4          read address ready
``s_axi_arid``     in     4 x 6      read ID
``s_axi_araddr``   in     4 x 48     byte address
``s_axi_arlen``    in     4 x 8      beats minus one
``s_axi_arsize``   in     4 x 3      bytes per beat
``s_axi_arburst``  in     4 x 2      burst type
``s_axi_arqos``    in     4 x 4      traffic class is ``arqos[3:2]``
``s_axi_aruser``   in     4 x 8      destination die
``s_axi_rvalid``   out    4          read data valid
``s_axi_rready``   in     4          read data ready
``s_axi_rid``      out    4 x 6      read ID
``s_axi_rdata``    out    4 x 512    read data
``s_axi_rresp``    out    4 x 2      response of this beat
``s_axi_rlast``    out    4          last beat of the burst
=================  =====  =========  ==============================================

AXI4 manager port to local HBM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The manager port carries the peer's requests to local memory. Every burst is
INCR with ``axsize`` = 7 (128 bytes per beat), starts at the 16-byte aligned
address of its first data slot, is at most 256 bytes long and never leaves one
aligned 256-byte block, so it never crosses a 4 KB boundary. Transactions are
presented one at a time. The next is presented only once HBM has taken the
address and every data beat of the one before, so while ``m_axi_awready`` or
``m_axi_wready`` is held low no read is issued, and while ``m_axi_arready`` is
held low no write.

=================  =====  ======  ==================================================
Signal             Dir    Width   Meaning
=================  =====  ======  ==================================================
``m_axi_awvalid``  out    1       write address valid
``m_axi_awready``  in     1       write address ready
``m_axi_awid``     out    4       ``{source port, class}`` of the request
``m_axi_awaddr``   out    48      byte address
``m_axi_awlen``    out    8       0 or 1
``m_axi_awsize``   out    3       always 7
``m_axi_awburst``  out    2       always INCR
``m_axi_wvalid``   out    1       write data valid
``m_axi_wready``   in     1       write data ready
``m_axi_wdata``    out    1024    write data
``m_axi_wstrb``    out    128     byte strobes
``m_axi_wlast``    out    1       last beat
``m_axi_bvalid``   in     1       write response valid
``m_axi_bready``   out    1       write response ready
``m_axi_bid``      in     4       write response ID
``m_axi_bresp``    in     2       write response
``m_axi_arvalid``  out    1       read address valid
``m_axi_arready``  in     1       read address ready
``m_axi_arid``     out    4       ``{source port, class}``
``m_axi_araddr``   out    48      byte address
``m_axi_arlen``    out    8       0 or 1
``m_axi_arsize``   out    3       always 7
``m_axi_arburst``  out    2       always INCR
``m_axi_rvalid``   in     1       read data valid
``m_axi_rready``   out    1       read data ready
``m_axi_rid``      in     4       read ID
``m_axi_rdata``    in     1024    read data
``m_axi_rresp``    in     2       read response
``m_axi_rlast``    in     1       last beat
=================  =====  ======  ==================================================

APB4 register port and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===========  =====  =====  ======================================================
Signal       Dir    Width  Meaning
===========  =====  =====  ======================================================
``psel``     in     1      select
``penable``  in     1      access phase
``pwrite``   in     1      write
``paddr``    in     12     byte address, 4-byte aligned
``pwdata``   in     32     write data
``pstrb``    in     4      byte lanes written
``pprot``    in     3      ignored
``prdata``   out    32     read data
``pready``   out    1      high from the second cycle after reset, so there are no
                           wait states
``pslverr``  out    1      error on an unmapped or unaligned address
``irq``      out    1      level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
===========  =====  =====  ======================================================

PCS interface
~~~~~~~~~~~~~

A flit is sent as two 1,024-bit beats, beat 0 first. ``pcs_tx_sof`` and
``pcs_rx_sof`` mark beat 0. Beats of one flit need not be in consecutive cycles.
The receiver restarts a flit on every beat that has the start-of-flit bit set,
and drops a beat 1 that has no beat 0 before it, so a reset or a lost beat
between the two beats of a flit costs only that flit.

================  =====  =====  =================================================
Signal            Dir    Width  Meaning
================  =====  =====  =================================================
``pcs_tx_valid``  out    1      transmit beat valid
``pcs_tx_ready``  in     1      the PCS takes the beat
``pcs_tx_sof``    out    1      the beat is beat 0 of a flit
``pcs_tx_data``   out    1024   beat
``pcs_rx_valid``  in     1      receive beat valid (no backpressure)
``pcs_rx_sof``    in     1      the beat is beat 0 of a flit
``pcs_rx_data``   in     1024   beat
================  =====  =====  =================================================

Switch-port streams
-------------------

In the switch-port build, ``tbl_switch_port`` has the PCS, APB and interrupt
ports of the endpoint and, in place of the AXI ports, one message stream per VC
in each direction. A stream beat carries up to eight 16-byte slots of one
message, in place (slot ``k`` at bits ``[128k+127:128k]``), with ``nslots``
valid slots starting at slot 0. The first beat of a message has ``sop`` set and
starts with the header slot. Every beat except the last of a message is full.

==================  =====  ========  ==============================================
Signal              Dir    Width     Meaning
==================  =====  ========  ==============================================
``sw_tx_valid``     in     8         a message beat toward the link, per VC
``sw_tx_ready``     out    8         the link takes the beat
``sw_tx_data``      in     8 x 1024  beat
``sw_tx_nslots``    in     8 x 4     valid slots, 1 to 8
``sw_tx_sop``       in     8         first beat of a message
``sw_tx_eop``       in     8         last beat of a message
``sw_rx_valid``     out    8         a message beat from the link, per VC
``sw_rx_ready``     in     8         the crossbar takes the beat
``sw_rx_data``      out    8 x 1024  beat
``sw_rx_nslots``    out    8 x 4     valid slots
``sw_rx_sop``       out    8         first beat of a message
``sw_rx_eop``       out    8         last beat of a message
==================  =====  ========  ==============================================

The link takes a message only once it has all of its beats, and arbitrates
across the VCs with the VC weights. When the streams offer more than the link
carries, the link is kept full, a VC that offers less than its weighted share
gets all that it offers, and the others share the rest by weight, each share
within 3% of that weighted max-min share. A stream
whose ready is held low stops only its own VC, and only once that VC holds its
cap of the shared pool.

The arbitration charges each message its slots, and a read request its response
size (one slot plus the response's data slots).

A message counts as taken by the link when its last beat is taken. When the
link flushes (after a peer reset, a link failure or a restart), the messages
taken before the flush may be lost. A message whose first beats were taken
before the flush is kept, and the source must go on with its remaining beats.
The message is then sent whole in the new session. In the flush cycle
``sw_tx_ready`` is low.

On the receive side a message is started on ``sw_rx_*`` only once the link
holds all of its slots. A message that was started before a flush is
finished after it, with its remaining beats and ``sw_rx_eop``, so a receive
stream never carries a cut message and never starts a message inside another
one. A beat that is valid at the flush stays valid until it is taken. The
messages not yet started at the flush are discarded.

Each receive stream holds up to 40 slots of its VC beside the 1,024 rows of
the receive buffer: up to 32 read from the rows and not yet sent as beats, and
the eight of the beat in its ``sw_rx`` output register. While its ready is held
low, a VC can therefore keep 40 slots more than its rows hold. The depth is the
same for every VC.

Flit format
-----------

A flit is 2,048 bits made of 16 slots of 128 bits. Slot ``s`` is flit bits
``[128s+127:128s]``. Beat 0 holds slots 0 to 7 and beat 1 slots 8 to 15. Byte
``i`` of the flit is bits ``[8i+7:8i]``. Slot 0 is the control slot and slots 1
to 15 carry payload.

Slot 0
~~~~~~

==========  =========================================================================
Bits        Field
==========  =========================================================================
[2:0]       flit type: 0 idle, 1 data, 2 credit, 3 sync, 4 init
[3]         link-up, set in every flit sent by a side that is up
[4]         init-ack, in init flits
[5]         NAK, in data, idle and credit flits
[7:6]       zero
[17:8]      sequence number, in data flits (zero in the others)
[27:18]     ack, the sender's next expected sequence number (data, idle, credit)
[31:28]     zero
[44:32]     credit update 0, in data and idle flits
[57:45]     credit update 1, in data and idle flits
[63:58]     zero
[93:64]     slot kinds, 2 bits for each payload slot ``s`` at ``[64+2(s-1)+:2]``
[95:94]     zero
[127:96]    CRC-32
==========  =========================================================================

A credit update field is 13 bits: bit 0 valid, bits [3:1] VC, bit 4 pool (0
reserved, 1 shared), bits [12:5] a count of 1 to 255 slots.

The slot kinds are 0 empty, 1 header, 2 data and 3 strobe. Payload slots of
control flits are empty by kind.

The CRC is the IEEE 802.3 CRC-32 exactly as Python ``zlib.crc32`` computes it,
over the 256 bytes of the flit in byte order with bytes 12 to 15 (the CRC field)
taken as zero. The CRC field holds the result with its least significant byte in
byte 12. The vectors in ``dv/tests/cases/crc_vectors.txt`` are generated this
way.

Flit types
~~~~~~~~~~

Data flits carry messages in slots 1 to 15. They are the only sequenced flits,
and the only ones kept for replay. Idle, credit, sync and init flits are control
flits, which are never sequenced or replayed.

A credit flit carries no slot-0 credit updates. Its slot 1 holds one 8-bit
count for every (VC, pool) pair: byte ``i`` of slot 1 is the count of pair
``i = 2 x VC + pool``, and zero means no update. All 16 counts come from one
selection, so a pair never appears twice.

A sync flit carries the cumulative freed count of every (VC, pool) pair, 13 bits
each in 16-bit lanes: pairs 0 to 7 in lanes 0 to 7 of slot 1 (lane ``j`` at
slot bits ``[16j+12:16j]``), and pairs 8 to 15 in lanes 0 to 7 of slot 2. It
carries no ack and no credit updates.

An init flit carries the sender's receive-buffer sizes: slot 1 lane ``v`` is the
reserved pool of VC ``v`` (64 slots), and slot 2 lane 0 is the shared pool
(7,552 slots). It carries no ack and no credit updates.

Messages
--------

A message is one header slot, zero to two strobe slots and zero to sixteen data
slots, in that order. Its slots are contiguous in the flit's slot stream, and a
message may continue into the next data flit. The data of one message lies in
one aligned 256-byte block, so a message has at most 19 slots. A streamed 64-byte
write is five slots, three to a flit.

Header slot
~~~~~~~~~~~

=========  ==========================================================================
Bits       Field
=========  ==========================================================================
[1:0]      opcode: 0 read request, 1 write request, 2 read response, 3 write response
[4:2]      VC: request VCs 0 to 3 are classes 0 to 3, response VCs 4 to 7 likewise
[5]        pool charged at the receiver (0 reserved, 1 shared)
[10:6]     data slots that follow, 0 to 16 (0 for read requests and write responses)
[11]       partial write: strobe slots follow the header
[13:12]    source port of the requester
[23:14]    tag: read tag in [21:14], or 10-bit write tag
[31:24]    source die (requests: the requester's ``DIE_ID``; responses: the responder's)
[39:32]    destination die (requests: ``AxUSER``; responses: the request's source die)
[41:40]    response status, in responses
[46:42]    read requests: data slots of the response, 1 to 16
[95:48]    address of the first data slot, 16-byte aligned
[103:96]   read requests: the requester's ``PORT_WEIGHT`` byte ``p``, ``p`` the source port
[127:104]  zero
=========  ==========================================================================

Bits [103:96] are zero in every message except a read request. The weight is
the value of ``PORT_WEIGHT`` when the port forms the request's header, so a
request that then waits in the port's queue to the link carries the value of
that time. A switch port forwards every header unchanged, so the weight
reaches the responder as the requester set it.

Every slot of a message is fully defined. A byte of a write whose strobe is
clear is sent as zero, and so are the bytes of a slot that a read response does
not cover. A response copies the port, tag and address of its request. A read response
has as many data slots as its request asked for. A write request covers the
16-byte slots that its bytes touch. If any byte of a covered slot is not
written, the message carries strobe slots: one when it has up to eight data
slots, two otherwise. Strobe bit ``16d+b`` enables byte ``b`` of data slot
``d``, and strobe slot ``k`` holds bits ``[128k+127:128k]`` of that vector.

A receiver counts a message as malformed when its header gives more than 16
data slots, when a header slot appears inside a message, when a data or strobe
slot appears outside one, or when the strobe slots do not match the header. It
then resynchronizes at the next header slot. Nothing of a malformed message is
delivered, and the slots up to the next header slot belong to it. Its slots
are freed as those of a response on a request VC are, each one to the VC and
pool of the last header before it. A slot ahead of the first header of a
session has no such header and is freed to VC 0, pool 0. Empty slots inside a
message are skipped.

Source and destination dies, and a tag in every response, let a switch route
each response back to its requester and let the requester match write
responses by tag rather than by order.

Flow control
------------

Pools and credits
~~~~~~~~~~~~~~~~~

The receive buffer has 1,024 rows of eight slots. Each VC has a reserved pool of
64 slots, and all VCs share a pool of 7,552 slots. The sender keeps, for every
(VC, pool) pair, a consumed count C and a returned count R, both modulo 8,192,
and ``(C - R) mod 8192`` is the pair's slots in use. The credits of a VC's
reserved pool are its size less its slots in use. The shared pool is counted
once for all VCs, and its credits are its size less the shared slots in use of
every VC together. The sizes come from the peer's init flit.

A message is sent only when one pool holds credits for all its slots. The
sender takes the VC's reserved pool if it covers the message, or else the shared
pool if it covers the message and the VC's shared slots in use plus the message
stay within the VC's cap (``VC_CAP``). The chosen pool is written into the
header, and the receiver charges the message to it. A message never needs more
than 19 slots, so every VC can make progress through its reserved pool even when
the shared pool is empty.

Credit return
~~~~~~~~~~~~~

The receiver counts, per pair, the slots freed by its consumers (F) and the
slots it has reported (P). A message's slots count as freed once its consumer
has passed it on. In the switch build that is when its last beat is loaded into
the ``sw_rx`` output register, up to one beat before the stream takes it.
Pending slots are reported as deltas in the credit fields of data and idle
flits. A pair becomes due when its pending count reaches the threshold of
``CREDIT_CFG``, or when it has been pending for the timer of ``CREDIT_CFG``. The
two due pairs that have waited longest go into slot 0. When more than four pairs
are due, more than the slot 0 of the next two flits can carry, a credit flit
carries every pending pair.

Every ``SYNC_INTERVAL`` flits the receiver sends a sync flit with every F, and
sets every P to F when it builds it. The sender applies credit information in
flit order from every flit with a good CRC, whatever its sequence number. A
delta adds to R. A sync value S replaces R only when
``(S - R) mod 8192 <= (C - R) mod 8192``. Otherwise that value is ignored, while
the other values of the flit are judged on their own, and ``CNT_SYNC`` counts
one for the flit however many of its values were ignored. A delta lost with a
corrupted flit is therefore restored by the next good sync, and a lost sync by
the one after. At the moment a sync is applied with no update in flight, the
sender's view of each pair equals the receiver's free space exactly.

Link protocol
-------------

Sequence numbers and acknowledgement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Data flits carry a 10-bit sequence number, starting at 0 when the link comes up.
The sender keeps every data flit until it is acknowledged, at most 512 at a
time. The ack field of data, idle and credit flits is the next sequence number
that the receiver expects. An ack frees every kept flit before that number, so
an ack of 0 right after initialization frees nothing. An ack outside the window
of kept flits is ignored.

The receiver accepts a data flit only when its sequence number is the one it
expects. A flit from the 512 before it is a duplicate and is dropped silently.
Any other number is a gap: the flit is dropped, the sequence error counter
counts it, and the receiver sends a NAK once. It sends no further NAK until the
expected flit arrives. A NAK asks for go-back-N from its ack field.

Replay
~~~~~~

On a NAK, or when ``REPLAY_TIMEOUT`` cycles pass with flits kept and no ack
progress, the sender resends every kept flit from the oldest, in order. New data
flits wait until the replay is done. A replayed flit keeps its sequence number
and payload, and gets a freshly built slot 0 (ack, NAK and credit fields) and
CRC. A NAK or timeout during a replay starts it again from the oldest kept flit.
``RETRY_LIMIT`` consecutive timeouts without progress declare the link failed.
The timeout that reaches the limit is counted in ``CNT_TIMEOUT`` but starts no
replay, so of those ``RETRY_LIMIT`` timeouts only the first ``RETRY_LIMIT - 1``
start one.

Order of flits
~~~~~~~~~~~~~~

The sender sends a flit on every pair of beats the PCS accepts. It picks, in
this order: an init flit while initializing, a replayed flit, a due sync flit, a
due credit flit, a new data flit, and an idle flit when nothing else is due.

Link initialization
~~~~~~~~~~~~~~~~~~~

After reset, a link failure, a software restart (``LINK_CTRL``) or a peer reset,
a side initializes. It discards its kept flits, empties its receive buffer, sets
every sequence number, ack and credit counter to zero, and then waits
``INIT_QUIET`` cycles, in which it ignores every flit it receives (a flit with a
bad CRC is still counted in ``CNT_CRC``). This quiet period must be longer than
the round trip of the channel plus the peer's reaction to the first init (about
2L + 10 cycles for a latency of L cycles each way), so that nothing sent by the
peer before it saw this side's init can be taken as part of the new session. The
reset value, 1,024 cycles, covers channels of up to 500 cycles each way.

From the start of initialization a side sends init flits with init-ack clear.
After the quiet period, once it receives the peer's init flit, it sends init
flits with init-ack set. It becomes up when it receives an init flit with
init-ack set, or any good flit with the link-up bit set. That flit is also taken
as received, so a data flit with sequence 0 is accepted. From then on the
sender's credits are the sizes in the peer's init flit.

A side that is still initializing takes further init flits from the peer
without starting again, because it has accepted nothing from the peer yet. A
side that is up takes an init flit with init-ack clear as a peer reset, and
ignores init flits with init-ack set. Because the channel keeps order,
everything after the peer's init belongs to the new session.

Outbound transactions
---------------------

Splitting and classes
~~~~~~~~~~~~~~~~~~~~~

A burst is split into pieces of at most 256 bytes that do not cross a 256-byte
boundary. A WRAP burst is split where it wraps. Narrow transfers are carried at
their byte addresses. A FIXED burst is not sent: a read returns ``arlen + 1``
beats of zero data with SLVERR, and a write takes its data beats and returns
SLVERR.

The traffic class is ``AxQOS[3:2]`` of each burst. A read is sent on its class
as soon as the packer takes it, whatever the class of earlier reads with the
same ID. A write whose ID has writes outstanding travels on the class of those
writes instead of its own. It is still sent at once, but its QoS is not honoured
until the earlier writes of its ID have drained. A write piece is outstanding
from the cycle its header is sent until the port retires its answer. A burst's
B response is queued as its last piece retires, so once you hold the B
responses of every earlier write of an ID, its next write travels on the class
its QoS picks. AXI order is restored where the responses return: each port
keeps the pieces of every ID in request order and answers the ID from the head
of that order only.

Reads
~~~~~

Each read piece takes one of the port's 256 read tags, and the tag owns a
256-byte slot of the port's read-data buffer. Read response data is moved into
that slot at link rate whatever ``s_axi_rready`` does, so a port that holds
``RREADY`` low stops only its own new reads. A tag is free again once the last
beat of its piece has left the slot for the port's R output stage, which holds
four beats, so a tag can be reused before ``RREADY`` takes its beats. A port has
at most 256 read pieces outstanding. With every tag in use it still takes read
bursts until two split pieces wait for tags and one more burst waits to be
split, and then holds ``ARREADY`` low, so it takes at most three bursts beyond
its tags.

Writes
~~~~~~

Each write piece takes one of the port's 1,024 write tags. A burst's B
response is returned once every piece has been answered and every earlier
burst of its ID has had its B response, with the worst status of its pieces
(the largest 2-bit code). A port has at most 1,024 write pieces outstanding.
With every tag in use it still takes the data of two more pieces, which wait in
its piece buffers, and two further beats, and then holds ``WREADY`` low. It
takes write addresses until two bursts wait behind the one being split.

Ordering and outcomes
~~~~~~~~~~~~~~~~~~~~~

================================================  ==================================================
Case                                              Outcome
================================================  ==================================================
reads with one ID on one port                     R bursts in request order, whatever their classes
writes with one ID on one port                    B responses in request order, whatever their classes
writes with one ID on one port at the HBM         performed in request order
a write whose ID has writes outstanding           travels on their class, whatever its QoS
reads with one ID on different classes            sent at once, served at the HBM in any order
R data of different IDs on one port               order free, bursts may interleave between pieces
B responses of different IDs on one port          order free
a class whose responses stall                     holds R, B and new writes of the IDs that wait on it
reads and writes on one port to one address       order free; a requester that needs order waits for B
requests of different ports to one address        order free
pieces of one burst at the HBM                    issued in request order within their class
writes of one (port, class) at the HBM            issued and answered in request order
merged HBM requests                               one burst, responses split back per message in order
reads of one (port, class) at the HBM             issued in their VC order
a read and a write of one (port, class)           order free at the HBM
================================================  ==================================================

The remote side keeps order only within a VC, so the port keeps one ID's
writes on one VC while any of them is outstanding. A write can therefore wait
behind a stalled class that its QoS does not name. Reads of one ID are not
held to one class, because AXI puts no order between them, so a read can be
served before an earlier write of the same ID on another class. If a read must
see such a write, wait for the write's B response.

A flush completes the outstanding writes as given in `Errors`_, and the ID
keeps their class until those pieces have retired.

Inbound transactions
--------------------

Request messages are taken from the request VCs. The writes of one source
port and class are issued to HBM in the order of their VC, and so are its
reads, with the AXI ID ``{source port, class}``. A read and a write of one
source are not ordered against each other, as in AXI. At most 256 transactions
are outstanding, and at most ``CLASS_LIMIT[c]`` of class ``c``. A read is
issued only once the 32 KB response staging buffer (256 rows of 128 bytes) has
room for its data, so read data never waits at the HBM port. One class holds at most 192 staging rows,
whatever its limit, so a class whose responses stall leaves 64 rows to the
others even with ``CLASS_LIMIT`` at its reset value.

Read requests of one class from different source ports are issued by
deficit-weighted arbitration on their response bytes, with the weight that each
read request carries in its header (the requester's ``PORT_WEIGHT``, a weight of
0 taken as 1), so that saturated reads share the return link by weight. Each
weight unit is worth one 256-byte response per round. Within a class the source
ports take turns in index order (port 0, 1, 2, 3, then port 0 again), and after
reset the turn starts at port 0. A port keeps the turn while it has a read ready
and deficit left, and the turn then passes to the next port in that order that
has both. A round ends when every port with reads waiting has spent its deficit,
and each of those ports then gains its weight's worth. The port that holds the
turn at that moment keeps it, so its new share follows its old one directly.
Because the next pick is made before the current read is charged, a port can
issue one read more than its deficit covers, and the excess is taken from its
next round. The weight of the latest read of a (source port, class) applies to
all of its waiting reads, and when it falls, the reads already credited keep at
most one round at the new weight. The order within one (source port, class) is
kept, and a read holds no transaction and no staging row while it waits. Up to
256 read bursts of each source port can wait, so the request VCs keep draining
while the peer's 1,024 read tags are all in use.

The reads wait per source port and class, whatever their source die. Behind a
switch, every die that sends with one port number shares that port's 256
places and its weight, so the limit of 256 waiting bursts holds per port
number for all peers together. Several peers can have more reads of one port
number outstanding than that, and a read that finds no place waits in the
receive buffer, with the requests behind it, until places free.

Address-contiguous requests of one source port, class and source die are
merged into one HBM burst while they lie in one aligned 256-byte block, also
when requests of other sources arrive between them. Reads merge with reads and
full writes with full writes. Partial writes are never merged. Up to four
bursts of different sources are open at a time. A burst is closed when the next
request of its source cannot join it, when its place is taken by a fifth
source, or when no request has joined it for 16 cycles, so a lone request is
issued within 16 cycles of its arrival while the HBM write data queue is empty.
While other writes keep that queue busy, an idle write burst waits for the
queue to empty. It waits at
most 31 cycles while other requests wait for room in that queue (when HBM takes
W beats more slowly than the link brings them), at most 255 cycles otherwise,
and then for room for one burst. The response is split back into one message
per request. Responses return on the response VC of the request's class
with the responder's ``DIE_ID`` as source die. The write responses of one
burst are sent together, up to eight in one row of the response source, and
leave on the link as one-slot messages like any other.

Write data may be presented on the W channel before or with its AW, as AXI4
allows. A response message that arrives on a request VC is dropped and its slots
are freed. On a peer reset, a link failure or a restart by ``LINK_CTRL``, queued
requests and open bursts are dropped, except a burst whose address or first data
beat is already valid on the HBM port, which completes both channels. The
responses of every transaction issued before that point are taken from HBM and
dropped.

Registers
---------

All registers are 32 bits wide. Unused bits read as zero. A write to a read-only
register is ignored. An access to an address not in this table, or with
``paddr[1:0]`` not zero, completes with ``pslverr``, reads as zero and writes
nothing.

=========  ==================  ======  ===========  =================================================
Address    Name                Access  Reset        Fields
=========  ==================  ======  ===========  =================================================
0x000      ID                  RO      0x54424C01   block identifier
0x004      LINK_CTRL           W       0            bit 0: write 1 to restart the link (reads 0)
0x008      LINK_STATUS         RO      0x2          bit 0 up, bit 1 initializing, bit 2 failed
                                                    (set when the retry limit fails the link,
                                                    cleared when the link is up again)
0x00C      DIE_ID              RW      0            [7:0] this die's ID
0x010      IRQ_STATUS          W1C     0            one bit per interrupt source
0x014      IRQ_ENABLE          RW      0            one bit per interrupt source
0x020      VC_WEIGHT_LO        RW      0x01010101   byte ``v`` is the weight of VC ``v``, VCs 0 to 3
0x024      VC_WEIGHT_HI        RW      0x01010101   byte ``v-4`` is the weight of VC ``v``, VCs 4 to 7
0x028      PORT_WEIGHT         RW      0x01010101   byte ``p`` is the weight of port ``p``
0x040+4v   VC_CAP[v]           RW      7552         [12:0] shared slots VC ``v`` may hold
0x060+4c   CLASS_LIMIT[c]      RW      256          [8:0] HBM transactions of class ``c``
0x070      CREDIT_CFG          RW      0x00200010   [7:0] threshold in slots, [23:16] timer in cycles
0x074      SYNC_INTERVAL       RW      512          [15:0] flits between sync flits
0x078      REPLAY_TIMEOUT      RW      1500         [15:0] cycles without ack progress
0x07C      RETRY_LIMIT         RW      8            [7:0] timeouts before the link fails
0x080      INIT_QUIET          RW      1024         [15:0] cycles of the quiet period
0x100      CNT_CRC             RC      0            flits with a bad CRC
0x104      CNT_SEQ             RC      0            data flits dropped at a sequence gap
0x108      CNT_REPLAY          RC      0            replays started
0x10C      CNT_TIMEOUT         RC      0            replay timeouts
0x110      CNT_SYNC            RC      0            sync flits with a value ignored by the accept
                                                    rule
0x114      CNT_PROTOCOL        RC      0            cycles with a malformed or dropped message,
                                                    or with a received beat whose slots leave a
                                                    pool over its size
=========  ==================  ======  ===========  =================================================

Counters are 32 bits and saturate. Any write to a counter clears it, whatever
its data and strobes, and an event in the same cycle counts as one. An event
wins over a write-one-to-clear of its interrupt bit in the same cycle. A weight
of 0 is taken as 1. Weights, caps and limits may be changed while traffic runs and
take effect within a few cycles. A new VC or port weight is charged to every
grant made from the fourth cycle after the APB write's access phase, and a
grant made before that is charged at the old weight. A lowered ``CLASS_LIMIT[c]`` holds back every
HBM transaction of class ``c`` that the bridge takes on from the second cycle
after the write. The transactions of the class that it had already taken on,
at most eight (four queued for HBM and four open write bursts), are still
issued, and an address once presented to HBM stays presented until it is taken.
The link reads ``INIT_QUIET`` when initialization starts.

Interrupts
~~~~~~~~~~

A bit of ``IRQ_STATUS`` is set by its event and cleared by writing 1 to it.
``irq`` is high while any enabled bit is set.

===  ==========  ========================================================
Bit  Name        Set by
===  ==========  ========================================================
0    CRC         a flit with a bad CRC
1    SEQ         a data flit dropped at a sequence gap
2    REPLAY      a replay started
3    TIMEOUT     a replay timeout
4    SYNC        a sync value ignored by the accept rule
5    PROTOCOL    a malformed message or a pool overflow at the receiver
6    LINK_FAIL   the retry limit was reached and the link failed
7    PEER_RESET  an init flit with init-ack clear while up
8    LINK_UP     the link came up (set when LINK_STATUS.up rises)
===  ==========  ========================================================

Errors
------

==============================  ===============================================  ========================================
Error                           Action                                           Seen at the ports
==============================  ===============================================  ========================================
CRC error                       flit dropped whole, replay covers data flits     ``CNT_CRC``, IRQ bit 0
sequence gap                    flit dropped, one NAK, go-back-N at the peer     ``CNT_SEQ``, IRQ bit 1, later
                                                                                 ``CNT_REPLAY`` at the peer
duplicate data flit             dropped silently                                 nothing
replay timeout                  go-back-N from the oldest kept flit              ``CNT_TIMEOUT``, IRQ bits 2 and 3
retry limit reached             link failed, side initializes again              ``LINK_STATUS.failed``, IRQ bit 6;
                                                                                 outstanding AXI transactions end as
                                                                                 given below the table
peer reset                      kept flits discarded, receive buffer emptied,    IRQ bit 7; outstanding AXI transactions
                                side initializes again                           end as given below the table; HBM
                                                                                 responses of earlier requests are dropped
sync value rejected             sync value ignored                               ``CNT_SYNC``, IRQ bit 4
pool overflow                   message kept if it fits the buffer, counted;     ``CNT_PROTOCOL``, IRQ bit 5
                                one that does not fit is dropped whole
malformed header or slot kinds  receiver resynchronizes at the next header       ``CNT_PROTOCOL``, IRQ bit 5
FIXED burst                     not sent                                         SLVERR on B or on every R beat
HBM error response              carried back in the response message             the same code on B or R
==============================  ===============================================  ========================================

An HBM read answers each 128-byte beat with its own code. A read request merged
with others into one HBM burst takes the code of the beats its data lies in, and
the larger code when its data lies in both. A merged write request takes the
burst's B code, because HBM gives one code per write burst.

A message fits the buffer while the receiver's free rows can take every slot
it has received and not yet stored, plus 16 slots. A sender that keeps to its
credits never fills it that far. The slots of a dropped message are freed as
those of a malformed one. ``CNT_PROTOCOL`` counts the cycles in which a message is found
malformed, a message is dropped or a pool overflows, so two such events in one
cycle count once.

At a link failure, a peer reset or a restart by ``LINK_CTRL``, every piece that
its port has already sent (every piece holding a tag) ends. A piece whose
response has been moved into the port before the flush (its data into the
read-data buffer, or a write's status into the write tracker) is returned with
its data and status, and every other one ends with SLVERR. An R beat with SLVERR
or DECERR carries zero data. AXI order per ID is kept, and while you hold
``RREADY`` and ``BREADY`` high, every transaction whose pieces had all been sent
at the flush ends within 1,024 cycles plus one cycle for each R beat the port
returns after the flush.

The pieces that their port has not yet sent at the flush are held there, with
the requests taken while the link is down, and are sent in the new session once
the link is up again. Their transactions then end as any other of that session,
so the bound above does not apply to them.
