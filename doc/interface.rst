Pirongia-MAP interface
======================

Pirongia-MAP is a programmable match-action header-compression pipeline. It has two 512-bit
AXI4-Stream ingress ports (port 0 terrestrial, port 1 satellite), two egress ports of the same
width and an AXI4-Lite control port. Every packet is parsed, classified and, where its flow asks
for it, looked up in a table of per-flow compression contexts. It then leaves compressed,
decompressed or unchanged. Egress port N carries the packets of ingress port N in the order they
arrived, and every egress packet carries a metadata word that gives its context, format, CRC outcome
and the reason for any pass-through.

A packet's header is admitted into one shared pipeline at stage S0. Its first egress beat is
released at stage S48, exactly 48 enabled cycles later, whether the packet was compressed,
decompressed, repaired, passed through or dropped. The payload never enters the pipeline. It waits in
a per-port payload buffer and is joined to the rebuilt header on the way out, so a gap between
ingress beats reappears as a gap of the same length on egress. An egress stall freezes the whole
block through one registered pipeline enable, and all timing in this document is counted in enabled
cycles.

Admission is shaped per port in whole egress beats, with a growth allowance per carrier, so the
egress schedule can never be overrun. Excess traffic is held off with ``tready``. No error stalls the
pipeline. A faulty packet is removed at its fixed time, its buffer space is freed at once and it is
counted under one drop reason.

The compressed formats are proprietary. They are written as table programs in a robust
unidirectional style: the compressor repeats every change for a configurable loss window, encodes
sequence fields as window-based least significant bits, and covers each compressed header with a
CRC of 3, 7, 8 or 32 bits whose polynomial and initial value are registers. The decompressor tries
up to three repair candidates when the CRC fails. The formats make no claim to interoperate with any
RFC profile.

Two 64-bit AXI4-Stream feedback ports carry feedback elements, the reports of a decompressor on
what it holds, between this block and the far end. They are kept apart from the packet streams, so
admission, reservations, latency and the egress schedule of packets do not depend on feedback. Every
flow starts in the unidirectional mode (U). In the optimistic (O) and reliable (R) modes the
decompressor reports what it holds and the compressor acts on the reports (`Bidirectional
modes`_).

Software writes a shadow bank of every table and commits it atomically. Context insert, delete and
readout, counters and interrupts complete the control plane.

Everything runs on one clock (575 MHz) with one asynchronous active-low reset.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 8 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 575 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset. Deassertion is synchronized inside (two flops).
   * - ``s0_axis_tvalid``, ``s1_axis_tvalid``
     - in
     - 1
     - Ingress valid, port 0 (terrestrial) and port 1 (satellite).
   * - ``s0_axis_tready``, ``s1_axis_tready``
     - out
     - 1
     - Ingress ready (see `Ingress ready`_).
   * - ``s0_axis_tdata``, ``s1_axis_tdata``
     - in
     - 512
     - Byte ``i`` of a beat is in bits ``8i+7:8i``. Byte 0 comes first in the frame.
   * - ``s0_axis_tkeep``, ``s1_axis_tkeep``
     - in
     - 64
     - Contiguous from bit 0. Only the last beat of a frame may be partial.
   * - ``s0_axis_tlast``, ``s1_axis_tlast``
     - in
     - 1
     - Last beat of a frame.
   * - ``s0_axis_tuser``, ``s1_axis_tuser``
     - in
     - 73
     - Ingress sideband (`Ingress tuser`_), sampled on the first beat of a frame.
   * - ``m0_axis_tvalid``, ``m1_axis_tvalid``
     - out
     - 1
     - Egress valid. Egress port N carries ingress port N's packets.
   * - ``m0_axis_tready``, ``m1_axis_tready``
     - in
     - 1
     - Egress ready.
   * - ``m0_axis_tdata``, ``m1_axis_tdata``
     - out
     - 512
     - As on ingress.
   * - ``m0_axis_tkeep``, ``m1_axis_tkeep``
     - out
     - 64
     - As on ingress.
   * - ``m0_axis_tlast``, ``m1_axis_tlast``
     - out
     - 1
     - Last beat of a frame.
   * - ``m0_axis_tuser``, ``m1_axis_tuser``
     - out
     - 105
     - Egress sideband (`Egress tuser`_).
   * - ``tod``
     - in
     - 64
     - Time of day from the modem's time unit, same clock domain, sampled in the packet's admission
       slot cycle.
   * - ``s_fb_axis_tvalid``
     - in
     - 1
     - Feedback input valid.
   * - ``s_fb_axis_tready``
     - out
     - 1
     - Feedback input ready (`Input FIFO`_).
   * - ``s_fb_axis_tdata``
     - in
     - 64
     - One feedback element for this block's compressor contexts (`Feedback element`_).
   * - ``m_fb_axis_tvalid``
     - out
     - 1
     - Feedback output valid (`Output FIFO`_).
   * - ``m_fb_axis_tready``
     - in
     - 1
     - Feedback output ready.
   * - ``m_fb_axis_tdata``
     - out
     - 64
     - One feedback element from this block's decompressor contexts.
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite slave: ``awaddr`` and ``araddr`` 16 bits, data 32 bits, ``wstrb`` 4 bits,
       ``awprot`` and ``arprot`` accepted and ignored (`Control port`_).
   * - ``irq``
     - out
     - 1
     - Level interrupt, registered from ``|(IRQ_STATUS & IRQ_ENABLE)`` one cycle later.

Frames are IP packets, optionally behind a fixed encapsulation that the parser program skips. The
block is specified for frames of 64 bytes and longer and accepts shorter ones. A frame may be up to
16,383 bytes long.

The feedback ports have no ``tkeep``, ``tlast`` or ``tuser``, and every transfer is one element.

Ingress tuser
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Description
   * - 7:0
     - ``carrier``
     - Carrier ID, indexes the carrier table.
   * - 8
     - ``direction``
     - Direction bit, used only in the classification key.
   * - 72:9
     - ``tod``
     - Time-of-day stamp of the frame, passed to egress unchanged.

Egress tuser
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Description
   * - 72:0
     - ``user``
     - The ingress ``tuser`` of the packet, unchanged.
   * - 104:73
     - ``meta``
     - Metadata word, below. It is the same on every beat of a packet, except
       ``length_mismatch``, which is zero on every beat but the last.

The metadata word (``meta_t``, ``tuser[104:73]``):

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - 14:0
     - ``ctx_id``
     - Context ID used by the packet (`Context ID`_). Zero when ``ctx_valid`` is clear.
   * - 15
     - ``ctx_valid``
     - The packet was processed against a context.
   * - 19:16
     - ``format``
     - Format table index sent (compression) or received (decompression). Zero for pass-through.
   * - 22:20
     - ``crc_outcome``
     - CRC outcome, below.
   * - 26:23
     - ``reason``
     - Reason code, below.
   * - 28:27
     - ``mode``
     - What was done to the packet, below.
   * - 29
     - ``length_mismatch``
     - On the last beat: the frame's length contradicts the length its IP header states
       (`Length mismatch`_).
   * - 31:30
     - reserved
     - Zero.

.. list-table:: ``mode`` values
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Name
     - Meaning
   * - 0
     - ``MODE_PASS``
     - Left unchanged.
   * - 1
     - ``MODE_COMPRESS``
     - Compressed (IR, IR-DYN or a compressed format).
   * - 2
     - ``MODE_DECOMPRESS``
     - Decompressed.
   * - 3
     - ``MODE_RESERVED``
     - Never sent. In a carrier entry or classifier result it acts as ``MODE_PASS``.

.. list-table:: ``crc_outcome`` values
   :header-rows: 1
   :widths: 10 25 65

   * - Code
     - Name
     - Meaning
   * - 0
     - ``CRC_NOT_CHECKED``
     - No CRC was checked (pass-through and compression).
   * - 1
     - ``CRC_PASS``
     - Decompression: the primary decode passed.
   * - 2
     - ``CRC_REPAIR_WRAP``
     - Passed on the sequence wraparound candidate.
   * - 3
     - ``CRC_REPAIR_PREV``
     - Passed on the previous reference candidate.
   * - 4
     - ``CRC_REPAIR_STRIDE``
     - Passed on the stride correction candidate.
   * - 5
     - ``CRC_FAIL``
     - Every candidate failed. The packet is dropped, so this code is counted, never sent.

.. list-table:: ``reason`` values and the per-port counter each bumps
   :header-rows: 1
   :widths: 7 25 26 42

   * - Code
     - Name
     - Counter
     - Meaning
   * - 0
     - ``REASON_NONE``
     - ``CNT_TX_COMPRESS`` or ``CNT_TX_DECOMPRESS``
     - Compressed or decompressed normally.
   * - 1
     - ``REASON_PASS_CONFIG``
     - ``CNT_PASS_CONFIG``
     - Carrier disabled, or carrier or flow configured for pass-through.
   * - 2
     - ``REASON_PASS_NO_ROOM``
     - ``CNT_PASS_NO_ROOM``
     - Learning found no free location for a new context.
   * - 3
     - ``REASON_PASS_GROWTH``
     - ``CNT_PASS_GROWTH``
     - The processed frame would need more egress beats than were reserved.
   * - 4
     - ``REASON_PASS_PROFILE``
     - ``CNT_PASS_PROFILE``
     - The packet does not fit its profile (`Outcome checks`_).
   * - 5
     - ``REASON_DROP_PARSE``
     - ``CNT_DROP_PARSE``
     - Parse status ``PARSE_UNMATCHED`` or ``PARSE_TOO_LONG``.
   * - 6
     - ``REASON_DROP_TRUNC``
     - ``CNT_DROP_TRUNC``
     - Parse status ``PARSE_TRUNCATED``.
   * - 7
     - ``REASON_DROP_LENGTH``
     - ``CNT_DROP_LENGTH``
     - Over its class's maximum header or packet length.
   * - 8
     - ``REASON_DROP_NO_CTX``
     - ``CNT_DROP_NO_CTX``
     - IR-DYN or compressed packet with no matching context.
   * - 9
     - ``REASON_DROP_CTX_STATE``
     - ``CNT_DROP_CTX_STATE``
     - The context cannot take this packet (state or kind).
   * - 10
     - ``REASON_DROP_FORMAT``
     - ``CNT_DROP_FORMAT``
     - Unknown or malformed compressed header.
   * - 11
     - ``REASON_DROP_CRC``
     - ``CNT_DROP_CRC``
     - CRC failed after every repair candidate.
   * - 12
     - ``REASON_PASS_EXTENSION``
     - ``CNT_PASS_EXTENSION``
     - An extension header follows the IPv6 header of a packet on an IPv6 profile
       (`Outcome checks`_).

Codes 13 to 15 are never used. A pass also counts in ``CNT_TX_PASS`` and every packet sent in
``CNT_TX_PACKETS`` (`Counters`_).

Admission and shaping
---------------------

Slot frame
~~~~~~~~~~

A 6-bit frame count starts at zero after reset and advances in every enabled cycle. Even counts
belong to port 0 and odd counts to port 1. Counts 30 and 63 are maintenance slots and counts 62 and
31 are feedback slots. Each port gives up one of each in every 64 cycles, and a port's feedback slot
lies half a frame from its maintenance slot.

In a packet slot the owner is admitted if it offers a header. Otherwise the other port is admitted if
it offers one (the slot is lent). Otherwise the element at the head of the feedback input FIFO takes
the slot if one waits, and otherwise the slot is empty. A feedback slot goes to a waiting element
first, and when no element waits it is an ordinary packet slot of its owner that can be lent. A
maintenance slot carries a pending control-plane context operation or a sweep invalidate,
alternating between the two when both wait, and is never lent. Which of the two goes first when
both wait, and so whether a readout of a timed-out entry returns its old word or zeros, is free as
seen from the ports.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Count
     - First choice
     - Second
     - Third
   * - 30, 63 (maintenance)
     - Context operation or sweep invalidate
     - 
     - 
   * - 62, 31 (feedback)
     - Element
     - Owner's header
     - Other port's header
   * - Every other count
     - Owner's header
     - Other port's header
     - Element

The header, operation or element chosen in a slot enters S0 in the next enabled cycle. An element
waits for a slot from its second cycle at the head of the input FIFO, and it reaches the head no
sooner than the cycle after its handshake on ``s_fb_axis``. Elements, like headers and
context operations, wait for the post-reset clear.

Each port therefore owns 30 packet slots in every 64 cycles, and its feedback slot as well when no
element waits. The owner always wins its own packet slots, so each port keeps that share whatever
the other port does. A waiting element is sure of one slot in every 32 enabled cycles, about 18
million elements per second at 575 MHz, and takes more where packets leave slots free. The
maintenance slots, and with them the bound on the sweep invalidate (`Timeouts and the sweep`_), are
the same as without the feedback slots.

Header window
~~~~~~~~~~~~~

Each port holds at most the first three beats of its next packet. It offers the header when it holds
three beats or the frame's last beat, whichever comes first, when its credit counter is zero and
after the post-reset clear has finished. The header vector handed to the parser is the first 128
bytes of the frame, with bytes past the frame end read as zero. A frame whose last beat is inside
the window (192 bytes or less) has a known length at admission (``length_known``), and its length
is the byte count given by ``tkeep``. A longer frame is admitted before its end has arrived.

Every accepted beat, window beats included, is written to the port's payload buffer (64 beats) at
once.

Beat credits and growth
~~~~~~~~~~~~~~~~~~~~~~~

Each port reserves egress beats as it admits, and the reservation is counted down one beat per
enabled cycle. Carrier entry field ``growth_bytes`` sets the growth allowance ``g`` (values above 64
are taken as 64). It must cover the largest growth the carrier's packets can see: 64 bytes where
decompression is configured, and the IR overhead of 16 bytes where only compression is.

* A frame whose last beat is inside the window reserves ``ceil((frame_length + g) / 64)`` beats.
* A longer frame reserves 4 beats at admission and one more for every later beat as it is accepted.

At admission the port's credit counter is loaded with the reservation minus one, plus one if a later
beat of the packet is accepted in the same cycle. In every later enabled cycle it falls by one,
except in a cycle that accepts a later beat of that packet, when it holds. The next header of the
port is offered only when the counter is zero. The next header of a short frame is thus admitted no
sooner than ``r`` enabled cycles after it (``r`` being its reservation), and that of a long frame no
sooner than four enabled cycles after its last beat.

A packet whose processed frame would need more egress beats than its reservation leaves unchanged
with ``REASON_PASS_GROWTH``. Only a short frame can hit this, because a long frame always reserves
one beat more than it arrived with and no processing grows a frame by more than 64 bytes.

Ingress ready
~~~~~~~~~~~~~

``sN_axis_tready`` is high in a cycle exactly when all of the following hold:

* ``pipe_en`` is high in that cycle (`Egress and backpressure`_).
* The post-reset clear has finished (``STATUS.init_done``).
* The port's payload buffer holds fewer than 63 beats that the realigner still needs.
* The port is receiving the later beats of an admitted packet, or its window holds fewer than three
  beats and no last beat, or the packet in its window is admitted in this cycle.

There is no queue behind the splitter. Beats beyond the window are accepted at one per enabled cycle.
``tready`` does not depend on ``tvalid``.

Throughput
~~~~~~~~~~

When both ports are loaded each port is admitted in 31 of every 64 cycles, 278.5 M headers per
second at 575 MHz, or in 30 of them (269.5 M headers per second) when an element waits at every
feedback slot. A port whose partner is idle can take up to 62 of the 64 cycles, or 60 with elements
waiting. Its reservation limits it further to 575 M egress beats per second. The packet rate of a
100 Gb/s Ethernet link is 148.8 Mpps for 64-byte frames. Frames of 65 to 69 bytes that may grow by
64 bytes need three egress beats each. At the bare byte rate of 100 Gb/s they arrive at 181 to 192
Mpps, which at three beats each comes close to or above the 575 M beats per second one port can send
(577 M for 65-byte frames). Those of 65 and 66 bytes are listed as a known limit of the
specification. With an element waiting at every feedback slot, frames of 65 to 69 bytes that may
grow by 64 bytes are a known limit as well. At every other frame size from 64 bytes up the block is specified to carry 100 Gb/s
per port with no drops.

Latency and egress
------------------

Fixed latency
~~~~~~~~~~~~~

A packet's header is at S0 in the cycle after its admission slot and its first egress beat is at S48
exactly 48 enabled cycles later. This holds for table hits and misses, learning, CRC repair,
pass-through, back-to-back packets of one context and dropped packets, whose empty release slot is
at S48 too. With ``pipe_en`` high throughout, S48 is 48 clock cycles (83.5 ns) after S0. The first
beat of a packet that is not dropped is presented on ``mN_axis`` in its S48 cycle when the port's skid
buffer is empty.

A header reaches S0 no earlier than two cycles after the beat that completes its window, and later
when its slot or its credit is not yet available. That wait is shaping, not latency.

Later beats
~~~~~~~~~~~

The egress frame is the new header followed by the rest of the source frame from the payload buffer.
A beat written to the payload buffer in enabled cycle ``w`` is present for the realigner from enabled
cycle ``w + 48``. Each egress beat after the first leaves in the first enabled cycle after the
previous beat in which every source byte it needs is present, or in which the source frame's last
beat is present. A gap in the ingress stream therefore reappears as a gap of the same length on
egress once the egress stream has caught up with its source, and the block adds none of its own.
Note that the window beats of a long frame all leave from S48 on, so a gap shorter than the egress
lag between them is absorbed in the first beats of the frame. A frame that grew by up to 64 bytes leaves with at most
one more beat than it arrived with.

A dropped packet sends nothing. Its source beats are skipped as they become present, which frees
the payload buffer at once.

Egress and backpressure
~~~~~~~~~~~~~~~~~~~~~~~

Each egress port has a skid buffer of four beats. A beat that arrives while the port's skid buffer is
empty is presented on ``mN_axis`` in the same cycle. Beats that meet a low ``mN_axis_tready`` wait in
the skid buffer and leave in order.

``pipe_en`` is the global pipeline enable. It is high in a cycle exactly when both skid buffers held
at most one beat in the previous cycle, so it is registered and never follows ``tready``
combinationally. While it is low, every pipeline stage, both payload buffers, the slot frame, the
credit counters, the post-reset clear, the sweep pointer, the epoch and the commit drain count stand
still, and both ingress ports hold ``tready`` low. A stall on one egress port therefore freezes the
whole block, and all relative timing, latency included, is kept in enabled cycles.

Observation points
~~~~~~~~~~~~~~~~~~

A testbench may read these signals inside ``pmap_top`` by hierarchical name, and nothing else.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Meaning
   * - ``pipe_en``
     - 1
     - Global pipeline enable, high in every enabled cycle.
   * - ``admit_valid_s0``
     - 1
     - A packet header is at S0 (maintenance operations and elements excluded).
   * - ``admit_port_s0``
     - 1
     - Its ingress port.
   * - ``admit_tag_s0``
     - 6
     - Its tag. The tag counts every entry into S0 (packets, maintenance operations and elements),
       modulo 64.
   * - ``release_valid_s48``
     - 1
     - A packet's first beat, or its empty slot if it was dropped, is at S48.
   * - ``release_port_s48``
     - 1
     - Its port.
   * - ``release_tag_s48``
     - 6
     - Its tag.
   * - ``release_drop_s48``
     - 1
     - The packet was dropped.

The latency invariant is that the packet admitted with tag ``T`` is released with tag ``T`` in the
48th enabled cycle after its S0 cycle.

A testbench may also read the power-up contents of the context state once the first reset has
ended and before any packet, operation or element has entered S0. These are
``u_ctx_engine.u_store.u_state.g_flop.memory`` (one 384-bit word for each table location) and
``u_ctx_engine.u_store.stash_state`` (one word for each stash entry). The tag of a context learned
or inserted at a location that has not been written since power-up follows from that word
(`Incarnation tag`_), so a model needs it. No later reset changes the contents.

Feedback channel
----------------

A feedback element travels from a decompressor to the compressor at the other end of the link.
Elements that arrive on ``s_fb_axis`` are addressed to this block's compressor contexts, and those
that this block's decompressor sends leave on ``m_fb_axis``. The CID of an element is the
compressor's own context ID, the one it sends on the wire. It is unique in the block, so the carrier
is not needed to find the context, and a testbench can connect ``m_fb_axis`` to ``s_fb_axis`` to
close the loop through one block. The link between the two ends is expected to protect elements,
and an element carries no check word.

Feedback element
~~~~~~~~~~~~~~~~

An element is one 64-bit word (``fb_element_t``).

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Description
   * - 14:0
     - ``cid``
     - Context ID of the compressor context, in the encoding of `Context ID`_.
   * - 15
     - ``cid_high``
     - Zero on output. An input element with this bit set names no context.
   * - 19:16
     - ``incarnation``
     - Incarnation tag of the context (`Incarnation tag`_).
   * - 21:20
     - ``kind``
     - Element kind, below.
   * - 23:22
     - ``mode``
     - Mode the decompressor asks for, below.
   * - 39:24
     - ``sn``
     - Sequence number ``SN`` (`Decompressor feedback`_).
   * - 47:40
     - ``carrier``
     - Carrier of the packet that drew the element. Ignored on input.
   * - 63:48
     - reserved
     - Zero on output, ignored on input.

.. list-table:: ``kind`` values
   :header-rows: 1
   :widths: 10 24 66

   * - Code
     - Name
     - Meaning
   * - 0
     - ``FB_ACK``
     - The decompressor holds the context as of the packet with this ``SN``.
   * - 1
     - ``FB_NACK``
     - It holds the static fields but has lost the dynamic part.
   * - 2
     - ``FB_STATIC_NACK``
     - It holds no usable static fields.
   * - 3
     - ``FB_KIND_RESERVED``
     - Never sent. Discarded on input.

.. list-table:: ``mode`` values
   :header-rows: 1
   :widths: 10 24 66

   * - Code
     - Name
     - Meaning
   * - 0
     - ``FB_MODE_U``
     - Unidirectional.
   * - 1
     - ``FB_MODE_O``
     - Optimistic.
   * - 2
     - ``FB_MODE_R``
     - Reliable.
   * - 3
     - ``FB_MODE_RESERVED``
     - Never sent. Discarded on input.

Input FIFO
~~~~~~~~~~

Elements from ``s_fb_axis`` enter an input FIFO of 16 elements. ``s_fb_axis_tready`` is low during
reset and in every cycle that starts with 16 elements in the FIFO, and high otherwise. It does not
depend on ``tvalid`` or on ``pipe_en``, and elements are accepted during the post-reset clear. The
FIFO runs in every cycle, also while the pipeline is frozen.

Every accepted transfer is counted once (`Counters`_). An element whose kind or mode
is a reserved code is counted in ``GCNT_FB_IGNORE_RESERVED`` and discarded, so it never enters the
FIFO. Every other element is counted by its kind in ``GCNT_FB_RX_ACK``, ``GCNT_FB_RX_NACK`` or
``GCNT_FB_RX_STATIC_NACK`` and enters the FIFO. Elements leave the FIFO in the order they were
accepted, one in each slot that an element may take (`Slot frame`_).

Output FIFO
~~~~~~~~~~~

The decompressor decides at most one element for each packet at S25 (`Decompressor feedback`_). The
element is registered and offered to an output FIFO of 32 elements in the packet's S26 cycle, which
is an enabled cycle. It enters the FIFO if the FIFO held fewer than 32 elements at the start of that cycle.
Otherwise it is dropped, counted in ``GCNT_FB_TX_DROP`` and sets ``IRQ_FB_DROP``, even when an
element leaves the FIFO in the same cycle. The pipeline never waits for the FIFO, so a full FIFO
cannot stall packets.

``m_fb_axis_tvalid`` is high exactly when the FIFO is not empty, and ``m_fb_axis_tdata`` holds the
oldest element. An element is presented from the cycle after it entered the FIFO and leaves at its
handshake, also while the pipeline is frozen. Every element sent is counted by its kind in
``GCNT_FB_TX_ACK``, ``GCNT_FB_TX_NACK`` or ``GCNT_FB_TX_STATIC_NACK``. A far end that holds
``m_fb_axis_tready`` low only loses elements, which the rules of the bidirectional modes repeat
(`Bidirectional modes`_).

Elements in the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~

An element enters S0 as a feedback operation and rides the same stages as packets and context
operations. It reserves no egress beats, sends nothing on an egress port and counts in no per-port
counter. Elements are ordered against packets and operations by their entry into S0. Where an
element and a packet of the same context meet, on consecutive cycles from either port included, the
outcome is that of sequential processing in S0 order (`Requests that meet`_).

The lookup addresses an element by its CID, as it does a readout. The element is applied only if the
newest key word at that location, writes still in flight included, is valid, has not timed out as
the element's own lookup decision (S19) sees the sweep (`Timeouts and the sweep`_), and holds a
compression key. Otherwise it is ignored and counted by its reason.

.. list-table::
   :header-rows: 1
   :widths: 56 14 30

   * - Location named by the CID
     - Outcome
     - Counter
   * - None: ``cid_high`` is set, or the CID has a nonzero bit outside its fields (a stash index of
       ``STASH_DEPTH`` or more included)
     - Ignored
     - ``GCNT_FB_IGNORE_NO_CTX``
   * - An invalid or timed-out entry
     - Ignored
     - ``GCNT_FB_IGNORE_NO_CTX``
   * - A valid, unexpired decompression entry
     - Ignored
     - ``GCNT_FB_IGNORE_NOT_COMP``
   * - A valid, unexpired compression entry
     - Applied
     - 

An element never touches the entry's expiry, never learns or inserts, writes nothing to the key table
and does not count as a packet. An applied element reaches the context engine at S20 with its
context ID, and an ignored one without a context. What the engine does with an applied element is
given in `Bidirectional modes`_.

Parser
------

The parser walks the header vector with a program held in a 16-entry TCAM, one layer per lookup and
at most six layers. Each layer starts at the offset where the previous one ended (the first at byte
0). The lookup key of a layer is its parser state (4 bits) and a 16-bit lookahead. The first layer
uses the carrier entry's ``parse_start`` state and bytes 0 and 1 of the frame as lookahead. Every
later layer uses the state and lookahead chosen by the action of the layer before it. The lookahead
is two bytes taken from the previous layer at its offset plus ``lookahead_offset``, the first byte in
bits 15:8.

An entry matches when it is valid and ``((key ^ entry.key) & entry.mask) == 0`` over the 20 key bits
(a mask bit of one compares the key bit). The lowest matching entry wins. Its action says which
layer sits at the current offset, how long the layer is and where the walk goes next.

.. list-table:: Layer types (``action.layer``)
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Fields extracted into the packet header vector
   * - 0
     - ``LAYER_NONE``
     - Nothing. Used to skip bytes or to dispatch on a lookahead.
   * - 1
     - ``LAYER_IPV4``
     - IHL, TOS, total length, identification, flags, fragment offset, TTL, protocol, header
       checksum, source and destination address (held in the low 32 bits of the 128-bit fields).
   * - 2
     - ``LAYER_IPV6``
     - Traffic class, flow label, payload length, next header, hop limit, source and destination
       address.
   * - 3
     - ``LAYER_UDP``
     - Source and destination port, length, checksum.
   * - 4
     - ``LAYER_RTP``
     - Version, padding, extension, CSRC count, marker, payload type, sequence number, timestamp,
       SSRC.
   * - 5
     - ``LAYER_COMP``
     - The 32 bytes at the layer offset, as a compressed header (`Compressed header layouts`_).
   * - 6, 7
     - 
     - Nothing.

Fields are read from the 64 bytes that start at the layer offset. A later layer of a type replaces
the fields and offset of an earlier one, and IPv4 and IPv6 count as one type.

.. list-table:: Length modes (``action.length_mode``)
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Layer length in bytes
   * - 0
     - ``LEN_FIXED``
     - ``fixed_length``.
   * - 1
     - ``LEN_IHL``
     - 4 x the low nibble of the byte at layer offset + ``length_offset``.
   * - 2
     - ``LEN_BYTE_X8``
     - 8 x (1 + the byte at layer offset + ``length_offset``).
   * - 3
     - ``LEN_RESERVED``
     - ``fixed_length``.

The walk ends after a layer whose action has ``done`` set or whose ``next_state`` is 15. The parsed
header length is the end offset of the last layer. A carrier whose ``parse_start`` is 15 parses no
layer at all.

.. list-table:: Parse status
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Raised when
   * - 0
     - ``PARSE_OK``
     - The walk ended within six layers.
   * - 1
     - ``PARSE_UNMATCHED``
     - No valid entry matches a layer's key.
   * - 2
     - ``PARSE_TRUNCATED``
     - The frame's length is known and a layer ends past the frame end.
   * - 3
     - ``PARSE_TOO_LONG``
     - A layer ends past byte 128 of the header vector, or the sixth layer does not end the walk.

The first error in walk order is the status, and within one layer the checks are made in the order of
the table. A layer that ends exactly at byte 128 or at the frame end is accepted.

The program below parses IPv4 and IPv6 with UDP and RTP on destination port 5004, and compressed
headers (first byte 0x80 and above) including IR packets. It uses 11 of the 16 entries. States are
0 (start), 1 (after IPv4), 2 (after IPv6), 3 (after UDP) and 4 (after a compressed header's first
two bytes). Every entry compares all four state bits, and "any" is a lookahead mask of zero.

.. list-table:: Example parser program
   :header-rows: 1
   :widths: 6 8 16 16 20 16 18

   * - Entry
     - State
     - Lookahead / mask
     - Layer
     - Length
     - Next state
     - Lookahead offset
   * - 0
     - 0
     - 0x4000 / 0xF000
     - IPv4
     - IHL, offset 0
     - 1
     - 8 (TTL, protocol)
   * - 1
     - 0
     - 0x6000 / 0xF000
     - IPv6
     - fixed 40
     - 2
     - 6 (next header, hop limit)
   * - 2
     - 0
     - 0x8000 / 0x8000
     - COMP
     - fixed 0
     - 4
     - 2 (type byte)
   * - 3
     - 1
     - 0x0011 / 0x00FF
     - UDP
     - fixed 8
     - 3
     - 2 (destination port)
   * - 4
     - 1
     - any
     - NONE
     - fixed 0
     - done
     - 
   * - 5
     - 2
     - 0x1100 / 0xFF00
     - UDP
     - fixed 8
     - 3
     - 2
   * - 6
     - 2
     - any
     - NONE
     - fixed 0
     - done
     - 
   * - 7
     - 3
     - 0x138C / 0xFFFF
     - RTP
     - fixed 12
     - done
     - 
   * - 8
     - 3
     - any
     - NONE
     - fixed 0
     - done
     - 
   * - 9
     - 4
     - 0x8000 / 0xC000
     - NONE (IR prefix)
     - fixed 16
     - 0
     - 16 (embedded IP header)
   * - 10
     - 4
     - any
     - NONE
     - fixed 0
     - done
     - 

Classifier
----------

The classifier builds a 115-bit key from the packet and matches it against a 16-entry TCAM. The key
is held in the low 115 bits of the 128-bit key and mask words of an entry.

.. list-table:: Classification key
   :header-rows: 1
   :widths: 16 20 64

   * - Bits
     - Field
     - Source
   * - 7:0
     - ``carrier``
     - Ingress ``tuser`` carrier.
   * - 8
     - ``port``
     - Ingress port.
   * - 9
     - ``direction``
     - Ingress ``tuser`` direction.
   * - 10
     - ``ip_version6``
     - One for an IPv6 layer.
   * - 18:11
     - ``protocol``
     - IPv4 protocol or IPv6 next header, zero with no IP layer.
   * - 34:19
     - ``src_port``
     - UDP source port, zero with no UDP layer.
   * - 50:35
     - ``dst_port``
     - UDP destination port, zero with no UDP layer.
   * - 82:51
     - ``src_addr_low``
     - Last four bytes of the source address (all of an IPv4 address), zero with no IP layer.
   * - 114:83
     - ``dst_addr_low``
     - Last four bytes of the destination address.

The decision is made in this order:

#. A disabled carrier, or a carrier whose mode is ``MODE_PASS`` or ``MODE_RESERVED``, passes the
   packet with ``REASON_PASS_CONFIG`` whatever the parse result.
#. Parse status ``PARSE_UNMATCHED`` or ``PARSE_TOO_LONG`` drops the packet with
   ``REASON_DROP_PARSE``. ``PARSE_TRUNCATED`` drops it with ``REASON_DROP_TRUNC``.
#. The lowest valid entry whose key matches under its mask (a mask bit of one compares) gives the
   flow's mode and profile. With no hit, the carrier's mode and profile apply.
#. A flow whose mode is ``MODE_PASS`` or ``MODE_RESERVED`` is passed with ``REASON_PASS_CONFIG``.

A compressed packet has no IP or UDP layer, so its key holds only carrier, port and direction. A
decompressing carrier therefore normally sets ``MODE_DECOMPRESS`` as its own mode.

Outcome checks
--------------

A compression flow is checked in the order below after classification, and the first condition
that holds decides.

.. list-table:: Compression outcome checks
   :header-rows: 1
   :widths: 6 64 30

   * - Order
     - Condition
     - Outcome
   * - 1
     - The profile is invalid (kind 3 or a loss window of zero), or its IR or IR-DYN format entry is
       not a valid IR or IR-DYN format.
     - Pass, ``REASON_PASS_PROFILE``
   * - 2
     - The profile is IPv6, the parser found an IPv6 layer, and the next header field of that
       IPv6 header is an extension header (0, 43, 44, 50, 51, 60, 135, 139, 140, 253 or 254).
     - Pass, ``REASON_PASS_EXTENSION``
   * - 3
     - The packet does not fit the profile (`Profile fit`_).
     - Pass, ``REASON_PASS_PROFILE``
   * - 4
     - The maximum length check of the profile fails.
     - Drop, ``REASON_DROP_LENGTH``
   * - 5
     - Lookup and learning find no room for a new context.
     - Pass, ``REASON_PASS_NO_ROOM``
   * - 6
     - The chosen compressed header makes the frame need more beats than reserved.
     - Pass, ``REASON_PASS_GROWTH``
   * -
     - None of the above.
     - Compressed, ``REASON_NONE``

IPv6 extension headers and chains of them are not supported. A packet that passes at order 1, 2
or 3 learns and touches no context.

.. _Profile fit:

A packet fits its profile when all of these hold:

* the parser found an IP layer of the profile's version, a UDP layer for the UDP and UDP-RTP kinds,
  and an RTP layer for UDP-RTP,
* an IPv4 header has IHL 5, a correct header checksum, a clear reserved flag, a clear more-fragments
  flag and a zero fragment offset,
* the UDP length equals the IP payload length,
* the RTP header has version 2, no extension and a CSRC count of zero.

A decompression flow is checked in the order below.

.. list-table:: Decompression outcome checks
   :header-rows: 1
   :widths: 6 64 30

   * - Order
     - Condition
     - Outcome
   * - 1
     - The packet has no compressed-header layer. Plain IP traffic on a decompressing carrier takes
       this path.
     - Pass, ``REASON_PASS_PROFILE``
   * - 2
     - The compressed header is malformed. The packet type is 3, the format entry is not valid or
       its type differs from the packet type, the header runs past 32 bytes or past a known frame
       end, the format carries no length and the frame's length is not known at admission, or an
       IR's embedded headers disagree with its kind and version byte, with its ``SN`` copy, or with
       the fit rules of that kind (`Profile fit`_).
     - Drop, ``REASON_DROP_FORMAT``
   * - 3
     - An IR fails its CRC.
     - Drop, ``REASON_DROP_CRC``
   * - 4
     - The key of an IR-DYN or compressed packet misses.
     - Drop, ``REASON_DROP_NO_CTX``
   * - 5
     - The maximum length check fails, against the profile the classifier chose for an IR and
       against the context's profile otherwise.
     - Drop, ``REASON_DROP_LENGTH``
   * - 6
     - The context cannot take an IR-DYN or compressed packet. That is a compressed format on a
       context in the none or static-only state, a format or IR-DYN whose kind, IP version or
       carried fields do not suit the context's kind and IP version, or an IR-DYN whose UDP
       checksum present flag differs from the context's.
     - Drop, ``REASON_DROP_CTX_STATE``
   * - 7
     - An IR-DYN or compressed packet fails its CRC on every candidate.
     - Drop, ``REASON_DROP_CRC``
   * - 8
     - An IR must learn a new context and finds no room.
     - Pass, ``REASON_PASS_NO_ROOM``
   * - 9
     - The rebuilt frame needs more beats than reserved.
     - Pass, ``REASON_PASS_GROWTH``
   * -
     - None of the above.
     - Decompressed, ``REASON_NONE``

Maximum length check
~~~~~~~~~~~~~~~~~~~~

Before any context or key-table write, a packet is checked against the maximum header length and
maximum packet length of its class, which is its profile. This follows the per-class maximum-length
check of the reference thesis, a thesis on fault-tolerant interfaces for an embedded message-routing
network (sections 4.4.9 and 5.1.3.1), where a message longer than its class allows is rejected
before it is written. A packet that fails is dropped with no key, touch or state written.

* Compression: the header length is the parsed header from the first byte of the IP header to the
  parsed header end. The packet length is the IPv4 total length, or 40 plus the IPv6 payload length.
* Decompression: the header length is that of the rebuilt IP, UDP and RTP headers. The packet length
  is the rebuilt IP packet's length, from the carried or inferred IP length field. For a compressed
  format without the length field the payload is inferred to start after the UDP checksum when the
  context's UDP checksum present flag is set (`Inferred lengths`_).

Both limits are inclusive. A limit of zero fails every packet. The check is exact, with and without
the UDP checksum: a packet whose header or packet length equals its limit passes, and one a byte over
is dropped. The UDP checksum present flag of a decompression context is held in its key word, which
only an IR or a control insert writes, so the lookup makes the whole check at its decision (S19)
from the newest key word, ahead of the touch.

The same flag decides whether a compressed header runs past 32 bytes or past a known frame end
(check 2 of the decompression outcome checks). A compressed header whose two checksum bytes run past
either end, on a context whose flag is set, is dropped with ``REASON_DROP_FORMAT`` whatever its
length, and its context is not touched. With the flag clear the same packet is checked for length
without the checksum bytes.

Removal of faulty packets
~~~~~~~~~~~~~~~~~~~~~~~~~

A dropped packet is removed at its fixed time and its resources are freed at once, as the reference
thesis does with faulty messages (section 4.4.4). Its egress slot at S48 stays empty, its payload
beats are skipped, and it is counted once under its drop reason. Nothing is written for it except
the touch of a context it hit and, for a CRC failure, that context's failure count. No drop delays
any other packet.

Length mismatch
~~~~~~~~~~~~~~~

``length_mismatch`` is set on the last egress beat of a compressed or decompressed packet whose frame
length contradicts the length its IP header states. For compression that is the ingress frame against
``ip_offset`` plus the IP packet length of the original header. For decompression it is the egress
frame against ``comp_offset`` plus the IP packet length of the rebuilt header. The flag is needed
because the first beats of a long frame have left before its last beat arrives. The packet is
counted under ``CNT_LENGTH_MISMATCH`` and raises ``IRQ_LENGTH_MISMATCH``. Pass-through packets are
never flagged.

Metadata per outcome
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 16 16 16

   * - Outcome
     - ``mode``
     - ``ctx_valid``
     - ``format``
     - ``crc_outcome``
     - ``reason``
   * - Compressed
     - COMPRESS
     - 1
     - format sent
     - NOT_CHECKED
     - NONE
   * - Decompressed
     - DECOMPRESS
     - 1
     - format received
     - PASS or REPAIR_*
     - NONE
   * - Pass, growth
     - PASS
     - 1
     - 0
     - NOT_CHECKED
     - PASS_GROWTH
   * - Pass, other reasons
     - PASS
     - 0
     - 0
     - NOT_CHECKED
     - PASS_*

The ``ctx_id`` of a decompressed packet is the decompressor's own context ID, never the CID on the
wire.

Compression scheme
------------------

Profiles and fields
~~~~~~~~~~~~~~~~~~~

A profile compresses one of three header stacks, its kind: IP-only (0), UDP (1) or UDP-RTP (2), over
IPv4 or IPv6. The compressed region runs from the IP header to the end of the kind's last header
(20 or 40 bytes of IP, then 8 of UDP, then 12 of RTP). Bytes before the IP header and everything
after the region, further parsed layers included, travel unchanged.

.. list-table:: Field classes
   :header-rows: 1
   :widths: 18 82

   * - Class
     - Fields
   * - Static
     - IP version, protocol or next header, source and destination address, IPv6 flow label, UDP
       ports, RTP SSRC, UDP checksum present (the checksum is nonzero). Sent in IR, held in the key
       word. An IR-DYN repeats the UDP checksum present flag.
   * - Dynamic
     - TOS or traffic class, TTL or hop limit, IPv4 DF flag, RTP padding bit, RTP payload type,
       timestamp stride and residue. Sent in IR and IR-DYN, held in the context state.
   * - Sequence
     - Sequence number, scaled timestamp, the timestamp and IP ID offsets. LSB-coded or implied.
   * - Per packet
     - RTP marker, IP length field, UDP checksum. Carried when needed.
   * - Inferred
     - IPv4 IHL (5), header checksum, reserved and MF flags and fragment offset (zero), UDP length,
       RTP version (2), extension (0) and CSRC count (0). Rebuilt by the decompressor.

The sequence number ``SN`` is the RTP sequence number for UDP-RTP. For IP-only and UDP it is a
16-bit master sequence number that the compressor keeps per context: zero for a packet that starts
from the start state (`Compressor`_) and one more than the previous packet's for every later one.

For UDP-RTP the timestamp is held as ``TS = residue + stride' x TS_scaled (mod 2^32)``. The
compressor takes ``stride`` from its profile. ``stride'`` is ``stride``, or 1 when ``stride`` is
zero. ``TS_scaled = floor(TS / stride')`` and ``residue = TS - stride' x TS_scaled``. The decompressor
never divides. It receives ``stride`` and ``TS_scaled`` in IR and IR-DYN, the residue in IR-DYN, and
for an IR computes the residue from the embedded timestamp.

The two offsets are 16-bit values:

* ``DTS = (TS_scaled - SN) mod 2^16`` for UDP-RTP, zero otherwise.
* ``DID = (IP_ID - SN) mod 2^16`` for IPv4, zero for IPv6.

A regular voice flow keeps both offsets constant, so its compressed packets carry only sequence-number
LSBs and a CRC.

Interpretation intervals
~~~~~~~~~~~~~~~~~~~~~~~~

A field of width ``n`` sent as its ``k`` least significant bits is decoded against a reference
``v_ref`` as the one value ``v`` in the interpretation interval
``[v_ref - p, v_ref - p + 2^k - 1]`` (mod ``2^n``) whose low ``k`` bits equal the bits received.
The offset ``p`` (sign-extended to ``n`` bits) and the width ``k`` of each field come from the
format entry.

.. list-table::
   :header-rows: 1
   :widths: 18 10 22 50

   * - Field
     - ``n``
     - ``k``
     - ``p``
   * - ``SN``
     - 16
     - 1 to 16 (16 is sent whole)
     - Format word 1 bits 7:0, two's complement. -1 suits a sequence that only moves forward.
   * - ``TS_scaled``
     - 32
     - 1 to 16, or 32 (sent whole)
     - Format word 1 bits 15:8, two's complement. 0 allows a timestamp that repeats.
   * - ``TS_scaled`` not sent
     - 32
     - 16, low bits ``(SN + DTS) mod 2^16``
     - 32,768.

The IP ID is sent whole (16 bits) or not at all. When it is not sent it is ``(SN + DID) mod 2^16``.

Packet types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Type
     - Name
     - Purpose
   * - 2
     - IR
     - Carries every field. Establishes a context, or replaces one, at the decompressor.
   * - 1
     - IR-DYN
     - Carries every dynamic and sequence field. Needs the static fields in the context.
   * - 0
     - compressed
     - Carries what its format entry lists. Needs a context in the full state.
   * - 3
     - 
     - Never sent. Dropped with ``REASON_DROP_FORMAT``.

Compressed header layouts
~~~~~~~~~~~~~~~~~~~~~~~~~

Every compressed header starts with three bytes. Multi-byte fields are sent most significant byte
first. The CID on the wire is the compressor's own context ID.

.. list-table:: Common bytes
   :header-rows: 1
   :widths: 12 12 76

   * - Byte
     - Bits
     - Field
   * - 0
     - 7
     - One. A plain IPv4 or IPv6 header has zero here, so a parser can tell the two apart.
   * - 0
     - 6:0
     - CID bits 14:8.
   * - 1
     - 7:0
     - CID bits 7:0.
   * - 2
     - 7:6
     - Packet type.
   * - 2
     - 5
     - IR: bit 1 of the compressor's mode. Others: RTP marker (IR-DYN, and compressed formats that
       carry the marker), else zero.
   * - 2
     - 4
     - IR: bit 0 of the compressor's mode. Others: zero.
   * - 2
     - 3:0
     - Format table index.

The mode is the compressor context's own (0 U, 1 O, 2 R). IR and IR-DYN carry it with the
context's 4-bit incarnation tag (`Incarnation tag`_), and compressed packets carry neither.

An IR is a 16-byte prefix in front of the original headers, which follow unchanged: the IP header
(IPv4 with IHL 5, or IPv6), then UDP and RTP as the kind requires. Its overhead is 16 bytes.

.. list-table:: IR prefix
   :header-rows: 1
   :widths: 14 86

   * - Bytes
     - Field
   * - 0 to 2
     - Common bytes, type 2, the mode in byte 2 bits 5:4.
   * - 3
     - Bits 7:6 kind, bit 5 IPv6, bit 4 zero, bits 3:0 incarnation tag.
   * - 4, 5
     - ``SN``. For UDP-RTP a copy of the RTP sequence number.
   * - 6, 7
     - Timestamp stride (UDP-RTP), else zero.
   * - 8 to 11
     - ``TS_scaled`` (UDP-RTP), else zero.
   * - 12 to 15
     - CRC-8 in byte 15 with bytes 12 to 14 zero, or CRC-32, as the format entry says.

.. list-table:: IR-DYN
   :header-rows: 1
   :widths: 14 86

   * - Bytes
     - Field
   * - 0 to 2
     - Common bytes, type 1, marker bit set to the RTP marker.
   * - 3
     - Bit 7:6 kind, bit 5 IPv6, bit 4 UDP checksum present, bit 3 RTP padding, bit 2 DF, bits 1:0
       zero.
   * - 4
     - TOS or traffic class.
   * - 5
     - TTL or hop limit.
   * - 6
     - Bit 7 zero, bits 6:0 RTP payload type.
   * - 7
     - Bits 7:6 zero, bits 5:4 mode, bits 3:0 incarnation tag.
   * - 8, 9
     - ``SN``.
   * - 10, 11
     - IP ID (IPv4), else zero.
   * - 12, 13
     - Timestamp stride.
   * - 14 to 17
     - ``TS_scaled``.
   * - 18 to 21
     - Timestamp residue.
   * - 22, 23
     - IP length field (IPv4 total length or IPv6 payload length).
   * - 24, 25
     - UDP checksum, present only when byte 3 bit 4 is set.
   * - next 1 or 4
     - CRC-8 or CRC-32, as the format entry says.

An IR-DYN is 25 to 30 bytes long. For IP-only and UDP kinds the timestamp bytes are zero.

The compressor sends IR byte 3 bit 4 and IR-DYN byte 7 bits 7:6 as zero. The decompressor ignores
them on receipt and takes the mode and tag as received, the reserved mode code 3 included.

.. list-table:: Compressed format
   :header-rows: 1
   :widths: 14 86

   * - Bytes
     - Field
   * - 0 to 2
     - Common bytes, type 0.
   * - 3 onwards
     - A bit field, first bit in bit 7 of byte 3: ``k_sn`` bits of ``SN``, then ``k_ts`` bits of
       ``TS_scaled`` if the format carries the timestamp, then the 16-bit IP ID if it carries the IP
       ID, then the CRC (3, 7, 8 or 32 bits), then zeros to the next byte boundary.
   * - next 2
     - IP length field, if the format carries the length.
   * - next 2
     - UDP checksum, if the context's UDP checksum present flag is set.

A compressed header is ``3 + ceil((k_sn + k_ts + 16 x ip_id + crc_width) / 8)`` bytes, plus two
for the length and two for the checksum, at most 19 bytes.

CRC image
~~~~~~~~~

Every packet type is covered by a CRC over one header image, a byte string built from the packet's
own field values in this order. Multi-byte fields are most significant byte first.

#. Kind and version byte: bits 7:6 kind, bit 5 IPv6, bits 4:0 zero.
#. Protocol or next header (1 byte).
#. Source address, then destination address (4 bytes each for IPv4, 16 for IPv6).
#. IPv6 only: flow label (3 bytes, right-aligned).
#. UDP and UDP-RTP: source port, then destination port (2 bytes each).
#. UDP-RTP: SSRC (4 bytes), then the marker (1 byte, 0 or 1).
#. ``SN`` (2), ``DTS`` (2), ``DID`` (2).
#. ``TS_scaled`` (4), when the packet carries it (IR, IR-DYN, a format with ``k_ts > 0``).
#. IP length field (2), when the packet carries it (IR, IR-DYN, a format that carries the length).
#. Mode and tag byte (1), IR and IR-DYN only: bits 7:6 zero, bits 5:4 the mode and bits 3:0 the
   incarnation tag that the packet carries.
#. UDP checksum (2), in every image. It is the packet's UDP checksum when the UDP checksum present
   flag is set, and zero otherwise or for the IP-only kind.
#. Dynamic tail (10 bytes, in every image): timestamp residue (4), timestamp stride (2), payload
   type (1), TOS or traffic class (1), TTL or hop limit (1), flags byte (bit 0 DF, bit 1 UDP
   checksum present, bit 2 RTP padding, other bits zero). Residue, stride and payload type are zero
   for kinds other than UDP-RTP. An IR-DYN's DF and padding bits enter the image as carried,
   whatever the kind and version.

The image always includes ``DTS`` and ``DID``, whether or not the format carries the timestamp or the
IP ID. A decompressor that missed a change of either offset therefore fails the CRC instead of
rebuilding a wrong timestamp or IP ID. For an IR every field comes from the IR itself, so its CRC
does not depend on any context. For IR-DYN and compressed packets the static fields come from the
context's key word. A compressed packet takes the dynamic tail from the context state and the UDP
checksum present flag from the key word.

The last twelve bytes of every image sit at fixed distances from its end (the flags byte last), so
the part of a compressed packet's CRC that depends on the context state is a fixed linear map of the
tail and the checksum. The decompressor requests the rest of the image from the CRC unit before it
reads the context state, and adds the context's part in the update stages.

The CRC uses the CRC registers of the width the format entry selects (`CRC registers`_). The image
is processed byte by byte in order, each byte most significant bit first, or least significant bit
first when reflect input is set. The register starts at the initial value. For each message bit
``b`` the feedback is ``reg[w-1] ^ b``, the register shifts left by one, and the polynomial is
XORed in when the feedback is one. At the end the register is bit-reversed when reflect output is
set, then XORed with the final XOR value. With the polynomial 0x04C11DB7, initial value and final
XOR 0xFFFFFFFF and both reflections, the 32-bit setting equals zlib's ``crc32``.

.. list-table:: Example CRC settings (check value over the ASCII string "123456789")
   :header-rows: 1
   :widths: 12 16 16 14 14 14 14

   * - Width
     - Polynomial
     - Initial value
     - Final XOR
     - Reflect in
     - Reflect out
     - Check
   * - 3
     - 0x3
     - 0x7
     - 0x0
     - 1
     - 1
     - 0x6
   * - 7
     - 0x4F
     - 0x7F
     - 0x00
     - 1
     - 1
     - 0x53
   * - 8
     - 0x07
     - 0xFF
     - 0x00
     - 1
     - 1
     - 0xD0
   * - 32
     - 0x04C11DB7
     - 0xFFFFFFFF
     - 0xFFFFFFFF
     - 1
     - 1
     - 0xCBF43926

Compressed formats must use CRC-3, 7, 8 or 32. IR and IR-DYN must use CRC-8 or CRC-32.

Compressor
~~~~~~~~~~

A compressor context is in one of three states, which stand for what the far end is assumed to hold:
none (nothing, send IR), static-only (the static fields, send IR-DYN) and full (everything, send
compressed formats). Let ``L`` be the profile's loss window. Every change is sent in ``L``
consecutive packets, so a burst of up to ``L - 1`` lost packets cannot hide it.

A packet that learns its context starts from the start state, and so does a packet that finds the
none state with an update repeat of zero, which is how a control insert leaves an entry. The start
state is state none, update repeat ``L``, offset repeat 0, refresh count 0, last refresh
time the packet's own, both windows of both fields set to the packet's own value with the block
count at zero, the packet's own dynamic fields and offsets, and, for IP-only and UDP, a last ``SN``
of 0xFFFF. Neither the RAM word nor any older
packet's update is used. It then goes through the steps below like any other packet.

For each packet, in the order the packets were admitted and as if one at a time:

#. Compute ``SN``, ``TS_scaled``, residue, ``DTS`` and ``DID`` from the packet.
#. A dynamic change is a difference between the packet's dynamic fields (residue included) or its
   UDP checksum present flag and the context's. It sets the update repeat to ``L`` and moves a full
   context to static-only. A change of the UDP checksum present flag moves the context to none
   instead, so ``L`` IRs follow, because the far end holds that flag in its key word and only an IR
   rewrites it.
#. An offset change is a difference in ``DTS`` or ``DID``. It sets the offset repeat to ``L``.
#. A refresh is due when the packet interval ``N`` is not zero and the refresh count is zero or at
   least ``N``, or when the time interval ``T`` is not zero and
   ``(tod_sample[31:16] - last_refresh_time) mod 2^16 >= T``.
   Here ``tod_sample`` is the value of the ``tod`` input sampled in the packet's admission slot
   cycle. The ``tuser``
   time-of-day stamp is never used. The first packet at or after the interval refreshes, and a
   packet one count of ``tod[31:16]`` short of it does not.
#. The packet is an IR when the state is none or a refresh is due. Otherwise it is an IR-DYN when
   the state is static-only. Otherwise it takes the first compressed format that fits (below), or
   is an IR-DYN when none fits.
#. The context is updated. The windows take the packet's ``SN`` and ``TS_scaled``. The dynamic
   fields and offsets take the packet's. The refresh count becomes ``count + 1``, or zero when
   ``count + 1`` is at least ``N`` (it stays zero when ``N`` is zero). An IR sets the last refresh
   time to ``tod_sample[31:16]``. An IR or IR-DYN lowers a nonzero update repeat by one, and when it reaches
   zero the state becomes full. A packet that carries the offsets (IR, IR-DYN, or a compressed
   format that carries the timestamp for UDP-RTP and the IP ID for IPv4) lowers a nonzero offset
   repeat by one.

Packet ``j`` after learning (the learning packet is ``j = 0``) is therefore an IR refresh exactly when
``j`` is a multiple of ``N``, on exactly the configured packet. A new context sends ``L`` IRs and a
dynamic change sends ``L`` IR-DYNs before compressed formats resume.

The refresh count is 16 bits wide and is not cleared by a commit. After a commit that lowers ``N`` to
or below a context's count, the next packet of that context is an IR refresh and leaves the count at
zero, so the packet after it refreshes as well and the count then runs from one. After a commit that
raises ``N`` above the count, the count runs on to the new ``N``.

A packet passed with ``REASON_PASS_GROWTH`` leaves the compressor state as it found it, because the
far end never sees its compressed form. A packet that learned its entry still writes the start state.

Width choice and windows. Let ``W`` be 16 for ``SN`` and 32 for ``TS_scaled``. For each of the two
fields the context keeps two blocks, each holding the lowest and highest whole ``W``-bit value of up
to ``L`` packets. Lowest and highest are taken in ``W``-bit serial arithmetic: ``b`` is above ``a``
when ``(b - a) mod 2^W`` is below ``2^(W-1)``. A packet joins the current block (starting it afresh
when the block count is zero), the block count rises by one, and when it reaches ``L`` or more the
current block becomes the previous block and the count returns to zero. The conservative range of a field is
the lowest and highest value over the previous block and, when its count is not zero, the current
block. It always covers at least the last ``L`` packets.

A width ``k`` with offset ``p`` fits a value ``v`` of a field when, with
``a = (v - high + p) mod 2^W`` and ``b = (v - low + p) mod 2^W``, ``a <= b <= 2^k - 1``. The whole
width (``k = W``) always fits. Widths are never chosen from the previous packet alone, so a
decompressor holding the reference of any of the last ``L`` packets decodes the value correctly.

A compressed format fits only if every field it carries fits its width and every field it leaves
implied is rebuilt exactly by the far end from any reference in the conservative range:

* ``SN`` is always carried, and fits ``k_sn`` with the format's ``SN`` offset.
* A ``TS_scaled`` carried in ``k_ts`` bits (``0 < k_ts < 32``) fits ``k_ts`` with the format's
  timestamp offset, over 32 bits. ``k_ts = 32`` always fits.
* A ``TS_scaled`` not carried (UDP-RTP, ``k_ts = 0``) is implied by the far end from
  ``(SN + DTS) mod 2^16`` with ``p = 32,768`` against its 32-bit reference. Such a format fits only
  if the packet's ``DTS`` equals the context's and ``TS_scaled`` fits width 16 with ``p = 32,768``,
  over 32 bits.
* An IP ID not carried (IPv4) is implied as ``(SN + DID) mod 2^16``, which is exact whenever ``DID``
  is unchanged. The offset repeat already ensures that.

A jump of ``TS_scaled`` by ``2^16`` or more is therefore never sent in a format that the far end
would decode to another value, also when the jump is an exact multiple of ``2^16`` and leaves
``(SN + DTS) mod 2^16`` unchanged. The compressor never sends a field outside the interval its loss
window allows.

A compressed format is chosen only when all of these hold:

* it is valid (type 0, ``1 <= k_sn <= 16``, ``k_ts`` from 0 to 16 or 32) and its bit is set in the
  profile's compressed format mask,
* it carries the timestamp or the marker only for UDP-RTP and the IP ID only for IPv4,
* ``k_sn`` is at least the profile's minimum SN width, and a nonzero ``k_ts`` below 32 is at least
  the minimum timestamp width,
* it fits, as above, against the conservative ranges,
* while the offset repeat is not zero, it carries the timestamp (UDP-RTP) and the IP ID (IPv4),
* when the marker is one, it carries the marker,
* it carries the length unless the frame's last beat was inside the header window and the packet's
  IP length field and (UDP kinds) UDP length equal the values the far end will infer from the frame
  length (`Inferred lengths`_).

Formats are tried in increasing index order among those the mask allows. When none is chosen the
packet is an IR-DYN.

Inferred lengths
~~~~~~~~~~~~~~~~

A format without a length field is allowed only when the frame ends inside the header window, so its
length is known at admission at both ends. The decompressor takes the payload length ``P`` as the
frame length minus ``comp_offset`` minus the compressed header length, and ``H`` as the rebuilt header
length (20 or 40, plus 8 for UDP kinds, plus 12 for UDP-RTP). It infers an IPv4 total length of
``H + P``, an IPv6 payload length of ``H - 40 + P`` and a UDP length of the IP payload length. At the
compressor the same values follow from its own frame, ``ip_offset`` and region, and the packet's own
fields must equal them. Otherwise a length-carrying format is used. A decompressor that receives a
format without a length on a frame whose length it does not know drops it with
``REASON_DROP_FORMAT``.

Decompressor
~~~~~~~~~~~~

A decompressor context is created or replaced by an IR that passes its CRC, which puts it in the full
state with every reference taken from the IR. An IR that hits an existing context rewrites its key
word (static fields and profile) as an insert. A context written by a control insert is in the none
state. An IR-DYN that passes its CRC moves a context in any state to full. It takes every
reference, the previous references and offsets included, from its own fields, as an IR does.

A compressed packet on a full context is decoded with up to four candidates, in this order. The first
whose CRC passes wins, and its verdict becomes the packet's ``crc_outcome``.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Candidate
     - ``SN`` and carried ``TS_scaled``
     - Offsets for fields not carried
   * - Primary
     - Decoded against ``SN_ref`` and ``TS_ref``.
     - ``DTS``, ``DID``.
   * - Sequence wraparound
     - Primary ``SN`` plus ``2^k_sn`` (mod ``2^16``), primary ``TS_scaled``.
     - ``DTS``, ``DID``.
   * - Previous reference
     - Decoded against ``SN_ref_prev`` and ``TS_ref_prev``.
     - ``DTS``, ``DID``.
   * - Stride correction
     - As primary.
     - ``DTS_prev``, ``DID_prev``.

A field not carried is implied: ``TS_scaled`` from ``(SN + DTS) mod 2^16`` as its low bits with
``p = 32,768`` against the candidate's timestamp reference, the IP ID as ``(SN + DID) mod 2^16``. A
carried field defines the new offset: ``DTS = TS_scaled - SN`` and ``DID = IP_ID - SN``. Each
candidate's CRC is computed over its own image.

The references move only on a pass. On a pass ``SN_ref_prev`` and ``TS_ref_prev`` take the old
references, ``SN_ref`` and ``TS_ref`` take the candidate's values, an offset that changed moves its
old value into ``DTS_prev`` or ``DID_prev``, and the failure count returns to zero. On a failure of
every candidate the packet is dropped with ``REASON_DROP_CRC``, the references stay, and the failure
count rises by one (after 255 it goes to 240, `Decompressor feedback`_). When the profile's failure
limit ``F`` is not zero and the count reaches ``F``, the context falls to static-only, and
compressed packets are dropped with
``REASON_DROP_CTX_STATE`` until an IR-DYN or IR restores it. An IR or IR-DYN is checked only as
sent, with no repair.

A packet passed with ``REASON_PASS_GROWTH`` updates the decompressor context as if it had been
decompressed, because the context follows what the far end sent.

The rebuilt header takes the IP ID as ``(SN + DID) mod 2^16``, the timestamp as
``residue + stride' x TS_scaled (mod 2^32)``, the IPv4 header checksum freshly computed, the lengths
from the carried field or `Inferred lengths`_, and everything else from the context. A decompressed
header that passes its CRC equals the original whenever the context was intact.

Bidirectional modes
~~~~~~~~~~~~~~~~~~~

Every compressor context runs in one of the modes U, O and R (the codes of the element's ``mode``)
and starts in U. A decompressor context takes its mode from its profile (`Layouts for the
modes`_) and asks for it in every element it sends. A compressor context switches to the mode the
far end asks for, so the decompressor's profile decides the mode of a flow, and a profile commit at
the decompressor moves a flow from one mode to another.

In U the compressor works as described above and acts on feedback only to change its mode. In O it
also uses ACK, NACK and STATIC-NACK to leave IR and IR-DYN sooner and to recover sooner after a
loss. In R it sends compressed formats only against what the far end has acknowledged. Elements can
be lost or dropped in every mode. Each rule below either repeats an element or falls back without
it, so no single lost element leaves a flow failing.

Incarnation tag
~~~~~~~~~~~~~~~

A CID is used again when its entry is deleted or times out, or after a reset of this block, and the
far end can still send feedback about the old occupant for a round trip. Every compressor context
therefore holds a 4-bit incarnation tag. A context that starts from the start state, and a context
written by a control insert, takes the tag of its location's previous state plus one, with 15
followed by 1, so the tag of a compressor context is never zero. The previous state is whatever the
location last held, a write still in flight included, also when that was a decompression state
(whose tag counts as zero) or a state left from before a reset. A context therefore never shares its
tag with the compressor context it replaced. A packet that finds the none state with an update
repeat of zero after a control insert also starts from the start state, so it takes the tag after
the insert's. A control insert of a decompression context writes a state of all zeros.

IR and IR-DYN carry the compressor's mode and tag inside their CRC image (`Compressed header
layouts`_, `CRC image`_).
A decompressor context stores both from every IR or IR-DYN that passes its CRC, and every element it
sends echoes the stored tag. A compressor context ignores an element whose tag differs from its own,
the mode included, and counts it in ``GCNT_FB_IGNORE_STALE``. The one exception is a STATIC-NACK
with tag zero, which a decompressor sends for a packet that found no context. It is applied whatever
the context's tag, but its mode is not acted on, because such an element can only move the context
down. The master ``SN`` of IP-only and UDP flows starts at zero for every occupant, so the tag, not
the ``SN``, tells two occupants apart.

An element about the old occupant can reach the new context when a learn or insert at its location
is ordered before it. The tags differ, so the element is ignored as stale, except a STATIC-NACK with
tag zero, which moves the new context to none.

Until one of its IRs or IR-DYNs passes at the far end, a new context hears only elements that echo
the old occupant's tag, and it ignores them. A new context whose IRs are all lost while the far end
still holds the old occupant therefore stays in U and recovers by its count or time refresh, which
such a flow must have configured. Its first IR that passes carries the new tag, and every element
after it applies.

Compressor feedback
~~~~~~~~~~~~~~~~~~~

The compressor state adds its mode, its tag, a pending ``SN``, the highest ``SN`` sent and an
unacknowledged count to the fields of `Compressor`_ (`Layouts for the modes`_). The start state has
mode U, the packet's own ``SN`` as pending ``SN``, an unacknowledged count of zero and the next tag
after the location's previous one (`Incarnation tag`_).

An applied element is processed in S0 order between the packets of its context. Its tag is checked
first, every comparison below is made against the state the packet ahead left, and a packet behind
the element takes the state the element left.

The pending ``SN`` marks the oldest packet whose ACK may confirm. The highest ``SN`` sent
(``high``) is a field of its own, apart from the conservative range. A packet that starts from the
start state sets it to its own ``SN``, and every later packet of the context that updates its
state, R's limit packet included, moves it to its own ``SN`` when ``(SN - high - 1) mod 2^16`` is
below ``2^15``. Neither a block rotation nor R's unacknowledged limit lowers it, so it stays above
a packet sent before, also one that has left the range after a backward step of the ``SN``.

A packet that starts from the start state sets the pending ``SN`` to its own ``SN``. A packet that
carries a dynamic change or an offset change sets it to its own ``SN`` when
``(SN - high - 1) mod 2^16`` is below ``2^15``, and otherwise to ``high + 1``, with ``high`` as the
packet finds it. An ACK for a packet sent before the change therefore never confirms it, and such a
change is confirmed only once the flow has sent a packet from ``high + 1`` on. A NACK or
STATIC-NACK that acts on the context (O and R) and a mode change set it to ``high + 1``, which is
the ``SN`` of the next packet in a sequence that moves by one, and R's unacknowledged limit sets it
to ``high + 1`` with ``high`` as the limit packet leaves it. A confirming ACK in O or R moves it to
the ACK's ``SN``.

An ACK confirms when its tag matches and both ``(sn - pending) mod 2^16`` and
``(high - sn) mod 2^16`` are below ``2^15``. While the pending ``SN`` lies past ``high`` no ACK
confirms, until a packet with an ``SN`` from the pending one on has been sent. In O and R an
ACK that does not confirm, and asks for no mode change, is ignored and counted in
``GCNT_FB_IGNORE_STALE``. A forward step of more than ``2^15`` in a flow's ``SN`` reads as a
backward step, so ``high`` stays where it was and no ACK confirms a later change until the flow's
``SN`` passes ``high`` again.

The unacknowledged count rises by one for every packet sent, up to 16,383. It returns to zero at the
start state, at a confirming ACK in O or R, at every dynamic change, at every NACK and STATIC-NACK
that acts on the context, at a mode change and at the unacknowledged limit. In a full R context it
is therefore the number of packets sent since the newest confirming ACK, and in a static-only R
context the number sent since the context moved down.

.. list-table:: Effect of each event by mode
   :header-rows: 1
   :widths: 22 22 26 30

   * - Event
     - U
     - O
     - R
   * - New context, dynamic change
     - ``L`` IRs or IR-DYNs, then full
     - As U
     - IR or IR-DYN until a confirming ACK, then full
   * - Offset change (``DTS``, ``DID``)
     - Offsets carried in ``L`` packets
     - As U
     - Offsets carried until a confirming ACK
   * - Confirming ACK
     - No effect
     - Full, update repeat zero
     - Full, update and offset repeat zero, blocks rotate (below)
   * - NACK
     - No effect
     - Static-only, update repeat ``L``, also while IR-DYNs are still being repeated
     - Static-only until a confirming ACK
   * - STATIC-NACK
     - No effect
     - None, update repeat ``L``
     - None until a confirming ACK
   * - ``2L`` packets sent in static-only without a confirming ACK
     - 
     - 
     - None
   * - Block rotation
     - Every ``L`` packets
     - Every ``L`` packets
     - Only at a confirming ACK whose ``SN`` lies in the current block and above the previous
       block's highest ``SN``
   * - 16,384 packets sent in full without a confirming ACK
     - 
     - 
     - Static-only, both blocks dropped
   * - Count and time refresh
     - As configured
     - As configured
     - As configured

A NACK never moves a none context up, and it leaves a static-only context static-only. It sets the
update repeat to ``L`` in every state. In R the packets neither lower the update repeat nor the
offset repeat, and neither moves the state. The state becomes full only at a confirming ACK, which
also clears both repeats, so offsets are carried until a packet that carries them is acknowledged.

Every move down in R (a NACK, a STATIC-NACK, the move to none after ``2L`` packets and the limit of
16,384 packets) also sets the update repeat to ``L``, although R packets do not lower it. An R
context in none is therefore never taken for one that a control insert left, and it keeps its mode
and tag until a confirming ACK.

In R a packet joins the current block and the block count rises by one while it is below ``L``, so
the block is closed only by a confirming ACK. A count at or above ``L`` (after a commit that lowered
``L``) stays as it is. A confirming ACK rotates the blocks when the block count is above zero and
its ``SN`` lies in the current block and above the previous one, that is when
``(sn - low) mod 2^16``, ``(high_current - sn) mod 2^16`` and ``(sn - high_previous - 1) mod 2^16``
are all below ``2^15`` for the current block's lowest and highest ``SN`` and the previous block's
highest. The current block of both ``SN`` and ``TS_scaled`` then becomes the previous block and the
block count returns to zero. Feedback arrives in the order the packets were sent, so the
acknowledged packet was then sent after the current block began, and the conservative range still
covers it and every packet after it. A confirming ACK that does not rotate leaves both blocks as
they are. Without ACKs the range widens until only whole widths fit and packets leave as IR-DYN. In every mode the compressor sends no field outside the
interval that its own conservative range allows.

The range of an R context must not span half the ``SN`` space. A full R context whose unacknowledged
count is 16,383 when it sends a packet, which is then the 16,384th since the newest confirming ACK,
moves to static-only after that packet. Both blocks of both fields are replaced by that packet's own
values with the block count at zero, the update repeat becomes ``L``, the pending ``SN`` becomes
``high + 1``, and the count returns to zero. The packets that follow are IR-DYNs, and only
an ACK for one of them confirms. A static-only R context moves to none after the packet that brings
its unacknowledged count to ``2L`` or more (IR refreshes among them), and sends IRs from then on
until a confirming ACK. Its update repeat is not zero then, so such a packet does not restart the
context.

An applied element whose mode differs from the context's switches the context to that mode and
counts in ``GCNT_MODE_CHANGES``. A full context moves to static-only, the update repeat becomes
``L``, the pending ``SN`` one more than ``high`` and the unacknowledged count zero, so the change is
announced in ``L`` IR-DYNs in U and O and until a confirming ACK in R. The update repeat, pending
``SN`` and count are set in this way in every state, a none or static-only context included. The element's kind then acts
under the new mode, where an ACK cannot confirm. An element with the context's own mode changes
nothing by its mode.

Each applied element that is ignored as stale adds one to ``GCNT_FB_IGNORE_STALE``, and each that
changes the mode adds one to ``GCNT_MODE_CHANGES``. Both are counted in the cycle after the element
leaves S25 in an enabled cycle. An element writes the state it leaves and reaches no egress port.

R needs a round trip, from a packet leaving this block to its ACK being applied to the compressor
context, of fewer than 16,384 packets of that flow. With a longer round trip an R flow falls back
to IR-DYN and IR every 16,384 packets.

An ACK is judged by its ``SN`` alone, so in O and R it must be applied before ``high`` has moved
``2^15`` or more past the acknowledged packet's ``SN``. Later, ``high`` can have wrapped past it and
the ACK can confirm a change that its packet never carried. A flow whose ``SN`` moves by one per
packet meets this with a round trip of fewer than 32,768 packets, less its largest backward step.

Decompressor feedback
~~~~~~~~~~~~~~~~~~~~~

For every packet of a decompression flow the decompressor decides at most one element at S25 from
the packet's outcome, and offers it to the output FIFO. The mode that applies is that of the
context's profile, for an IR the profile it writes, and for a packet without a context the profile
the classifier chose. A packet passed with ``REASON_PASS_GROWTH`` decides as if it had been
decompressed. No other outcome than those in the table draws an element.

.. list-table::
   :header-rows: 1
   :widths: 34 18 26 22

   * - Case
     - U
     - O
     - R
   * - A packet passes while the compressor's mode last seen differs from the profile's
     - ACK for an IR or IR-DYN, otherwise when ``n`` is 16 or more
     - Same
     - Same
   * - IR or IR-DYN passes
     - None
     - ACK
     - ACK
   * - Compressed packet passes
     - None
     - None
     - ACK when ``n`` is ``I`` or more
   * - Compressed packet fails on every candidate, or is dropped with ``REASON_DROP_CTX_STATE``
     - None
     - NACK when the failure count becomes 1, 2, 4, 8 or a multiple of 16
     - Same as O
   * - IR-DYN fails its CRC, or is dropped with ``REASON_DROP_CTX_STATE``
     - None
     - STATIC-NACK when the failure count becomes 1, 2, 4, 8 or a multiple of 16
     - Same as O
   * - IR-DYN or compressed packet dropped with ``REASON_DROP_NO_CTX``
     - None
     - STATIC-NACK with tag zero
     - Same as O

The mode last seen is taken after the packet's own update, so an IR or IR-DYN that carries the
profile's mode draws no mismatch ACK. The ACK count counts passing packets since the context's last
ACK. For a passing packet ``n`` is the ACK count plus one, at most 255. A passing packet that sends
an ACK returns the ACK count to zero, and any other passing packet sets it to ``n``. An IR that
creates or replaces a context starts from an ACK count of zero.

The failure count rises by one at every failure and returns to zero at every pass. After 255 it
goes to 240, so once it has reached 16 it never falls below 16 until a pass, and the element comes
every 16 failures. In O and R a compressed packet or IR-DYN dropped with ``REASON_DROP_CTX_STATE``
counts as a failure of its context. The profile's failure limit ``F`` applies to the same count.

.. list-table:: Element fields
   :header-rows: 1
   :widths: 16 28 28 28

   * - Field
     - ACK
     - NACK
     - STATIC-NACK
   * - ``cid``
     - CID of the packet
     - CID of the packet
     - CID of the packet
   * - ``incarnation``
     - Stored tag
     - Stored tag
     - Stored tag, zero without a context
   * - ``mode``
     - Profile's mode
     - Profile's mode
     - Profile's mode
   * - ``sn``
     - The packet's decoded ``SN``
     - ``SN_ref`` of the context
     - ``SN_ref``, zero without a context
   * - ``carrier``
     - Carrier of the packet
     - Carrier of the packet
     - Carrier of the packet

The stored tag is the one after the packet's own update, so an IR or IR-DYN that passes echoes the
tag it carried. A profile mode of 3 is sent as U. A compressor context does not use the ``SN`` of a
NACK or STATIC-NACK. The CID is the one the packet carried on the wire, and the carrier is that of
the packet's ``tuser``.

A compressed packet or IR-DYN dropped with ``REASON_DROP_CTX_STATE`` because its format or its
kind, IP version or checksum flag does not suit the context's key word is a failure of its context
in O and R like one dropped on the context's state, so its failure count rises and it can draw a
NACK or STATIC-NACK. In U such a packet leaves its context unchanged. A failure limit ``F`` reached
by these failures moves the context to static-only as a CRC failure does.

A packet dropped with ``REASON_DROP_NO_CTX`` has no context state, so its element depends only on
its own type and the classifier's profile, and every such IR-DYN or compressed packet in O or R
draws one. The ACK count of an IR-DYN that passes continues from the context's count, and only an
IR starts it afresh.

Layouts for the modes
~~~~~~~~~~~~~~~~~~~~~

IR and IR-DYN carry the compressor's mode and incarnation tag, and their CRC image holds both
(`Compressed header layouts`_, `CRC image`_). The modes also add the fields below to the context state word
and to profile word 2, and widen the failure count. `Context state word`_ and `Table words`_ give
every other field.

The context state grows to 384 bits, returned by a readout in twelve words, so ``CTX_STATE`` is read
with ``w`` from 0 to 11. The fields below are added or widened, and every other field keeps its
place.

.. list-table:: State word fields of the modes
   :header-rows: 1
   :widths: 16 8 12 64

   * - State
     - Word
     - Bits
     - Field
   * - Compressor
     - 0
     - 3:2
     - Mode: 0 U, 1 O, 2 R.
   * - Compressor
     - 0
     - 21:20
     - Unacknowledged count, bits 13:12.
   * - Compressor
     - 10
     - 15:0
     - Pending ``SN``.
   * - Compressor
     - 10
     - 19:16
     - Incarnation tag.
   * - Compressor
     - 10
     - 31:20
     - Unacknowledged count, bits 11:0.
   * - Compressor
     - 11
     - 15:0
     - Highest ``SN`` sent (`Compressor feedback`_).
   * - Decompressor
     - 0
     - 11:4
     - Failure count, widened from bits 7:4.
   * - Decompressor
     - 8
     - 1:0
     - Compressor's mode last seen in an IR or IR-DYN.
   * - Decompressor
     - 8
     - 7:4
     - Compressor's incarnation tag last seen in an IR or IR-DYN.
   * - Decompressor
     - 8
     - 15:8
     - ACK count.

Words 9 to 11 of a decompressor state are always zero. The 8-bit failure count follows the rule of
`Decompressor feedback`_ in place of saturating at 15.

.. list-table:: Profile word 2 in the modes
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 2
     - 1:0
     - Mode of the decompressor: 0 U, 1 O, 2 R, 3 acts as U.
   * - 2
     - 7:2
     - Reserved.
   * - 2
     - 15:8
     - ACK interval ``I`` of the decompressor in R, in passing packets, 0 acts as 1.
   * - 2
     - 31:16
     - Timestamp stride (compressor), unchanged.

Build configurations
--------------------

The block is built in one of three configurations selected by a define. The values below appear in
the context ID, the hash, the sweep, the epoch and the reset time, so a testbench must know which one
it runs.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Parameter
     - Full (default)
     - Layout (``PMAP_LAYOUT``)
     - Proof (``PMAP_PROOF``)
   * - Ways (``WAYS``)
     - 4
     - 4
     - 2
   * - Buckets per way (``BUCKETS``)
     - 4,096
     - 256
     - 2
   * - Table locations (``TABLE_LOCATIONS``)
     - 16,384
     - 1,024
     - 4
   * - Stash entries (``STASH_DEPTH``)
     - 32
     - 4
     - 1
   * - Contexts
     - 16,416
     - 1,028
     - 5
   * - Sweep position of stash entry i (``STASH_STRIDE``)
     - i x 512
     - i x 256
     - i x 4
   * - Epoch (one sweep pass, enabled cycles)
     - 16,384 (28.5 us)
     - 1,024
     - 4
   * - Epoch counter width (``EPOCH_W``)
     - 24
     - 24
     - 8
   * - Epoch counter wrap (enabled cycles)
     - 2^38 (478 s)
     - 2^34
     - 1,024

Every other width and depth in this document is the same in all three.

Contexts
--------

Context ID
~~~~~~~~~~

A context is identified by its location, and the ID never changes while the entry lives.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 14
     - Stash flag.
   * - 13:0
     - Table entry (flag clear): the location ``way x BUCKETS + bucket`` in the low ``LOCATION_W``
       bits (14 full, 10 layout, 2 proof). Stash entry (flag set): the stash index in the low bits.
       Every other bit is zero.

The sweep position of table location ``l`` is ``l``. That of stash entry ``i`` is
``i x STASH_STRIDE``.

Key word
~~~~~~~~

Each context has a key word of up to 16 32-bit words, as software writes it for an insert and reads
it after a readout. Addresses are held with their first byte in the most significant bits of the
first word. An IPv4 address is in the last word of its four, with the others zero.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - Reserved, zero.
   * - 0
     - 18:16
     - Profile.
   * - 0
     - 20:19
     - Mode: 1 compression, 2 decompression.
   * - 0
     - 22:21
     - Kind.
   * - 0
     - 23
     - IPv6.
   * - 0
     - 24
     - UDP checksum present (decompression). Zero in a compression key.
   * - 0
     - 31
     - Valid. Ignored on insert.
   * - 1
     - 7:0
     - Carrier.
   * - 1
     - 15:8
     - Protocol or next header.
   * - 1
     - 30:16
     - CID (decompression).
   * - 2
     - 15:0
     - UDP source port.
   * - 2
     - 31:16
     - UDP destination port.
   * - 3
     - 31:0
     - RTP SSRC.
   * - 4 to 7
     - 
     - Source address.
   * - 8 to 11
     - 
     - Destination address.
   * - 12
     - 19:0
     - IPv6 flow label.
   * - 13
     - 23:0
     - Expiry epoch (`Timeouts and the sweep`_), in the low ``EPOCH_W`` bits with the rest zero.
       Ignored on insert.
   * - 14, 15
     - 
     - Reserved, zero.

Every bit not listed is zero. A compression key matches on profile, mode, kind, IPv6, carrier,
protocol and both addresses, on the ports for UDP kinds, on the SSRC for UDP-RTP and on the flow
label for IPv6. The ingress port and direction are not part of the key, so one context serves a flow
on both ports. A decompression key matches on mode, carrier and CID only, and the rest of its word
holds the flow's static fields (the UDP checksum present flag among them), profile, kind and version
as the last IR or insert wrote them.

Lookup and learning
~~~~~~~~~~~~~~~~~~~

The key selects one bucket in each way. The hash image is words 0 to 12 of the key word with the
valid bit and every field outside the key's match set set to zero, 52 bytes, word 0 first, each word
most significant byte first. The bucket of way ``w`` is the low ``BUCKET_W`` bits of a reflected
CRC-32 over the hash image (input and output reflected, initial value and final XOR 0xFFFFFFFF) with
the way's own polynomial below, so way 0 is zlib's ``crc32`` of the image. The proof build's two ways
use the polynomials of ways 0 and 1.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Way
     - Polynomial (normal form)
   * - 0
     - 0x04C11DB7
   * - 1
     - 0x1EDC6F41
   * - 2
     - 0x741B8CD7
   * - 3
     - 0x814141AB

A packet's key hits when a valid, unexpired entry with the same match fields sits in one of its four
bucket locations or in the stash. The newest word for a location is used, including writes by older
packets and operations still in flight, so the newest entry for a key supersedes an older one, as in
the CAM header store of the reference thesis (section 5.1.3.2). If a key is valid in more than one
location, the lowest way wins, then the lowest stash index. Learning never relocates an entry. It
writes the key into the first free location among way 0 to 3 of the key's buckets, then into the
lowest free stash entry. A learning packet never uses the state RAM word or an older packet's
update. It starts from the compressor's start state, or at the decompressor from the IR's own
fields. A location is free when its entry
is invalid or has timed out for this packet. With no free location the packet passes with
``REASON_PASS_NO_ROOM`` and nothing is written.

Every packet that hits or learns its entry and passes the maximum length check touches it, dropped
packets of a hit included. A touch writes the expiry epoch.

Context state word
~~~~~~~~~~~~~~~~~~

The state is 384 bits, returned by a readout in twelve words. Its layout depends on the key's mode.

.. list-table:: Compressor state
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - 1:0
     - State: 0 none, 1 static-only, 2 full.
   * - 0
     - 8:4
     - Update repeat (IR or IR-DYN still to send).
   * - 0
     - 13:9
     - Offset repeat.
   * - 0
     - 18:14
     - Block count.
   * - 0
     - 22
     - DF.
   * - 0
     - 23
     - RTP padding.
   * - 0
     - 24
     - UDP checksum present.
   * - 0
     - 31:25
     - RTP payload type.
   * - 1
     - 15:0
     - Refresh count.
   * - 1
     - 31:16
     - Last refresh time (``tod[31:16]``).
   * - 2
     - 15:0, 31:16
     - ``SN`` lowest and highest, current block.
   * - 3
     - 15:0, 31:16
     - ``SN`` lowest and highest, previous block.
   * - 4
     - 31:0
     - ``TS_scaled`` lowest, current block.
   * - 5
     - 31:0
     - ``TS_scaled`` highest, current block.
   * - 6
     - 31:0
     - ``TS_scaled`` lowest, previous block.
   * - 7
     - 31:0
     - ``TS_scaled`` highest, previous block.
   * - 8
     - 15:0, 31:16
     - ``DTS``, ``DID``.
   * - 9
     - 15:0
     - Residue (UDP-RTP), or the last ``SN`` (IP-only and UDP).
   * - 9
     - 23:16, 31:24
     - TOS or traffic class, TTL or hop limit.

.. list-table:: Decompressor state
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - 1:0
     - State: 0 none, 1 static-only, 2 full.
   * - 0
     - 11:4
     - Failure count.
   * - 0
     - 22, 23, 24, 31:25
     - DF, RTP padding, UDP checksum present, RTP payload type.
   * - 1
     - 15:0, 31:16
     - ``SN_ref``, ``SN_ref_prev``.
   * - 2
     - 31:0
     - ``TS_ref`` (scaled).
   * - 3
     - 31:0
     - ``TS_ref_prev``.
   * - 4
     - 15:0, 31:16
     - ``DTS``, ``DID``.
   * - 5
     - 15:0, 31:16
     - ``DTS_prev``, ``DID_prev``.
   * - 6
     - 31:0
     - Timestamp residue.
   * - 7
     - 15:0, 23:16, 31:24
     - Timestamp stride, TOS or traffic class, TTL or hop limit.
   * - 8
     - 1:0, 7:4, 15:8
     - Compressor's mode and incarnation tag last seen, ACK count (`Decompressor feedback`_).

Bits not listed read as zero, so words 9 to 11 of a decompressor state are always zero. Neither reset nor a timeout clears the state table, so the state of an
entry whose valid bit is clear has no meaning.

Timeouts and the sweep
~~~~~~~~~~~~~~~~~~~~~~

The sweep follows the heartbeat and check-pulse scheme of the reference thesis (sections 3.5 and
5.1.2). Every touch is a heartbeat. The sweep pointer visits one sweep position per enabled cycle, from
0 to ``TABLE_LOCATIONS - 1``, and the ``EPOCH_W``-bit epoch counter advances when the pointer wraps,
so one pass is one epoch (28.5 us in the full build). Stash entry ``i`` is visited at position
``i x STASH_STRIDE`` in the same pass. The ``EPOCH`` and ``SWEEP`` registers read the epoch and
the pointer.

A packet at its lookup decision (S19) sees the sweep as it stands in that cycle: with pointer ``P``
and epoch ``E``, every position below ``P`` has been visited in epoch ``E`` and every other in epoch
``E - 1``.

* A touch stores ``expiry = E + T`` (mod ``2^EPOCH_W``), plus one if the entry's position is below
  ``P``, where ``T`` is the profile's timeout in epochs (0 to 8,388,607).
* An entry times out at the first visit whose epoch ``V`` satisfies
  ``(V - expiry) mod 2^EPOCH_W < 2^(EPOCH_W - 1)`` with no touch or rewrite of it in flight. That is
  the visit in epoch ``expiry``, or a later one if the entry is still valid then.

A timeout therefore happens between ``T`` and ``T + 1`` sweeps after the last touch, so within one
sweep of the configured time. The maximum timeout is 8,388,607 epochs (239 s in the full build), and
60 s is 2,105,713 epochs. In the proof build ``T`` must be below 128. A larger value there is a
software error, and the timing of that profile's timeouts is not specified. From its timing-out
visit on, an entry counts as free to every packet and lookup.

The visit of position ``L`` is made in the enabled cycle ``v`` in which the pointer equals ``L``
(``i x STASH_STRIDE`` for stash entry ``i``). It sees the entry as left by every decision (S19) up to
and including cycle ``v``, and none after it, so a packet deciding in cycle ``v`` still sees the
position as not yet visited in this pass. A visit in epoch ``V`` that finds the entry valid with an
expiry of exactly ``V`` is its timing-out visit, and the timeout is counted there, once. It is an
event of the pipeline in the third enabled cycle after ``v``, so ``GCNT_TIMEOUTS`` counts it and
``IRQ_TIMEOUT`` is set at the end of the cycle after that enabled cycle (`Control port`_). This is
both the earliest and the latest cycle in every build, because the count does not wait for the
invalidate. A table location and a stash entry whose visits fall in the same cycle count two.

The sweep then sends a conditional invalidate through a maintenance slot. The invalidate clears the
entry only if it still holds the key and expiry the visit saw, and has no effect on an entry that
has been touched or replaced since. Neither the invalidate nor a write that replaces a timed-out
entry counts anything. An invalidate waits in a queue of ``INVALIDATE_DEPTH`` (4) places, the same
in every build. When control operations wait too, the sweep takes every other maintenance slot, and
eight maintenance slots come within 256 enabled cycles, so every invalidate reaches its decision
(S19) at most ``INVALIDATE_DEPTH x 64 + 20`` = 276 enabled cycles after it is queued, the 20 being
its entry into S0 and the stages to S19. A visit that finds the queue full queues nothing, and a
later visit that finds the entry still valid past its expiry sends the invalidate again, unless the
one sent earlier for that entry has not yet reached its decision. Each timed-out entry therefore
holds at most one place in the queue, and in the full and the layout build a full table is cleared
in about 66 passes when control operations take every other maintenance slot, far inside the
2^23-epoch half range. An invalidate or a delete that clears an entry writes its whole key word as
zero, so a readout of the location returns zero in every key word. A readout of a timed-out entry
returns its old word if it is ordered before the invalidate and zero after it.

Requests that meet
------------------

Every packet, maintenance operation and element is ordered by its entry into S0, and its effects on
context state and the key table are those of sequential processing in that order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Packets of one context on consecutive cycles, from either port
     - Processed in admission order. Each takes the state its predecessor left, exactly as if they
       had arrived far apart.
   * - Two packets of one new key in adjacent slots
     - The first learns the entry. The second hits it and starts from the first's update.
   * - Two learns of different keys to one bucket
     - The younger sees the older's in-flight insert and takes the next free way, then the stash,
       then passes with ``REASON_PASS_NO_ROOM``.
   * - Learning and a control delete in adjacent slots
     - A delete that is older frees its entry for the packet behind it, which may learn into it. A
       delete that is younger removes the packet's freshly learned entry, and the flow's next packet
       learns again and sends an IR.
   * - An insertion while the stash is full, in the same cycle as a control delete
     - As the previous row. If the delete's maintenance slot comes first and its entry is a
       candidate for the packet's key, the packet learns into it. Otherwise the packet passes with
       ``REASON_PASS_NO_ROOM`` and the delete then executes. Which slot comes first depends on the
       frame count and is free as seen from the ports.
   * - A control insert and learning of the same key
     - The newer write supersedes. An older insert makes the packet hit the inserted entry in the
       none state (it sends an IR). A younger insert rewrites the packet's entry and resets its state
       to none.
   * - A timeout and a packet of that context
     - Decided by the sweep as the packet's S19 cycle sees it (`Timeouts and the sweep`_). If the
       entry's last visit in that view timed it out, the packet misses and learns a new context,
       starting with an IR. The timeout is counted at the visit either way. If the learn takes the
       entry's location, the pending invalidate has no effect, and otherwise it clears the entry. If
       the entry has not timed out in that view, the packet hits, its touch moves the
       expiry, and the coming visit finds the touch and does nothing.
   * - A timed-out entry taken over by a learning write or a control insert, and its invalidate
     - The timeout has been counted at its visit, and neither counts. An invalidate behind the write
       finds the entry replaced and has no effect. A write behind the invalidate finds the location
       free.
   * - A decompression IR and compressed packets of the same CID behind it
     - Every younger packet, on either port and from the next cycle on, sees the IR's new key word
       and state.
   * - A commit and packets in flight
     - Every packet uses, in every stage, the bank it sampled at S0. The bank changes between two
       enabled cycles. Packets admitted before use the old bank to the end and packets admitted
       after use the new one.
   * - A readout and packets of that context
     - The readout returns the key word and state as left by every packet admitted before it and by
       none admitted after.
   * - An element and packets of its context on consecutive cycles, from either port
     - Processed in S0 order.
   * - Two elements of one context
     - Processed in the order they were accepted on ``s_fb_axis``.
   * - An element and the timeout of its entry
     - Decided by the sweep as the element's S19 cycle sees it. If the entry has timed out in that
       view the element is ignored and counted in ``GCNT_FB_IGNORE_NO_CTX``, otherwise it is
       applied. The element moves no expiry, so it never keeps an entry alive.
   * - An element and a delete, invalidate, insert, learn or decompression IR at its location
     - The newest key word at the element's decision decides. After a delete or invalidate the
       element is ignored as no context, and after a decompression IR as not a compression entry.
       After a learn or insert it is applied to the new context (`Incarnation tag`_).
   * - Two control operations
     - One at a time. A second command while ``CTX_STATUS.busy`` is set gets SLVERR, and busy stays
       set until an insert or delete has been decided or a readout's data are back.
   * - A counter clear and a counter event together
     - Nothing is lost. The event is counted after the clear.
   * - An interrupt clear and a new event of that bit together
     - The bit stays set.
   * - An AXI4-Lite read and write to one register accepted together
     - The order is free: the read returns the old or the new value.

Control port
------------

The AXI4-Lite slave takes one write and one read at a time and answers OKAY (0b00) or SLVERR
(0b10). An address that is unmapped or not a multiple of four answers SLVERR on either channel, and
such a read returns zero. Writes honour ``wstrb``: only bytes whose strobe is set are written. A
command bit takes effect only when the strobe of its byte is set. A counter is cleared by any write
with at least one strobe set. Reads of write-only registers return zero, and writes to read-only
registers are ignored and answer OKAY. Table reads return the
contents software last wrote (the shadow bank, or during a commit the bank being committed).

A write executes in the cycle after its address and data have both been accepted and no write
response is pending, and ``bvalid`` rises at the end of that cycle, so the earliest response is two
cycles after the handshakes. A read samples its register in the cycle after the address handshake,
and ``rvalid`` rises three cycles after it. An event of the pipeline in enabled cycle ``e`` is
counted, and sets its interrupt status bit, at the end of cycle ``e + 1``, and ``irq`` follows the
status and enable registers one cycle later.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 22 8 16 38

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x504D4150
     - Block identifier ("PMAP").
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - Version 1.0.
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - Scratch register, no effect on the datapath.
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - Status bits, below.
   * - 0x0010
     - ``COMMIT``
     - WO
     - 
     - Write 1 to bit 0 to commit the shadow bank. SLVERR while a commit is busy.
   * - 0x0014
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - Sticky interrupt status, below. Write one to clear.
   * - 0x0018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enable, same bits.
   * - 0x001C
     - ``EPOCH``
     - RO
     - 0
     - Bits 23:0 the epoch counter (bits 7:0 in the proof build, the rest zero).
   * - 0x0020
     - ``SWEEP``
     - RO
     - 0
     - Bits ``LOCATION_W-1``:0 the sweep pointer.
   * - 0x0100 + 0x10 x i + 4 x w
     - ``CRC``
     - RW, banked
     - 0
     - CRC registers of width index ``i`` (0 CRC-3, 1 CRC-7, 2 CRC-8, 3 CRC-32), word ``w``.
   * - 0x0200
     - ``CTX_CMD``
     - WO
     - 
     - Bits 1:0: 1 insert, 2 delete, 3 readout. A write of a nonzero op starts it.
   * - 0x0204
     - ``CTX_ID``
     - RW
     - 0
     - Bits 14:0 the context ID for a readout. Bits 31:15 read as zero.
   * - 0x0208
     - ``CTX_STATUS``
     - RO
     - 0
     - Bit 0 busy, bit 1 done, bit 2 error.
   * - 0x020C
     - ``CTX_RESULT``
     - RO
     - 0
     - Outcome of the last insert or delete, below.
   * - 0x0240 + 4 x w
     - ``CTX_KEY``
     - RW
     - 0
     - Key word ``w`` (0 to 15): the key for an insert or delete, the key word after a readout.
   * - 0x0280 + 4 x w
     - ``CTX_STATE``
     - RO
     - 0
     - State word ``w`` (0 to 11) after a readout.
   * - 0x0400 + 0x80 x p + 4 x i
     - ``PORT_COUNTER``
     - RC
     - 0
     - Counter ``i`` (0 to 31) of port ``p``.
   * - 0x0500 + 4 x i
     - ``GLOBAL_COUNTER``
     - RC
     - 0
     - Global counter ``i`` (0 to 15).
   * - 0x1000 + 4 x c
     - ``CARRIER``
     - RW, banked
     - 0
     - Carrier entry ``c`` (0 to 255).
   * - 0x2000 + 0x10 x e + 4 x w
     - ``PARSER``
     - RW, banked
     - 0
     - Parser TCAM entry ``e`` (0 to 15), word ``w`` (0 to 3).
   * - 0x3000 + 0x40 x e + 4 x w
     - ``CLASS``
     - RW, banked
     - 0
     - Classifier entry ``e`` (0 to 15), word ``w`` (0 to 15).
   * - 0x4000 + 0x20 x f + 4 x w
     - ``PROFILE``
     - RW, banked
     - 0
     - Profile ``f`` (0 to 7), word ``w`` (0 to 7).
   * - 0x5000 + 0x10 x f + 4 x w
     - ``FORMAT``
     - RW, banked
     - 0
     - Format entry ``f`` (0 to 15), word ``w`` (0 to 3).

RC marks a counter: it reads its value and any write clears it. Every address inside the ranges above
is mapped, reserved counter indices included (they read zero). Banked registers answer SLVERR to
writes while ``STATUS.shadow_locked`` is set.

.. list-table:: ``STATUS``
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``init_done``
     - The post-reset clear of the key table and sweep copy has finished.
   * - 1
     - ``active_bank``
     - Bank that packets admitted now use.
   * - 2
     - ``commit_busy``
     - A commit is in progress.
   * - 3
     - ``shadow_locked``
     - Table and CRC register writes are refused (same span as ``commit_busy``).
   * - 4
     - ``ctx_busy``
     - A context operation is in progress.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1
   :widths: 10 26 64

   * - Bit
     - Name
     - Set when
   * - 0
     - ``timeout``
     - A timed-out entry is counted in ``GCNT_TIMEOUTS``.
   * - 1
     - ``crc_fail``
     - A packet is dropped with ``REASON_DROP_CRC``.
   * - 2
     - ``drop``
     - Any packet is dropped.
   * - 3
     - ``commit_done``
     - A commit finishes.
   * - 4
     - ``no_room``
     - Learning or a control insert finds no free location.
   * - 5
     - ``length_mismatch``
     - A packet is flagged with ``length_mismatch``.
   * - 6
     - ``ctx_done``
     - A context operation finishes.
   * - 7
     - ``fb_drop``
     - An element is dropped at the full feedback output FIFO.

Commit
~~~~~~

Every table that packets read (carrier, parser, classifier, profile, format and CRC registers) has
an active and a shadow bank, both zero after reset. Software writes the shadow bank and then writes
one to ``COMMIT`` bit 0. The commit proceeds as follows:

#. ``STATUS.commit_busy`` and ``STATUS.shadow_locked`` are set. From here until the copy has
   finished, every write to a banked register gets SLVERR, so no write can be lost to the copy or
   land in a bank that packets still read.
#. The CRC constant generator derives its constants from the shadow CRC registers.
#. In the first enabled cycle after the generator reports ready, the active bank flips
   (``STATUS.active_bank``). Every packet admitted after the flip uses the new bank.
#. After 49 enabled cycles every packet that sampled the old bank has left S48. The new active bank
   is then copied into the shadow bank in one cycle, so software always edits a copy of what is live.
#. ``commit_busy`` and ``shadow_locked`` clear, ``IRQ_COMMIT_DONE`` is set and ``GCNT_COMMITS``
   counts one.

A commit does not wait for the post-reset clear. Context state written under one profile is read
under the new one after a commit, so a profile's kind, IP version and timestamp stride should not be
changed while contexts use it. Such contexts should be deleted or left to time out first.

Context operations
~~~~~~~~~~~~~~~~~~

Software writes ``CTX_KEY`` (insert and delete) or ``CTX_ID`` (readout) and then the operation code
to ``CTX_CMD``. ``CTX_STATUS.busy`` is set until the operation has finished, and writes to
``CTX_CMD``, ``CTX_ID`` and ``CTX_KEY`` get SLVERR meanwhile. An operation waits for the post-reset
clear, then for a maintenance slot, and rides the pipeline through the same stages as a packet.
Finishing clears busy, sets ``CTX_STATUS.done`` (cleared by the next command), raises
``IRQ_CTX_DONE`` and counts one in ``GCNT_CTX_OPS``, all at the end of one cycle.

An insert or delete finishes at its lookup decision. One decided in its S19 cycle ``e`` (an enabled
cycle) finishes at the end of cycle ``e + 1``, the usual event timing, and ``CTX_RESULT`` is loaded
then. A readout finishes at the end of the cycle in which its data are back. ``CTX_RESULT`` is
cleared when a command starts, so a readout leaves it zero.

.. list-table:: ``CTX_RESULT``
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Name
     - Meaning
   * - 0
     - ``placed``
     - An insert wrote its key, or a delete cleared an entry.
   * - 1
     - ``present``
     - The key was live: an insert rewrote it in place, or a delete found it.
   * - 30:16
     - ``ctx_id``
     - The context ID written or cleared (`Context ID`_), zero when nothing was.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Operation
     - Effect
   * - Insert (1)
     - Places the key from ``CTX_KEY`` as learning would. Where the key is present that entry is
       rewritten in place, otherwise the key goes to the first free location of its buckets, then
       to the stash. The state word is written as all zeros (the none state) and the expiry as for a
       touch. With no free location nothing is written, ``placed`` and ``present`` stay clear and
       ``IRQ_NO_ROOM`` is raised. Every packet admitted after the insert sees the entry.
   * - Delete (2)
     - Clears the live entry whose key matches ``CTX_KEY``, if any. An entry that has already timed
       out counts as not found and is left to the sweep. Every packet admitted after the delete
       finds the entry free.
   * - Readout (3)
     - Copies the key word at ``CTX_ID`` into ``CTX_KEY`` and its state into ``CTX_STATE``, as of
       its position in the packet order. It finishes when the data are back. A context ID with a
       nonzero bit outside its fields, or a stash index of ``STASH_DEPTH`` or more, sets
       ``CTX_STATUS.error`` and returns nothing.

Table words
~~~~~~~~~~~

Word ``w`` of an entry is bits ``32w + 31 : 32w`` of the entry. Reserved bits must be written as
zero. In carrier, parser, classifier and CRC control words they are not held and read as zero.
Profile and format words are held in full.

.. list-table:: Carrier entry (one word)
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Description
   * - 0
     - ``enable``
     - Carrier enabled. A disabled carrier passes everything with ``REASON_PASS_CONFIG``.
   * - 2:1
     - ``mode``
     - Default mode of the carrier.
   * - 5:3
     - ``profile``
     - Default profile.
   * - 9:6
     - ``parse_start``
     - Parser start state.
   * - 16:10
     - ``growth_bytes``
     - Growth allowance in bytes, values above 64 taken as 64.

.. list-table:: Parser entry
   :header-rows: 1
   :widths: 10 12 22 56

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - 15:0
     - ``key.lookahead``
     - Lookahead value.
   * - 0
     - 19:16
     - ``key.state``
     - State value.
   * - 0
     - 31
     - ``valid``
     - Entry valid.
   * - 1
     - 15:0
     - ``mask.lookahead``
     - One compares the lookahead bit.
   * - 1
     - 19:16
     - ``mask.state``
     - One compares the state bit.
   * - 2
     - 2:0
     - ``layer``
     - Layer type.
   * - 2
     - 10:3
     - ``fixed_length``
     - Layer length for ``LEN_FIXED``.
   * - 2
     - 12:11
     - ``length_mode``
     - Length mode.
   * - 2
     - 18:13
     - ``length_offset``
     - Offset of the length byte in the layer.
   * - 2
     - 22:19
     - ``next_state``
     - State of the next layer's lookup, 15 ends the walk.
   * - 2
     - 28:23
     - ``lookahead_offset``
     - Offset in this layer of the next layer's lookahead.
   * - 2
     - 29
     - ``done``
     - End the walk after this layer.
   * - 3
     - 
     - reserved
     - 

.. list-table:: Classifier entry
   :header-rows: 1
   :widths: 12 88

   * - Words
     - Content
   * - 0 to 3
     - Key. Bits 114:0 of the 128-bit vector hold the classification key, so word 0 holds
       ``carrier``, ``port``, ``direction``, ``ip_version6``, ``protocol`` and ``src_port[12:0]``
       (bits 31:19), word 1 ``src_port[15:13]`` (bits 2:0), ``dst_port`` (bits 18:3) and
       ``src_addr_low[12:0]`` (bits 31:19), word 2 ``src_addr_low[31:13]`` (bits 18:0) and
       ``dst_addr_low[12:0]`` (bits 31:19), and word 3 ``dst_addr_low[31:13]`` (bits 18:0).
   * - 4 to 7
     - Mask, same layout. One compares the key bit.
   * - 8
     - Result: bit 0 ``valid``, bits 2:1 ``mode``, bits 5:3 ``profile``.
   * - 9 to 15
     - Reserved.

.. list-table:: Profile entry
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - 1:0
     - Kind: 0 IP-only, 1 UDP, 2 UDP-RTP, 3 invalid.
   * - 0
     - 2
     - IP version: 0 IPv4, 1 IPv6.
   * - 0
     - 12:8
     - Loss window ``L``, 1 to 31. Zero makes the profile invalid.
   * - 0
     - 19:16
     - Failure limit ``F`` of the decompressor, 0 never falls back.
   * - 1
     - 15:0
     - Refresh interval in packets ``N``, 0 off.
   * - 1
     - 31:16
     - Refresh interval in time ``T``, in units of 65,536 ``tod`` counts, 0 off.
   * - 2
     - 1:0
     - Mode of the decompressor: 0 U, 1 O, 2 R, 3 acts as U (`Decompressor feedback`_).
   * - 2
     - 7:2
     - Reserved.
   * - 2
     - 15:8
     - ACK interval ``I`` of the decompressor in R, in passing packets, 0 acts as 1.
   * - 2
     - 31:16
     - Timestamp stride (compressor), 0 leaves the timestamp unscaled.
   * - 3
     - 7:0
     - Maximum header length in bytes.
   * - 3
     - 31:16
     - Maximum packet length in bytes.
   * - 4
     - 3:0
     - IR format index.
   * - 4
     - 7:4
     - IR-DYN format index.
   * - 4
     - 31:16
     - Compressed format mask: bit ``f`` allows format ``f``.
   * - 5
     - 4:0
     - LSB window width of ``SN``: the smallest ``k_sn`` the compressor may use.
   * - 5
     - 12:8
     - LSB window width of ``TS_scaled``: the smallest ``k_ts`` below 32 the compressor may use.
   * - 6
     - 22:0
     - Timeout in epochs, 0 to 8,388,607 (below 128 in the proof build).
   * - 7
     - 
     - Reserved.

.. list-table:: Format entry
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - 1:0
     - Type: 0 compressed, 1 IR-DYN, 2 IR, 3 unused.
   * - 0
     - 3:2
     - CRC width index (as the CRC registers).
   * - 0
     - 4
     - Carries the IP length field.
   * - 0
     - 5
     - Carries the RTP marker.
   * - 0
     - 6
     - Carries the IP ID (16 bits).
   * - 0
     - 12:8
     - ``k_sn``, 1 to 16.
   * - 0
     - 21:16
     - ``k_ts``: 0 not carried, 1 to 16, or 32.
   * - 1
     - 7:0
     - ``p`` of ``SN``, two's complement.
   * - 1
     - 15:8
     - ``p`` of ``TS_scaled``, two's complement.
   * - 2, 3
     - 
     - Reserved.

A compressed entry is valid when ``k_sn`` is 1 to 16 and ``k_ts`` is 0 to 16 or 32. An IR or IR-DYN
entry is valid when its CRC width index is 2 or 3, and only its type and CRC fields are used. Both
ends of a link must hold the same format table.

CRC registers
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Content
   * - 0
     - Polynomial, without its top term, right-aligned. Bits at and above the width are ignored.
   * - 1
     - Initial value, right-aligned.
   * - 2
     - Final XOR value, right-aligned.
   * - 3
     - Bit 0 reflect input, bit 1 reflect output. Other bits read as zero.

Counters
~~~~~~~~

All counters are 32 bits and wrap.

.. list-table:: Per-port counters (index ``i``)
   :header-rows: 1
   :widths: 8 26 66

   * - i
     - Name
     - Counts
   * - 0
     - ``CNT_RX_PACKETS``
     - Packets admitted at S0.
   * - 1
     - ``CNT_TX_PACKETS``
     - Packets sent, of every mode.
   * - 2
     - ``CNT_TX_PASS``
     - Packets sent with ``MODE_PASS``.
   * - 3
     - ``CNT_TX_COMPRESS``
     - Packets sent compressed.
   * - 4
     - ``CNT_TX_DECOMPRESS``
     - Packets sent decompressed.
   * - 5
     - ``CNT_DROP_PARSE``
     - Drops, ``REASON_DROP_PARSE``.
   * - 6
     - ``CNT_DROP_TRUNC``
     - Drops, ``REASON_DROP_TRUNC``.
   * - 7
     - ``CNT_DROP_LENGTH``
     - Drops, ``REASON_DROP_LENGTH``.
   * - 8
     - ``CNT_DROP_NO_CTX``
     - Drops, ``REASON_DROP_NO_CTX``.
   * - 9
     - ``CNT_DROP_CTX_STATE``
     - Drops, ``REASON_DROP_CTX_STATE``.
   * - 10
     - ``CNT_DROP_FORMAT``
     - Drops, ``REASON_DROP_FORMAT``.
   * - 11
     - ``CNT_DROP_CRC``
     - Drops, ``REASON_DROP_CRC`` (CRC failures after repair).
   * - 12
     - ``CNT_PASS_NO_ROOM``
     - Passes, ``REASON_PASS_NO_ROOM`` (learning failures of packets).
   * - 13
     - ``CNT_PASS_GROWTH``
     - Passes, ``REASON_PASS_GROWTH``.
   * - 14
     - ``CNT_PASS_PROFILE``
     - Passes, ``REASON_PASS_PROFILE``.
   * - 15
     - ``CNT_PASS_CONFIG``
     - Passes, ``REASON_PASS_CONFIG``.
   * - 16
     - ``CNT_LENGTH_MISMATCH``
     - Packets flagged with ``length_mismatch``.
   * - 17
     - ``CNT_REPAIR_WRAP``
     - Repairs on the sequence wraparound candidate.
   * - 18
     - ``CNT_REPAIR_PREV``
     - Repairs on the previous reference candidate.
   * - 19
     - ``CNT_REPAIR_STRIDE``
     - Repairs on the stride correction candidate.
   * - 20
     - ``CNT_LEARN``
     - Contexts learned by packets of the port.
   * - 21
     - ``CNT_PASS_EXTENSION``
     - Passes, ``REASON_PASS_EXTENSION``.
   * - 22 to 31
     - 
     - Reserved, read zero.

.. list-table:: Global counters (index ``i``)
   :header-rows: 1
   :widths: 8 26 66

   * - i
     - Name
     - Counts
   * - 0
     - ``GCNT_TIMEOUTS``
     - Timeouts, one for each timing-out visit (`Timeouts and the sweep`_).
   * - 1
     - ``GCNT_CTX_OPS``
     - Context operations finished.
   * - 2
     - ``GCNT_COMMITS``
     - Commits finished.
   * - 3
     - ``GCNT_FB_RX_ACK``
     - ACK elements accepted on ``s_fb_axis``.
   * - 4
     - ``GCNT_FB_RX_NACK``
     - NACK elements accepted.
   * - 5
     - ``GCNT_FB_RX_STATIC_NACK``
     - STATIC-NACK elements accepted.
   * - 6
     - ``GCNT_FB_IGNORE_NO_CTX``
     - Elements ignored by the lookup because their CID names no valid, unexpired entry.
   * - 7
     - ``GCNT_FB_IGNORE_NOT_COMP``
     - Elements ignored by the lookup because their CID names a decompression entry.
   * - 8
     - ``GCNT_FB_IGNORE_STALE``
     - Elements ignored by the compressor context as stale, under the rules of `Bidirectional
       modes`_ (zero until they take effect).
   * - 9
     - ``GCNT_FB_IGNORE_RESERVED``
     - Elements discarded at acceptance for a reserved kind or mode.
   * - 10
     - ``GCNT_FB_TX_ACK``
     - ACK elements sent on ``m_fb_axis``, under the rules of `Bidirectional modes`_ (zero until
       they take effect).
   * - 11
     - ``GCNT_FB_TX_NACK``
     - NACK elements sent, under the rules of `Bidirectional modes`_ (zero until they take effect).
   * - 12
     - ``GCNT_FB_TX_STATIC_NACK``
     - STATIC-NACK elements sent, under the rules of `Bidirectional modes`_ (zero until they take
       effect).
   * - 13
     - ``GCNT_FB_TX_DROP``
     - Elements dropped at the full output FIFO.
   * - 14
     - ``GCNT_MODE_CHANGES``
     - Compressor contexts switched to another mode by an element, under the rules of
       `Bidirectional modes`_ (zero until they take effect).
   * - 15
     - 
     - Reserved, reads zero.

``CNT_RX_PACKETS`` counts a packet in its admission cycle at S0 and ``CNT_LEARN`` in the cycle after
its lookup decision (S20). ``IRQ_NO_ROOM`` is likewise an event in the cycle after the decision of
the learn or insert that found no room. ``CNT_LENGTH_MISMATCH`` counts a flagged packet, and
``IRQ_LENGTH_MISMATCH`` is set, once, after its last beat, at a cycle that is free as seen from the
ports. Every other per-port counter counts a packet at S48, once.
Once the pipeline has drained, ``CNT_RX_PACKETS`` equals ``CNT_TX_PACKETS`` plus the seven drop
counters, ``CNT_TX_PACKETS`` equals the sum of the three ``CNT_TX_*`` mode counters, and
``CNT_TX_PASS`` equals the sum of the five pass counters.

A feedback counter counts an element at the end of the second cycle after its event, whether or
not the cycles in between are enabled. The event is the handshake on ``s_fb_axis`` or ``m_fb_axis``
for counters 3 to 5, 9 and 10 to 12, the element's lookup decision (S19) for counters 6 and 7, its
update (S25) for counters 8 and 14, and the enabled cycle in which it was offered to the full output
FIFO for counter 13, which sets ``IRQ_FB_DROP`` at the same time.

Reset
-----

The block has one reset domain. Asserting ``rst_n`` resets every control flop at once, except on the
path to the context state's write pins, where the clear takes effect on the next rising edges of
``clk``. The internal reset ends on the second rising edge of ``clk`` after ``rst_n`` is deasserted.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Part
     - After reset
   * - Ingress ports
     - ``tready`` is low during reset and until the post-reset clear has finished. A frame cut by
       reset is discarded, and the first beat accepted afterwards starts a new frame, so a source
       must restart at a frame boundary.
   * - Egress ports
     - ``tvalid`` falls with reset. A frame cut by reset ends without ``tlast`` and must be
       discarded
       downstream. Packets inside the block are lost and not counted.
   * - Feedback ports
     - Both FIFOs are emptied, and elements inside the pipeline are lost and not counted.
       ``s_fb_axis_tready`` is low during reset and high from the first cycle after the internal
       reset ends. ``m_fb_axis_tvalid`` falls with reset and stays low until the decompressor sends
       an element.
   * - AXI4-Lite port
     - ``awready``, ``wready`` and ``arready`` are low during reset and high from the first cycle
       after the internal reset ends, so a request presented then is accepted at once. Reads return
       the reset values in the register map, with ``STATUS.init_done`` clear.
   * - Tables
     - Both banks are zero, bank 0 is active. Every carrier is disabled, so every packet would pass
       with ``REASON_PASS_CONFIG``. Table and CRC writes and commits are accepted at once.
   * - Key table and sweep copy
     - Cleared by one pass, one bucket of every way per enabled cycle (4,096 cycles full, 256
       layout,
       2 proof), after which ``STATUS.init_done`` rises.
   * - Context operations
     - Accepted at once, held with ``CTX_STATUS.busy`` set, and executed after the clear.
   * - Context state, header and payload buffers
     - Not cleared and never changed by reset. A learned entry never reads its old state. A packet,
       element or operation writes its whole state at the end of its S25 cycle. Of those in the
       pipeline when ``rst_n`` is asserted, one that leaves S25 on the first or second rising edge
       of ``clk`` after it writes its whole state or nothing, and no later one writes.
   * - Slot frame, credits, tags, sweep pointer, epoch, counters, interrupts
     - Zero. The sweep pointer and epoch start counting when the clear has finished.
