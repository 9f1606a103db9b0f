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
   * - ``test-ingress``, ``test-egress``, ``test-timebase``, ``test-parser``, ``test-classifier``,
       ``test-deparser``, ``test-realigner``, ``test-ctrl``, ``test-regs``, ``test-crc``,
       ``test-lookup``, ``test-decompress``, ``test-decompress_image``, ``test-compress``,
       ``test-ram_1r1w``, ``test-reset_sync``
     - Unit testbenches, each against its own reference. The realigner test runs every shift from
       -127 to +64 bytes and every frame length from 64 to 1,518 bytes. The CRC test checks every
       width against a bitwise model and the 32-bit setting against zlib's ``crc32``. The lookup
       test checks every decision against a sequential key-table model. The decompressor image test
       checks every IR verdict and base term from the real CRC lanes against a bitwise CRC of the
       specification's image.
   * - ``make formal``, ``test-formal-sva``
     - Constant latency of the pipeline delay, egress ordering and skid bounds, slot frame and
       credits, and the sweep, as unbounded proofs and as bound assertions.
   * - ``make model``
     - Murphi models of the lookup and context pipeline and of the timeout rule.

Planned tests of the context path
---------------------------------

These cases wait for the context engine and the connection of the lookup, compressor, decompressor
and CRC lanes at the top. Each is stated as stimulus and expected outcome.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - ``top_compress_roundtrip``
     - IPv4/UDP/RTP flows built with scapy, compressed on port 0, the output looped into port 1 and
       decompressed: every header equals the original, IR, IR-DYN and compressed formats all seen,
       many flows with random backpressure.
   * - ``top_learn_reuse``
     - Learning into a location used by a timed-out flow, and into every location after reset with
       random RAM contents: the first packet leaves as IR.
   * - ``top_cid_reuse``
     - A decompression IR reusing a live CID, then compressed packets 1, 2 and 3 cycles behind on
       both ports: rebuilt headers equal the originals.
   * - ``top_decomp_back_to_back``
     - One context on back-to-back cycles from both ports, the predecessor ending in each of its
       five outcomes, and a repair that passes only on its last candidate followed at once by
       another packet of that context.
   * - ``top_sequence_wrap``
     - A 16-bit sequence wrap exactly at an interval edge.
   * - ``top_offset_change``
     - The packet that changes the timestamp or IP ID offset is lost; the next packet fails its
       CRC instead of leaving with a wrong timestamp, and the compressor repeats the new offset for
       the whole loss window.
   * - ``top_loss_bursts``
     - Random loss bursts of up to 15 packets between compressor and decompressor, including the
       case of sequence numbers 110, 120, 130 lost behind 100 and 140 sent: at least 99% of the
       following packets rebuilt, every miss printed.
   * - ``top_length_formats``
     - Compress then decompress at sizes across the three-beat boundary up to 1,518 bytes, and
       padded short frames (a 60-byte packet in a 64-byte frame): lengths and checksums equal the
       originals.
   * - ``top_refresh_count``
     - Count-based refresh on exactly the configured packet.
   * - ``top_full_bucket``
     - Two flows in one bucket; a full bucket and a full stash (pass-through and ``no_room``); an
       insertion while the stash is full in the same cycle as a control-plane delete.
   * - ``top_timeout_race``, ``top_timeout_bounds``, ``top_two_timeouts``, ``top_stash_timeout``,
       ``top_epoch_wrap``
     - A timeout in the same cycle a packet of that context arrives, with a second packet 1, 2 and
       3 cycles behind; every timeout between T and T + 1 sweeps after the last touch; two profiles
       with different timeouts in one bucket; stash entries timing out and learned again; a run past
       one epoch wrap in the proof build with each timeout counted once.
   * - ``top_crc_commit``
     - A polynomial and initial-value commit under traffic with the far end switching at the same
       packet: no false pass or fail on either side of the boundary.
   * - Proofs at four contexts
     - Forwarding equals a sequential model, no compression from the none state, and the LSB
       round trip inside the interval, each also bound as concurrent assertions.
