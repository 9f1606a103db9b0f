Test plan
=========

Verification rests on one untimed transaction model (``dv/tlm``), written from the interface
specification, that predicts every egress packet, its metadata word and the counters in admission
order. The top-level testbench (``dv/top``) drives both ingress ports and the control port against
it, with random ``tvalid`` gaps and random ``tready`` backpressure on fixed seeds, and checks per-port
order, every byte and metadata word, the latency of exactly 48 enabled cycles, egress gaps, and the
counters. The hardest units have testbenches of their own with independent references. Properties
that simulation misses most easily are proved with SymbiYosys at small sizes and bound as concurrent
assertions in every simulation. Every test runs with the bound checkers, from random initial state,
and fails on a cycle watchdog.

The model holds the key table and the context state. The testbench places the sweep from the
reset alone: the internal reset ends on the second edge after ``rst_n`` rises, the clear then takes
``BUCKETS`` enabled cycles, and the pointer stands at position 0 of epoch 0 in the enabled cycle
after that. Every packet's lookup sees the sweep as it stands at its S19 cycle, so the model
predicts every timeout from reset, and every read of ``EPOCH`` and ``SWEEP`` is checked against
the placement. In the model every timeout is counted once, at its timing-out visit, whether the
sweep's invalidate or a learning write later clears the entry. The specification does not say how
long a timing-out visit waits for the maintenance slot of its invalidate. A read of
``GCNT_TIMEOUTS`` or ``IRQ_STATUS`` within 64 enabled cycles of the slot the model allows (one slot
period, shared with control operations, queued behind earlier invalidates) plus 64 cycles of
travel may therefore see any of the pending timeouts counted, and every older one must be.
Outside that window the count is exact. A context operation written through ``CTX_CMD`` runs in
the model where the next packet at S0 shows a skipped tag, or when the test has read
``CTX_STATUS.done`` (``wait_context_operation``) with no packet behind it. ``CTX_RESULT``, the key
and state words and the response to a further command write are predicted only after
``CTX_STATUS.done`` has been read, because an insert or delete finishes at its S19 cycle and a
readout later still.

Feedback elements are counted by the model at their ``s_fb_axis`` handshake. Each element that
enters the input FIFO is placed in S0 order by the same skipped tags, oldest first, since the FIFO
keeps its order. The k-th of n elements skipped between two packets entered S0 no earlier than k
cycles after the first packet and no later than n - k + 1 cycles before the second. The model
decides the element at both ends of that range with the sweep as it stands at their S19 cycles,
and where the two decisions differ the ignore counts are checked as a range. Elements still
waiting when a test settles are placed after the last packet, once the input FIFO could have
drained at one slot in 32, and the next packet's tag gap counts them as placed. A test that sends
elements keeps control operations apart from them. The model sends no element this round, so
every cycle with ``m_fb_axis_tvalid`` high fails.

The model keeps each context in the state word layout of the interface specification, so a
readout is predicted from the same word its rules read. The compressor's ``TS_scaled`` windows are
held there over all 32 bits.

Built tests
-----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it shows
   * - ``top_passthrough_sizes``
     - Every frame size from 64 to 1,518 bytes on both ports at once, byte for byte, headers parsed
       back with scapy.
   * - ``top_shaping_lending``, ``top_lending_rate``
     - Slot ownership, lending and credits; 65-byte frames with 64-byte growth above the Ethernet
       packet rate on both ports.
   * - ``top_throughput`` and ``make throughput``
     - Packets per second at every size against 100 Gb/s as Ethernet packet rate and bare byte rate,
       and the admission delay, with both ports loaded. Pass-through traffic is measured at growth 0
       and 64. Compression traffic (learned UDP-RTP, UDP and IP-only flows over IPv4 and IPv6, a
       new flow learning with IRs at each point) and decompression traffic (what a second model
       instance compresses of such flows, IRs first) follow. Their rate targets come from the
       ingress frames, each counted as at least 64 bytes, and the decompressed rate is also given
       against the Ethernet rate of the original size. Every frame must be compressed, or rebuilt
       to its original byte for byte, with none lost. A frame of a size listed as a known limit
       (65 and 66 bytes with 64-byte growth) is held to its listed rate instead of the bare byte
       rate, and in a mixed decompression point only such frames are. ``make throughput`` covers
       every size from 64 to 1,518 bytes in every mode. The CI run keeps sizes up to 256 bytes and every 16th above
       for pass-through, and 16 sizes around the beat and window edges for the other modes. Frames
       of these flows are cut from scapy templates (``perf_flows``), and the lengths and checksums
       of each template rebuilt by the testbench must equal scapy's.
   * - ``top_backpressure``, ``top_long_stall``
     - Backpressure on one port while the other streams; a 5,000-cycle stall with packets in
       flight. Latency in enabled cycles stays 48 and nothing is lost.
   * - ``top_window_gaps``
     - Frames across the three-beat window with ingress gaps; egress gaps equal ingress gaps.
   * - ``top_parse_error``
     - An unmatched parse and a truncated frame, each dropped and counted once.
   * - ``top_reset_midpacket``, ``top_reset_each_port``
     - Reset in mid-packet, on both ports and on each alone, then an AXI4-Lite access and a packet
       in the first cycle after reset; ``tready`` low until the key-table clear ends.
   * - ``top_commit_inflight``, ``top_commit_write_lock``
     - A table commit with packets in flight (each packet keeps its bank); a write in the locked
       window gets SLVERR and a write after the copy survives the next commit.
   * - ``top_random``
     - Mixed traffic with random gaps and backpressure on several seeds.
   * - ``top_ctx_loopback``
     - IPv4/UDP/RTP voice flows built with scapy are compressed on port 0, every egress frame of port
       0 is fed in order into port 1 on a decompressing carrier, and every frame port 1 rebuilds
       equals the original byte for byte. IR, IR-DYN and compressed formats with CRC-3, 7 and 8,
       padded 64-byte frames and frames longer than the header window, random backpressure on both
       egress ports, on two seeds.
   * - ``top_ctx_both_ports``
     - One context takes packets from both ports in consecutive cycles: the first packets are IRs
       in admission order, the rest compressed under one CID, and the loopback rebuilds them.
   * - ``top_ctx_sn_wrap``
     - The sequence number wraps through 65,535 by jumps of exactly ``2^k`` and ``2^k + 1`` for
       ``k`` of 4, 6 and 8: the format the width rule gives is sent and decoded on the primary
       candidate.
   * - ``top_ctx_no_room``
     - One key's four bucket locations and all 32 stash entries are filled in the full build, then
       the key passes with ``REASON_PASS_NO_ROOM``, counted in ``CNT_PASS_NO_ROOM`` with its
       interrupt. The expected context of every learning packet comes from the four way hashes
       computed in Python.
   * - ``top_ctx_refresh_count``
     - With ``N`` of 7 and a loss window of 2, packet ``j`` after learning is an IR exactly when
       ``j`` is a multiple of 7 or below 2, read from the egress packet type. The traffic of
       ``top_ctx_kinds`` then runs with ``N`` of 12 in all six profiles, and every profile must
       refresh on exactly the configured packet.
   * - ``top_ctx_loss_bursts``
     - Bursts of 1 to 15 frames are dropped per flow between the ports, and at least 99% of the
       following packets must be rebuilt, every miss printed.
   * - ``top_ctx_repair_last``
     - The IP ID offset moves and moves back, and the packets carrying the return are lost. The
       next packet passes only on the stride correction, the last candidate, and the packet of the
       same context right behind it passes on the primary decode.
   * - ``top_ctx_kinds``
     - IP-only, UDP and UDP-RTP flows over IPv4 and IPv6 built with scapy (IP-only over ICMP, TCP
       and UDP, UDP with and without a checksum, IPv6 with nonzero flow labels) are compressed on
       port 0 under six profiles and rebuilt byte for byte on port 1. Every flow changes its TOS or
       traffic class once, so every profile sends IR, IR-DYN and compressed packets, and exact,
       padded 64-byte and long frames all leave in compressed formats. Over its two versions each
       kind sends IR and IR-DYN with CRC-8 and CRC-32 and compressed formats with CRC-3, 7 and 8.
       Random backpressure on both egress ports, on two seeds.
   * - ``top_ctx_decomp_errors``
     - After the voice flows have been looped back, the decompressing carrier on port 1 receives
       plain IPv4 and IPv6 UDP frames, which a parser entry for a first byte below 0x80 sends on
       to the IP walk. They leave unchanged with ``REASON_PASS_PROFILE``. Frames edited from the
       egress of port 0 follow, one at a time: packet type 3, a format index whose entry is
       invalid or of another type, a format without a length field on a frame longer than the
       header window, an IR-DYN cut inside its header, and an IR of kind 3 or with a wrong ``SN``
       copy (``REASON_DROP_FORMAT``), an IR and an IR-DYN with a corrupted CRC and a
       compressed packet whose CRC no candidate passes (``REASON_DROP_CRC``), and an IR-DYN and a
       compressed packet of an unknown CID (``REASON_DROP_NO_CTX``). Each frame must raise the
       counter of its reason by one. A held-back packet of the context that failed its CRC is then
       rebuilt byte for byte, and every pass and drop counter of port 1 equals the count sent.
   * - ``top_mixed``
     - Flows of all six profiles on both ports at once (``mixed_modes``). Each mode is chosen by a
       carrier and by a classifier entry: compression by carrier 27 and by the kinds entries of
       carrier 20, decompression by carrier 26 and by the entry of carrier 21, pass-through by
       carriers 1 and 2 and by an entry of carrier 20, and IPv4 UDP is compressed by an entry of
       the decompressing carrier 26. Every compressed frame of one port is fed at once into the
       other port on a decompressing carrier, so each port compresses and decompresses together.
       Every frame is checked against the model, every frame fed back must equal its original,
       and each port must send IR, IR-DYN and compressed packets of every profile and rebuild
       compressed formats with CRC-3, 7, 8 and 32. Random backpressure on both egress ports, on
       two seeds.
   * - ``top_mixed_loss``
     - The mix of ``top_mixed`` with every profile at a loss window of 16. Bursts of 1 to 15
       compressed frames of a flow are dropped between the ports, and at least 99% of all packets
       that follow a flow's first burst and are not dropped must be rebuilt, on three seeds. Every
       miss is printed with its flow, packet and reason. With ``+loss_window=4`` the same bursts leave about 95% rebuilt and the
       test fails, which shows that the check can fail.
   * - ``top_profiles``
     - The six profiles of ``top_ctx_kinds`` compress on both ports at once, and each port's
       compressed frames are decompressed on the other port and rebuilt byte for byte, with random
       backpressure, on two seeds. Flows that differ only in the IPv6 flow label must take
       contexts of their own, and no IPv6 packet may carry an IP ID. IPv4 frames with options
       pass with ``REASON_PASS_PROFILE`` and IPv6 frames whose next header is any of the eleven
       extension headers pass with ``REASON_PASS_EXTENSION``, counted in ``CNT_PASS_EXTENSION``.
   * - ``top_modes``
     - Carriers whose default modes are compress, pass and decompress, with classifier entries
       that send chosen flows (by destination port or direction) to the other modes, on both ports
       at once. Every frame must take the mode and reason of its carrier and flow, compressed
       frames are decompressed on the other port, and the pass carrier ignores the entries that
       would compress or decompress its flows.
   * - ``top_refresh_time``
     - With a time interval ``T`` of three ticks of ``tod[31:16]``, the test moves the ``tod``
       input between rounds (the ``tuser`` stamp stays random). A packet one tick before the
       interval, late in its tick, is not refreshed and the first packet at or after it is, across
       the wrap of ``tod[31:16]``.
   * - ``top_lsb_widths``
     - Two profiles with loss windows of 1 and 3 and different smallest widths share formats with
       ``k_sn`` from 2 to 16 and ``k_ts`` of 4, 8, 16 and 32. Sequence jumps and silences make the
       compressor choose every width its profile allows and none below its smallest. The packet
       type and format of every packet are checked against an implementation of the width rule
       in the traffic generator, which judges ``TS_scaled`` over 32 bits, and the loopback rebuilds
       every packet. A silence of 70,000 strides needs ``k_ts`` of 32 and one of 40,000 strides
       fits 16.
   * - ``top_length_formats``
     - Compress then decompress at every size from 150 to 260 bytes, sizes up to 1,518 bytes and
       padded 64-byte frames, with ingress gaps and backpressure. A format without a length is
       sent only for a frame that ends inside the header window with matching lengths, and the
       rebuilt lengths and checksums are parsed back with scapy.
   * - ``top_crc_widths``
     - CRC-3, 7 and 8 registers other than the example settings are committed, and each profile's
       compressed formats use one width (CRC-32 with the zlib setting). Every width is sent in
       compressed formats and CRC-8 and CRC-32 in IR and IR-DYN. The header check recomputes every
       compressed packet's CRC from scapy's parse of the original, with zlib for CRC-32.
   * - ``top_crc_commit``
     - New polynomials and initial values of all four widths are committed while one port
       compresses. Each packet's bank follows from its bytes, every packet admitted before the
       commit uses the old registers, and the header check verifies each packet's CRC with its
       bank. The far end then decompresses the old-bank packets, commits the same registers
       behind the last of them while they are in flight, and decompresses the rest. Every packet
       must pass on the primary decode with no drop.
   * - ``top_offset_change``
     - The IP ID offset of one flow and the timestamp offset of another move, and the loss window
       of packets carrying each change is lost. The following packets must fail their CRC rather
       than leave with a wrong field, the context falls back after the failure limit of 2, and
       every packet from the next refresh IR on is rebuilt.
   * - ``top_reset_ctx``
     - Compression contexts are learned from both ports and by the far end, then reset asserts
       with long compressed frames cut on port 0 and headers in flight. A read of ``EPOCH`` and a
       frame on each port are presented at the release; the read is accepted on the third edge and
       the frames wait for the clear and pass on the disabled carrier. During the clear a profile
       is committed and a context insert issued, which stays busy until the clear ends and then
       places the key. A compressed packet of a context from before the reset is dropped at the far
       end, every flow's first packet after the reset is an IR, and only the inserted flow does not
       learn.
   * - ``top_learn_reuse``
     - Flow A learns a location and is deleted by the key its readout returns. A restarted with new
       sequence fields, and then a flow of another key in the same way 0 bucket, each learn the
       location again and start with an IR although the state RAM holds the full state before
       them. The far end rebuilds all three flows under the one CID.
   * - ``top_cid_reuse``
     - Two flows on the refreshing carrier alternate under one CID at the far end: each round
       feeds one flow's refresh IR and its next four compressed packets on both ports, so every
       IR replaces a live context whose static fields differ. Every packet behind the IR that no
       later packet of the round overtook is rebuilt byte for byte, and packets 1, 2 and 3 cycles
       behind the IR on the other port and 3 cycles behind on its own port are each seen for an
       IR on either port.
   * - ``top_decomp_back_to_back``
     - One decompressor context takes pairs of packets in consecutive cycles from the two ports,
       the first of each pair ending in a pass, a repair on each of the three candidates (a packet
       overtaken by its successor, a loss of exactly ``2^k_sn``, and the IP ID offset returning in
       lost packets, which only the last candidate repairs) or a CRC failure, with each port
       first. The second packet of every pair passes on the primary decode and is rebuilt.
   * - ``top_ctx_ops``
     - Under traffic on both ports, inserts through ``CTX_CMD`` of a key with no room, of a new key
       and of a present key, deletes of a present key, of a key that never had room and of a key
       that has timed out, readouts of a key word and state and of an index past the stash. Each
       ``CTX_RESULT``, ``CTX_STATUS`` and readout word is checked against the model, and
       ``CTX_RESULT`` reads zero and ``CTX_STATUS.busy`` is set right after each command. A second
       command, a ``CTX_KEY`` and a ``CTX_ID`` write while busy get SLVERR. The packet of an
       inserted key hits it in the none state and the packet of a deleted key learns again.
       ``IRQ_CTX_DONE``, ``IRQ_NO_ROOM``, ``GCNT_CTX_OPS`` and ``GCNT_TIMEOUTS`` are read after every
       operation.
   * - ``top_readout_race``
     - One voice flow alternates between the ports back to back while its context is read out
       again and again. A quarter of its frames follow a gap of 3 to 5 cycles, so a port now and
       then has no header ready in its own slot and lends it, because otherwise both neighbours of
       a maintenance slot belong to one port. Every readout returns the state the model holds after
       the packets admitted before it, whose order is read from the skipped tag, and the highest
       sequence number of its current block comes from a packet admitted before it. At least one
       readout must have packets of the context from both ports in the cycles right before and
       after it.
   * - ``top_full_bucket``
     - Eight target keys whose four bucket locations are filled by learning, then the stash. The
       slot frame phase is found from the gaps of a lending stream. In each trial the holder of one
       location of a target is deleted and the target's packet is placed in the packet slot right
       before or right after the maintenance slot the delete takes. Ahead of the delete it passes
       with ``REASON_PASS_NO_ROOM``, behind it it learns into the freed location. The four locations
       before and after every trial, and the whole stash before and after the trials, are read out
       against the model, and both orders must occur in adjacent slots.
   * - ``top_counters``
     - The decompression error, stride repair and parse error tests, then learning into full
       buckets, growth and length outcomes on carriers set up for them, a timeout and context
       operations, after which every counter and ``IRQ_STATUS`` is read against the model, the sum
       rules of the counters hold on each port and each counter the traffic can reach is nonzero.
       Counter clears written while both ports stream keep exactly the packets counted from the
       cycle before the clear executes, interrupt clears timed onto the last of a run of drops
       leave the bit set when that drop is counted in the clear's own cycle, and ``irq`` rises and
       falls two cycles after ``IRQ_ENABLE`` or ``IRQ_STATUS`` changes and three after the event.
   * - ``top_fill``
     - Random voice flows learn until the first ``REASON_PASS_NO_ROOM``. The packet the model
       names must be the block's, and the fill at that point is printed beside the mean of a
       Monte-Carlo of 200 tables with random independent way choices and a 32-entry stash. The
       full build only.
   * - ``top_ts_wide_jump`` (``test-top-ts-wide-jump``)
     - A silence of 70,000 strides under a loss window of 3, with formats of ``k_ts`` 8, 16 and 32.
       Only the whole ``TS_scaled`` fits after the silence, so the packets after it must leave with
       ``k_ts`` 32, and every packet must be rebuilt at the far end, as the requirements ask.
   * - ``top_ts_jumps`` (``test-top-ts-jumps``)
     - Four voice flows with a stride of one, on profiles whose masks offer ``k_ts`` of 0 alone,
       then 4 and 8 as well, then 16 (with a loss window of 1), then 32. Each flow's ``TS_scaled``
       jumps beyond its regular step by 2^16 - 1, 2^16, 2^16 + 1, 2 x 2^16, 3 x 2^16, 2^20,
       0x7FFF0000, 0x12345678, 40,000 and 70,000 strides, each followed by regular packets. A jump
       by a multiple of 2^16 leaves ``DTS`` unchanged, so a format without the timestamp would be
       rebuilt with a wrong ``TS_scaled`` that passes the CRC. The packet type and format of every
       packet are checked against the width rule of the traffic generator (the jump goes out whole
       or as an IR-DYN where no offered width covers it), and the loopback rebuilds every packet
       byte for byte.
   * - ``top_refresh_commit`` (``test-top``)
     - Three voice flows on the refreshing carrier, in five phases separated by commits of ``N``
       with no packet in flight: 16, then 6, 40, 0 and 5. The first phase leaves the flows at
       counts 3, 6 and 9, so the commit of 6 lands above, at and below them. Every packet must be
       an IR exactly when the count rule of the specification, run in the test from the phase's
       ``N``, says so (the model predicts the same bytes). A count at or above a lowered ``N``
       gives an IR refresh and restarts at zero, which is due again, so such a context sends two
       IRs in a row. Every packet is rebuilt at the far end.
   * - ``top_decomp_length`` (``test-top-decomp-length``)
     - Voice flows with and without the UDP checksum loop from two compressing carriers into
       decompressing carriers whose profiles hold the limits: 150 bytes for short frames, whose
       length the far end infers, and 300 bytes for long frames, which carry it. After two IRs
       within the limit every flow cycles through IP packets of limit - 1, limit, limit + 1 and
       limit + 2 bytes. Commits move the header limit from 41 to 40, 39, 38 and back to 40 against
       the rebuilt header of 40 bytes. Every packet within both limits is rebuilt byte for byte,
       every other one is dropped at the far end, and ``CNT_DROP_LENGTH`` on port 1 must equal
       their number with no CRC or context drop. Each context is read out, a sweep later one
       packet of one byte over the limit is dropped, and the readout must be unchanged (the touch
       included), after which the next packet is rebuilt.
   * - ``top_decomp_flag`` (``test-top-decomp-flag``)
     - Voice flows on the two length carriers change their UDP checksum flag at packets 12 and 24
       and their TOS at packets 6 and 18. The two packets after each flag change must be IRs, the
       first compressed packet after them sits exactly at the packet limit and the next one a byte
       over it, and the others cycle through limit - 1 to limit + 2. A twin of each flow on
       carrier 44 holds the flag the other way, so its IR-DYN, given the flow's CID, passes its CRC
       at the far end and differs from the key word only in the flag. After the first two phases
       each twin's IR-DYN is sent to its flow's context and must be dropped with
       ``REASON_DROP_CTX_STATE``, with a readout before and after that differs only in the expiry
       and shows the flag in key word bit 24. Every packet within the limit is rebuilt byte for
       byte, every other one is dropped, and the port 1 counters must match.
   * - ``top_decomp_order`` (``test-top-decomp-order``, seeds 1 and 2)
     - The flows of ``top_decomp_length`` set up their contexts with open limits. The compressed
       packets that follow on the two flows that carry their length, one with and one without the
       UDP checksum, are held back and sent to the far end one at a time, each under a packet limit
       one byte above, at or one byte below its own IP length. Each is sent whole and cut one byte
       behind its length field, which for the flow with the checksum ends the frame inside the
       checksum bytes. The drop, ``CNT_DROP_FORMAT``, ``CNT_DROP_LENGTH`` and
       ``CNT_TX_DECOMPRESS`` on port 1 and a readout of the context around each dropped packet are
       checked against the model, and the next packet of the flow must be rebuilt byte for byte.
   * - ``top_timeout_bounds``
     - Flows of profiles with timeouts of 1, 2 and 3 epochs are touched 40 cycles before and 12
       cycles after the sweep passes their entry, so their timing-out visits fall just over ``T``
       and just under ``T + 1`` sweeps later. A probe 30 cycles before the visit must hit and one
       10 cycles after it must learn the location anew, and the delay from the last touch to the
       visit must lie between ``T`` and ``T + 1`` sweeps. ``GCNT_TIMEOUTS`` is read every 32
       cycles against the model. A flow of a profile with the 60 s timeout is read out for its
       stored expiry, ``E + T`` (plus one past the pointer) modulo ``2^24``, and still hits
       several epochs later.
   * - ``top_timeout_race``
     - 64 flows with a timeout of one epoch. Each gets a packet whose S19 falls from 4 cycles
       before to 4 cycles after its timing-out visit, on either port, and a second packet 1, 2 or
       3 cycles behind on the other port. A packet at or before the visit hits, one after it
       learns the same location anew, and the second always hits. Every offset from -3 to 3 on
       both ports and every distance must be seen.
   * - ``top_two_timeouts``
     - Flows of profiles with timeouts of 1 and 3 epochs share their way 0 bucket and take ways 0
       and 1. After the short timeout a third key learns way 0 as an IR and a readout shows the
       long entry still valid. After the long timeout a readout shows it cleared and its flow
       learns again.
   * - ``top_stash_timeout``
     - Blocking flows with a long timeout fill the four locations of four flows with a timeout of
       one epoch, which take stash entries 0 to 3 (contexts from the four way hashes in Python).
       Each times out between one and two sweeps after its touch, a readout shows all four
       cleared, and the freed entries are learned again from the lowest.
   * - ``top_timeout_queue``
     - Sixteen flows with a timeout of one epoch whose way 0 buckets lie within 32 positions
       (contexts from the four way hashes in Python) time out within 32 cycles of one pass, so
       their invalidates overrun the queue of four. Around the visits a voice flow runs with the
       egress ready 60% of the time, context readouts keep a control operation waiting for most
       maintenance slots, ``GCNT_TIMEOUTS`` and ``IRQ_STATUS`` are read between them, each read is
       checked against the model at the cycle it samples, and ``IRQ_TIMEOUT`` is cleared in the
       middle of the visits. The count must rise by exactly sixteen, the first four entries must
       read zero once their invalidates' bound has passed, a pass later the count must not have
       moved, and a flow whose invalidate was refused learns its location anew as an IR.
   * - ``top_epoch_wrap`` (``make test-top-proof``, proof build)
     - Voice flows with timeouts of 2 and 100 epochs compete for the five contexts of the proof
       build through more than two epoch wraps, idle for random spans and once for exactly one
       wrap. Every packet is checked against the model, so no timed-out entry comes back, and
       ``GCNT_TIMEOUTS`` is read throughout and must equal the model exactly at the end.
   * - ``top_ctx_loopback``, ``top_random``, ``top_reset_ctx`` (``make test-top-macros``, macro
       build)
     - The three tests at full size with ``PMAP_ASAP7_MACROS`` defined, as in synthesis, on the
       register-file models in ``dv/models``. Every array over 4,096 bits is tiled from macros, so
       the bank selects, address and data copies and read timing of the taped-out RAMs carry
       traffic and resets, checked against the model as in the flop build. The power-up state
       words are read from the tiles.
   * - ``top_fb_locations``
     - After the full-bucket fill (table entries and the whole stash learned) and four
       decompression inserts, elements go to live compression entries in the table and the stash,
       decompression entries, empty locations, stash indices past the stash, live entries with
       ``cid_high`` set, and with reserved kinds and modes, first alone and then beside packets of
       every filling flow on both ports. The packets must leave as the model predicts without the
       elements, and readouts show the key words, expiry included, as the model has them.
   * - ``top_fb_back_to_back`` (seeds 1 and 2)
     - Elements for the location a flow will learn are offered around its first packet, so some
       are ignored before the learn and applied after it. Then two flows alternate between the
       ports on one context each, with no gaps and elements for both contexts offered all the
       time. An element must enter S0 next to a packet of its own context from each port at least
       once. The maintenance slots are found first from both ports loaded with headers alone, so
       an element between a packet and an empty maintenance slot has a known S0 cycle too.
   * - ``top_fb_timeout_race``
     - Six flows with a timeout of one epoch, each learned just before its own race so that no
       other entry sends an invalidate meanwhile. Around the timing-out visit port 0 sends a
       header in every other slot and elements for that context fill the slots between, so each
       element's S0 cycle is known. Elements decided one cycle before, at and after the visit
       must occur, and ``GCNT_FB_IGNORE_NO_CTX`` is read after each race.
   * - ``top_fb_in_full``
     - The pipeline is frozen by an egress stall with headers in flight, and 20 elements and 4
       with a reserved kind are offered back to back. Exactly 16 must be held, ``tready`` must be
       high until then and low afterwards while frozen, and must rise within 64 cycles of the
       first enabled cycle after the stall.
   * - ``top_fb_out_stall``
     - ``m_fb_axis_tready`` is held low for at least 6,000 cycles while voice flows are compressed,
       looped into port 1 and decompressed, with an element every 16 cycles. Every packet leaves
       after 48 enabled cycles and is rebuilt, nothing is sent on ``m_fb_axis``, and
       ``GCNT_FB_TX_DROP`` and ``IRQ_FB_DROP`` stay clear. The testbench loop from ``m_fb_axis``
       back to ``s_fb_axis`` (a delay of 1 to 3,000 enabled cycles in order, 10% of elements
       lost) then runs with ``tready`` high and must carry nothing.
   * - ``top_fb_reset`` (seeds 1 and 2)
     - Reset with the input FIFO full beside packets on both ports. Every global counter must
       read zero after the post-reset clear and a full FIFO's drain time. Then an element is
       presented from the release of a second reset. It must be taken on the third edge after the
       release, counted at once, and not decided before the clear has finished.
   * - ``top_fb_rate``
     - 64-byte headers on both ports at full load, first alone, then with elements offered one
       in 32 cycles and back to back, then elements alone. At one in 32 ``s_fb_axis_tready`` never
       falls. Back to back, elements enter at one in 32 cycles, each port keeps at least 30
       headers in 64 cycles, and the cycles with an element lie half a frame from the empty
       maintenance slots. Elements alone must be taken at 30 in 64 cycles or more, because an
       element takes a slot only from its second cycle at the head of the FIFO.
   * - Every ``top_fb_*`` test
     - Ends with the feedback scoreboard: the received and reserved counts add up to the accepted
       transfers, every received element was placed in S0 once, the received count less the
       ignore counts equals the model's applied elements (plus at most its open decisions), and
       ``GCNT_FB_TX_*``, ``GCNT_FB_IGNORE_STALE`` and ``GCNT_MODE_CHANGES`` read zero. With no
       control operation and no timeout in the run, a skipped tag that no waiting element
       explains fails, and so does an element placed in S0 before the enabled cycle after the
       first enabled cycle two cycles past its handshake.
   * - ``test-model``
     - The transaction model alone. Every example CRC setting gives its check value. The hash of
       every way equals a table-driven CRC-32 of its polynomial computed in Python on byte
       strings and on key words with the valid bit and expiry set, and way 0 also equals zlib's
       ``crc32``. RTP, UDP and IP-only flows built with scapy are compressed and then
       decompressed by the model, with loss bursts shorter than the loss window, and every
       delivered header is rebuilt byte for byte. A loss of exactly ``2^k_sn`` packets is
       repaired on the wraparound candidate. A context times out one epoch after its last touch
       and is counted once, also after it is learned again and swept for three more passes.
       Insert, delete and readout act as specified, with their ``CTX_RESULT`` for a new key, a
       present key, no room, and a present and an absent delete. An unknown CID, an unused packet
       type, a plain IP packet, CRC failures up to the failure limit and an IR past the reservation
       each take their specified outcome. Feedback elements of each kind and mode are counted at
       acceptance, reserved codes discarded there, and each decided against a live compression
       entry, a decompression entry, an empty location, a stash index past the stash, ``cid_high``
       and an entry on either side of its timing-out visit. Packets after the elements leave as
       in a second model without them, with the same key and state tables.
   * - ``test-ingress``, ``test-egress``, ``test-timebase``, ``test-parser``, ``test-classifier``,
       ``test-deparser``, ``test-realigner``, ``test-ctrl``, ``test-regs``, ``test-crc``,
       ``test-lookup``, ``test-decompress``, ``test-decompress_image``, ``test-compress``,
       ``test-ram_1r1w``, ``test-reset_sync``
     - Unit testbenches, each against its own reference. The realigner test runs every shift from
       -127 to +64 bytes and every frame length from 64 to 1,518 bytes. The CRC test checks every
       width against a bitwise model and the 32-bit example setting against zlib's ``crc32``
       alone, on random, all-zero and all-one images of every length from 0 to 72 bytes. The lookup
       test checks every decision against a sequential key-table model, and both copies of its S20
       outputs against the decision of the last enabled cycle. Every run must reach a compressed
       header whose checksum runs past the frame end on a context with the checksum flag set and a
       length over the limit, the same on a context with the flag clear, and packets at their
       packet limit and one byte over it. The decompressor image test
       checks every IR verdict and base term from the real CRC lanes against a bitwise CRC of the
       specification's image. The compressor, decompressor and decompressor image tests fail a run
       whose IRs and IR-DYNs miss a mode (U, O and R, and at the decompressor also the reserved
       code 3) or one of the 16 incarnation tags.
   * - ``make formal``, ``test-formal-sva``
     - Constant latency of the pipeline delay, egress ordering and skid bounds, slot frame and
       credits, and the sweep, as unbounded proofs and as bound assertions. Two bounded proofs of
       the context engine in the proof build (four table locations and one stash entry) follow.
       ``ctx_engine_none`` (depth 13) shows that a compression packet leaves as an IR whenever
       its context was learned by it or has not been written by the compressor since it was
       learned or inserted. A copy of the compressor loop in which a learning packet also takes
       the found row fails it at depth 13. ``ctx_engine_forward`` (depth 14, in the narrow proof
       configuration of ``doc/context_engine.rst``) states that every decompression verdict,
       drop, rebuilt field set, feedback element and readout equals that of a sequential
       reference that applies the operations one at a time, for any stream of packets, inserts and readouts on the five
       contexts with stalls, and for any base term and column values of CRC-3 from the CRC unit.
       It does not finish within its 300 s limit and is listed as a known failure. Copies with
       the S25 speculation choice or its same-context bit broken fail it at step 9, and one
       whose forwarding compare lets the stash entry alias table location 0 at step 10. Both
       properties live in ``pmap_ctx_engine_formal_checker``, which the proofs instantiate and
       ``test-formal-sva`` binds under random stimulus. As the lookup guarantees, a compression
       packet that did not learn its entry goes only to a context learned or inserted since reset
       and not used for decompression since, and a learning packet has a preparation. The profile
       table holds still in the forwarding proof, and the unpacked widths are those a format
       entry can give. A depth of 13 reaches four same-context operations behind the first one
       at S25, so every forwarding distance is exercised, and the forwarding proof's depth of 14
       adds the memory read of a written context. Unbounded, abc pdr did not finish the
       none-state proof within ten minutes.
   * - ``formal lsb_roundtrip``, ``test-formal-sva``, ``test-formal-sva-ts-jumps``
     - The LSB round trip, proved complete by k-induction. For every SN and ``TS_scaled`` value,
       both blocks of both windows, every ``k_sn``, ``k_ts`` and offset a format entry can give,
       the IP ID carried or implied and every reference inside the conservative range, the
       engine's own preparation (``pmap_ctx_engine_comp_prep``) and fit (``pmap_ctx_engine_fit``)
       give the fit, and the decompressor's own ``pmap_decompress_prepare`` and
       ``pmap_decompress_decode`` rebuild the fields from the compressor's low bits. Two
       properties of ``pmap_lsb_roundtrip_checker`` hold: a value the fit accepts comes back equal
       (``SN``, ``TS_scaled``, ``DTS`` and the IP ID), and the fit equals the width rule of the
       specification over 16 bits for ``SN`` and 32 bits for ``TS_scaled``, the implied timestamp
       judged at width 16 with ``p = 32,768``. The proof takes both properties by field, as
       checker properties that together give them: the fit of a format is the ``SN`` fit and the
       ``TS_scaled`` fit joined, each of these equals its own rule, each field comes back equal,
       ``DTS`` and the IP ID follow from the decoded ``SN`` and ``TS_scaled``, and an implied
       timestamp is the value within 2^15 of its reference whose low half is ``SN + DTS``. Each
       ``k_ts`` a format can carry is a task of its own. Only the join of the two fits reads the
       preparation's registers (induction depth 6), and every other property holds in any state
       (depth 1). Covers reach an ``SN`` wrap at the top and the
       bottom edge of the interval, a carried and an implied timestamp whose high half differs
       from the reference's, and an implied IP ID. The same checker runs in ``test-formal-sva``
       on random windows near a 16-bit and a 32-bit wrap. There the timestamp stays within 32,000
       of the reference and the window ends, and a value below the interval of a 16-bit field is
       moved up into it. The run fails if it judges a timestamp 2^15 or more from its reference,
       or below such an interval. ``test-formal-sva-ts-jumps`` runs the same binaries with
       ``+ts_jumps``, which widens the spread to 20,000, moves one timestamp in ten by a multiple
       of 2^16 and leaves values below the interval, and requires such cases to be judged.
   * - ``formal ctx_engine_comp_forward``, ``test-formal-sva``
     - Every compression result (state, packet type, format, ``SN`` and ``DID``) and every readout
       of a compressor context equals that of a sequential model written from the specification,
       which applies the operations one at a time at S25, for any stream of compression packets,
       learns, inserts, deletes and readouts on the five contexts of the proof build, with stalls
       and passes for growth. The model keeps whole-width windows and the count refresh at or
       past ``N``. The readout is compared in the layout of the specification, except the ends of
       an empty current block. The tables hold still, a context keeps the bank and profile it was
       learned with, and the preparation is formed as the compressor's front end forms it
       (eligible formats suit the kind, the offsets a format carries are its own, ``DTS`` and
       ``DID`` follow the packet's fields). The proof tries compressed formats 0 to 3, because the
       rule is the same for every index. It is bounded to depth 10, which judges two operations
       issued back to back after reset, so the second takes the state of the one at S25 ahead of
       it. Task ``bmc_rtp`` passes with bitwuzla, in about 23 minutes on a loaded machine. As in the
       decompressor proof, a register whose input is constant is replaced by that constant after
       elaboration, which changes it only before its first enabled load. Forwarding from S26 to S28
       is judged by the same checker in ``test-formal-sva`` only, because depth 11 did not finish
       within 40 minutes. Task ``bmc_ip`` has IP-only and UDP flows and ``bmc_rtp`` adds UDP-RTP.
       The properties live in ``pmap_ctx_engine_comp_formal_checker``, bound to the engine in
       ``test-formal-sva``, whose random profiles there refresh every 0 to 5 packets and, for one
       profile, in time.
   * - ``make model``
     - Murphi models of the lookup and context pipeline and of the timeout rule.
