Pirongia-MAP architecture
=========================

Pirongia-MAP is one synchronous pipeline. It takes one packet header, one maintenance operation or a
bubble per enabled cycle from the two ingress ports, classifies the packet, looks up and updates its
context, rewrites the header and rejoins it with its payload 48 cycles after admission. Payload
beats never enter the pipeline. They wait in a per-port buffer and are realigned behind the new
header on the way out. The whole block runs on one clock (575 MHz, 1.739 ns) with one asynchronous
active-low reset, so there is no clock-domain crossing. What the ports and registers show is
specified in the interface document. This page covers how the block is built.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Unit
     - Top module
     - Work
   * - Ingress slot scheduler and header splitter
     - ``pmap_ingress``
     - Slot frame, per-port 3-beat header window, beat credits, payload buffer writes, maintenance
       slot arbitration between the control plane and the sweep.
   * - Programmable parser
     - ``pmap_parser``
     - Six TCAM-driven layers (``pmap_parser_layer``) that fill the packet header vector.
   * - Profile classifier
     - ``pmap_classifier``
     - Ternary match on the classification key, mode and profile per flow.
   * - Context lookup
     - ``pmap_lookup``
     - Four-way hashed exact match, one read per way in parallel, 32-entry stash CAM, in-flight
       key-table writes, learning.
   * - Stateful context engine
     - ``pmap_ctx_engine``
     - State read, forwarding from younger stages, the one-cycle update, write-back four stages
       after
       the read.
   * - Compress action unit
     - ``pmap_compress``
     - LSB encoding, format choice by context state, packing through the format table.
   * - Decompress action unit
     - ``pmap_decompress``
     - Unpacking ahead of the lookup, interval decoding, header field reconstruction.
   * - CRC action unit
     - ``pmap_crc``
     - CRC-3, 7, 8 and 32 over the header image, the three repair candidates, the constant
       generator run at commit.
   * - Deparser and payload realigner
     - ``pmap_deparser``, ``pmap_realigner``
     - Header rebuild from the header vector and the parked header bytes, 512-bit byte shifter
       that joins the payload.
   * - Egress buffer and per-port release
     - ``pmap_egress``
     - Skid buffers and the registered global pipeline enable.
   * - Time base and timeout sweep
     - ``pmap_timebase``
     - Post-reset clear, sweep pointer and epoch, sweep copy, invalidate queue.
   * - Control plane
     - ``pmap_ctrl``
     - AXI4-Lite slave, banked tables and commit, context operations, counters, interrupts.
   * - Feedback channel
     - ``pmap_feedback``
     - Input FIFO of 16 elements from ``s_fb_axis`` toward the ingress, output FIFO of 32 elements
       from the decompressor to ``m_fb_axis``, element counts at both handshakes.

Shared code is ``pmap_pkg`` (widths, enums, packed structs, register map, build configurations),
``pmap_top``, the RAM wrapper ``pmap_ram_1r1w``, the reset synchronizer ``pmap_reset_sync`` and the
TCAM modules ``pmap_tcam_match`` and ``pmap_tcam_pick`` shared by the parser and the classifier.
``pmap_format_pkg`` holds the format entry decode and the static part of the CRC image, which the
compressor, the decompressor and the context engine share. Every assertion lives in a ``pmap_<unit>_checker`` module bound to its unit.

Stage map
---------

Every pipeline flop is enabled by ``pipe_en``, so an egress stall freezes all stages together and
latency is counted in enabled cycles. A unit that finishes early pads with registers, so every packet
spends the same number of stages in it.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Stages
     - Unit
     - Work
   * - S0
     - ingress
     - Header vector, port, ``tuser``, sampled ``tod``, frame length if known, bank bit, tag. Header
       bytes written to the header buffer at the tag.
   * - S1 to S12
     - parser
     - Six layers of two stages: byte select and TCAM match, then extract and next offset.
   * - S13 to S15
     - classifier, lookup, decompress
     - Classification TCAM, flow key and the four way hashes, compressed-header unpacking.
   * - S16 to S19
     - lookup, CRC
     - Key-table read issued at S16, data at S18. At S17 the key is compared with the in-flight
       writes and the stash, and the format and length checks are made for every profile, kind,
       IP version and UDP checksum flag. At S18 the RAM words are compared and the newest word is
       chosen. Timeout status and the learn decision at S19, from the epoch and sweep positions
       registered at S18.
       IR CRC finished. Context ID known at S19. The decision is registered at S20, with one copy
       for the context engine and one for the decompressor's image builder.
   * - S20 to S23
     - context engine, CRC
     - Operation decoded at S20 from the lookup's registers. State read issued at S21, data at S23,
       everything the update needs that does not depend on an older packet of the same context.
       The decompressor's base image is formed at S20 and its CRC requested at S21 from a
       two-stage lane, with the result at S23.
   * - S24 to S25
     - context engine
     - The update, with forwarding from S26 to S28 and one step of speculation on the packet at
       S25. State write issued at S25.
   * - S25 to S34
     - compress, decompress, CRC
     - Encoding or reconstruction, output CRC, format packing.
   * - S35 to S41
     - deparser
     - Header buffer read, header rebuild, IPv4 header checksum.
   * - S42 to S48
     - realigner, egress
     - Payload reads, byte shift, merge. First egress beat at S48.

The budget is one 32-bit add or one 16x16 multiply per stage at the slow corner. No stage holds a
loop that searches a RAM, a divide, or a priority search wider than a 64-entry TCAM. The
decompressor's update is split over S24 and S25: at S24 each packet decodes its four candidates
against each of the five outcomes its same-context predecessor can have, and at S25 it picks its
verdict with the predecessor's registered one.

The maximum length check of a decompressed packet is exact and comes before any write, the touch
included. Whether a compressed header carries the UDP checksum moves the inferred packet length by
two bytes, and that flag is a static field of the decompression key word, written only by an IR or a
control insert. The unpack therefore hands the lookup the payload length with and without the two
checksum bytes, and whether the header with the checksum runs past 32 bytes or a known frame end.
S17 makes both checks for every profile and both flag values, and the newest key word at S18 picks
one verdict, which the decision uses at S19. A header whose checksum runs past the end is dropped
with ``REASON_DROP_FORMAT`` ahead of the length check and writes no touch. An IR-DYN whose flag
differs from its key word's is dropped at S23 with ``REASON_DROP_CTX_STATE``, and a compressor that
sees the flag change sends IRs.

The parser holds the 128-byte header vector in flops through S12 only. After S12 only the packet
header vector and the per-packet control travel in flops, and the deparser reads the parked header
bytes back at S35.

Feedback path
-------------

``pmap_feedback`` runs on every cycle, outside the pipeline enable. Its input FIFO counts and
discards elements with a reserved kind or mode as they are accepted, and offers its head to the
ingress (``feedback_ingress_valid``, popped by ``ingress_feedback_ready``). The ingress takes it in a
feedback slot (counts 62 and 31) or in a packet slot that no port claims, and in the next enabled
cycle the element enters S0 as a maintenance operation (``MAINT_FEEDBACK``), with the element in
the low 64 bits of the maintenance key and its CID as the context ID. It reserves no egress beats.

The lookup resolves the CID at S19 as it does for a readout, against the newest key word, and
registers the decision at S20. The element reaches the context engine with ``ctx_valid`` set only
when that word is a valid, unexpired compression entry, and the ignore counts leave on
``lookup_ctrl_fb_count``. An applied element becomes a feedback operation of the compressor loop
in the context engine, which reads the element from ``lookup_ctx_maint_s20``.

The output FIFO takes elements through ``ctx_feedback_valid`` at one fixed stage, qualified by
``pipe_en``, and drains to ``m_fb_axis`` whether or not the pipeline is frozen. The decompressor
sends no elements yet, and the top ties ``ctx_feedback_valid`` low. The top ORs
``feedback_ctrl_count``, ``lookup_ctrl_fb_count`` and the engine's ``ctx_ctrl_fb_count`` into the
control plane's ``fb_ctrl_count``,
since every global counter has exactly one source.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 28

   * - Memory
     - Type
     - Full build
     - Layout build
   * - Key table, one per way
     - 1R1W
     - 4,096 x key word
     - 256 x key word
   * - Context state
     - 1R1W
     - 16,384 x 384, stash state in flops
     - 1,024 x 384
   * - Sweep copy (valid, expiry epoch), one per way
     - 1R1W
     - 4,096 x 25
     - 256 x 25
   * - Header buffer
     - 1R1W
     - 64 x 1,024
     - 64 x 1,024
   * - Payload buffer, one per port
     - 1R1W
     - 64 x 577
     - 64 x 577
   * - Tables, both banks
     - flops
     - carrier 256 x 32, parser 16 x 128, classifier 16 x 512, profile 8 x 256, format 16 x 128,
       CRC 4 x 128
     - same
   * - CRC constants, both banks
     - flops
     - 50 x 576 columns, 50 x 5 tail bits and 4 x 32 initial value bits per bank
     - same

Each way of the key table is one ``pmap_ram_1r1w`` with one copy of its read and write enable and
address per 1,024 buckets (``WAY_ADDRESS_COPIES``), so that no address flop drives more than 56
macros. The newest in-flight word is held in the register copies below, each loaded from the S19
decision in the same enabled cycle. The table and the stash also take the epoch at S18 from copies
of their own.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Copy
     - Count
     - Consumers
   * - Key word (``write_word_q``)
     - one per 2,048 buckets of each way (``WAY_WORD_COPIES``)
     - Key-table write data
   * - Valid and expiry (``lookup_timebase_copy_wr_data``)
     - one per 2,048 buckets of each way
     - Sweep-copy write data in the time base
   * - Table write (``newest_write``)
     - one
     - S17 key compare and S18 overlay of the key table
   * - Stash writes (``write``, ``compare_write``)
     - two
     - Stash entries, and the S17 and S18 stash compares
   * - In-flight entry (``inflight_data``)
     - one
     - S19 decision, older in-flight entries, sweep-copy write enable and address

The CRC constant store holds, for each bank, one column row of 576 bits for every bit of every
width (3 + 7 + 8 + 32 = 50 rows), with CRC-3 in rows 0 to 2, CRC-7 in rows 3 to 9, CRC-8 in rows 10
to 17 and CRC-32 in rows 18 to 49 (``CRC_ROW_BASE``). Row ``r`` of a width is the CRC bit ``r``
contributed by each bit of the aligned 72-byte image. The generator shifts one byte of every row
per cycle, so a run takes 72 cycles. Each CRC lane decodes its request's bank and width into one of
eight constant sets at its first stage. At its second stage every set ANDs its rows with its own
copy of the image, which is zero unless the set is in use, and the rows are ORed per CRC bit ahead
of the XOR trees. CRC bits above the requested width therefore come out zero. The IR and output
lanes register 64-bit partial sums and finish them at a third stage. The base-term lane
(``pmap_crc_base_lane``, ``CRC_BASE_LANE_STAGES``) finishes them at its second stage, because its
request leaves the image builder at S21 and the engine needs the result at S23. The column helper
multiplexes the stored rows of the requested bank and width over the last 24 bytes of the image,
which are all it can reach, and returns zero columns above the width.

Every array over 4,096 bits goes through ``pmap_ram_1r1w``. Its simulation model has a two-cycle
read latency and returns old data on a read of the address written in the same cycle. With
``PMAP_ASAP7_MACROS`` defined it tiles the ASAP7 1R1W register-file macros (128 x 64, 64 x 64 and
32 x 46), and smaller arrays stay in flops. A wide array can take several copies of its read and
write enable and address (the ``COPIES`` parameter) and of its write data (``DATA_COPIES``), each
driving one group of consecutive macro banks, so that no single net drives the pins of every
macro. Every copy must carry the same value, which the wrapper's bound checker asserts.

Build configurations
--------------------

One define selects the configuration, and every size derives from it in ``pmap_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Build
     - Define
     - Use
   * - Full
     - none
     - 16,384 contexts as 4 ways of 4,096 buckets, 32-entry stash. Simulation, lint and ``make
       synth``.
   * - Layout
     - ``PMAP_LAYOUT``
     - 1,024 contexts as 4 ways of 256 buckets, 4-entry stash. ``make pnr``, unit by unit, from
       the same configuration and SDC as the full build.
   * - Proof
     - ``PMAP_PROOF``
     - 2 ways of 2 buckets and one stash entry. SymbiYosys proofs and the small-build tests.
   * - Narrow proof
     - ``PMAP_PROOF`` and ``PMAP_PROOF_NARROW``
     - The proof build, with the decompressor loop decoding SN, DTS and DID at 4 bits and
       TS_scaled at 8 bits (``doc/context_engine.rst``). The forwarding proof of that loop.

Table depths other than the context memories are the same in all three.

What runs where
---------------

.. list-table::
   :header-rows: 1
   :widths: 18 24 58

   * - Target
     - Tool
     - Work
   * - ``make lint``
     - Verilator, slang
     - ``-Wall`` lint of the full and layout builds. In CI.
   * - ``make test``
     - Verilator
     - Unit testbenches and the top-level testbench on fixed seeds, assertions on, against the
       transaction model in ``dv/tlm``. Traffic comes from ``dv/scripts`` (scapy) into
       ``dv/tests/cases``. In CI.
   * - ``make elab``
     - Yosys (``read_slang``)
     - Reads the whole design and reports latches, loops, undriven or multiply driven nets, and x
       constants from out-of-range reads that feed logic. In CI.
   * - ``make model``
     - rumur
     - Murphi model of the lookup and context pipeline in ``dv/model``. Outside CI.
   * - ``make formal``
     - SymbiYosys
     - Proofs at small sizes of the pipeline delay, egress, slot frame and time base; the same
       properties run as bound assertions in ``test-formal-sva``. In CI.
   * - ``make mutants``
     - Verilator, eqy
     - The deliberate one-line faults of ``dv/mutants/mutants.tsv``, each run against its unit test
       on a copy of the tree. A unit's rows join when its own tests first pass. In CI.
   * - ``make coverage``
     - Verilator
     - Line and branch coverage of the RTL over every unit and top-level run, and the test plan's
       cover points, against 90% per unit, with exclusions in ``dv/coverage``. In CI.
   * - ``make synth``
     - Yosys, OpenROAD
     - Full-size synthesis and timing on ASAP7. Outside CI.
   * - ``make pnr``
     - OpenROAD flow
     - Every unit of the layout build alone, to a routed design checked at both corners. Outside
       CI, before a release.
   * - ``make route-unit``, ``make place-unit``
     - OpenROAD flow
     - One unit at the layout size, routed or placed, with 30% of the period on its own ports.
       Outside CI.
