# Pirongia-MAP

Pirongia-MAP is a match-action header-compression pipeline for a satellite gateway modem, written in
SystemVerilog for one 575 MHz clock on ASAP7. It takes one packet header per cycle from two 512-bit
AXI4-Stream ports, parses it with a programmable TCAM parser, classifies the flow, and releases the
packet's first egress beat exactly 48 enabled cycles after its header was admitted, with the payload
rejoined behind the header by a byte realigner. The interface, register map, formats and rules are
specified in `doc/interface.rst`.

```
 s0_axis ─┐                                                                     ┌─ m0_axis
          ├─ ingress ─ parser ─ classifier ─ lookup ─ context ─ compress ─ deparser ─ realigner ─ egress ─┤
 s1_axis ─┘   S0      S1-S12    S13-S15     S16-S19   S20-S25  decompress S35-S41   S42-S47    S48    └─ m1_axis
    │         │  slot frame,                                     CRC                   ▲
    │         │  header window,                                 S25-S34               │
    │         └─ payload beats ──────────── payload buffers (64 beats per port) ──────┘
    └─ tuser: carrier, direction, time of day          tod ─► time base and sweep
  s_axil ─► control plane: banked tables, commit, context operations, counters, interrupts ─► irq
```

## Status

The whole pipeline runs end to end at the top level. The packet path has ingress with the slot
frame, lending and beat-credit shaping, the six-layer parser, the classifier, the deparser with the
header buffer and IPv4 checksum, the payload realigner, the egress skid buffers with the registered
global enable, the time base and the control plane with banked tables and atomic commit. The context
path has the four-way lookup with its stash and in-flight writes, the context engine with forwarding
and one step of speculation in both update loops, the compressor, the decompressor's unpack, CRC
images, decode and rebuild, and the CRC lanes with their column helper and constant generator.

IP-only, UDP and UDP-RTP flows over IPv4 and IPv6 are compressed on one port, looped into the other
port and decompressed back to the original headers byte for byte, with IR, IR-DYN and compressed
formats under CRC-3, 7, 8 and 32 with polynomials written and committed, random backpressure, loss
bursts of up to 15 packets and a repair on the last candidate, all checked against the transaction
model at the top level. Modes are chosen per carrier and per flow on both ports at once. The LSB
width of each field, the loss window and the refresh in packets and in time follow the profile and
format programs. IPv4 headers with options pass with `REASON_PASS_PROFILE`, and IPv6 headers
followed by an extension header pass with `REASON_PASS_EXTENSION`, because extension chains are not
supported. Malformed and context-less compressed packets are dropped with their reasons and
counted. Context insert, delete and readout run through the control port at the top, with the
outcome of each insert and delete in `CTX_RESULT`. Each of the four lookup ways has its own CRC-32
bucket hash, and the 24-bit epoch allows timeouts up to 8,388,607 sweeps (239 s).

| Unit | RTL | Unit test | In the top |
|---|---|---|---|
| `pmap_ingress` | yes | `test-ingress` | yes |
| `pmap_parser` | yes | `test-parser` | yes |
| `pmap_classifier` | yes | `test-classifier` | yes |
| `pmap_lookup` | yes | `test-lookup` | yes |
| `pmap_ctx_engine` | yes | `test-ctx_engine` | yes |
| `pmap_compress` | yes | `test-compress` | yes |
| `pmap_decompress` (unpack, image, decode, rebuild) | yes | `test-decompress`, `test-decompress_image` | yes |
| `pmap_crc` | yes | `test-crc` | yes |
| `pmap_deparser` | yes | `test-deparser` | yes |
| `pmap_realigner` | yes | `test-realigner` | yes |
| `pmap_egress` | yes | `test-egress` | yes |
| `pmap_timebase` | yes | `test-timebase` | yes |
| `pmap_ctrl` | yes | `test-ctrl`, `test-regs` | yes |
| `pmap_ram_1r1w`, `pmap_reset_sync` | yes | `test-ram_1r1w`, `test-reset_sync` | yes |

## Build and test

The test command, which `.ci/run` calls after installing scapy:

```
make lint test elab formal mutants coverage
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang `-Weverything` on the full and the layout build (waivers with reasons in `rtl/pmap_lint.vlt` and the Makefile) |
| `test` | every unit test and the top-level tests on fixed seeds, with the bound checkers, random initial state and random backpressure |
| `elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `formal` | SymbiYosys proofs at small sizes |
| `coverage` | line and branch coverage of the RTL over every unit and top-level run, and the test plan's cover points, against 90% per unit (exclusions with reasons in `dv/coverage/exclusions.tsv`) |
| `model` | the Murphi models of the lookup and context pipeline (outside CI, needs the `rumur` package) |
| `synth`, `synth-unit UNIT=<module>`, `place-unit UNIT=<module>`, `pnr` | the OpenROAD flow on ASAP7 (outside CI) |

`make synth` runs the flow's synthesis on the full 16,384-context build with the register-file
macros, then times the netlist before placement at the slow corner and writes
`build/synth/report.txt` (cells, macros by type, worst setup path). `make synth-unit` does the same
for one unit from its own file list. Before placement only data pins are timed, and paths through
the unbuffered reset net are left out. Ports carry 30% of the period as input and output delay, so a
unit's worst path often starts at a port. `SYNTH_HIERARCHICAL=1` on either target keeps the module
hierarchy through mapping, which took the context engine under an hour where its flat mapping ran
for over three. `make pnr` runs at 1,024 contexts and a 4-entry stash (the `PMAP_LAYOUT` define)
from the same `syn/config.mk` and `syn/constraint.sdc` as `make synth`, which takes the full
16,384-context build.

The register header for software is `sw/pmap_regs.h`; `test-regs` checks it against the RTL package.

## Measured results

| Figure | Specification | Measured | Make target |
|---|---|---|---|
| Admission to first egress beat | exactly 48 enabled cycles | 48 for every packet of every top-level run, compressed, decompressed, passed and dropped, with backpressure, resets, commits and a 5,000-cycle egress stall (bound checker `pmap_top_checker` and the scoreboard) | `test` (`test-top`) |
| Compress, loop back and decompress, UDP-RTP over IPv4 | headers equal the originals | 1,600 of 1,600 frames rebuilt byte for byte on each of two seeds | `test` (`top_ctx_loopback`) |
| Same, every profile over IPv4 and IPv6, both directions, random backpressure | headers equal the originals | every frame rebuilt on two seeds, IPv4 options passed with `REASON_PASS_PROFILE`, all eleven IPv6 extension headers with `REASON_PASS_EXTENSION` | `test` (`top_ctx_kinds`, `top_profiles`) |
| Every profile, mode and CRC width on both ports at once | headers equal the originals | 1,536 of 1,536 frames per port and seed checked, every looped frame rebuilt, on two seeds | `test` (`top_mixed`) |
| Packets after random loss bursts of 1 to 15 packets | at least 99% reconstructed | 965 of 965 and 1,001 of 1,001 (UDP-RTP over IPv4); over the mix of every profile 643 of 643, 591 of 591 and 588 of 588 (100%). With a loss window of 4 the mix gives 95.0% and the test fails, so the check can fail | `test` (`top_ctx_loss_bursts`, `top_mixed_loss`) |
| Count-based refresh | on exactly the configured packet | every packet `j` after learning with `j` a multiple of `N` is an IR, and no other after the first `L`, in all six profiles | `test` (`top_ctx_refresh_count`) |
| Time-based refresh | first packet at or after `T` | 12 packets at the interval refreshed and 12 one tick of `tod[31:16]` before it not, across its wrap | `test` (`top_refresh_time`) |
| LSB widths and loss window | every width a format offers | the compressor chose every width its profile allows and none below the smallest, checked against an independent implementation of the width rule | `test` (`top_lsb_widths`) |
| CRC-32 setting against `zlib.crc32` | equal | 730 images of every length from 0 to 72 bytes at the unit; 52 compressed packets at the top recomputed with zlib, with CRC-3, 7 and 8 recomputed independently | `test` (`test-crc`, `top_crc_widths`) |
| CRC commit under compressed traffic | no false pass or fail | 131 packets on the old and 149 on the new constants, all passing on the primary decode, none lost | `test` (`top_crc_commit`) |
| Timeout after the last touch | between `T` and `T + 1` sweeps | worst 65,524 cycles (3.9993 sweeps) at `T` = 3, every probe within its bound for `T` = 1, 2 and 3; a 60 s timeout stores its expiry as specified and still hits 4 epochs later | `test` (`top_timeout_bounds`) |
| Table fill at the first `REASON_PASS_NO_ROOM` | | 53.25% of 16,416 contexts, against 53.79% (standard deviation 1.04%) for four independent choices and a 32-entry stash; the packet the model names is the block's | `test` (`top_fill`) |
| Throughput per port, both ports loaded, 64 to 1,518 bytes, growth 0 | 100 Gb/s | pass-through lowest 1.87 times the Ethernet packet rate and 1.43 times the bare byte rate (64 bytes: 278.8 Mpps against 148.8 and 195.3) | `throughput` |
| Same, compression traffic | 100 Gb/s | lowest 1.87 times the Ethernet packet rate and 1.42 times the bare byte rate (64 bytes: 277.7 Mpps), every frame compressed | `throughput` |
| Same, decompression traffic | 100 Gb/s | lowest 1.44 times the Ethernet packet rate (102 bytes: 196.3 against 136.0 Mpps) and 1.17 times the bare byte rate, judged on the compressed ingress frames, every frame rebuilt | `throughput` |
| Same, pass-through with growth 64 bytes | 100 Gb/s | lowest 1.28 times the Ethernet packet rate (65 bytes: 188.0 against 147.1 Mpps); 65 and 66 bytes fall below the bare byte rate (known limit below) | `throughput` |
| Admission delay, last window beat to S0 | | mean 2.0 to 3.4 cycles and at most 5 for pass-through and compression traffic, mean 3.05 and at most 7 for decompression traffic | `throughput` |
| Proofs | | 17 SymbiYosys tasks, unbounded (abc pdr or k-induction) for the pipeline delay, egress, slot frame and credits, and the time base | `formal` |
| Coverage | 90% of lines and branches | 99.2% of lines (892 of 899) and 99.8% of branches (1,096 of 1,098), every unit at or above 90%, 22 of 22 cover points hit, 48 points excluded with reasons | `coverage` |
| Deliberate test bugs (one-line faults applied to copies) | 30 in all, half in control logic | 51 drawn (29 in control logic), 48 killed, 1 proved equivalent by eqy on every run, 2 waived as equivalent with reasons in `dv/mutants/mutants.tsv` | `mutants` |
| Elaboration | no latch, loop, undriven or multiply driven net | clean, 77,736 generic cells before mapping | `elab` |
| Synthesis of the top before the context path was connected | 1.739 ns | 522,112 cells, 32 register-file macros, worst setup path 1.477 ns (an ingress port to `window_length_q`) | `synth` |

Per-unit synthesis before placement (`make synth-unit UNIT=<module>`, full build, slow corner) and
placement with buffering at the layout size (`make place-unit UNIT=<module>`). Ports carry 30% of
the period as input and output delay.

| Unit | Cells | Worst setup path (ns) | Path | Placed (ns) |
|---|---|---|---|---|
| `pmap_ingress` | 75,794 | 1.484 | port `s_axis_tkeep` to `window_length_q` (1.091 register to register) | not run |
| `pmap_parser` | 203,795 | 1.275 | `ingress_parser_ctrl_s0` to the extract action | |
| `pmap_classifier` | 23,756 | 1.067 | `parser_class_phv_s12` to the TCAM pick | |
| `pmap_decompress_unpack` | 15,159 | 1.575 | `parser_class_phv_s12` to the S13 front fields | not run |
| `pmap_lookup` | 216,590 (896 macros) | 28.8 | key-table write address to every macro address pin, one unbuffered net (known issue) | 2.965 port to port, 2.311 register to register (S18 overlay and match to `table_decide_context_s19`) |
| `pmap_compress`, before the extension check | 75,074 | 1.520 | port to port (1.342 register to register, `slot_next_s16` to `product_s17`) | not run |
| `pmap_decompress_rebuild` | 42,094 | 1.179 | loop result register to `addend_low_s27` | |
| `pmap_deparser` | 66,000 | 1.369 | `pipe_en` to the header buffer read enable of 16 macros (0.793 register to register) | |
| `pmap_realigner` | 90,648 | 1.366 | `pipe_en` to the counter event | |
| `pmap_egress` | 29,810 | 1.096 | port to port | |
| `pmap_timebase` | 13,786 | 1.613 | sweep pointer copy to the sweep-copy read address (1.412 register to register) | 1.364 |
| `pmap_ctrl`, before `CTX_RESULT` | 231,542 | 1.314 | `pipe_en` to a global counter | |
| `pmap_ctx_engine` (hierarchical synthesis), before the register copies | 646,397 (512 macros) | 21.2 | a slot register through an unbuffered net of 513 loads back to itself, 7 cells | not run |
| `pmap_ctx_engine_store` | 71,271 (512 macros) | 0.981 | port `pipe_en` to a macro's write enable (0.762 register to register, a read address copy through its 17 loads) | not run |
| `pmap_ctx_engine_comp` | 95,711 | 1.495 | port `prep_comp_packet_s24` to the S25 row registers (1.081 register to register, a forwarding select copy to `effective_ways_s25`) | not run |

## Known issues

- The compressor's width rule judges `TS_scaled` on its low 16 bits, so a timestamp that moves by
  2^16 scaled units or more (about 8 s of silence for an unscaled 8 kHz timestamp) can be sent as 16
  bits outside its interval, and a format without the timestamp is not checked against `TS_scaled`
  at all. The far end then fails the CRC of that packet and of every later one until a refresh, or,
  with a jump of a multiple of 2^16 and a format without the timestamp, rebuilds a wrong timestamp
  that passes the CRC. The rule needs a check of the whole 32-bit distance in the specification,
  the context engine and the model. `test-top-ts-wide-jump` shows it and fails today.
- `top_epoch_wrap` (`test-top-proof`, the proof build with its 8-bit epoch) fails. A packet learns
  into the stash where the model has timed out and freed a table location, and `GCNT_TIMEOUTS` and
  `CNT_LEARN` end one below the model. The block keeps an entry live that the model has retired
  across the epoch wrap, which is the case of design-review row 3. It is not yet diagnosed whether
  the RTL or the model departs from the specification.
- `top_full_bucket` fails. The packet placed in the slot ahead of a control delete passes with
  `REASON_PASS_NO_ROOM` in the block, as the test intends, but the model orders the delete first and
  expects the packet to learn. The slot order the model assumes for a control operation that now
  finishes at its lookup decision is the likely cause.
- `top_readout_race` fails only its stimulus requirement: no readout had packets of its context from
  both ports in the cycles right before and after it. Every readout it made returned the model's
  state.
- The integrated top has not been synthesized to a timing report. Two flat `make synth` runs were
  killed for lack of memory on the shared machine while mapping, and a hierarchical run
  (`SYNTH_HIERARCHICAL=1`) has not completed its technology mapping. The figure in the
  table is of the top before the context path was connected. `make pnr` and the netlist-level reset
  test have not been run.
- `make synth-unit UNIT=pmap_lookup` gives 28.8 ns because the key-table write address reaches the
  address pins of all 896 key-table macros through one unbuffered net behind the clear select. A
  write address per way, registered a cycle earlier, is the fix. Placed with buffering at the layout
  size (`make place-unit UNIT=pmap_lookup`), the fan-out is gone but S18 misses the period: from
  `front_item_s18` through the newest-word overlay, the key match and the profile's context fields
  to `table_decide_context_s19` takes 2.311 ns over 32 cells, and the port-to-port path from
  the `timebase_epoch` input to the `lookup_ctx_result_s19` output 2.965 ns. Part of the S18 work
  must move to S17 or S19.
- The context engine's update loops were reworked so that no add, compare or CRC term follows a
  select driven by a registered outcome, and the window span is now picked by one-hot ends. Every
  register that drove the state memory, the stash, the readout, the table reads of S22 or the
  loops' operation fields is now held in kept copies per consumer group, and the state memory and
  the stash form their write data per 8 banks with selects of their own (`doc/context_engine.rst`).
  `make synth-unit UNIT=pmap_ctx_engine_store` (512 macros) gives 0.762 ns register to register,
  where the old engine gave 21.2 ns through one slot register of 513 loads. The compressor's path
  into the forwarded final state ran through the net that also fed the data pins of all 128 banks
  and the 32 stash entries. In a flat synthesis of the full engine with the decompressor as a black
  box (`make synth-unit UNIT=pmap_ctx_engine SYNTH_BLACKBOXES=pmap_ctx_engine_decomp`, whose report
  step cannot read the black box, so the netlist was timed with OpenSTA outside the make targets)
  that path took 3.51 ns through a buffer of 137 loads. It now takes 1.065 ns, from a row-select
  copy of `pmap_ctx_engine_comp` to `final_stage`, and the macro write data arrive at 1.264 ns
  (the worst register-to-register path of that run, against 1.689 ns with the macro's setup). The
  hierarchical synthesis of the whole engine, `pmap_ctx_engine_decomp` on its own and
  `make place-unit UNIT=pmap_ctx_engine` have not been run on this RTL, because the shared machine
  had too little free memory for them. The decompressor figures (recurrences 0.91 and 0.42 ns)
  still come from runs outside the make targets.
- `pmap_ingress` (1.484 ns) and `pmap_compress` (1.520 ns) are within 15% of the period before
  placement and have not been placed. `pmap_crc` and `pmap_decompress_image` have no unit figure.
- The compressor and decompressor packages still define their own enums for the header kind, the
  packet type and the CRC width index with the same codes, and each builds the sequence and dynamic
  tail of the CRC image with its own function. The format entry decode and the static part of the
  image are shared in `pmap_format_pkg`.
- Frames of 65 and 66 bytes with a 64-byte growth allowance miss the bare byte rate of 100 Gb/s
  (188.0 and 188.7 Mpps against 192.3 and 189.4), the band the specification lists as a known
  limit. They meet the Ethernet packet rate. (`make throughput`)
- The count-based refresh fires when the packet count reaches `N`, so after a commit that lowers
  `N` below a context's count that context is refreshed by count only after the 16-bit count wraps.
- Whether a compressed header carries the UDP checksum is known only from the context, so the
  decompressor's maximum-length check, made before the context is read, can be off by those two
  bytes, and the header length is settled inside the update loop.
- The specification does not say how long a timing-out visit waits for the maintenance slot of its
  invalidate, so the transaction model accepts a read of `GCNT_TIMEOUTS` or `IRQ_STATUS` with or
  without the timeouts whose visit lies within about 128 enabled cycles (more where invalidates
  queue). Outside that window the count is checked exactly, from a sweep placed by the reset.
- `top_fill` runs in the full build only. For the layout build (1,028 contexts) an outside Monte
  Carlo gives 59.8% as the expected fill; the block has not been measured there.
- Simulation only: with random power-on values, a reset already low at time zero gives the flops no
  edge until the first clock, so the reset checks of the bound checkers start at the second edge.
- A CI run now takes longer than the half-hour aim. On the shared 8-core machine, loaded by other
  jobs, lint and test took 27 minutes, mutants 23 and coverage 23, mostly in the two top-level
  testbench builds and the 51 mutant builds.
