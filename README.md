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
formats under CRC-3, 7, 8 and 32, random backpressure, loss bursts of up to 15 packets and a repair
on the last candidate, all checked against the transaction model at the top level. Malformed and
context-less compressed packets are dropped with their reasons and counted. Timeouts and context
operations from the control port are tested in the unit testbenches and the model but not yet at
the top level.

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
unit's worst path often starts at a port. `make pnr` runs at 1,024 contexts and a 4-entry stash (the `PMAP_LAYOUT` define) from the same
`syn/config.mk` and `syn/constraint.sdc` as `make synth`, which takes the full 16,384-context build.

The register header for software is `sw/pmap_regs.h`; `test-regs` checks it against the RTL package.

## Measured results

| Figure | Specification | Measured | Make target |
|---|---|---|---|
| Admission to first egress beat | exactly 48 enabled cycles | 48 for every packet of every top-level run, compressed, decompressed, passed and dropped, with backpressure, resets, commits and a 5,000-cycle egress stall (bound checker `pmap_top_checker` and the scoreboard) | `test` (`test-top`) |
| Compress, loop back and decompress, UDP-RTP over IPv4 | headers equal the originals | 1,600 of 1,600 frames rebuilt byte for byte on each of two seeds | `test` (`top_ctx_loopback`) |
| Same, IP-only, UDP and UDP-RTP over IPv4 and IPv6 | headers equal the originals | 672 of 672 frames rebuilt on each of two seeds | `test` (`top_ctx_kinds`) |
| Packets after random loss bursts of 1 to 15 packets | at least 99% reconstructed | 965 of 965 (100.00%, 41 bursts) and 1,001 of 1,001 (100.00%, 42 bursts) | `test` (`top_ctx_loss_bursts`) |
| Count-based refresh | on exactly the configured packet | every packet `j` after learning with `j` a multiple of `N` is an IR, and no other after the first `L`, in all six profiles | `test` (`top_ctx_refresh_count`) |
| Time-based refresh | first packet at or after `T` | refreshed at and after the interval and not one tick of `tod[31:16]` before it, across its wrap | `test` (`top_refresh_time`) |
| Throughput per port, both ports loaded, 64 to 1,518 bytes, growth 0 | 100 Gb/s | lowest 1.87 times the Ethernet packet rate and 1.43 times the bare byte rate (64 bytes: 278.8 Mpps against 148.8 and 195.3), pass-through traffic | `throughput` |
| Same, growth 64 bytes | 100 Gb/s | lowest 1.28 times the Ethernet packet rate (65 bytes: 188.0 against 147.1 Mpps); 65 and 66 bytes fall below the bare byte rate (known limit below) | `throughput` |
| Admission delay, last window beat to S0 | | mean 2.0 to 3.4 cycles, at most 5 | `throughput` |
| Proofs | | 17 SymbiYosys tasks, unbounded (abc pdr or k-induction) for the pipeline delay, egress, slot frame and credits, and the time base | `formal` |
| Coverage | 90% of lines and branches | 99.0% of lines (893 of 902) and 99.7% of branches (1,071 of 1,074), every unit at or above 90%, 22 of 22 cover points hit, 49 points excluded with reasons | `coverage` |
| Deliberate test bugs (one-line faults applied to copies) | 30 in all, half in control logic | 40 drawn (23 control). Of the first 32, 29 killed, 1 proved equivalent by eqy on every run, 2 waived as equivalent with reasons in `dv/mutants/mutants.tsv`. Of rows 33 to 40, 6 killed when run alone; rows 37 and 38 (`pmap_decompress_image`) have no completed run | `mutants` |
| Elaboration | no latch, loop, undriven or multiply driven net | clean, 75,039 generic cells before mapping | `elab` |
| Synthesis of the top before the context path was connected | 1.739 ns | 522,112 cells, 32 register-file macros, worst setup path 1.477 ns (an ingress port to `window_length_q`) | `synth` |

Per-unit synthesis before placement (`make synth-unit UNIT=<module>`, full build, slow corner), for
the units that have not changed since they were measured:

| Unit | Cells | Worst setup path (ns) | Path |
|---|---|---|---|
| `pmap_parser` | 203,795 | 1.275 | `ingress_parser_ctrl_s0` to the extract action |
| `pmap_classifier` | 23,756 | 1.067 | `parser_class_phv_s12` to the TCAM pick |
| `pmap_decompress_unpack` | 15,159 | 1.575 | `parser_class_phv_s12` to the S13 front fields |
| `pmap_realigner` | 90,648 | 1.366 | `pipe_en` to the counter event |
| `pmap_egress` | 29,810 | 1.096 | port to port |
| `pmap_timebase` | 13,786 | 5.397 | sweep pointer to itself through 128 unbuffered macro address pins |
| `pmap_ctrl` | 231,542 | 1.314 | `pipe_en` to a global counter |

## Known issues

- `test-top-ts-wide-jump` is listed as a known failure of the specification, not of the RTL, and
  has not yet been run on the shared machine. The width rule judges `TS_scaled` on its low 16 bits, so a timestamp that moves by 2^16 scaled
  units or more (a silence of about 8 s with a stride of 0 at 8 kHz) can be sent as 16 bits outside
  its interval (the traffic generator's implementation of the rule picks a `k_ts` of 16 for the
  jump of this test). The far end then fails the CRC of that packet and of every later one until a
  refresh or a dynamic change. The rule needs a check of the whole 32-bit
  distance before it may choose `k_ts` of 16 or less.

- The integrated top has not been synthesized: the synthesis figure above is of the top before the
  context path was connected, and `make synth-unit` has not been run on the reworked context engine,
  the lookup, the compressor, the CRC unit, the deparser or the rebuild as they are now. Flow
  synthesis of the context engine alone takes over an hour on the shared machine. `make pnr` and the
  netlist-level reset test have not been run.
- The context engine's update loops were reworked so that no add, compare or CRC term follows a
  select driven by a registered outcome: the decompressor decodes against all 25 states the packet
  ahead can leave and picks with an AND-OR, and the compressor forms every row before its select.
  Their only timing figures come from runs outside the make targets, not from `make synth-unit`:
  a Yosys and ABC run with buffering (decompressor recurrences 0.91 and 0.42 ns, longest
  decompressor path 1.59 ns) and a flow synthesis of a reduced build (worst compressor-loop path
  1.607 ns, but 1.789 ns into the forwarded final state from a start point not yet identified).
  The reworks grow the engine by about 57% (decompressor) and 15% (compressor) in area.
- Synthesis merges the case arms of the window span in `pmap_ctx_engine_track` that share an
  operand, so the span is selected before it is subtracted and is two adds deep. An AND-OR on the
  one-hot end selects would keep it one add deep.
- `make synth-unit` puts the time base at 5.4 ns, because the sweep address drives the 128 address
  pins of the sweep-copy macros through one unbuffered net and the pointer reads its own output. A
  copy of the pointer per way would cut the fan-out; no placed figure exists yet.
- `make synth-unit UNIT=pmap_ingress` did not finish its timing report, so ingress has no unit figure.
- The compressor and decompressor packages still define their own enums for the header kind, the
  packet type and the CRC width index with the same codes, and each builds the sequence and dynamic
  tail of the CRC image with its own function. The format entry decode and the static part of the
  image are shared in `pmap_format_pkg`.
- Frames of 65 and 66 bytes with a 64-byte growth allowance miss the bare byte rate of 100 Gb/s
  (188.0 and 188.7 Mpps against 192.3 and 189.4), the band the specification lists as a known
  limit. They meet the Ethernet packet rate. Throughput has been measured on pass-through traffic
  only. (`make throughput`)
- The test plan's planned tests (`doc/test_plan.rst`) do not exist yet, among them the
  offset-change, length-format, full-bucket and CRC-commit cases at the top, so design-review rows
  5 and 11 have no top-level test.
- The four way hashes differ only by a constant, because the specified hash is zlib's CRC-32 over
  the way number and the key, so keys that collide in one way collide in all four. The key table
  therefore behaves as a 4-way set-associative table rather than one with four independent choices.
- The longest timeout is 32,767 epochs (0.93 s in the full build), a limit of the 16-bit epoch.
- Whether a compressed header carries the UDP checksum is known only from the context, so the
  decompressor's maximum-length check, made before the context is read, can be off by those two
  bytes, and the header length is settled inside the update loop.
- The transaction model predicts timeouts only after a test has placed the sweep pointer by reading
  `EPOCH` and `SWEEP`, and leaves the timeout count unchecked until the sweep is 128 positions past
  the latest timing-out visit.
- The context-operation, readout-race, full-bucket, counter and fill tests at the top
  (`top_ctx_ops`, `top_readout_race`, `top_full_bucket`, `top_counters`, `top_fill`) are in the
  run list but have not yet completed a run against the lookup and control-plane RTL of the new
  hash, epoch and `CTX_RESULT` rules, so they are listed in `dv/known_failures.txt` until they do.
- `test-top-timeouts` (`top_timeout_bounds`, `top_timeout_race`, `top_two_timeouts`,
  `top_stash_timeout`) and `test-top-proof` (`top_epoch_wrap` in the proof build) are written
  against the 24-bit epoch, the four way hashes and the timeout count rule but have not yet been
  run on the merged RTL, so they are listed as known failures and design-review rows 3, 4, 8, 10
  and 15 still name them as planned.
- The specification does not say how long a timing-out visit waits for the maintenance slot of its
  invalidate, so the transaction model accepts a read of `GCNT_TIMEOUTS` or `IRQ_STATUS` with or
  without the timeouts whose visit lies within about 128 enabled cycles (more where invalidates
  queue). Outside that window the count is checked exactly, from a sweep placed by the reset.
- Simulation only: with random power-on values, a reset already low at time zero gives the flops no
  edge until the first clock, so the reset checks of the bound checkers start at the second edge.
- A CI run takes about 29 minutes on 8 cores, inside the half-hour aim but over ten minutes,
  mostly in the top-level build, the mutants and the coverage builds.
