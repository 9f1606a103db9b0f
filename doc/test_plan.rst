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
       and the admission delay.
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
       ``j`` is a multiple of 7 or below 2, read from the egress packet type.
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
   * - ``top_epoch_wrap`` (``make test-top-proof``, proof build)
     - Voice flows with timeouts of 2 and 100 epochs compete for the five contexts of the proof
       build through more than two epoch wraps, idle for random spans and once for exactly one
       wrap. Every packet is checked against the model, so no timed-out entry comes back, and
       ``GCNT_TIMEOUTS`` is read throughout and must equal the model exactly at the end.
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
       each take their specified outcome.
   * - ``test-ingress``, ``test-egress``, ``test-timebase``, ``test-parser``, ``test-classifier``,
       ``test-deparser``, ``test-realigner``, ``test-ctrl``, ``test-regs``, ``test-crc``,
       ``test-lookup``, ``test-decompress``, ``test-decompress_image``, ``test-compress``,
       ``test-ram_1r1w``, ``test-reset_sync``
     - Unit testbenches, each against its own reference. The realigner test runs every shift from
       -127 to +64 bytes and every frame length from 64 to 1,518 bytes. The CRC test checks every
       width against a bitwise model and the 32-bit example setting against zlib's ``crc32``
       alone, on random, all-zero and all-one images of every length from 0 to 72 bytes. The lookup
       test checks every decision against a sequential key-table model. The decompressor image test
       checks every IR verdict and base term from the real CRC lanes against a bitwise CRC of the
       specification's image.
   * - ``make formal``, ``test-formal-sva``
     - Constant latency of the pipeline delay, egress ordering and skid bounds, slot frame and
       credits, and the sweep, as unbounded proofs and as bound assertions.
   * - ``make model``
     - Murphi models of the lookup and context pipeline and of the timeout rule.

Planned tests
-------------

These cases are stated as stimulus and expected outcome and are not built yet.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - ``top_offset_change``
     - The packet that changes the timestamp or IP ID offset is lost; the next packet fails its
       CRC instead of leaving with a wrong timestamp, and the compressor repeats the new offset for
       the whole loss window.
   * - ``top_length_formats``
     - Compress then decompress at every size across the three-beat boundary up to 1,518 bytes,
       with ingress gaps: lengths and checksums equal the originals.
   * - ``top_full_bucket``
     - An insertion while the stash is full in the same cycle as a control-plane delete, in both
       slot orders.
   * - ``top_crc_commit``
     - A polynomial and initial-value commit under traffic with the far end switching at the same
       packet: no false pass or fail on either side of the boundary.
   * - Proofs at four contexts
     - Forwarding equals a sequential model, no compression from the none state, and the LSB
       round trip inside the interval, each also bound as concurrent assertions.
