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
  s_fb_axis ─► feedback input FIFO ─► feedback slots at S0 ─► lookup by CID
  m_fb_axis ◄─ feedback output FIFO
```

## Status

This is release 1.0 (`CHANGELOG.md`). It has the features below and passes the test command,
with the known issues listed at the end. It does not yet meet these release criteria of the
specification (Layout and Known issues):

- Timing is not closed at 575 MHz.
- `make pnr` fails. It lays out the layout build unit by unit, and three of its sixteen units
  are routed and meet sign-off (Layout).
- The synthesized netlist has not run a top-level test. No make target simulates it with the
  top-level testbench, because the layout build's netlist has 2.3 million cells.
- The netlist reset check has not been run on the top, only on five units.
- Two top-level runs of the O mode fail with headers that pass a CRC-3 and differ from the
  original after a loss of `L` or more packets (Known issues).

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
bucket hash, and the 24-bit epoch allows timeouts up to 8,388,607 sweeps (239 s). A timeout is
counted at the sweep visit that finds it, at a fixed cycle. The compressor judges SN and `TS_scaled`
over their whole 16 and 32 bits against a 320-bit context state word, and the decompressor's
maximum length check is exact to the byte, with the UDP checksum flag held in the decompression
key word. A header whose checksum runs past the frame end is dropped as malformed ahead of that
check.

The bidirectional modes run over their own feedback channel. The block has the `s_fb_axis` and
`m_fb_axis` ports with their 64-bit element, the `pmap_feedback` unit with its 16-element input
FIFO and 32-element output FIFO, and two feedback slots in the ingress frame. The lookup decides
each element by its CID, and an element that applies is an operation of the compressor loop,
forwarded like a packet of its context. Each compressor context holds its mode (U, O or R), a 4-bit
incarnation tag taken at every learn or insert, a pending `SN`, the highest `SN` sent and an
unacknowledged count, and follows the specification's rules for ACK, NACK, STATIC-NACK and mode
changes in each mode. IR and IR-DYN carry the mode and tag inside their CRC image. Each decompressor context keeps the mode and
tag it last saw, an ACK count and an 8-bit failure count, and decides at most one element per
packet at S25 from its profile's mode and ACK interval (profile word 2). The element enters the
output FIFO at S26. The context state word is 384 bits, read in twelve words. R needs a round trip
of fewer than 16,384 packets of one flow, and each element is guaranteed one slot in 32. An ACK is
judged by its `SN` alone, so in O and R it must arrive before the highest `SN` sent has moved
`2^15` past the acknowledged packet, and after a forward `SN` step of more than `2^15` no ACK
confirms a change until the flow passes its highest `SN` sent again (specification, Compressor
feedback).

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
| `pmap_feedback` | yes | `test-feedback` | yes |
| `pmap_ram_1r1w`, `pmap_reset_sync` | yes | `test-ram_1r1w`, `test-reset_sync` | yes |

## Build and test

The test command, which `.ci/run` calls after installing ccache and scapy:

```
make lint test elab formal mutants coverage
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang `-Weverything` on the full and the layout build (waivers with reasons in `rtl/pmap_lint.vlt` and the Makefile) |
| `test` | every unit test and the top-level tests on fixed seeds, with the bound checkers, random initial state and random backpressure |
| `elab` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net, or an x constant from an out-of-range read that feeds logic rather than an unused select branch |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `formal` | SymbiYosys proofs at small sizes |
| `coverage` | line and branch coverage of the RTL over every unit and top-level run, and the test plan's cover points, against 90% per unit (exclusions with reasons in `dv/coverage/exclusions.tsv`) |
| `model` | the Murphi models of the lookup and context pipeline (outside CI, needs the `rumur` package) |
| `synth`, `synth-unit UNIT=<module>`, `place-unit UNIT=<module>`, `route-unit UNIT=<module>`, `pnr`, `pnr-<module>` | the OpenROAD flow on ASAP7 (outside CI) |
| `netlist-reset UNIT=<module>` | the layout-size netlist of a unit or of `pmap_top` in Icarus from unknown values, with every control output known in reset and after it (outside CI) |

Every testbench is built once, with line and branch coverage of the RTL and the test plan's cover
points. `dv/coverage/rtl_only.vlt` leaves the testbenches, memory models and bound checkers
uninstrumented. A passing test run keeps its coverage data in `build/coverage/data`, and a failing
run leaves none. `make coverage` merges that data and first makes every run that has none, so it also
works alone on a clean tree.

`test-top-macros` builds the top-level testbench with the register-file macro form of
`pmap_ram_1r1w` (`PMAP_ASAP7_MACROS`) and the simulation models of `dv/models`, at full size and
compiled at `-O0`, and runs `top_ctx_loopback`, `top_random` and `top_reset_ctx` on it against the
model. Every other top-level run uses the flop form.

Every build goes through one compiler cache (`build/ccache`, used when `ccache` is installed). The
generated C++ of a unit testbench and of the flop build of `tb_top` is left in Verilator's own files
rather than grouped. A file that holds testbench processes (coroutines) and no evaluation of the
design is compiled at `-O0` (`dv/common/verilated_opt.mk`), because gcc takes about four times as
long over them at `-O1` and the runs spend little time there. A mutant copy is built with the flags
of the test build, coverage included, and ccache is set to accept the precompiled header that every
build makes. A mutant therefore compiles only the files its fault changed and takes the Verilator
runtime and the rest of its unit from the cache that `make test` filled. Its first run is the first seed of the first build of its test, and a fault
that survives it runs the whole test. The four lint runs go side by side.

| Variable | Default | Use |
|---|---|---|
| `JOBS` | `nproc` | parallel test targets, top-level runs, proofs, mutants and coverage runs |
| `BUILD_JOBS` | 2 | compile jobs of one testbench build |
| `OUTPUT_GROUPS` | 0 | groups of generated C++ in a testbench build (the proof and macro builds of `tb_top` take 4) |
| `VERILATOR_OPT` | `OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2` | C++ optimization of the testbenches (the proof and macro builds of `tb_top` and the `test-decompress_image` and `test-crc` testbenches, whose runs are short, are compiled at `-O0`, and so are testbench processes everywhere) |

`.ci/run` installs ccache and scapy, runs the test command and prints its own wall time and CPU time
(user and system time of every process it started) at the end.

`make synth` synthesizes the full 16,384-context build and times it as one design. The flow's
synthesis runs once per partition: each unit instance of `pmap_top`, the top's own logic, the
lookup's front, table, stash, decision and sweep, the context engine's state store, compressor,
compressor preparation, decompressor and row decoder (`pmap_decompress_decode`, 27 instances), and
the CRC lane of the IR check and the compressor output (2 instances), and the two-stage lane of
the decompressor's base term (`pmap_crc_base_lane`). A partition's children are black boxes in its
own run, so a partition that is instantiated several times is synthesized once. OpenSTA then links the netlists with the cell and
register-file libraries, reads `syn/constraint.sdc` and times the design at the slow corner. Paths
between units are therefore timed as they are, and only the ports of `pmap_top` carry the 30% input
and output delays. Logic is not optimized across a partition boundary and constants do not
propagate into a unit, so the cell count is somewhat above that of a flat run. A partition is
synthesized again only when a file of its list changes, and the partitions inside a unit share the
unit's list. Each unit instance of the linked design is a path group of its own.
`build/synth/report.txt` gives the cells, the macros by type, the worst setup path of the design,
the ABC script of every partition, and for every unit instance its cells, its worst setup path (the
worst path ending inside it), its worst register-to-register path and its number of failing
endpoints. It also lists the failing endpoints in groups, by the unit they end in and the register
or port their worst path starts at with bit indices dropped, each group with the cells and the
largest fan-out on its worst path. Before placement only data pins are timed, and paths through the
unbuffered reset net are left out. With two partitions at a time on two threads each
(`make -j2 synth NUM_CORES=2`) on a shared, loaded machine, the partitions took 95 minutes. The
longest were the control plane (30 minutes), the engine's compressor (29) and decompressor (21) and
the CRC unit (19), and none needed more than 1.4 GiB. The link and timing then took 10 minutes and
10.5 GiB.

`make synth-unit` runs one unit alone, with 30% of the period as input and output delay on its own
ports, so a unit's worst path there often starts at a port. `SYNTH_HIERARCHICAL=1` on it keeps the
module hierarchy through mapping. `make pnr` lays out each unit at 1,024 contexts and a 4-entry
stash (the `PMAP_LAYOUT` define) from the same `syn/config.mk` and `syn/constraint.sdc` as
`make synth`, which takes the full 16,384-context build.

The register header for software is `sw/pmap_regs.h`; `test-regs` checks it against the RTL package.

## Measured results

| Figure | Specification | Measured | Make target |
|---|---|---|---|
| Admission to first egress beat | exactly 48 enabled cycles | 48 for every packet of every top-level run, compressed, decompressed, passed and dropped, with backpressure, resets, commits and a 5,000-cycle egress stall (bound checker `pmap_top_checker` and the scoreboard) | `test` (`test-top`) |
| Compress, loop back and decompress, UDP-RTP over IPv4 | headers equal the originals | 1,600 of 1,600 frames rebuilt byte for byte on each of two seeds, across a wrap of the RTP timestamp | `test` (`top_ctx_loopback`) |
| Same, every profile over IPv4 and IPv6, both directions, random backpressure | headers equal the originals | every frame rebuilt on two seeds, IPv4 options passed with `REASON_PASS_PROFILE`, all eleven IPv6 extension headers with `REASON_PASS_EXTENSION` | `test` (`top_ctx_kinds`, `top_profiles`) |
| Every profile, mode and CRC width on both ports at once | headers equal the originals | 1,536 of 1,536 frames per port and seed checked, every looped frame rebuilt, on two seeds | `test` (`top_mixed`) |
| Packets after random loss bursts of 1 to 15 packets | at least 99% reconstructed | 965 of 965 and 1,001 of 1,001 (UDP-RTP over IPv4); over the mix of every profile 643 of 643, 591 of 591 and 588 of 588 (100%). With a loss window of 4 the mix gives 95.0% and the test fails, so the check can fail | `test` (`top_ctx_loss_bursts`, `top_mixed_loss`) |
| Count-based refresh | on exactly the configured packet | every packet `j` after learning with `j` a multiple of `N` is an IR, and no other after the first `L`, in all six profiles. After a commit that sets `N` below, to or above a live context's count, every packet's kind is the model's | `test` (`top_ctx_refresh_count`, `top_refresh_commit`) |
| Time-based refresh | first packet at or after `T` | 12 packets at the interval refreshed and 12 one tick of `tod[31:16]` before it not, across its wrap | `test` (`top_refresh_time`) |
| LSB widths and loss window | every width a format offers | every width of the rule chosen under loss windows of 1 and 3 (432 of 432 frames rebuilt). After a silence of 70,000 strides `TS_scaled` leaves whole (format 15, `k_ts` 32), and jumps by multiples of 2^16 leave whole or as an IR-DYN, 344 of 344 frames rebuilt | `test` (`test-top-lsb-widths`, `test-top-ts-wide-jump`, `test-top-ts-jumps`) |
| CRC-32 setting against `zlib.crc32` | equal | 730 images of every length from 0 to 72 bytes at the unit; 52 compressed packets at the top recomputed with zlib, with CRC-3, 7 and 8 recomputed independently | `test` (`test-crc`, `top_crc_widths`) |
| CRC commit under compressed traffic | no false pass or fail | 131 packets on the old and 149 on the new constants, all passing on the primary decode, none lost | `test` (`top_crc_commit`) |
| Timeout after the last touch | between `T` and `T + 1` sweeps | worst 65,524 cycles (3.9993 sweeps) at `T` = 3, every probe within its bound for `T` = 1, 2 and 3; a 60 s timeout stores its expiry as specified and still hits 4 epochs later | `test` (`top_timeout_bounds`) |
| Timeout count after its timing-out visit | in the third enabled cycle, whatever the invalidate queue holds | exact in every enabled cycle of 12 lookup runs (7,486 to 8,857 timeouts per proof run, 211 to 783 in the layout and full runs). With the sweep on every other maintenance slot of the real frame the queue refused 1,021 and 524 invalidates, and 296 and 294 timeouts were counted while it was full | `test` (`test-lookup`) |
| Invalidate from the queue to its decision | at most 276 enabled cycles | at most 255 of the 256 enabled cycles allowed in the queue, with the queue held full on the real frame, in 9 of 9 time base runs. The checker's limit held in every lookup run | `test` (`test-timebase`, `test-lookup`) |
| Table fill at the first `REASON_PASS_NO_ROOM` | | 53.25% of 16,416 contexts, against 53.79% (standard deviation 1.04%) for four independent choices and a 32-entry stash; the packet the model names is the block's | `test` (`top_fill`) |
| Throughput per port, both ports loaded, 64 to 1,518 bytes, growth 0 | 100 Gb/s | pass-through lowest 1.87 times the Ethernet packet rate and 1.43 times the bare byte rate (64 bytes: 278.8 Mpps against 148.8 and 195.3) | `throughput` |
| Same, compression traffic | 100 Gb/s | lowest 1.87 times the Ethernet packet rate and 1.42 times the bare byte rate (64 bytes: 277.7 Mpps), every frame compressed | `throughput` |
| Same, decompression traffic | 100 Gb/s | lowest 1.44 times the Ethernet packet rate (102 bytes: 196.3 against 136.0 Mpps) and 1.17 times the bare byte rate, judged on the compressed ingress frames, every frame rebuilt | `throughput` |
| Same, pass-through with growth 64 bytes | 100 Gb/s | lowest 1.28 times the Ethernet packet rate (65 bytes: 188.0 against 147.1 Mpps); 65 and 66 bytes fall below the bare byte rate (known limit below) | `throughput` |
| Admission delay, last window beat to S0 | | mean 2.0 to 3.4 cycles and at most 5 for pass-through and compression traffic, mean 3.05 and at most 7 for decompression traffic | `throughput` |
| Feedback elements beside saturated 64-byte traffic on both ports | one slot in 32 for elements | 1.99 elements per 64 enabled cycles, offered one in 32 cycles or back to back, with each port keeping 30.01 headers per 64 cycles (31.00 and 30.98 without elements). Elements alone enter at 31.45 per 64 cycles, because the ingress takes at most one element every two cycles | `test` (`top_fb_rate`) |
| Feedback input held full | `s_fb_axis_tready` low at 16 held | 16 held with the pipeline frozen, `tready` high again 3 cycles after the first enabled cycle; every accepted element counted once, as received or reserved, and then applied or ignored | `test` (`top_fb_in_full`, every `top_fb_*` run) |
| Feedback output stalled | every packet at 48 cycles | `m_fb_axis_tready` low for thousands of cycles while the decompressor offers elements: every packet at 48 cycles, every frame rebuilt, and each element sent or dropped and counted as the model gives it | `test` (`top_fb_out_stall`) |
| O loopback, bursts of 1 to 15 lost packets on the compressed path, every profile, elements delayed 16 to 3,000 cycles and 5% lost | at least 99% of the following packets rebuilt | 3,551 of 3,551 and 3,471 of 3,471 (100%), no header that passes its CRC different from its original, 1,088 and 1,059 ACKs sent, 14 mode changes per seed | `test` (`top_modes_loss_o`) |
| R with the feedback path cut for 16,984 packets of one flow, then a burst of 150 | no wrong header | no compressed format after the 16,384th unacknowledged packet, 300 of 300 packets after the burst rebuilt | `test` (`top_modes_r_cut`) |
| Elements and packets of one context on back-to-back cycles from both ports, elements for an empty location, a decompression entry, stash indices and reserved codes | sequential semantics | block and model equal on every packet, element and counter, two seeds | `test` (`top_modes_meet`) |
| Throughput with a feedback element offered in every cycle, both ports loaded, 64 to 256 bytes and every 16 bytes to 1,518 | 100 Gb/s | lowest 1.811 times the Ethernet packet rate with growth 0 (1.870 without elements), 1.222 with growth 64 (1.282), 1.813 for compression and 1.475 for decompression traffic. With growth 64 port 1 is admitted in 20 of every 64 cycles at 65 to 70 bytes (179.7 Mpps), below the bare byte rate up to 69 bytes (Known issues) | `top_throughput` with `+feedback_load +span=1260`, and with `+span=1260` alone for the figures in parentheses |
| Proofs | | 48 SymbiYosys tasks in a clean-clone CI run on 8 cores, 47 passing: unbounded (abc pdr or k-induction) for the pipeline delay, egress, slot frame and credits with feedback elements, the time base and the LSB round trip; bounded to depth 13 for the context engine, where nothing is compressed from the none state (180 s); the compressor loop and the LSB round trip below. The decompressor loop against a sequential reference runs to depth 14 in the narrow proof configuration and times out at 300 s (known issue) | `formal` |
| LSB round trip, every width, offset, window and reference in the range | every accepted value decodes back | proved complete in 23 tasks by field and timestamp width (k-induction, depth 1, and 6 for the join of the two fits), 7 to 47 s each in the clean-clone CI run (`sn_rule` the longest); 5 of 5 covers reached in 13 s. Copies with one-line faults fail: the compressor's SN offset one too high (`join`), the decoder's select compare made strict (`sn_trip`) and the SN fit one bit wider (`sn_rule`) | `formal` (`lsb_roundtrip`) |
| Compressor loop against a sequential model of compression, feedback elements among the operations | equal | At depth 10 (two operations back to back), with the highest `SN` sent kept apart from the range, IP-only and UDP flows pass in 165 s with yices and UDP-RTP flows in 1,083 s with bitwuzla, both on a loaded machine; yices did not finish step 9 of the UDP-RTP task within 1,800 s on an earlier RTL. The three covers (a compressed packet right behind one of its own context, a readout of a full context, an element applied on a context of known tag) are reached in 97 s. A copy that ignores the same-context result at S25 failed at depth 10, and with UDP-RTP flows at step 9 (138 s with the model build), on an earlier RTL | `formal` (`ctx_engine_comp_forward`) |
| Coverage | 90% of lines and branches | 99.3% of lines (1,077 of 1,085) and 99.8% of branches (1,314 of 1,316) in the clean-clone CI run, every unit at or above 90% (`pmap_feedback` 100% of both), 43 of 43 cover points hit, 48 points excluded with reasons | `coverage` |
| Deliberate test bugs (one-line faults applied to copies) | 30 in all, half in control logic | 78 rows in the table: 74 killed in the clean-clone CI run, 2 proved equivalent on every run (by eqy, or by identical elaborated netlists), 2 waived as equivalent with reasons in `dv/mutants/mutants.tsv`. Two drawn rows left the table, one whose line went with the 16-bit timestamp fit, and one (an out-of-range copy loop in the compressor's pick) that slang refuses to build | `mutants` |
| Elaboration | no latch, loop, undriven or multiply driven net | clean, 92,849 generic cells before mapping, 12,610 flops | `elab` |
| Units changed for the feedback channel, synthesized alone before placement, slow corner | 1.739 ns | `pmap_feedback` 12,932 cells (2,309 sequential), 0.499 ns register to register. `pmap_ingress` 78,650 cells, 1.058 ns register to register and 1.483 ns from the port `s_axis_tkeep[25]` (1.091 and 1.484 ns before the feedback slots, on the same path). `pmap_lookup` 239,357 cells (33,796 sequential, 896 `fakeregfile_128x64`), worst path 2.457 ns from the key-table read address copy `u_table.read_bucket_q` through its unbuffered inverter of 57 loads, and 1.769 ns from the S19 decision into `u_table.write_word_q` | `synth-unit UNIT=<module>` |
| Units changed for the mode and tag of IR and IR-DYN, synthesized alone before placement, slow corner | 1.739 ns | `pmap_compress` 75,926 cells (75,328 before), worst path 1.612 ns (1.604 before) from the port `class_lookup_ctrl_s15` to `compress_lookup_fit_s15`, and 1.391 ns (1.380 before) from the port `ctx_compress_result_s25` (format index) to the S26 image request. `pmap_decompress_image` 9,857 cells (9,509 before), worst path 1.286 ns on the IR verdict as before, and 0.835 ns (0.851 before) from the port `lookup_decomp_result_s20` to the S21 base request | `synth-unit UNIT=<module>` |
| Full design synthesized and timed whole before placement, slow corner | 1.739 ns | 2,493,337 cells (290,822 sequential), 1,792 `fakeregfile_128x64` and 32 `fakeregfile_64x64` macros, on the RTL with the 352-bit state word and the registered S20 decision but before the feedback rules of the context engine. Worst setup path 1.950 ns through the unbuffered inverter of 57 loads on the key-table write address, and 12,731 failing endpoints in two units, 12,544 of them behind the two unbuffered address nets (tables below). 1 h 47 min on two partitions at a time with one thread each, beside other work, and 11.0 GB at the link | `synth` |
| Context engine parts with the feedback rules, synthesized alone before placement, slow corner | 1.739 ns | compressor part 134,617 cells, 1.301 ns register to register (1.706 ns from the input `prep_comp_packet_s24` with its 30% input delay). Decompressor part 372,176 cells, 1.653 ns register to register from the S25 row of the packet ahead to `decoded_s25`, the S24 decode path, and 2.172 ns from the input `engine_decomp_fields_s25` to the outputs `decomp_engine_feedback_s25` and `decomp_engine_final_s25`, a path that runs between two 30% budgets of the unit's own ports and is registered by the engine around it | `synth-unit UNIT=pmap_ctx_engine_comp`, `UNIT=pmap_ctx_engine_decomp` |
| Control outputs in and after reset, netlist started from unknown values in Icarus | every control output known after reset | known in the last six cycles of reset and 64 cycles after it for the time base (synthesized and routed), the lookup, the ingress, the egress and the control plane at the layout size (Netlist reset check below). The top has not been run | `netlist-reset UNIT=<module>` |

Per unit, the worst setup path ending inside each instance of `pmap_top` and the worst
register-to-register path among them come from `make synth` (full build, the whole design timed
before placement at the slow corner, with no delay budgets between units). The cells of the CRC
unit include its three lanes and those of the context engine its 27 row decoders. The placed figure
is from `make place-unit UNIT=<module>` (layout size, placed with buffering, 30% of the period on
the unit's own ports).

| Instance | Cells | Worst setup path (ns) | Register to register (ns) | Failing endpoints | Start and end of the worst path | Placed (ns) |
|---|---|---|---|---|---|---|
| `u_ctrl` | 244,520 | 1.325 | 1.325 | 0 | `u_egress/egress_pipe_en[0]` to `u_ctrl/u_counters.global_count_q[63]`, 20 cells through a net of 54 loads | |
| `u_timebase` | 15,431 (128 macros) | 1.362 | 1.362 | 0 | `u_timebase/write_clear_done_q[2]` to `u_timebase/g_copy_way[1].u_copy_ram.g_macro.g_bank[0].g_column[0].g_128x64.u_regfile`, 5 cells through a net of 32 loads | 1.364 |
| `u_ingress` | 78,650 | 1.483 | 1.313 | 0 | `s0_axis_tkeep[25]` to `u_ingress/window_length_q[5]`, 20 cells | 2.696 register to register, placed without timing (957 ps past) |
| `u_parser` | 203,795 | 0.896 | 0.896 | 0 | `u_ingress/ingress_hdrbuf_wr_data[12]` to `u_parser/g_layer[0].u_layer.select_extract_action[0]`, 16 cells | |
| `u_classifier` | 23,756 | 0.647 | 0.647 | 0 | `u_parser/g_layer[5].u_layer.out_phv[827]` to `u_classifier/match_pick_vector_s13[1]`, 10 cells | |
| `u_decompress_unpack` | 15,228 | 1.201 | 1.201 | 0 | `u_parser/g_layer[5].u_layer.out_phv[83]` to `u_decompress_unpack/front_s13[45]`, 24 cells | |
| `u_decompress_image` | 9,509 | 0.618 | 0.618 | 0 | `u_egress/egress_pipe_en[0]` to `u_decompress_image/ir_valid_s16`, 8 cells through a net of 54 loads | |
| `u_lookup` | 269,313 (896 macros) | 1.950 | 1.950 | 12,727 | `u_lookup/u_table/write_bucket_q[144]` to `u_lookup/u_table/g_way[3].u_ram.g_macro.g_bank[0].g_column[0].g_128x64.u_regfile`, 1 cell through a net of 57 loads | 1.749 register to register (stash entry copy through the S19 decision into `lookup_decomp_result_s20`); port paths 144 ps past their budget (known issue) |
| `u_ctx_engine` | 703,303 (768 macros) | 1.754 | 1.754 | 4 | `u_ctx_engine/forward_copy_s24[9]` to `u_ctx_engine/u_decomp/decoded_s25[660]`, 38 cells | state store 0.946 register to register (0.793 ns of slack); compressor part 1.825 (86 ps past the period); decompressor part 2.613 (874 ps past) |
| `u_compress` | 75,328 | 1.510 | 1.510 | 0 | `u_ctx_engine/u_comp/u_effective_pick.select_copy_n[3]` to `u_compress/u_pack.compress_crc_out_request_s26[220]`, 34 cells | not run |
| `u_decompress_rebuild` | 42,094 | 1.300 | 1.300 | 0 | `u_ctx_engine/u_decomp/decoded_s25[1054]` to `u_decompress_rebuild/u_result_register.out_data[1409]`, 29 cells through a net of 12 loads | |
| `u_crc` | 610,369 | 0.930 | 0.930 | 0 | `u_crc/u_constgen.g_width[3].polynomial_q[31]` to `u_crc/u_constgen.constgen_lane_constants[14779]`, 17 cells | |
| `u_deparser` | 65,450 (16 macros) | 0.935 | 0.935 | 0 | `u_action_select.valid_q[8]` to `u_deparser/expected_base_s35[14]`, 20 cells | |
| `u_realigner` | 90,619 (16 macros) | 1.114 | 1.114 | 0 | `u_realigner/g_port[1].u_port.present_count_q[2]` to `u_realigner/g_port[1].u_port.next_byte_q[7]`, 16 cells through a net of 15 loads | |
| `u_egress` | 29,810 | 0.854 | 0.821 | 0 | `m1_axis_tready` to `u_egress/g_port[1].skid_entry[3][512]`, 7 cells | |
| `u_action_select` (pipe delay) | 18 | 0.450 | 0.450 | 0 | `u_egress/egress_pipe_en[0]` to `u_action_select.valid_q[1]`, 5 cells through a net of 54 loads | |
| `u_feedback` | 12,932 | 0.894 | 0.656 | 0 | `s_fb_axis_tdata[20]` to `u_feedback/in_entry[7][27]`, 8 cells | |

The failing endpoints fall into four groups by the register their worst path starts at and the unit
it ends in. With the lookup's decision registered at S20, no failing path crosses from the lookup
into the image or the engine any more. A net of tens of loads with no buffer is one that placement
buffers (`repair_design`). ABC splits the nets between the cells it maps into buffer trees of at
most 10 loads, but not a net that leaves its logic for the pins of many macros. A path whose largest
fan-out is 10 therefore has its delay in its cells.

| Start | End | Failing endpoints | Worst path (ns) | Cells | Largest fan-out | Cause |
|---|---|---|---|---|---|---|
| `u_lookup/u_table/write_bucket_q` | `u_lookup`, key-table macro write addresses | 6,272 | 1.950 | 1 | 57 | unbuffered net: one inverter drives the address pins of 56 macros |
| `u_lookup/u_table/read_bucket_q` | `u_lookup`, key-table macro read addresses | 6,272 | 1.946 | 1 | 56 | unbuffered net, as above |
| `u_lookup/inflight_data` | `u_lookup`, `u_table/newest_write` | 183 | 1.859 | 39 | 10 | logic depth: in-flight compare and S19 decision in `u_decide` |
| `u_ctx_engine/forward_copy_s24` | `u_ctx_engine`, `u_decomp/decoded_s25` | 4 | 1.754 | 38 | 10 | logic depth: the decompressor's S24 decode |

The placed lookup buffers the two address nets, and its worst register-to-register path there is
the S19 decision, 10 ps late, which the in-flight compare also feeds. The
decompressor's S24 decode misses by 15 ps here and meets the period alone
(`make synth-unit UNIT=pmap_ctx_engine_decomp`, 1.653 ns).

The CRC lanes take only the 50 constant rows per bank that the constant store holds and select
among them. Before that change every lane took 32 rows for each width and bank and selected one set
of eight. The cell counts of the two partitions come from yosys `stat` in the same `make synth` run.

| Partition | Cells | Sequential cells |
|---|---|---|
| `pmap_crc_lane`, each of the three lanes | 70,854 | 942 |
| `pmap_crc` (constant generator and column helper, without the three lane black boxes) | 398,884 | 63,918 |
| `u_crc` in all | 611,446 | 66,744 |
| `u_crc` before, full run of `make synth` | 1,316,847 | not measured |

## Layout

`make pnr` lays out the layout build (`PMAP_LAYOUT`, 1,024 contexts as 4 ways of 256 buckets and a
4-entry stash) unit by unit. The layout build has 2.3 million cells, far past the 40,000 at which
the specification allows a block to be laid out in units, and well past what 24 GB can place or
route whole. Each of the sixteen unit instances of `pmap_top` is its own OpenROAD flow run at the
layout size, from the same `syn/config.mk` and `syn/constraint.sdc` as `make synth`, through
detailed routing and the final report. A unit's own ports carry 30% of the period as maximum input
and output delay and the constraint's separate minimum delays. The port delays count from the
clock at one of the unit's own registers, because the registers on the far side of a port sit on
the same clock tree. A unit's `rst_n` keeps the input delay of its other ports, because at the top
it is driven by the reset synchronizer's register. The top's own logic (the reset synchronizer,
the action select's delay and its select of the deparser's inputs) is not laid out alone, and its
paths are timed in `make synth` only.

The units run smallest first, `PNR_JOBS` at a time (1 by default) with `NUM_CORES` threads each
(3 by default). Detailed routing of one unit took 4.3 GB (the decompressor image) to more than
14 GB (the deparser), so on 24 GB a second job at once can lose a routing run to the kernel's
out-of-memory kill. Every unit is taken as far as it goes, and `syn/pnr_summary.py` then writes
`build/pnr/report.txt`, one line per unit with the stage it reached and its figures, and fails
unless every unit meets sign-off: every net routed, no DRC or antenna violation, and no negative
setup, hold, recovery or removal slack at either corner. `make pnr-<module>` runs one unit in
`build/pnr/<module>`. The flow keeps each step's results, so a second run goes on from the last
finished step of each unit.

A unit with wide ports is sized by its pins rather than its cells. `DIE_SIDE=<microns>` gives it a
square die with a 2 µm core margin in place of the 40% utilization rule, and its pins are then
placed on every routing track of M4 and M5 (0.048 µm). The side must therefore be at least
0.012 µm per pin. `make pnr` sets it for these units:

| Unit | Pins | Die side (µm) |
|---|---|---|
| `pmap_decompress_image` | 3,148 | 55 |
| `pmap_decompress_unpack` | 5,548 | 72 |
| `pmap_compress` | 13,383 | 180 |
| `pmap_classifier` | 19,718 | 244 |
| `pmap_ingress` | 22,903 | 280 |
| `pmap_ctx_engine` | 20,720 | 500 |
| `pmap_ctrl` | 47,728 | 580 |

Macros keep a halo of 2 µm. `make route-unit UNIT=<module>` runs one unit the same way without
the sign-off check, and `make place-unit UNIT=<module>` stops after placement and `repair_design`,
before the clock tree is built, so its timing uses an ideal clock and placement parasitics.

Every run ends with `syn/layout_figures.py`, which reads the flow's reports into `report.txt` in the
run's work area and fails on a missing section or an unparsed line. For a routed design it also
reads the router's DRC report and an antenna check of the final database. Recovery and removal
time the release of the asynchronous reset at each flop's clear pin through the buffer tree that
placement and clock tree synthesis build. Before placement (`make synth`, `synth-unit`) the reset
net is not buffered, so recovery and removal are not timed there. Utilization is the area of the
standard cells and macros over the core area. Power is the flow's estimate with its default
switching activity.

### Units laid out

The units below were run with `make pnr-<module> NUM_CORES=2`, up to twelve at once beside other
work on the 8-core machine, on the RTL of this release. Setup slack is the worst at the slow corner
(WC) and hold slack the worst at the fast corner (BC), on all paths, port paths included, with a
propagated clock and the routed parasitics. Each passing unit has every net routed, no DRC or
antenna violation and no failing endpoint in any check at either corner.

| Unit | Cells (macros) | Die (µm) | Utilization | Setup WC (ns) | Hold BC (ns) | Recovery WC (ns) | Removal BC (ns) | Register to register WC (ns) | Power WC (mW) | Sign-off |
|---|---|---|---|---|---|---|---|---|---|---|
| `pmap_feedback` | 13,135 | 68.0 | 41.2% | 0.394 | 0.032 | 1.087 | 0.016 | 0.877 | 7.077 | pass |
| `pmap_timebase` | 15,625 (8 `fakeregfile_128x64`) | 101.5 | 42.4% | 0.455 | 0.002 | 1.004 | 0.023 | 0.904 | 33.937 | pass |
| `pmap_decompress_image` | 11,842 | 55.0 | 67.1% | 0.350 | 0.023 | 1.164 | 0.013 | 1.300 | 3.421 | pass |

The worst setup paths are port paths: the feedback's from `out_head_q` to the output
`m_fb_axis_tdata`, the time base's from `pipe_en` to `timebase_lookup_invalidate_ready`, and the
image's from the input `crc_decompress_ir_result_s19` to `decomp_lookup_ir_fail_s19`. Detailed
routing took 53 minutes for the feedback, 1 h 32 min for the image and 2 h 37 min for the time base,
at 4.3 to 6.0 GB.

No other unit has finished. Six were stopped in detailed routing by the kernel's out-of-memory
kill, because several routing runs shared the 24 GB. Each had met setup and hold at both corners
after clock tree synthesis and again after global routing, where the flow's `repair_timing` found
no violation:

| Unit | Stage reached | Timing after global routing | Detailed routing when stopped |
|---|---|---|---|
| `pmap_decompress_unpack` | detailed routing | setup and hold met | 46 min, 5.6 GB, 4,654 violations after the first pass |
| `pmap_egress` | detailed routing | setup and hold met | 1 h 26 min, 9.9 GB, 5,163 violations after the first pass |
| `pmap_decompress_rebuild` | detailed routing | setup and hold met | 59 min, 10.3 GB, in the first pass |
| `pmap_compress` | detailed routing | setup and hold met (0.448 ns of slack) | 64 min, 13.3 GB, in the first pass |
| `pmap_realigner` | detailed routing | setup and hold met, 4,833 hold buffers at the macro write data | 61 min, 10.1 GB, in the first pass |
| `pmap_deparser` | detailed routing | setup and hold met, 5,165 hold buffers at the macro write data | 71 min, 14.5 GB, in the first pass |

The classifier, on its die of 244 µm, missed setup by 111 ps on 14 endpoints after clock tree
synthesis and by 188 ps on 16 endpoints after global routing, into its S13 pick
(`match_pick_vector_s13`), and was stopped at the start of detailed routing for time. The ingress and the lookup were stopped in global placement for time, and the parser, the control
plane, the CRC unit and the context engine were not started. The context engine's first run was
stopped in synthesis after two hours, still in ABC.

### Units placed alone before

These figures come from `make place-unit` and `make route-unit` runs on earlier RTL, before the
layout was taken unit by unit, and were not run again. They are the best figures of the units
that `make pnr` has not yet taken through routing. The context engine was then placed in its
parts, each with 30% of the period on the part's own ports.

| Unit | Make target | Stage | Cells | Setup slack WC (ns) | Hold slack BC (ns) | Period met |
|---|---|---|---|---|---|---|
| `pmap_compress` | `place-unit UNIT=pmap_compress DIE_SIDE=180` | placed | 79,130 | 0.063 | 0.036 | yes |
| `pmap_lookup` | `place-unit UNIT=pmap_lookup` | placed | 133,379 (56 `fakeregfile_128x64`) | -0.144 | 0.013 | no |
| `pmap_ctx_engine_comp` | `place-unit UNIT=pmap_ctx_engine_comp` | placed | 151,330 | -0.419 | 0.038 | no |
| `pmap_ctx_engine_decomp` | `place-unit UNIT=pmap_ctx_engine_decomp REMOVE_ABC_BUFFERS=1` | placed | 451,670 | -1.655 | 0.038 | no |
| `pmap_ingress` | `place-unit UNIT=pmap_ingress DIE_SIDE=280 GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0` | placed | 116,325 | -1.363 | met | no |
| `pmap_ctx_engine_store` | `place-unit UNIT=pmap_ctx_engine_store` | placed | 21,078 (48 `fakeregfile_128x64`) | 0.410 | 0.015 | yes |
| `pmap_egress` | `place-unit UNIT=pmap_egress` | placed | 32,262 | 0.440 | 0.043 | yes |

The lookup misses by 10 ps register to register, from the stash entry copy `u_stash.write` through
the S19 decision into `lookup_decomp_result_s20`, and by 144 ps on port paths from `pipe_en`. The
engine's compressor part misses by 54 ps register to register, from the kept select copy
`u_forward_pick.select_copy_n` to `effective_ways_s25`, and by 419 ps from the input
`engine_comp_final`. The decompressor part misses by 874 ps register to register, from
`decoded_s25` of the packet ahead back into the S24 pick (`pick_s24`), and by 1,655 ps on the port
path from `engine_decomp_fields_s25` to `decomp_engine_final_s25`, which runs between the budgets
of two of its own ports and is internal to the engine that `make pnr` lays out whole. The ingress
misses by 957 ps register to register on a placement made without timing on a die sized by its
pins. The CRC lane alone has 58,979 pins, nearly all of them its 58,356-bit constant input, and
is laid out only inside the CRC unit.

### Netlist reset check

`make netlist-reset UNIT=<module>` simulates the synthesized netlist of a unit in Icarus with the
platform's `*RVT*.v` and `empty.v` cell models and the register-file models of `dv/models`, so
every flop and every memory word starts unknown. The netlist is the flow's `1_2_yosys.v` of the
layout build in the unit's `place-unit` work area, or in a work area of its own for `pmap_top`.
The target runs the flow's synthesis step alone when that netlist is missing or older than its
sources. `NETLIST=<file>` checks another netlist of the same module, such as a routed `6_final.v`
or a partition netlist of `make synth`.

The testbench (`dv/netlist/tb_netlist_reset.sv`) lowers `rst_n` just after time zero, holds it
for eight cycles, releases it and runs 64 more cycles. Inputs whose names end in `ready`,
`pipe_en` or `init_done` are held high and all other inputs low, so no transfer is offered. Every
output of a checked module is listed in `dv/netlist/control_outputs.txt` as control, as data, or
as a packed struct whose leading valid bit is control. A control output must be 0 or 1 in the
last six cycles of reset and in every cycle after it. The run fails with the names of the unknown
control outputs, and it also fails on an output missing from the list, a listed port missing from
the netlist, a missing netlist or a compile error. Data outputs are not checked.

| Module | Netlist | Cells (macros) | Control outputs | Result | Icarus time and memory |
|---|---|---|---|---|---|
| `pmap_timebase` | layout build, synthesis of `netlist-reset` | 12,266 (8) | 8 | pass | 5 s, 0.14 GB |
| `pmap_timebase` | layout build, routed (`6_final.v` of `route-unit`) | 14,262 (8) | 8 | pass | 4 s, 0.15 GB |
| `pmap_lookup` | layout build, synthesis of `netlist-reset` | 102,297 (56) | 9 | pass | 42 s, 1.2 GB |
| `pmap_ingress` | layout build, synthesis of `netlist-reset` | 75,794 | 7 | pass | 99 s, 0.8 GB |
| `pmap_egress` | layout build, synthesis of `netlist-reset` | 29,810 | 3 | pass | 13 s, 0.3 GB |
| `pmap_ctrl` | layout build, synthesis of `netlist-reset` | 229,065 | 15 | pass | 308 s, 3.1 GB |
| `pmap_ctrl` | full build, partition of `make synth` | 236,409 | 15 | pass | 191 s, 3.1 GB |

Cells are the standard cells and macros of the netlist, without tap and filler cells. The check
can fail. A copy of the time base netlist whose `init_done_q` flop has its reset pin tied high
fails in the third cycle of reset on `timebase_init_done`, `timebase_stash_visit_valid`,
`timebase_lookup_invalidate_ready` and `timebase_lookup_clear_valid`, and after reset on
`timebase_sweep_ptr`, `timebase_lookup_visit_valid` and `timebase_epoch`. A copy of the control
plane netlist with the reset of `ctrl_bank_active` tied high fails on that output. A lost reset is
not seen when the flop takes a known value from idle inputs within the first cycles of reset, as
in a copy of the control plane without the reset of `commit_state_q[0]`, which passes.

## Known issues

- Two of the sixteen runs of `make test-top-modes` fail and are listed in
  `dv/known_failures.txt`: `top_modes_o_nack:1` and `top_modes_o_repair:1` (O, `L` of 4, bursts of
  `L + 2` to 15 packets, the first NACK of each failure run lost, and in the second the IR-DYNs
  after each burst lost as well). In both, a loss of `L` or more packets of a flow hides a dynamic
  or offset change, and the first compressed packet after it, in a CRC-3 format, passes on one of
  its four candidates against the old context. Its header is rebuilt with the old TOS or offsets,
  and the packets after it, decoded against its wrong `SN`, pass as well until an IR-DYN restores
  the context. In `top_modes_o_repair:1` the rule that loses the IR-DYNs after a burst also takes
  the `L` IR-DYNs of a later change when the burst drew none. The requirement asks for a header
  equal to the original only where the context was intact, which such a loss does not leave, but
  both tests count every such header as wrong. The R runs and the other O runs pass, with each
  compressed frame looped back to the far end ahead of the frames not yet sent on its port, so
  elements reach the compressor while the flow is still being compressed.
- A new context whose IRs are all lost while the far end still holds the CID's previous occupant
  hears only elements with the old tag, which it ignores, so it stays in U until its count or time
  refresh gets an IR through (`doc/interface.rst`, "Incarnation tag"). `top_modes_r_reuse` runs with
  a count refresh of 32 for this reason.
- The decompressor forwarding proof's reference follows the new state fields and elements, but only
  its bound SVA form (`test-formal-sva`) has been run with them. The compressor forwarding proof
  takes elements, and its depth does not reach the R limit of 16,384 packets, which only the
  engine's unit bench and `top_modes_r_cut` reach.
- The ingress takes at most one feedback element every two cycles, because an element is judged
  waiting from its second cycle at the head of the input FIFO. Elements alone therefore enter at
  31.45 per 64 cycles in `top_fb_rate`, and the guaranteed rate of one slot in 32 is met.
- The top-level feedback tests keep control-plane context operations and elements apart, because
  the testbench assumes the operation goes first when both wait. An element meets a packet of its
  own context on the next cycle only one to three times per port and seed in `top_fb_back_to_back`,
  and an element with no packet behind it is placed in S0 only within wide bounds.
- The narrow proof configuration folds registers held constant after elaboration (`opt_dff`). That
  this changes no checked behaviour is argued in `doc/context_engine.rst`, not proved. Its CRC-3
  columns are zero past the first two bytes of the image end, so the residue, stride, payload type
  and UDP checksum reach the data compares of the proof but not its CRC.
- The forwarding proof of the context engine's decompressor loop (`formal ctx_engine_forward:bmc`)
  does not finish within its 300 s limit. It runs in the narrow proof configuration
  (`PMAP_PROOF_NARROW`, `doc/context_engine.rst`): SN, DTS, DID and the IP ID of 4 bits,
  `TS_scaled` of 8, CRC-3 over those fields and the first two bytes of the image end, and
  registers held constant by that configuration folded after elaboration, with bitwuzla. There the
  model has about 11,500 cells (16,693 before the folding), its build takes about 2 minutes on a
  loaded machine, and steps 0 to 9 pass in about 2 minutes, where step 9 did not finish in the
  full-width configuration. Step 10, the first to judge an operation with two same-context
  operations ahead, did not finish within 23 minutes run alone on a loaded machine, and depth 14
  is needed to judge every path. With yices step 9 did not finish within 3 minutes, nor with abc
  bmc3 within 6. Two more forms did not pass step 10 either: fields of 3 and 6 bits with one byte
  of the image end (5 minutes), and CRC-3 columns fixed to those of the polynomial x^3 + x + 1 (3
  minutes). With every candidate passing (no CRC) steps 9 and 10 pass in 16 and 47 s and step 11
  did not finish within 3 minutes, so the cost lies in chaining the speculative rows over several
  operations rather than in the CRC alone. The same property passes as bound assertions in
  `test-formal-sva`. Copies with a planted fault fail the narrow proof: the S25 speculation choice
  taking the primary-pass row of the packet ahead whatever its verdict fails at step 9 (137 s with
  the model build), and the same-context bit ignored in that choice at step 9 (106 s). The stash
  flag left out of the forwarding compare, so that the stash entry aliases table location 0, fails
  at step 10 (a readout, 492 s). The forwarding priority inverted so that the oldest of S26 to S28
  wins, which needs two same-context writers ahead of the reader and so step 11 at the earliest,
  was not found within 1,200 s, whose last 19 minutes went to step 10.
- Timing is not closed at 575 MHz. `make synth` times the full design whole before placement at
  1.950 ns, with 12,731 failing endpoints in two units: the lookup (12,727) and the engine (4).
  This run was made on the RTL with the 352-bit state word and the lookup's decision registered at
  S20, before the feedback rules of the context engine, the mode and tag bytes of IR and IR-DYN and
  the decompressor's elements. The partitions of the context engine, the compressor and the
  decompressor have changed since, and their figures there are of the earlier RTL. Their four
  groups are listed under Measured results. Two of them (12,544 endpoints) are the key-table read
  and write address copies (`u_table.read_bucket_q`, `u_table.write_bucket_q`), each bit of which
  reaches the address pins of 56 macros through one unbuffered inverter of 56 or 57 loads, a net
  that placement buffers. The lookup's in-flight compare into `u_table.newest_write` (1.859 ns, 183
  endpoints) and the engine's S24 decode from `forward_copy_s24` to `u_decomp/decoded_s25`
  (1.754 ns, 4 endpoints, 15 ps late) are logic depth, with no net above 10 loads. With the S20
  registers no failing path crosses from the lookup into the image or the engine, where the run
  before them had 974 such endpoints (2.019 ns into the image).
  `make synth-unit UNIT=pmap_lookup` (full size, before placement) gives 228,223 cells (31,194
  sequential, 896 `fakeregfile_128x64` macros). Its worst register-to-register path is 2.457 ns,
  from a key-table read address copy (`u_table.read_bucket_q`) back to its own enable through the
  same inverter of 57 loads. In its netlist no in-flight word register drives more than 14 loads,
  the key-table word copies drive 17, and the stash's entry copy 37.
- The lookup misses the period after placement at the layout size (`make place-unit
  UNIT=pmap_lookup`, Layout above) by 10 ps register to register, from the stash entry copy
  `u_stash.write` through the S19 decision into `lookup_decomp_result_s20`, and by 144 ps on port
  paths (93 failing endpoints, all from ports). This is the second placement with the decision
  registered at S20. The first, on the RTL before the element decision moved onto the registered
  S18 candidates, met the period register to register with 34 ps to spare and missed by 49 ps from
  an input. The placement before the S20 registers missed by 47 ps register to register and by
  282 ps at the then unregistered outputs. The best register-to-register figure of the present RTL
  is therefore -0.010 ns.
- The lookup registers its decision at S20, in one copy for the engine (`lookup_ctx_ctrl_s20`,
  `lookup_ctx_result_s20`) and one for the image (`lookup_decomp_bank_s20`,
  `lookup_decomp_result_s20`). The engine decodes its S20 operation from those registers, and the
  image requests the base term at S21 from a CRC lane that finishes its sums in two stages, so the
  latency stays 48. With these registers, `make synth-unit UNIT=pmap_lookup` (full size, before
  placement) gives 239,091 cells (33,784 sequential, 896 `fakeregfile_128x64` macros). Its worst
  setup path, port paths included, is 1.946 ns (207 ps over the period) from the key-table read
  address copy `u_table.read_bucket_q` through the unbuffered inverter of 56 loads described above,
  and the S20 outputs leave from registers. The two-stage base-term lane (`pmap_crc_base_lane`) was
  synthesized as a partition of the `make synth` above (69,777 cells), where no failing path ends
  in the CRC unit.
- The context engine's update loops were reworked so that no add, compare or CRC term follows a
  select driven by a registered outcome, and the window span is picked by one-hot ends. Every
  register that drove the state memory, the stash, the readout, the table reads of S22 or the
  loops' operation fields is held in kept copies per consumer group, and the state memory and the
  stash form their write data per 8 banks with selects of their own (`doc/context_engine.rst`).
  `make synth-unit UNIT=pmap_ctx_engine_store` (512 macros) gave 0.762 ns register to register on
  the 256-bit state word, where the engine before the copies gave 21.2 ns through one slot register
  of 513 loads. The store of the 320-bit word (640 macros) has been synthesized only as a partition
  of `make synth`, where no failing path ends in it.
  `make synth-unit UNIT=pmap_ctx_engine_comp` gives 134,617 cells and 1.301 ns register to
  register (from a select copy of `u_forward_pick` to `effective_ways_s25`), and 1.706 ns from the
  input `prep_comp_packet_s24` to `applied_ways_s24` with its 30% input delay. In
  `make synth` the worst path ending in the engine starts in the lookup (above), and its own worst
  path, from `forward_copy_s24` to `u_decomp/decoded_s25` (37 cells), is 1.748 ns.
  On an earlier RTL the compressor's path into the forwarded final
  state took 1.065 ns (3.51 ns before its buffer of 137 loads was split), and the macro write data
  arrived at 1.264 ns. Those two figures come from
  `make synth-unit UNIT=pmap_ctx_engine SYNTH_BLACKBOXES=pmap_ctx_engine_decomp`, whose report step
  cannot read the black box, so its netlist was timed with OpenSTA outside the make targets. The
  state store and the compressor part have been placed (Layout above). The compressor part misses
  by 54 ps register to register and the decompressor part by 874 ps (Layout above).
- `pmap_ingress` (1.484 ns from a port, 1.343 ns register to register) is within 15% of the period
  before placement in `make synth`, and misses after a placement made without timing (Layout above). Alone, with the feedback slots, it gives
  1.483 ns from a port and 1.058 ns register to register (`make synth-unit UNIT=pmap_ingress`).
- `make pnr` fails. Of its sixteen units, the feedback, the time base and the decompressor image
  are routed and meet sign-off (Layout). The decompressor's unpack and rebuild, the egress, the
  compressor, the realigner and the deparser met setup and hold after global routing and were
  stopped in detailed routing by the kernel's out-of-memory kill, because several routing runs
  shared the 24 GB. Detailed routing of one unit took from 4.3 GB to more than 14 GB, so
  `PNR_JOBS` is 1 by default. The classifier missed setup by 188 ps after global routing (Layout)
  and was stopped at the start of detailed routing for time, the ingress and the lookup were stopped in global placement for time, and the parser, the control
  plane, the CRC unit and the context engine were not run. The best figures of the units not yet
  routed are those of their earlier placements (Layout).
- The context engine, the CRC unit, the control plane and the parser have about 700,000, 610,000,
  230,000 and 200,000 cells at the layout size. A flat synthesis of the context engine was still in
  ABC after two hours, and the routing memory of the smaller units suggests that the largest
  units will not route in 24 GB. The top's own logic (the reset synchronizer, the action select's
  delay and its select of the deparser's inputs) is not laid out alone.
- Before `make pnr` was taken unit by unit it laid out the layout build whole. That run failed in
  the power grid (`PDN-0179`, an M2 channel between macros that the grid could not reach) after
  4.6 hours, most of it in synthesis. The power grid of every unit with macros that has reached
  that step (the time base, the deparser, the realigner and the lookup) was built with the same
  2 µm macro halo. The whole-build failure was not reproduced with the macros of one unit placed
  4 to 9.3 µm apart, and its cause has not been found.
- The netlist reset check (`make netlist-reset`) has not been run on the top. The layout build's
  netlist has 2.3 million cells, and Icarus took 3.1 GB for the control plane's
  229,065 cells, about 13 kB per cell, so the top would need about 30 GB.
- Placed at the layout size before the layout was taken unit by unit (Layout above), the context engine's decompressor part misses by
  0.874 ns register to register (`decoded_s25` into `pick_s24`) and 1.655 ns on a port-to-port path,
  the compressor part by 0.054 ns register to register and 0.419 ns from a port, and the ingress by
  0.957 ns register to register on a placement made without timing. The decompressor part and the
  ingress figures are the best of two runs each, and the misses remain. The CRC lane has no placed figure (Layout above). The
  figures below are from before those runs. The lookup (133,379 cells at the layout size) took 62 minutes on three
  threads from synthesis to `repair_design` beside other work, and the engine's compressor part
  (151,330 cells) 44 minutes. The context engine (698,711 cells in `make synth`) is placed in its
  three parts. The decompressor part has 12,186 pins (a `DIE_SIDE` of at least 147 µm) and about
  350,000 cells, far more than the others; its placed figure is in the Layout section above. The CRC lane (`pmap_crc_lane`) has 58,979 pins, nearly all of them its
  58,356-bit constant input, so it needs a `DIE_SIDE` of at least 708 µm for its 70,854 cells and
  has not been run. The ingress has 22,835 pins, so it needs a `DIE_SIDE` of at least 274 µm,
  which leaves its cells about 15% of the core, and an earlier placement at 8% utilization did not
  leave global placement within 2.5 hours.
- The lookup picks the format and length verdicts by the key word's checksum flag at S18, one more
  2:1 select on the context select of the table, the stash and the in-flight path. That select is
  in the placed lookup above, whose worst register-to-register path ends in the S20 decision.
- OpenSTA warns (`STA-1111`) that some arcs of the XOR, XNOR and half-adder cells in the
  fast-corner library have no match in the slow-corner library. Its effect on the fast-corner
  figures has not been checked.
- The compressor and decompressor packages still define their own enums for the header kind, the
  packet type and the CRC width index with the same codes, and each builds the sequence and dynamic
  tail of the CRC image with its own function. The format entry decode and the static part of the
  image are shared in `pmap_format_pkg`.
- Frames of 65 and 66 bytes with a 64-byte growth allowance miss the bare byte rate of 100 Gb/s
  (192.3 and 189.4 Mpps). The full sweep measures 188.0 and 188.7 Mpps (`make throughput`), and
  the reduced sweep of the CI run 187.3 Mpps for 65 bytes on port 0 and 188.7 elsewhere
  (`top_throughput:1`). The specification lists these two sizes as a known limit, and the
  throughput checks hold each to the lowest rate listed here (187.3 and 188.7 Mpps), so a run
  below it fails. They meet the Ethernet packet rate.
- With a feedback element offered in every cycle, port 1 is admitted in 20 of every 64 cycles at
  65 to 70 bytes with a 64-byte growth allowance (179.7 Mpps). This is below the bare byte rate at
  65 to 69 bytes (192.3 to 181.2 Mpps) and above it at 70 bytes (178.6). Port 0 is admitted in 21
  (188.7 Mpps) and meets the bare byte rate from 67 bytes on. Port 0's extra admission is its
  feedback slot at count 62, which no element claims under this load, because an element takes
  the free slot at count 61 and the ingress takes at most one element every two cycles.
  `top_throughput` with `+feedback_load +span=1260` gives these rates at every size of the band.
  `make throughput-feedback` fails on port 1 at 65 to 69 bytes, and at 70 bytes as well, where its
  shorter points read 178.5 Mpps (next item). It runs outside CI.
- The throughput sweeps measure each point over `+span` reserved egress beats, 256 by default. At
  65 to 70 bytes that is a little more than four slot frames, and a point reads up to 0.8% off the
  rate of whole frames. The 187.3 Mpps the CI run's known-limit check allows for 65 bytes (above)
  is such a reading. The same sweep with `+span=1260` gives 188.7 there, and the check lets a loss
  of 0.7% pass. With `+span=1260` a point of three-beat frames spans 420 admissions, a whole number
  of frames at 20 and at 21 admissions a frame.
- Each port of the throughput sweeps works through its own queue of points, and with a feedback
  element offered in every cycle port 0 runs ahead. Port 1's points at 126 to 128 bytes with growth
  64 are then measured beside port 0's four-beat frames and read 143.8 Mpps. This is above the
  bare byte rate, but it is not the rate with both ports on these sizes.
- No make target runs a top-level test on the synthesized netlist. The layout build's netlist has
  2.3 million cells, and Icarus needs about 13 kB a cell. `test-top-macros` runs three top-level
  tests on the macro form of the memories in zero-delay RTL simulation, which covers their tiling,
  bank selects and read latency, but not the netlist.
- The gate that keeps the state memory and the stash from being written under an asserted reset
  relies on `rst_n_sample` seeing the reset no later than any asynchronous clear pin of the
  pipeline (`doc/context_engine.rst`). No timing check enforces this. It holds when the sampling
  flop sits beside the reset synchronizer, ahead of the reset buffer tree. `make elab` checks the
  structure: every flop behind the write pins has no asynchronous reset, and the write enables are
  shut when the sample is low.
- The transaction model drops the state write of an operation that leaves S25 on the first edge
  after a reset assertion, where the block now writes it whole. The specification allows either.
  No run has met this case, which would show as a different incarnation tag at a reused location.
- `top_fill` runs in the full build only. For the layout build (1,028 contexts) an outside Monte
  Carlo gives 59.8% as the expected fill; the block has not been measured there.
- Simulation only: with random power-on values, a reset already low at time zero gives the flops no
  edge until the first clock, so the reset checks of the bound checkers start at the second edge.
- The CI run misses its CPU limit of 150 minutes. A clean-clone `.ci/run` with an empty HOME on
  the 8-core machine, beside layout runs, passed in 50 min 45 s of wall time and 236 min 56 s of
  CPU time (user 12,888 s, system 1,328 s): lint, 37 test targets, elab, every proof task but the listed one, 74
  mutants killed, 2 proved equivalent, 2 waived, and 99.3% of lines, 99.8% of branches and 43 of 43
  cover points. The best figure, with three jobs (`JOBS=3`) on the RTL before the highest `SN` sent,
  was 203 min 33 s. Measured target by target with three jobs, `lint` took 49 s of CPU time, `test`
  5,294 s and `elab` 376 s. The three top-level testbench builds (875, 489 and 547 s), the proofs
  (about 2,100 s, of which the UDP-RTP compressor proof took 988 s of its 2,700 s limit in the
  8-core run) and the Verilator runs of the mutant copies take most of it.
