# Changelog

## Unreleased

### Features

- Feedback channel ports `s_fb_axis` and `m_fb_axis` with a 64-bit element, and the `pmap_feedback`
  unit with a 16-element input FIFO and a 32-element output FIFO.
- Two feedback slots in the ingress slot frame, and elements in any packet slot that no port claims.
- The lookup decides each element by its CID and ignores, and counts by reason, those that find no
  valid, unexpired compression entry.
- Global counters for received, ignored, sent and dropped elements and mode changes, and the
  `IRQ_FB_DROP` interrupt.
- The optimistic and reliable modes. The compressor loop applies elements with a per-context mode,
  incarnation tag, pending `SN`, highest `SN` sent and unacknowledged count, and the decompressor
  decides at most one element per packet at S25 from profile word 2 (mode and ACK interval) and
  offers it at S26. Two of the sixteen top-level runs of the modes fail and are listed as known
  issues.

### Fixes

- A compressor block closes at a count of `L` or more, so a count left above `L` by R or by a
  commit that lowered `L` no longer wraps and drops the block.
- A dynamic or offset change whose `SN` is not above the range high sets the pending `SN` to one
  past it, and a confirming ACK rotates the blocks only when its `SN` lies in the current block and
  above the previous one, so a late ACK after a backward `SN` step neither confirms a change the far
  end never got nor drops the acknowledged packet from the range.
- The compressor keeps the highest `SN` sent in a field of its own (state word 11, which grows the
  state to 384 bits and twelve readout words), and every pending `SN` and ACK confirm takes it in
  place of the range high, so a late ACK for a packet that has left the range after a backward
  `SN` step no longer confirms a later change.
- The expected egress length is 15 bits wide, so frames whose egress passes 16,383 bytes are no
  longer flagged as a length mismatch.
- The write pins of the context state memory and the stash come from flops without an asynchronous
  reset and are gated by a sample of the reset, so an asserted reset no longer changes a state word.

### Changes

- The context state word is 384 bits, read in twelve words, and the decompressor's failure count is
  8 bits wide.
- IR and IR-DYN carry the compressor's mode and incarnation tag (IR byte 2 bits 5:4 and byte 3
  bits 3:0, IR-DYN byte 7), and their CRC image gains one byte with both after the IP length
  field. Compressed packets are unchanged.
- Narrow proof configuration `PMAP_PROOF_NARROW` for the decompressor forwarding proof, and the
  compressor forwarding proof with UDP-RTP flows passing with bitwuzla.

## 1.0

Pirongia-MAP takes one packet header per cycle from two 512-bit AXI4-Stream ports and releases the
first egress beat of every packet exactly 48 enabled cycles after its header was admitted, on one
575 MHz clock on ASAP7.

### Features

- Ingress slot frame with slot lending and beat-credit shaping for both ports.
- Six-layer TCAM-driven parser and ternary profile classifier.
- Four-way context lookup with a CRC-32 bucket hash per way, a stash and in-flight writes.
- Context engine with forwarding and one step of speculation in both update loops.
- Compressor, and decompressor with unpack, CRC images, decode and rebuild.
- CRC-3, CRC-7, CRC-8 and CRC-32 lanes with programmable polynomials and in-line repair.
- Deparser with the header buffer and IPv4 checksum, payload realigner and egress skid buffers.
- Time base with the timeout sweep and a 24-bit epoch.
- Control plane with banked tables, atomic commit, context insert, delete and readout, counters
  and interrupts, and the register header `sw/pmap_regs.h`.
- IP-only, UDP and UDP-RTP profiles over IPv4 and IPv6, chosen per carrier and per flow.
  IPv4 options and IPv6 extension headers pass unchanged with their own pass reasons.

Timing is not closed at 575 MHz and the layout build has not been routed. The README lists
these and the other known issues with their figures.

### Changes

- Shared package, RAM wrapper with register-file tiling, reset synchronizer and synthesis scripts.
- Ingress, egress and time base with their unit tests.
- Interface specification, design review table and architecture notes.
- Top level, transaction model, scapy traffic generator and top-level testbench.
- Control plane and register header.
- Deparser, payload realigner, parser, classifier and parse programs.
- CRC unit with its constant generator, lanes and column helper.
- Context lookup with hashing, stash, in-flight table, learning and sweep decision.
- Decompressor unpack, decode and rebuild.
- Throughput sweep, reset tests at the top, SymbiYosys proofs with bound assertions.
- Compressor profile fit, timestamp scaling and header packing.
- Murphi models of the lookup and context pipeline.
- Context engine with forwarding and both update loops.
- Context, compressor, decompressor and CRC in the transaction model and the scoreboard.
- Whole context path connected in the top.
- Coverage target and full-build synthesis with per-unit figures.
- IPv6 extension headers passed and counted, CRC-32 checked against `zlib.crc32`.
- Bucket hash per lookup way and the 24-bit epoch.
- Insert and delete outcomes in `CTX_RESULT`.
- Top-level tests of profiles, modes, refresh, LSB widths, lengths, CRC settings, context
  operations, counters, table fill and timeouts.
- Register copies per consumer group in the lookup and context engine for 575 MHz.
- Full design synthesized in partitions and timed whole.
- Count-based refresh once the count reaches N, also after a commit that lowers N.
- Proof of the LSB round trip.
- Exact maximum length check with the UDP checksum flag in the decompression key word.
- Compiler cache and a single coverage build for the tests and mutants.
- Proof of the compressor loop against a sequential model of compression.
- Elaboration fails on an unknown constant that feeds logic.
- Timeouts counted at the timing-out visit, with a bounded invalidate wait.
- `TS_scaled` judged over 32 bits in a ten-word context state word.
- Unit layout runs to placement and routing, with port delays timed from a register's clock.
- Layout build synthesized with the module hierarchy kept.
- Netlist reset check in Icarus from unknown values.
- A compressed header cut inside its UDP checksum is dropped for its format ahead of the length
  check, and writes nothing.
- Proof of the LSB round trip split by field and width, so that it finishes.
- Failing endpoints of the whole-design synthesis grouped by unit and start register.
