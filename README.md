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
bucket hash, and the 24-bit epoch allows timeouts up to 8,388,607 sweeps (239 s). A timeout is
counted at the sweep visit that finds it, at a fixed cycle. The compressor judges SN and `TS_scaled`
over their whole 16 and 32 bits against a 320-bit context state word, and the decompressor's
maximum length check is exact to the byte, with the UDP checksum flag held in the decompression
key word.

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
| `synth`, `synth-unit UNIT=<module>`, `place-unit UNIT=<module>`, `route-unit UNIT=<module>`, `pnr` | the OpenROAD flow on ASAP7 (outside CI) |

Every testbench is built once, with line and branch coverage of the RTL and the test plan's cover
points. `dv/coverage/rtl_only.vlt` leaves the testbenches, memory models and bound checkers
uninstrumented. A passing test run keeps its coverage data in `build/coverage/data`, and a failing
run leaves none. `make coverage` merges that data and first makes every run that has none, so it also
works alone on a clean tree.

Every build goes through one compiler cache (`build/ccache`, used when `ccache` is installed). The
generated C++ of a unit testbench is left in Verilator's own files rather than grouped, and a mutant
copy is built with the flags of the test build, coverage included. A mutant therefore compiles only
the files its fault changed and takes the Verilator runtime and the rest of its unit from the cache
that `make test` filled. Its first run is the first seed of the first build of its test, and a fault
that survives it runs the whole test. The four lint runs go side by side.

| Variable | Default | Use |
|---|---|---|
| `JOBS` | `nproc` | parallel test targets, top-level runs, proofs, mutants and coverage runs |
| `BUILD_JOBS` | 2 | compile jobs of one testbench build |
| `OUTPUT_GROUPS` | 0 | groups of generated C++ in a unit testbench build (the top-level builds take 4) |
| `VERILATOR_OPT` | `OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2` | C++ optimization of the testbenches (the proof build of `tb_top` and the `test-decompress_image` and `test-crc` testbenches, whose runs are short, are compiled at `-O0`) |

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
unit's list. `build/synth/report.txt` gives the cells, the macros by type, the worst setup path of the
design, the ABC script of every partition, and for every unit instance its cells, its worst setup
path (the worst path ending inside it) and its number of failing endpoints. Before placement only
data pins are timed, and paths through the unbuffered reset net are left out. With three partitions
at a time (`make -j3 synth`) the longest partitions, the decompressor and the compressor of the
engine, take about 10 minutes each, and the link and timing take 8 to 17 minutes and 12.8 GB.

`make synth-unit` runs one unit alone, with 30% of the period as input and output delay on its own
ports, so a unit's worst path there often starts at a port. `SYNTH_HIERARCHICAL=1` on it keeps the
module hierarchy through mapping. `make pnr` runs at 1,024 contexts and a 4-entry stash (the
`PMAP_LAYOUT` define) from the same `syn/config.mk` and `syn/constraint.sdc` as `make synth`, which
takes the full 16,384-context build.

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
| Proofs | | 26 SymbiYosys tasks in a clean-clone CI run on 8 cores: unbounded (abc pdr or k-induction) for the pipeline delay, egress, slot frame and credits, and the time base; bounded to depth 13 for the context engine, where nothing is compressed from the none state (207 s), and the decompressor loop against a sequential reference times out at 300 s (known issue); three of the 26 tasks time out and are listed; the compressor loop and the LSB round trip below | `formal` |
| LSB round trip, every width, offset, window and reference in the range | every accepted value decodes back | no counterexample, but k-induction at depth 6 (complete) does not finish within its 300 s limit, nor within 3,600 s run alone (known issue); 5 of 5 covers reached in 30 s | `formal` (`lsb_roundtrip`, run alone) |
| Compressor loop against a sequential model of compression | equal | IP-only and UDP flows pass at depth 10 (two operations back to back) in 117 s. Its two covers (a compressed packet right behind one of its own context, a readout of a full context) are reached in 70 s. With UDP-RTP flows no assertion fails through step 8, and step 9 does not finish within the task's 600 s limit, nor within 1,800 s run alone (known issue). A copy that ignores the same-context result at S25 fails at depth 10 | `formal` (`ctx_engine_comp_forward`, run alone) |
| Coverage | 90% of lines and branches | 99.3% of lines (1,011 of 1,018) and 99.8% of branches (1,180 of 1,182), every unit at or above 90%, 32 of 32 cover points hit, 48 points excluded with reasons | `coverage` |
| Deliberate test bugs (one-line faults applied to copies) | 30 in all, half in control logic | 65 drawn and 63 in the table (37 in control logic): 59 killed, 2 proved equivalent on every run (by eqy, or by identical elaborated netlists), 2 waived as equivalent with reasons in `dv/mutants/mutants.tsv`. Two rows left the table, one whose line went with the 16-bit timestamp fit, and one (an out-of-range copy loop in the compressor's pick) that slang refuses to build | `mutants` |
| Elaboration | no latch, loop, undriven or multiply driven net | clean, 87,703 generic cells before mapping | `elab` |
| Full design synthesized and timed whole before placement, slow corner | 1.739 ns | 3,110,122 cells (280,960 sequential), 1,536 `fakeregfile_128x64` and 32 `fakeregfile_64x64` macros. Worst setup path 6.810 ns, inside the lookup through a net of 139 loads, and 114,559 failing endpoints in four units (table below) | `synth` |

Per unit, the worst setup path ending inside each instance of `pmap_top` comes from `make synth`
(full build, the whole design timed before placement at the slow corner, with no delay budgets
between units). The cells of the CRC unit include its three lanes and those of the context engine
its 27 row decoders. The placed figure is from `make place-unit UNIT=<module>` (layout size, placed
with buffering, 30% of the period on the unit's own ports).

| Instance | Cells | Worst setup path (ns) | Failing endpoints | Start and end | Placed (ns) |
|---|---|---|---|---|---|
| `u_ctrl` | 236,686 | 1.445 | 0 | `u_egress/egress_pipe_en[0]` to `u_counters.global_count_q[63]` | |
| `u_timebase` | 15,320 (128 macros) | 6.040 | 3,200 | `u_lookup/lookup_timebase_copy_wr_data[4]` to a sweep-copy macro, 3 cells behind a lookup net of 146 loads | 1.364 |
| `u_ingress` | 75,794 | 1.484 | 0 | port `s0_axis_tkeep[25]` to `window_length_q[4]` | not run |
| `u_parser` | 203,795 | 0.896 | 0 | `u_ingress/ingress_hdrbuf_wr_data[12]` to the layer 0 extract action | |
| `u_classifier` | 23,756 | 0.647 | 0 | `u_parser` layer 5 PHV to `match_pick_vector_s13[1]` | |
| `u_decompress_unpack` | 15,159 | 1.164 | 0 | `u_parser` layer 5 PHV to `front_s13[46]` | |
| `u_decompress_image` | 9,282 | 5.990 | 562 | `u_lookup/inflight_data[373]` through a lookup net of 144 loads to `decompress_crc_base_request_s20[144]`, 12 cells | |
| `u_lookup` | 266,645 (896 macros) | 6.810 | 78,260 | `lookup_timebase_copy_wr_data[24]` through a net of 139 loads to `u_stash/stash_decide_context_s19[23]`, 21 cells | 1.770 register to register (the sweep's record of sent invalidates), S18 1.715; 2.825 port to port (known issue) |
| `u_ctx_engine` | 640,325 (512 macros) | 5.742 | 32,537 | `u_lookup/inflight_data[372]` through a lookup net of 139 loads to `key_kind_s20[0]`, 7 cells | not run |
| `u_compress` | 75,328 | 1.457 | 0 | `u_ctx_engine/u_comp/u_effective_pick.select_copy_n[3]` to `u_pack.compress_crc_out_request_s26[220]` | not run |
| `u_decompress_rebuild` | 42,094 | 1.322 | 0 | `u_ctx_engine/u_decomp/decoded_s25[981]` to `u_result_register.out_data[1409]` | |
| `u_crc` | 1,316,847 | 0.937 | 0 | `u_constgen` column register to `u_constgen.constgen_lane_constants` | |
| `u_deparser` | 65,450 (16 macros) | 0.934 | 0 | `u_action_select.valid_q[8]` to `expected_base_s35[14]` | |
| `u_realigner` | 90,619 (16 macros) | 1.114 | 0 | `g_port[1].u_port.present_count_q[2]` to `next_byte_q[7]` | |
| `u_egress` | 29,810 | 0.854 | 0 | port `m1_axis_tready` to a skid entry | |
| `u_action_select` (pipe delay) | 18 | 0.450 | 0 | `u_egress/egress_pipe_en[0]` to `valid_q[1]` | |

The `u_crc` row above was measured when every CRC lane still took 32 constant rows for each width
and bank and selected one set of eight. The lanes now take only the 50 rows per bank that the
constant store holds and select among them. The two partition runs of `make synth`
(`make build/synth/pmap_crc_lane/pmap_crc_lane.v build/synth/pmap_crc/pmap_crc.v`, cell counts
from yosys `stat`) give the unit as it is now. The whole design has not been linked and timed again.

| Partition | Cells | Sequential cells |
|---|---|---|
| `pmap_crc_lane`, each of the three lanes | 70,854 | 942 |
| `pmap_crc` (constant generator and column helper, without the three lane black boxes) | 398,884 | 63,918 |
| `u_crc` in all | 611,446 | 66,744 |
| `u_crc` before, full run of `make synth` | 1,316,847 | not measured |

## Layout

`make pnr` takes the layout build (`PMAP_LAYOUT`, 1,024 contexts as 4 ways of 256 buckets and a
4-entry stash) through the OpenROAD flow to a routed design, from the same `syn/config.mk` and
`syn/constraint.sdc` as `make synth`. The layout build is far above the 60,000 cells that this
machine's 24 GB can route, so its units are also taken through the same flow one at a time, at the
layout size and with 30% of the period as input and output delay on the unit's own ports.
`make route-unit UNIT=<module>` runs a unit through detailed routing and the final report.
`make place-unit UNIT=<module>` stops after placement and `repair_design`, before the clock tree is
built, so its timing uses an ideal clock and placement parasitics. The port delays count from the
clock at one of the block's own registers, because the registers on the far side of a port sit on
the same clock tree. `NUM_CORES` sets the flow's threads (3 by default).

A unit with wide ports is sized by its pins rather than its cells. `DIE_SIDE=<microns>` gives it a
square die with a 2 µm core margin in place of the 40% utilization rule, and its pins are then
placed on every routing track of M4 and M5 (0.048 µm). The side must therefore be at least
0.012 µm per pin.

Every run ends with `syn/layout_figures.py`, which reads the flow's reports into `report.txt` in the
run's work area (`build/route-unit/<module>`, `build/place-unit/<module>` or `build/pnr`) and fails
on a missing section or an unparsed line. For a routed design it also reads the router's DRC report
and an antenna check of the final database. Under `make pnr` it fails unless every net is routed, no
DRC or antenna violation remains, and no setup or hold slack is negative at either corner.
Utilization is the area of the standard cells and macros over the core area. Power is the flow's
estimate with its default switching activity.

Setup slack is the worst at the slow corner (WC) and hold slack the worst at the fast corner (BC),
on all paths, port paths included. A placed figure is timed with an ideal clock.

| Unit | Make target | Stage | Cells | Cell area (µm²) | Utilization | Setup slack WC (ns) | Hold slack BC (ns) | Period met | DRC | Antenna | Power WC (mW) |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `pmap_timebase` | `route-unit UNIT=pmap_timebase` | routed | 15,628 (8 `fakeregfile_128x64`) | 1,942 | 42.4% | 0.387 | 0.005 | yes | 0 | 0 | 33.922 |
| `pmap_decompress_image` | `route-unit UNIT=pmap_decompress_image DIE_SIDE=55` | placed (stopped in clock tree synthesis, known issues) | 11,020 | 1,529 | 59.2% | 0.384 | 0.038 | yes | not routed | not routed | 2.075 |
| `pmap_compress` | `place-unit UNIT=pmap_compress DIE_SIDE=180` | placed | 79,130 | 11,563 | 37.4% | 0.063 | 0.036 | yes | not routed | not routed | 20.867 |

In the compressor (13,377 pins) the worst setup path runs from the `ctx_compress_result_s25` input
to `u_pack.compress_crc_out_request_s26`. The worst register-to-register path, from
`u_prepare.slot_next_s16` to `u_prepare.product_s17`, has 0.171 ns of slack at the slow corner. The
decompressor image's figures were read by `syn/layout_figures.py` from the placed design of its
`route-unit` run. The time base is routed with every net connected, no DRC or antenna violation,
and the period met at both corners with a propagated clock. Its worst register-to-register path at
the slow corner has 0.886 ns of slack, and its worst setup path is a port path to
`timebase_ingress_maint`.
The compressor's global placement was made under the earlier constraints, which timed port delays
from the ideal clock edge. Its run was resumed at `repair_design` under the present ones, so the
placement itself was not made again. Before the clock tree both forms give the same timing.

## Known issues

- The forwarding proof of the context engine's decompressor loop (`formal ctx_engine_forward`,
  depth 13) does not finish within its 300 s limit. With smtbmc (yices or bitwuzla) and abc bmc3
  alike, the step that checks the second operation at S25 runs for minutes, also with whole-field
  formats (`k_sn` 16, `k_ts` 32) and also with every CRC column but those of SN and DTS set to
  zero, so the cause is not yet known. The same property
  passes as bound assertions in `test-formal-sva` (six runs of 1,049 to 1,137 readouts and 57 to
  80 repairs each). A forwarding compare planted on a copy so that the stash entry aliases table
  location 0 fails that simulation, and it also failed a depth-14 run of an earlier version of the
  proof harness.

- Timing is not closed at 575 MHz. `make synth` times the full design whole before placement at
  6.810 ns, with 114,559 failing endpoints in four units, on the RTL before the context store split
  its write data per 8 banks and before the lookup's in-flight word copies below. Every worst path
  among them started at the lookup's newest in-flight word (`inflight_data`, then also driven out
  as the sweep-copy write data), whose bits reached the data pins of every key-table and sweep-copy
  macro and the S17 and S18 compares through nets of 139 to 146 loads: to
  `u_stash/stash_decide_context_s19` inside the lookup (6.810 ns, 21 cells), to the time base's
  sweep-copy macros (6.040 ns, 3 cells), to the image's `decompress_crc_base_request_s20`
  (5.990 ns, 12 cells) and to the engine's `key_kind_s20` (5.742 ns, 7 cells). That word is now
  held in register copies per macro group and per consumer (`doc/architecture.rst`, Memories), and
  each way of the key table is one `pmap_ram_1r1w` that takes its address and word copies through
  the `COPIES` and `DATA_COPIES` parameters, as the context store does. `make synth` has not been
  rerun since. `make pnr` and the netlist-level reset test have not been run.
  `make synth-unit UNIT=pmap_lookup` (full size, before placement) gives 228,223 cells (31,194
  sequential, 896 `fakeregfile_128x64` macros). Its worst register-to-register path is 2.457 ns,
  from a key-table read address copy (`u_table.read_bucket_q`) back to its own enable through one
  unbuffered inverter of 57 loads (the address pins of 56 macros), a net that placement buffers.
  In its netlist no in-flight word register drives more than 14 loads, the key-table word copies
  drive 17, and the stash's entry copy 37. In that run, made before the lookup registered its
  decision at S20, the worst port path was `lookup_ctx_result_s19`, 565 ps past its 30% output
  budget (below).
- Placed at the layout size (`make place-unit UNIT=pmap_lookup`, second attempt after the S18
  rework, on the RTL before the in-flight word copies), the lookup's S18 paths met the period with
  little margin (1.715 ns into `table_decide_word_s19`, 1.670 ns into `table_decide_context_s19`)
  and the S19 decision reached `inflight_data` in 1.603 ns. Four paths missed, and three of them
  have since been changed in the RTL. The sweep's record of sent invalidates (1.770 ns from
  `inflight_data` through the visit overlay, the expiry compare and the request select) now takes
  its ID from the registered requests. The sweep visit input reached the
  `lookup_timebase_invalidate` outputs combinationally (2.825 ns against 1.217 ns with the 30% port
  budgets), and the table request is now registered and offered in the next enabled cycle. The
  `timebase_epoch` input reached the S18 stash candidates 22 ps late, and the table and the stash
  now read the epoch at S18 from copies of their own. The fourth path was the unregistered
  `lookup_ctx_result_s19` outputs, which arrived at 1.623 ns from the `crc_lookup_ir_fail_s19`
  input and left the engine and the image less than a full cycle. The lookup now registers its
  decision at S20, in one copy for the engine (`lookup_ctx_ctrl_s20`, `lookup_ctx_result_s20`) and
  one for the image (`lookup_decomp_bank_s20`, `lookup_decomp_result_s20`). The engine decodes its
  S20 operation from those registers, and the image requests the base term at S21 from a CRC lane
  that finishes its sums in two stages, so the latency stays 48. With these registers,
  `make synth-unit UNIT=pmap_lookup` (full size, before placement) gives 239,091 cells (33,784
  sequential, 896 `fakeregfile_128x64` macros). Its worst setup path, port paths included, is
  1.946 ns (207 ps over the period) from the key-table read address copy `u_table.read_bucket_q`
  through the unbuffered inverter of 56 loads described above, and the S20 outputs now leave from
  registers. The lookup has not been placed since.
- The context engine's update loops were reworked so that no add, compare or CRC term follows a
  select driven by a registered outcome, and the window span is picked by one-hot ends. Every
  register that drove the state memory, the stash, the readout, the table reads of S22 or the
  loops' operation fields is held in kept copies per consumer group, and the state memory and the
  stash form their write data per 8 banks with selects of their own (`doc/context_engine.rst`).
  `make synth-unit UNIT=pmap_ctx_engine_store` (512 macros) gave 0.762 ns register to register on
  the 256-bit state word, where the engine before the copies gave 21.2 ns through one slot register
  of 513 loads. The store of the 320-bit word (640 macros) has not been synthesized again.
  `make synth-unit UNIT=pmap_ctx_engine_comp` with the 32-bit timestamp windows gives 132,801 cells
  and 1.238 ns register to register (from a select copy of `u_other_pick` to
  `effective_ways_s25`, 24 cells), against 94,200 cells and 1.080 ns with 16-bit windows. In
  `make synth` the worst path ending in the engine starts in the lookup (above), and the engine's
  own paths behind it were not listed.
  The compressor's path into the forwarded final state took 3.51 ns through a buffer of 137 loads
  and now takes 1.065 ns, and the macro write data arrive at 1.264 ns. Those two figures come from
  `make synth-unit UNIT=pmap_ctx_engine SYNTH_BLACKBOXES=pmap_ctx_engine_decomp`, whose report step
  cannot read the black box, so its netlist was timed with OpenSTA outside the make targets. The
  engine has not been placed.
- `pmap_ingress` (1.484 ns) is within 15% of the period before placement in `make synth` and has
  not been placed.
- `make pnr` has not reached placement. The layout build is synthesized whole, and in the one run
  made so far yosys was still in technology mapping (ABC) after four and a half hours, when the run
  was stopped, with only its first step
  (`1_1_yosys_canonicalize`) finished. The layout build is far above the 60,000 cells that 24 GB can
  route, so the units are taken through the flow alone (Layout above).
- `make route-unit` has routed one unit, the time base. Its first run on the decompressor image
  (`UNIT=pmap_decompress_image DIE_SIDE=55`) stopped in clock tree synthesis, where hold repair
  ran out of buffers (`RSZ-0060`) on 1,223 input-to-register paths that missed hold by up to
  125 ps, because the port delays were timed from the ideal clock edge. The constraints now time
  them from the clock at one of the block's registers, and that unit has not been run again.
- The context engine, the lookup, the ingress and the CRC unit have not been placed since the RTL
  changes above. The compressor (75,328 cells) took about 50 minutes on two threads from synthesis
  to `repair_design`, 28 of them in global placement. The context engine (640,325 cells in
  `make synth`), the lookup and the CRC unit (611,446) are several times larger. The ingress has
  22,835 pins, so it needs a `DIE_SIDE` of at least 274 µm, which leaves its cells about 15% of
  the core, and an earlier placement at 8% utilization did not leave global placement within
  2.5 hours.
- The Murphi model of the lookup (`make model`, outside CI) still counts a timeout when its
  invalidate or a learning write removes the entry. The block and the transaction model count it at
  the timing-out visit. The model's other properties do not depend on when the count is made, but
  its count has not been updated and `make model` has not been run since.
- A compressed header whose UDP checksum, as its key word's flag gives it, would run past the frame
  end and which also fails the maximum length check is dropped at S19 with `REASON_DROP_LENGTH`,
  where the order of the checks in the specification gives `REASON_DROP_FORMAT`. The transaction
  model does not predict this case, so no test checks it.
- The lookup picks the length verdict by the key word's checksum flag at S18, one more 2:1 select on
  the context select of the table, the stash and the in-flight path, which was 1.670 ns at its last
  placement. The lookup has not been synthesized or placed since.
- OpenSTA warns (`STA-1111`) that some arcs of the XOR, XNOR and half-adder cells in the
  fast-corner library have no match in the slow-corner library. Its effect on the fast-corner
  figures has not been checked.
- The compressor and decompressor packages still define their own enums for the header kind, the
  packet type and the CRC width index with the same codes, and each builds the sequence and dynamic
  tail of the CRC image with its own function. The format entry decode and the static part of the
  image are shared in `pmap_format_pkg`.
- Frames of 65 and 66 bytes with a 64-byte growth allowance miss the bare byte rate of 100 Gb/s
  (188.0 and 188.7 Mpps against 192.3 and 189.4), the band the specification lists as a known
  limit. They meet the Ethernet packet rate. (`make throughput`)
- `top_fill` runs in the full build only. For the layout build (1,028 contexts) an outside Monte
  Carlo gives 59.8% as the expected fill; the block has not been measured there.
- Simulation only: with random power-on values, a reset already low at time zero gives the flops no
  edge until the first clock, so the reset checks of the bound checkers start at the second edge.
- The LSB round-trip proof (`formal lsb_roundtrip`) finds no counterexample since the windows of
  `TS_scaled` hold the whole 32-bit value, but k-induction at depth 6 (smtbmc with bitwuzla) does
  not finish within its 300 s limit in CI, nor within 3,600 s run alone. With the round-trip property removed on a
  copy, the width-rule property alone is proved in 546 s. With the width rule removed, the round
  trip alone did not finish in 15 minutes, and abc pdr did not finish the whole file in 1,500 s.
  All five covers are reached in 30 s. These times were taken on the shared machine at a load of about 25.
  The compressor forwarding proof with UDP-RTP flows (`formal ctx_engine_comp_forward:bmc_rtp`)
  likewise finds no failure through step 8 (3 minutes), and step 9 does not finish within 1,800 s
  run alone. Its limit in CI is 600 s, three times its longest passing task. Both stay listed. The same properties pass as bound assertions in
  `test-formal-sva` and in `test-formal-sva-ts-jumps`, which moves one timestamp in ten by a
  multiple of 2^16 and leaves values below the interval of a 16-bit field.
- The CI run misses its CPU aim. A clean-clone `.ci/run` with an empty HOME passed in 44 min 37 s
  of wall time and used 187 min 49 s of CPU time (user 10,509 s, system 760 s) on the 8-core
  machine, with other work running beside it, against aims of 45 and 150 minutes. On two cores that
  CPU time is about an hour and a half of wall time or more, inside the 120-minute limit. The
  largest parts are the mutant builds, the unit testbench builds with coverage, the top-level builds
  and the proofs, of which three time out on their limits (300, 300 and 600 s). A mutant whose fault
  changes a generated header recompiles its whole unit, so the compiler cache serves only about a
  third of the mutant compiles.
