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

The packet path runs end to end at the top level: ingress with the slot frame, lending and beat-credit
shaping, the six-layer parser, the classifier, the deparser with the header buffer and IPv4 checksum,
the payload realigner, the egress skid buffers with the registered global enable, the time base and
the control plane with banked tables and atomic commit. Pass-through traffic, parse and truncation
drops, reset in mid-packet and table commits under traffic are checked against the transaction model
at the top level.

The context path is built unit by unit and is not yet connected in the top. The lookup, the context
engine, the compressor, the decompressor's unpack, decode and rebuild stages, and the CRC unit
(connected for its constant generator only) each pass their own unit tests. Until they are
connected, stages S16 to S34 of the top are a register delay, and a flow that the classifier sets to
compress or decompress leaves unchanged.

| Unit | RTL | Unit test | In the top |
|---|---|---|---|
| `pmap_ingress` | yes | `test-ingress` | yes |
| `pmap_parser` | yes | `test-parser` | yes |
| `pmap_classifier` | yes | `test-classifier` | yes |
| `pmap_lookup` | yes | `test-lookup` | no |
| `pmap_ctx_engine` | yes | `test-ctx_engine` | no |
| `pmap_compress` | yes | `test-compress` | no |
| `pmap_decompress` (unpack, decode, image, rebuild) | yes | `test-decompress`, `test-decompress_image` | no |
| `pmap_crc` | yes | `test-crc` | constant generator only |
| `pmap_deparser` | yes | `test-deparser` | yes |
| `pmap_realigner` | yes | `test-realigner` | yes |
| `pmap_egress` | yes | `test-egress` | yes |
| `pmap_timebase` | yes | `test-timebase` | yes |
| `pmap_ctrl` | yes | `test-ctrl`, `test-regs` | yes |
| `pmap_ram_1r1w`, `pmap_reset_sync` | yes | `test-ram_1r1w`, `test-reset_sync` | yes |

## Build and test

The test command, which `.ci/run` calls after installing scapy:

```
make lint test elab formal mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang `-Weverything` on the full and the layout build (waivers with reasons in `rtl/pmap_lint.vlt` and the Makefile) |
| `test` | every unit test and the top-level tests on fixed seeds, with the bound checkers, random initial state and random backpressure |
| `elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `formal` | SymbiYosys proofs at small sizes |
| `model` | the Murphi models of the lookup and context pipeline (outside CI, needs the `rumur` package) |
| `synth`, `pnr` | the OpenROAD flow on ASAP7 (outside CI) |

`make pnr` runs at 1,024 contexts and a 4-entry stash (the `PMAP_LAYOUT` define) from the same
`syn/config.mk` and `syn/constraint.sdc` as `make synth`, which takes the full 16,384-context build.

The register header for software is `sw/pmap_regs.h`; `test-regs` checks it against the RTL package.

## Measured results

Every figure below was measured on the pass-through path, the only one connected in the top.

| Figure | Specification | Measured | Make target |
|---|---|---|---|
| Admission to first egress beat | exactly 48 enabled cycles | 48 for every packet of every top-level run, with backpressure, drops, resets, commits and a 5,000-cycle egress stall (bound checker `pmap_top_checker` and the scoreboard) | `test` (`test-top`) |
| Throughput per port, both ports loaded, 64 to 1,518 bytes, growth 0 | 100 Gb/s | lowest 1.87 times the Ethernet packet rate and 1.43 times the bare byte rate (64 bytes: 278.8 Mpps against 148.8 and 195.3) | `throughput` |
| Same, growth 64 bytes | 100 Gb/s | lowest 1.28 times the Ethernet packet rate (65 bytes: 188.0 against 147.1 Mpps); 65 and 66 bytes fall below the bare byte rate (known limit below) | `throughput` |
| Admission delay, last window beat to S0 | | mean 2.0 to 3.4 cycles, at most 5 | `throughput` |
| Proofs | | 17 SymbiYosys tasks, unbounded (abc pdr or k-induction) for the pipeline delay, egress, slot frame and credits, and the time base | `formal` |
| Deliberate test bugs (one-line faults applied to copies) | 30 in all, half in control logic | 30 drawn (18 control), 27 killed, 1 proved equivalent by eqy on every run, 2 waived as equivalent with reasons in `dv/mutants/mutants.tsv` | `mutants` |
| Elaboration | no latch, loop, undriven or multiply driven net | clean, 31,200 generic cells before mapping | `elab` |

Synthesis and layout (`make synth`, `make pnr`) have not been run on the integrated top, so there is
no timing figure yet. The stage budgets of the parser, classifier, deparser and realigner were
estimated by their designers with unplaced Yosys and OpenSTA runs at the slow corner (worst stage
1.21 ns against 1.739 ns).

## Known issues

- The lookup, context engine, compressor, decompressor and CRC lanes are not connected in the top.
  A flow that the classifier sets to compress or decompress leaves unchanged with its metadata, and
  none of the compression targets (context state, CRC repair, loss bursts, count-based refresh,
  timeouts at the top) is measured yet.
- The context engine's update loops do not close at 1.739 ns in an unplaced Yosys and OpenSTA
  estimate at the slow corner: 2.09 ns for the compressor (a row-select flop with a fan-out of 129)
  and 4.44 ns for the decompressor (the registered verdict, fan-out 762, and the decode adds at S24).
  The decompressor's prepare stage is also about three adds deep. This is the first attempt.
- The decompressor's CRC base term is requested at S20, before the context's UDP checksum flag is
  read at S23, so a compressed packet on a context with that flag set would get a base term over the
  wrong image and fail its CRC. The unit test feeds the correct term; the top needs a fix (a base
  lane per flag value, or a change of the CRC image) before the path is connected.
- The compressor, decompressor and context engine packages each decode the format table words
  with their own copy of the same function; they move into the shared package when the path is
  connected.
- Frames of 65 and 66 bytes with a 64-byte growth allowance miss the bare byte rate of 100 Gb/s
  (188.0 and 188.7 Mpps against 192.3 and 189.4), the band the specification lists as a known
  limit. They meet the Ethernet packet rate. (`make throughput`)
- `make synth` and `make pnr` have not been run on the integrated top: there is no timing,
  area or layout result, and the netlist-level reset test has not been run.
- The coverage target (90% of lines and branches) is not yet part of CI; it joins once every unit
  runs at the top level.
- The design-review rows marked "planned" in `doc/design_review.rst` name top-level tests of the
  context path that do not exist yet.
- The four way hashes differ only by a constant, because the specified hash is zlib's CRC-32 over
  the way number and the key, so keys that collide in one way collide in all four. The key table
  therefore behaves as a 4-way set-associative table rather than one with four independent choices.
- The longest timeout is 32,767 epochs (0.93 s in the full build), a limit of the 16-bit epoch.
- Software cannot read back which context ID a control-plane insert was given.
- A timed-out entry that a packet or insert takes over before the sweep's invalidate executes is
  never counted in `GCNT_TIMEOUTS`, because the invalidate then finds the entry replaced. The Murphi
  model counts it at the learning write; the specification and the lookup do not yet.
- Whether a compressed header carries the UDP checksum is known only from the context, so the
  decompressor's maximum-length check, made before the context is read, can be off by those two
  bytes, and the header length is settled inside the update loop.
- Simulation only: with random power-on values, a reset already low at time zero gives the flops no
  edge until the first clock, so the reset checks of the bound checkers start at the second edge.
- A CI run takes about 12 minutes on 8 cores, over the ten-minute aim, mostly in the top-level build
  and the mutants.
