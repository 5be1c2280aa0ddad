# Rhine-MSE

Rhine-MSE is a memory-to-memory merge-sort engine for the storage-side card of a seismic data server. It sorts a survey's traces by a key built from their headers and writes the sorted trace index list, and it can then gather the whole traces into sorted order. It is synthesizable SystemVerilog with one clock and an AXI4-Lite register port, one AXI4 master (LANES x 128-bit data) and one interrupt.

```
   AXI4-Lite ──► rh_host ──descriptors──► rh_jobseq ──commands, kill──► units
                    ▲  └── completions ◄──┘     └── windows ──► guard
                    │
   headers ──► rh_extract ──keys──► rh_rungen ──runs──► scratch
   runs    ──► rh_fetch ──leaves──► rh_mtree ──root──► rh_write ──► index list
                  ▲  ▲                  │                 │  └────► rh_check
                  │  └── words ─ rh_tiebreak ◄── ties ────┘
                  └────────── granules, frees ────────────┘
   traces  ──► rh_gather ──► trace output
               all requests ──► rh_axi_rd_mux / rh_axi_wr_mux (window guard) ──► AXI4 master
```

## Features

- Key schema of up to eight fields of 1, 2, 4 or 8 bytes, big- or little-endian, unsigned, two's complement or IEEE 754 binary32/binary64 in totalOrder, ascending or descending; keys of 1 to MAX_KEY bytes.
- Stable sort: records with equal keys keep their trace index order.
- High- and normal-priority descriptor rings, a completion ring with tagged entries in any order, one level interrupt.
- Up to four jobs in flight, each with its own schema, key length and trace length; register settings apply from the next accepted job.
- Validation of every descriptor before any memory traffic, and a guard that checks every AXI request against the job's five address windows.
- Run generation with a 16-record odd-even merge sort network and a local merger (a cascade of streaming two-way merge stages into two 64 KiB halves, each drained in one eight-way pass), merge passes through a FAN_IN-way tree of merge nodes with a merge-path select, word-serial suffix tiebreak engines for keys longer than 8 bytes on 32 word ports into banked stream buffers, and an earliest-deadline-first refill scheduler.
- Output check per job (key order, count and index checksum), optional gather of whole traces with byte-lane realignment.
- Abort by descriptor tag and bus-error handling that drain only the affected job.

Configuration is one struct, `rh_pkg::rh_cfg_t` (`fan_in` 8 to 64, `lanes` 2 to 8, `max_key` 8 to 40; default 32, 4, 40). `rtl/top/rh_top_flat.sv` wraps `rh_top` with plain AXI port names and integer parameters. Software sees the registers through `sw/rh_regs.h`. The interface is specified in `doc/interface.rst`, the design as built in `doc/architecture.rst`, the rework of the tie path, the stream-buffer ports and the merge node, which is built, in `doc/area_rework.rst`, the review of the plan in `doc/design_review.rst` and the tests in `doc/verification.rst`.

## Build and test

The test command is `make ci`, which `.ci/run` calls after it has installed `make` and `ccache` where they are missing, checked the other tools and installed the Python packages in `dv/requirements.txt`. Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices, Verible, ccache and Python 3 with NumPy.

| Target | In CI | What it does |
|---|---|---|
| `make lint` | yes | Verilator `-Wall` and slang on the default and the small build, Verible format check, register header check |
| `make elab` | yes | Yosys elaboration of both builds: no latch, no combinational loop, no undriven or multiply driven net |
| `make test` | yes | `test-top`, `measure` and `test-units` |
| `make test-top` | yes | the case list `top` at both builds, with three random multi-job cases on fixed seeds at the small build |
| `make measure` | yes | the use-case rates at the default build |
| `make test-units` | yes | the unit test targets named in `UNIT_TESTS_CI` of the `Makefile`, mostly at the shipped lane counts |
| `make coverage` | yes | line, branch and cover-point coverage of the RTL from the `test-top` cases, at both builds |
| `make formal` | yes | SymbiYosys proofs of the merge node and the refill bound, and the same properties as SVA in Verilator |
| `make mutants` | yes | the mutant table of deliberate test bugs, each applied to a copy and run against the cheapest test that kills it |
| `make regress` | no | `test-units-all`, `test-random`, `test-top-regress`, `coverage-regress`, `test-range`, `test-mtree-wide` and `test-mtree-bound` |
| `make test-units-all` | no | every unit test target, among them those at 8 lanes, the 16/2/40 and 32/4/40 sequencer builds and the other extraction, fetch and tree builds |
| `make test-random` | no | every named random multi-job case at the small and default builds |
| `make test-top-regress` | no | the case list `regress` (the long abort and three-pass cases) at the default build |
| `make coverage-regress` | no | coverage of the `test-top` cases of the default build together with the list `regress` |
| `make test-range` | no | a short case list at three more builds (64/8/40, 16/8/8, 64/2/16) |
| `make test-mtree-wide`, `make test-mtree-bound` | no | the tree testbench at 32/4, and the stream-buffer bound at 64/8 |
| `make synth`, `make pnr` | no | OpenROAD-flow-scripts on ASAP7 (see `syn/README.rst`) |
| `make gate` | no | gate-level checks of the synthesized small build in Icarus Verilog 13 and Verilator (see `syn/README.rst`) |

The shipped builds are `default` (FAN_IN 32, LANES 4, MAX_KEY 40) and `small` (FAN_IN 8, LANES 2, MAX_KEY 24). The top-level testbench is compiled once per shipped build, with coverage counters and the per-cycle code at `-O1`, and `test-top`, `coverage` and `measure` all run on that build. Verilator keeps loops of more than 100 statements as loops and cuts the model into functions of at most 400 statements, which brought the build of the default configuration from 572 to 238 CPU-s and that of the small one from 276 to 127 CPU-s (`tb-build-default`, `tb-build-small`, two build jobs).

A clean `.ci/run` must stay under 180 core-minutes of CPU time, so that it passes within the 120 minutes that CI allows on a two-core machine. `.ci/run` runs `make ci` with three quarters of the cores, or both of two, and every target sizes its own jobs from `nproc`. A proof (1,200 s per run), a case (900 s) or a mutant row (2,700 s) cut by its wall-clock limit fails.

A clean `.ci/run` of 665978c, whose RTL, tests and make files are those of this landing, passed on eight cores with an empty HOME in 13 min 49 s (`make ci` 825 s), with 4,717 s of user and 318 s of system time, 83.9 core-minutes, and a largest resident process of 1.5 GB, while a layout ran beside it. A clean `.ci/run` of e79327c restricted to two cores (`taskset -c 0,1 /usr/bin/time -v .ci/run`, empty HOME) while the other six cores ran a synthesis, a layout, gate-level simulation and the regression, passed in 1 h 0 min 7 s (`make ci` 3,606 s), with 5,359 s of user and 353 s of system time, 95.2 core-minutes, and a largest resident process of 1.5 GB. Each mutant row's wall and CPU time is in `build/mutants/results.tsv`.

`make regress` ran on e79327c, whose RTL, testbenches and cases are those of this landing, one part at a time on six cores shared with the two-core CI run, a synthesis and gate-level simulation. `test-random` passed 13 of 13 at each build (7 min 10 s with three jobs, 1,049 CPU-s, 0.9 GB), `test-top-regress` 8 of 8 (2 min 13 s), `coverage-regress` with the list `regress` (4 min 14 s, 774 CPU-s), `test-mtree-wide` 15 of 15 (4 min 25 s, 385 CPU-s), `test-mtree-bound` (3 min 48 s), and `test-range` 6 of 6 at each of 64/8/40, 16/8/8 and 64/2/16 (29 min, 2,997 CPU-s, 6.1 GB). `test-units-all` passed whole on dbb214d with its known failure, and its targets of the units changed since then (`test-fetch`, `test-jobseq`, `test-host`, `test-mtree`) passed again on e79327c, 90 runs with the two known failures of the tree testbench (27 min 11 s, 2,291 CPU-s).

## Results

Figures from the default build (FAN_IN 32, LANES 4, MAX_KEY 40) unless stated. Each names the make target that measured it.

| Figure | Target | Measured | Target of `make` |
|---|---|---|---|
| Use case 1: records per cycle at the root over the final pass, 32 runs of 2,048 random 8-byte keys, 200-cycle read latency | at least 3.6 | 3.91 | `measure` |
| Use case 2: records per cycle, 24-byte keys with every 8-byte prefix tied, 32 runs | at least 1.0 | 1.56 (1.62 before the word grants were registered) | `measure` |
| The same with the first suffix word tied and the second deciding, with 40-byte keys, and with prefixes tied in groups of about four records | at least 1.0 for the first | 1.26 when the second suffix word decides (`uc2_second_suffix_word_rate`), 1.29 with 40-byte keys, 0.87 with ties in groups of four (1.32, 1.29 and 0.95 before the word grants were registered) | `measure` |
| Use case 3: idle write cycles between two jobs, second job's runs ready | at most 256 | 74 (0 before the leaf output stages were removed) | `measure` |
| Use case 3: the same with the second job still generating runs | at most 256 | 8,639 (3,395 in a second case) | `measure` |
| Use case 4: cycles from ABORT to the completion, mid-pass and mid-gather with two other jobs running | at most 4,096 | 19 mid-pass, 56 mid-gather, and 117 mid-gather with two other jobs running (`uc4_abort_gather_busy`); 127, 62 and 117 before the abort stopped waiting for read bursts | `measure` |
| Abort of a job queued behind another job at the default: behind an end marker, during a merge, behind a pass, a gather behind a gather, behind a tied pass of 40-byte keys, and behind a one-pass job of 65,536 records | at most 4,096 cycles from ABORT to the completion, older job exact | 14, 14, 14, 45, 14 and 14 cycles (550, 16, 52, 45, 44 and 79 before the abort stopped waiting for read bursts); over the simulator seeds 1 to 10, 14 to 15 behind the end marker and 14 to 17 during the merge (27 to 550 and 14 to 491 before), on 33a8c36; at the small build 14, 33 and 14 for the first, second and fifth | `test-top` (the first five), `test-top-regress` |
| Abort at the small build with the memory holding the aborted job's scratch reads for 20,000 cycles: alone, with its slot reused by a new job, and with the held reads released while the new job runs; and mid-pass with ARREADY held low for 16 and 64 cycles from the ABORT write | at most 4,096 cycles from ABORT to the completion, other jobs exact, no request of the aborted slot after its completion | 46, 15 and 39 cycles with the reads held (about 20,000 before), 26 and 74 cycles with ARREADY held low, on e79327c | `test-top` (`abort_held_reads`, `abort_held_reads_slot_reuse`, `abort_held_reads_release_mid_pass`, `abort_mid_pass_ar_stall_16`, `abort_mid_pass_ar_stall_64`) |
| Root records per cycle of an 8-way tree at LANES 4, no ties, leaves always ready | LANES | 3.999 | `test-mtree` |
| Root records per cycle of an 8-way tree at LANES 4, 24-byte keys with every prefix tied, leaves always ready, engines on the testbench's model of the word ports with the registered grant (710 records) | at least 1.0 | 0.974, missed, on 2fbba48 (1.049 with the earlier model, which granted a read in the cycle in which it was presented, on dbb214d) | `test-mtree-rate-tied` |
| The same with 40-byte keys | | 0.971 on 2fbba48 (1.032 with the earlier model) | `test-mtree-rate-tied-long` |
| Root round trip of the tie engines, 24-byte keys whose first suffix word ties, no bank conflict and no write read, so every read is granted when first presented | | reply in cycle 10 at 2/4, 8/2 and 8/4, 10 to 11 at 32/4 and 10 to 13 at 8/8, on 2fbba48 (10 at 2/4, 10 to 11 at 8/2, 8/4 and 32/4, and 10 to 14 at 8/8 with the earlier model) | `test-mtree` and `test-mtree-wide` (`word_port +free_banks`) |
| `rh_write` reads at LANES 4 in the steady state, intermediate and final pass, 16-, 32- and 48-byte records | 4.00, 2.00 and 1.33 records per cycle less 5 % | 4.00, 2.00 and 1.33 in both passes | `test-write` (`write_l4`) |
| Run generation at LANES 4, records per cycle in the steady state of eight full runs of 16-, 32- and 48-byte records (4,096, 2,048 and 1,024 records a run) | at least 1.0 (16 bytes), 0.80 (32 and 48 bytes) | 0.994, 0.992 and 0.992; from the first key 0.870, 0.865 and 0.861 | `test-rungen` |
| Run generation at LANES 4, steady state of 16- and 32-record runs of 32- and 48-byte records | 0.80 | 0.84 and 0.91 (32 bytes), 0.84 and 0.91 (48 bytes) | `test-rungen` |
| Extraction, header stride 16 and 240 at LANES 4, 30-cycle latency | 4 per cycle with dense headers | 4.00 and 0.80 | `test-extract` |
| Gather, 4,097-byte traces at LANES 4, 200-cycle latency | | 54.6 bytes per cycle per command, 63.1 while writing | `test-gather` |
| Random multi-job cases (random schemas, counts, trace lengths, GLOBAL, latency, reordering, interleaved reads, backpressure, bus errors, aborts), small build | every job exact or ended as specified | 13 of 13, on e79327c | `test-random` |
| The same, default build | every job exact or ended as specified | 13 of 13 (the ten seeds and three seeds of tied prefixes), on e79327c | `test-random` |
| Short case list at FAN_IN/LANES/MAX_KEY 64/8/40, 16/8/8 and 64/2/16 | every case passes | 6 of 6 at each, on e79327c | `test-range` |
| Line and branch coverage of the RTL | 90 % | default 95.8 % and 96.6 %, small 94.8 % and 96.8 %, every cover bin hit but those excluded with their reasons (two at the default, one at the small build); with the list `regress` (8 cases), default 95.8 % and 96.7 %, 95 of 95 bins hit and WINDOW_FAULT excluded, on e79327c | `coverage-default`, `coverage-small`, `coverage-regress` |
| Mutants killed | 30 rows, at most two waived | 38 of 43 rows killed; M01 and M57 waived as equivalent by argument, and M49, M50 and M51 (drawn over the tie contexts) survive, each equivalent by argument and listed in the known issues. M57 to M62 were drawn over the word ports, banks, granule ports, leaf and leaf output of `rh_fetch`; M16, M52, M53 and M54 left the table with their lines | `mutants` |
| Merge node proof with tie replies from a model of the engines (2 lanes, 4-bit prefixes with 2-bit suffixes): order with ties by suffix, run id and sequence, nothing lost or duplicated, end markers, network input | proof | bounded, 7 cycles; the merge network alone unbounded by induction; two complete groups after a tie reply are covered at 16 cycles, beyond the proof depth | `formal` |
| Merge node proof without tie replies (keys of at most 8 bytes): order, nothing lost or duplicated | proof | bounded, 10 cycles (order) and 9 (count) | `formal` |
| Refill bound proof: a starved leaf is served within 4 decisions | proof | unbounded (abc pdr) at 4 leaves against a model of the current caller in `rh_fetch` (registered burst offer, issue applied a cycle later), within 4 decisions and, with the bus taking every issue, within 16 cycles; every issue uses an exact pick | `formal` |
| Timing at 400 MHz, ASAP7 slow corner, before placement: `rh_check`, `rh_extract`, `rh_gather`, `rh_write`, `rh_jobseq`, `rh_host` with both multiplexers | no negative slack | +654, +295, +184, +494, +427 and +596 ps (`rh_host` on 9c433c1, whose RTL is unchanged, `rh_write` with the granule reads on 035f160, the others on 752d9bf; cells in `syn/README.rst`, `rh_write` 66,245 cells against its target of 80,000) | `syn-unit-synth-<unit>` |
| Merge node `rh_mtree_node` at the default, 400 MHz, slow corner, before placement | no negative slack, at most 50,000 cells | +371.2 ps setup (+491.7 ps flop to flop), 46,354 cells, 12,528 flops, on 61ecb15 | `syn-unit-synth-rh_mtree_node` |
| Timing of `rh_fetch` and `rh_rungen` at the default, 400 MHz, slow corner, before placement | no negative slack | +151.7 ps for `rh_fetch` (+251.8 ps flop to flop, on 61ecb15), met, and +583.6 ps (+964.3 ps flop to flop, on 967550a) for `rh_rungen`, met | `syn-unit-synth-rh_fetch`, `syn-unit-synth-rh_rungen` |
| `rh_fetch` at the default | 350,000 cells, macro bits within 1.25 times the bits kept | 470,518 cells, 36,261 flops, 768 macros at 1.09 times the bits kept, on 61ecb15 (1,095,861 cells on 2c39ec7); the cells are missed after two attempts (see known issues) | `syn-unit-synth-rh_fetch` |
| `rh_rungen` at the default | 500,000 cells, 115,000 flops | 538,134 cells, 121,883 flops, 85 macros at 1.003 times the bits kept, 462 clock gates, on 967550a, missed after two attempts (see known issues) | `syn-unit-synth-rh_rungen` |
| `rh_tiebreak` at the default on 32 word ports, 400 MHz, slow corner, before placement | no negative slack, at most 200,000 cells | +83.2 ps setup (+921.5 ps flop to flop), 151,045 cells, 23,274 flops, 272 clock gates, on 5327042 (638,414 cells on row ports before the rework) | `syn-unit-synth-rh_tiebreak` |
| Timing of the whole block at FAN_IN 8, LANES 2, 400 MHz, slow corner, before placement | no negative slack | +300.1 ps, also flop to flop (1,017,443 cells, 200,002 flops, 370 macros) on e79327c, met; worst hold -10.4 ps from `s_axil_rready`, before placement; Yosys 32 min 54 s and 3.2 GB | `synth-small`, `sta-small` |
| Timing of the whole block at the default, the unit netlists linked with the top level's own logic, 400 MHz, slow corner, before placement | no negative slack | +147.7 ps in `rh_gather`, +234.9 ps between units (`rh_jobseq` to `rh_tiebreak`), with the merge nodes, `rh_rungen` and `rh_fetch` as timing models whose own runs give +371.2, +583.6 and +151.7 ps; 3,037,429 cells, 622,425 flops, 983 macros, the 31 merge nodes counted 31 times; glue, `rh_fetch` and the node on 61ecb15, the other units on 96837a4, whose RTL of them is unchanged; `synth-default` itself not run | `sta-linked-default` |
| Synthesized small build leaving reset from X in Icarus | every control output known | known from the second clock edge, on the netlist of e79327c (1,017,443 cells with 952 clock gates), 3.5 GB to compile and 1.1 GB to simulate | `gate-reset` |
| Synthesized small build through one top-level case | passes | `odd_counts` passes on the netlist of e79327c, 23 min 32 s to build at 9.0 GB, run alone among the large jobs | `gate-top` |
| Netlists of `rh_write`, `rh_jobseq` and `rh_check` (752d9bf) at the default inside the top-level testbench, cell models generated from the Liberty views | `odd_counts` passes | passes on 73d359c, 9 min 34 s to build, 2.6 GB | `gate-units-top` |
| The same netlists each in its unit testbench | passes | all three pass on 73d359c | `gate-unit-tb` |
| Netlist of `rh_mtree_node` with its 28 clock gates (48,884 cells, 73d359c) in the two-way tree testbench | passes | passes in all four runs, 22 min 39 s to build, 1.9 GB | `gate-unit-tb GATE_TB_UNIT=rh_mtree_node` |
| Layout of `rh_check` at the default, ports timed against a virtual clock with 80 ps of launch latency | routed, no DRC, no negative slack at WC and BC | routed, 0 DRC, 25,416 cells, core 5,896 µm², utilisation 0.505, 6,317 hold buffers (9,523 with the ports on an ideal clock edge); WC setup +375.6 ps, hold +126.3 ps; BC setup +689.0 ps, hold +53.5 ps, met (RTL of 96837a4, whose `rh_check` is that of this landing, flow of c77f8f1; smallest routed tree latency at BC 85.3 ps) | `syn-unit-rh_check` |
| Layout of `rh_host` with both multiplexers at the default | the same | not routed after two attempts: with the ports on an ideal clock edge global routing had not cleared its overflow; with the virtual clock, on aa238cc, 22,564 hold buffers after the clock tree and 986 overflows at the end of global routing, all within 15 µm of the die edge (see known issues) | `pnr-grt-rh_syn_host` |
| Layout of the merge node with the input store at FAN_IN 32, LANES 2, MAX_KEY 40 | routed, no DRC, no negative slack at WC and BC | routed, 0 DRC, 30,149 cells, core 10,323 µm², utilisation 0.468; WC setup +49.3 ps, hold +145.0 ps; BC setup +584.9 ps, hold +34.8 ps, met (RTL and flow of 6820eac, whose node differs from this landing's only by the one line of `rh_mtree_window` that picks between two fixed rotations, the same function by construction and not checked by an equivalence tool; 442 hold buffers after the clock tree, 2 h 54 min of detailed routing at 9.4 GB) | `syn-unit-rh_mtree_node` |
| Layout of `rh_gather` at LANES 2 (40,638 cells in synthesis), ports timed against the virtual clock | routed, no DRC, no negative slack at WC and BC | not routed after two attempts, on e79327c: with a 2 µm macro halo global routing ended with 1,248 overflows between the register files; with 3 µm it ended with none, but detailed routing reached 16.3 GB at 40 % of its first pass (3,619 violations) and was stopped to leave memory for the other runs (see known issues) | `syn-unit-rh_gather` |
| Layout of `rh_write` at FAN_IN 8, LANES 2, MAX_KEY 24 (35,106 cells in synthesis), ports timed against the virtual clock | routed, no DRC, no negative slack at WC and BC | routed, 0 DRC, 50,016 cells, 12 macros, core 16,275 µm², utilisation 0.445, 12,072 hold buffers; WC setup +35.2 ps, hold +171.5 ps; BC setup +536.1 ps, hold +49.0 ps, met (RTL of aa238cc, flow of 50b75ac; smallest routed tree latency at BC 106.1 ps). The first attempt, with `clk_i` placed one track from its neighbours, had 2 spacing violations at that pin | `syn-unit-rh_write` |
| Layout of `rh_jobseq`, `rh_tiebreak`, `rh_fetch`, `rh_rungen`, `rh_extract` and the whole block at FAN_IN 8, LANES 2 | the same | not run. `rh_jobseq` is 62,602 cells and `rh_tiebreak` 53,514 at FAN_IN 8, LANES 2, MAX_KEY 24, past the 40,000 cells a unit layout takes here; `rh_fetch`, `rh_rungen` and `rh_extract` are larger still. The repeated parts that stand for `rh_fetch`, `rh_rungen` and `rh_tiebreak` in `make pnr` (a stream buffer leaf with its bank, 10,874 cells; the first merge cascade stage, 36,234 cells; a suffix-compare engine, 21,227 cells) are synthesized; the engine was laid out once on 21f49f9 and routed with 0 DRC and hold met, but missed setup at WC by 97.3 ps on a path from `context_level_i` to `less_o` with no flop; the other two are not laid out (`syn/README.rst`). The whole small build is 1,015,518 cells in synthesis (61ecb15), and by the memory of the two routed layouts its detailed routing would need about 250 to 320 GB against the machine's 24 GB | `syn-unit-<unit>`, `pnr-synth-<unit>`, `pnr-top` |

Both builds pass `make lint` and `make elab`. Every top-level case of `make test-top` gives exact output at both builds (32 cases at the default and 40 at the small build), checked against the reference model and NumPy's lexsort, and the port monitor checks every AR and AW against its own job's windows through the slot field of the AXI ID. The figures of `test-top`, `measure`, `coverage`, `mutants`, `formal`, `test-mtree`, `test-write` and `test-rungen` come from the clean run of e79327c described above, except the tied rates and the root round trip of the tree testbench, which name their commit, and those marked 06b5fe1 from `make regress` on the merge node with the input store before the run generation area change and the tie path rework. The synthesis figures marked 61ecb15 are of the RTL of this landing before one expression of `rh_fetch_leaf` (the granules of the last beat of a run) was rewritten as a multiply cut to the lane index in place of a shift, for slang, the same function by construction and not checked by an equivalence tool.

## Known issues

Each line is a failing test that stays in the suite, a missed target or a feature not yet built. Failing tests are matched by `dv/tests/known_issues.txt` and `dv/unit/known_issues.txt`, so they print KNOWN-FAIL without failing CI.

- The abort still rests on the memory outside `rh_fetch`. `rh_write` holds a killed slot for its granted write bursts until their responses, `rh_gather` and `rh_extract` for their own read bursts, and `rh_jobseq` completes the job only once the read multiplexer has sent or answered every request of the slot that it has taken, so an ARREADY held low delays the completion (`abort_mid_pass_ar_stall_16` and `abort_mid_pass_ar_stall_64`, `make test-top` at the small build and `make test-top-regress` at the default). No top-level case places a refused fetch request in a full grant queue at a kill (review row Q2), and none reads STATUS while a burst of an aborted job is held (Q5).
- Use case 3 is missed while the second job is still generating runs when the first job's output ends (8,639 and 3,395 idle write cycles, `make measure`). Run generation of the second job ends 5,096 and 15,537 cycles after the first job's output, and its final pass then takes about 760 cycles from its group command to its first write, most of it one full 1 KiB first burst per leaf. A shorter first burst per leaf is not built.
- Run generation reaches 0.994 records per cycle (0.9944) in the steady state of eight 4,096-record runs of 16-byte records, against 1.0, and 0.870 from the first key (`make test-rungen`, `rungen_l4_rate_rec16`). Every stage moves one record per cycle, so each half handover and each bubble of the cascade or the drain costs a run a cycle, 21 to 28 cycles per run in all. More than one record per cycle needs stages that retire two records per cycle.
- `rh_fetch` misses its target of 350,000 cells with 470,518 cells and 36,261 flops after two attempts (`make syn-unit-synth-rh_fetch` on 61ecb15; 1,095,861 on 2c39ec7). The 32 leaves take 339,618 of them, of which the word banks with their grants about 204,000, the word ports 84,018, the scheduler 20,075 and the granule ports 13,788. It meets 400 MHz before placement with +151.7 ps, on a path from `granule_req_i` through the granule port and a leaf's word grant into a bank address, and +251.8 ps flop to flop. Hold at its ports is -18.9 ps before placement and is left to the hold repair of the layout. Its macros meet the rule: 768 register files hold 1,802,240 bits for 1,646,592 kept, 1.09 times.
- The tied rate of the 8-way tree at LANES 4 is 0.974 records per cycle against 1.0 (`make test-mtree-rate-tied` on 2fbba48, printed as KNOWN-FAIL), with the engines on the testbench's model of the registered word grant. It was 1.049 with the earlier model, which granted a read in the cycle in which it was presented. Which part of the registered grant costs the cycles (a granted root read presented once more, a refused read waiting behind another read of its port, or engine reads refused on a pair held by a write read at any row) has not been traced. At the top level use case 2 gives 1.56 (`make measure`). The seed also draws the run lengths, and by hand on simulator seeds 2, 3 and 4 the same case gave 0.766, 0.947 and 0.989 records per cycle with 292, 611 and 604 records (0.762, 1.015 and 0.982 with the earlier model), so the earlier model missed the target on other seeds too.
- The port model of the tree testbench (`tb_rh_mtree`) follows the registered grant of `rh_fetch` as the documents give it, with two differences. Write granule reads are not taken from `rh_write` but drawn at random as held bank pairs (8 % of the pairs of every leaf each cycle), and words are read from the testbench's own image of each stream buffer, with no bank macros or beat writes. The architecture manual (Word banks and read ports) still lets an engine read share a bank with a write read at the same row, while the rework (Word grant path, Leaf decision) refuses it at any row. The model follows the rework, as `rh_fetch` does.
- In `make test-mtree-f2l4` the mixed case with the RTL engines on the seed `second` fails, printed as KNOWN-FAIL. The tree reports the quiet of a group killed in mid-group one cycle after the next group's first block has left the root, where the testbench wants the quiet first. The documents do not order the two. The earlier port model fails in the same way on simulator seed 39, which is not a named seed, and on seed 26 it ran without end and was stopped by hand after 12 CPU-minutes, the cause not traced. The waits for a kill point now end the run on a watchdog, which no run has yet reached, and with the new model seed 26 passes. Neither the check nor the tree was changed.
- `rh_rungen` meets 400 MHz before placement but has 538,134 cells and 121,883 flops at the default against 500,000 and 115,000 (`make syn-unit-synth-rh_rungen` on 967550a, 877,465 cells and 132,546 flops before). These are the best figures after two attempts, and both targets are missed. The stores of cascade stages 0 to 2, the twelve merge windows, the group registers, the group assembly and the queues are written through clock gates, which cuts cells but not flops. The remaining flops hold stored records, mostly the stage 0 to 2 stores (31,768), the twelve windows (34,392) and the drain leaf queues (11,392), and none of them can shrink without losing rate. Its worst path runs from the kill input to the write request output, and hold on the kill port is -18.9 ps before placement.
- `synth-default` has not been run: its units add up to about 3.0 million cells, three times the small build, which took 39 minutes of Yosys, and OpenSTA would need about 18 GB for the netlists of the whole default build. The default build is timed by `make sta-linked-default`, with the merge nodes, `rh_rungen` and `rh_fetch` as timing models extracted from their netlists, so their inner paths are those of their own runs, and a model's slack was found good to about 65 ps against its netlist.
- `rh_extract` is 182,626 cells at the default against its target of 150,000 (`make syn-unit-synth-rh_extract` on 752d9bf, 13,975 flops, 48 register-file macros), after three attempts that took it from 254,704. The span assembler holds 78,711 cells and the four key selects about 12,100 each. Its worst path (+294.8 ps at 400 MHz before placement) runs from the beat queue's read address register back to itself, 1,563 ps of it in one inverter that drives the address pins of the queue's 48 macros unbuffered; it is also the worst path of `make synth-small`. The unit is far past the 40,000 cells that a unit layout can take here.
- Layout: the unit runs now time their ports against the clock as it arrives at the earliest sink of the unit's own tree at each corner (a reference pin set after clock tree synthesis, `syn/README.rst`, Port timing). `rh_host` alone routed with this model (`make syn-unit-rh_syn_host_unit` on 020c1a9): 15,215 cells, 0 DRC, 5,232 hold buffers, WC setup +452.3 ps, hold +121.6 ps, BC setup +1,137.3 ps, hold +48.9 ps, met; the reference fell back to the root of the tree after the clock tree, because the two corners named different earliest sinks. The layouts of `rh_check`, `rh_write` and `rh_gather` were taken with a virtual clock of 80 ps at both corners, below the smallest routed tree latency of `rh_check` at BC (85.3 ps), and at WC the tree is about 1.7 times slower, so `rh_check` took 6,317 hold buffers (9,523 with the ports on an ideal clock edge). The layout of `rh_host` with the multiplexers is missed after two attempts: on ports timed against an ideal clock edge it showed -29.9 ps of setup at the slow corner with placement parasitics after the 60 ps hold repair and its global routing did not converge, and with the virtual clock (`make pnr-grt-rh_syn_host` on aa238cc) its tree of 197 to 240 ps at BC took 22,564 hold buffers and global routing ended with 986 overflows in the rows along the die edge. `rh_host` and each multiplexer are now laid out alone (`syn-unit-rh_syn_host_unit`, `syn-unit-rh_syn_axi_rd_mux`, `syn-unit-rh_syn_axi_wr_mux`). The merge node has not been laid out with the virtual clock. `rh_jobseq` stays past 40,000 cells at every size, so it has no unit layout. `rh_gather` at LANES 2 is missed after two attempts: with a 2 µm macro halo its global routing ended with 1,248 overflows between the register files, and with 3 µm global routing cleared but detailed routing grew to 16.3 GB at 40 % of its first pass, with 3,619 violations, and was stopped (`make syn-unit-rh_gather` on e79327c). Detailed routing of `rh_check` took 6.6 GB with two threads and that of the merge node 9.4 GB, so the layout of a unit near 40,000 cells may need a machine of its own. No layout of the whole block or of `rh_fetch`, `rh_rungen`, `rh_tiebreak` or `rh_extract` has been run, nor of the parts that stand for the first three.
- In the BC Liberty files 28 timing arcs of seven cells (HAxp5, XOR2 and XNOR2) have no matching timing group in the WC files that the netlist is linked against, and OpenSTA warns for each. How these arcs are timed at BC has not been checked.
- The synthesis wrappers of the repeated parts (`syn/rh_syn_fetch_leaf.sv`, `syn/rh_syn_rungen_stage.sv`) bind copies of the struct types that `rh_fetch` and `rh_rungen` declare inside the module, and nothing checks that the copies stay equal to them. A package holding those types would serve both.
- `make gate-reset` and `make gate-top` ran on the small netlist of e79327c. The read and write multiplexers have changed since (their bursts in flight are counted per client and slot), and the netlist of this landing has not been synthesized or simulated at gate level.
- `make gate-top` took 9.0 GB on the small netlist of e79327c and must run alone among the large jobs of the shared machine. The netlist of `rh_rungen` does not fit in `make gate-units-top` (about 7.5 GB in the Verilator front end on top of the default build).
- The platform's own cell models cannot be simulated in Verilator 5.052: a flop, a user-defined primitive there, does not load when its data input changes in the same time step as its clock edge, as it does behind another flop on the same clock. On them the netlists of `rh_write`, `rh_jobseq` and `rh_check` fail `odd_counts` (every job ends at once with a window fault of the extraction) and the `rh_check` netlist fails its unit testbench, while both pass with the generated models. Every Verilator gate-level run therefore uses the generated models, and the platform's models are used in Icarus only (`make gate-cells`, `make gate-unit`).
- The merge node proof with the tie model (`make formal`) is bounded at 7 cycles, so it reaches neither a step that takes records settled by a tie reply (step 7) nor a second complete group (16 cycles); those are checked only by the Verilator run of the same properties (`make formal-sva`, 4,927 groups and 5,636 tie replies). The proof without tie replies reaches 10 cycles. Induction on the node (`make formal-induct`, outside `make formal`) fails: its induction step at depth 8 breaks the order of the taken records, and its base case was stopped undecided at step 8 after 20 minutes. Only the pointers of the input stores and the group's slot have invariants, and the stored records, ranks and the outstanding request are not yet tied to the harness's record of each group. A run of `node order` with a larger depth on the node with input stores passed 7 cycles in 92 s and left step 7 undecided after 1,401 s.
- The refill bound is proven at four leaves only. Runs of the same proof at eight leaves were stopped undecided after 30 and 40 minutes. The caller of `rh_fetch_sched` is a model (`formal/refill/rh_fetch_issue_model.sv`) that restates the offer and cool-down registers of `rh_fetch` and `rh_fetch_leaf`, because those registers sit inside the state updates of the two modules, so a change to them must be made in the model too.
- The refill bound is proven for starved leaves only. An eligible leaf that still holds records can be passed over while other leaves hold smaller keys, as earliest-deadline-first intends.
- The stream-buffer bound with every prefix tied at FAN_IN 64, LANES 8 and 48-byte records (`make test-mtree-bound`, in `make regress`) passed on 9bb71e8 in 24 min 25 s of simulation after a build of 5 min 52 s (552 CPU-s, 832 MB), but that run tested more than the case was written for: a static key list made every run carry the keys of all runs before it (106,240 records in place of 2,920). The key list now starts empty for each run, and on e79327c, with the tree testbench's port model of the registered grant, the case passed with 2,920 records at 1.189 records per cycle (1.213 with the earlier model), 3 min 48 s in all with its build, after an earlier build of the same folder had filled the compiler cache (368 CPU-s, 867 MB). The build took about seven CPU hours before, because Verilator wrote the node code once per instance (63 copies at 64/8) with every loop unrolled and every operation wider than 64 bits expanded word by word. The tree testbench builds now keep loops of more than 100 statements as loops and wide operations as library calls (`-fno-expand --unroll-stmts 100`). On the top-level builds `--unroll-stmts 100` with the model cut into small functions is used, because with `-fno-expand` the cases took about twice the CPU time.
- The multiplexers still hold the first request of the host, extract and gather clients (reads) and of the host, run generation and gather clients (writes) under a new slot until every earlier burst of that client is answered, because those clients reuse one tag across jobs. Each such slot change costs up to one memory round trip.
- The 32-way tree testbench (`make test-mtree-wide`) is in `make regress`, not in CI. It takes about 6 CPU-minutes and passed 15 of 15 on the RTL of this landing. The 32-way tree runs in the top-level tests at the default build.
- The stored node records in the tree grew to about 280 kbit over 31 nodes (about 220 kbit before), because each input now stages 2 x 3 x LANES + LANES - 1 records for the three-block tie requests, although each FIFO holds two blocks fewer.
- Review row H8 (a descriptor read decided in the cycle of the CTRL write that disables its ring) is tested at the top level only at the distances that the register port allows (`descriptor_read_ctrl_race`, `make test-top`). The port answers two writes at least two cycles apart, so a CTRL response one cycle after the doorbell response cannot be placed, and two cycles after it the descriptor read has already started. With the CTRL response two to four cycles after the doorbell response, the read request reached the AXI port one to three cycles after the CTRL response. The reset procedure in `doc/interface.rst` allows this.
- `rh_gather` accepts its next command only after the previous one reports, which costs about two read latencies per job.
- A read burst of an aborted job that the memory holds can still delay other jobs (review row S1). A request outside its job's windows is answered locally only after every earlier burst of its client and slot, and it holds the read multiplexer's shared grant queue meanwhile, so a fetch burst held for 20,000 cycles ahead of a refused fetch request of the same job stops every client's reads for as long. A burst of another job no longer delays a local answer. A request is refused only when it lies outside its job's windows, which the units do not issue for a valid descriptor, and `abort_beside_held_read` (`make test-top`) found none at an abort. The grant queue is not rebuilt, and no top-level test reaches a refusal.
- The clock gates (`rh_gated_reg`) are enable flops in RTL simulation and in the proofs. The gated rows run at gate level in `make gate-unit-tb GATE_TB_UNIT=rh_mtree_node` and in `make gate-reset` and `make gate-top` on the small netlist of e79327c (952 clock gates).
- `make synth-small` took 32 min 54 s of Yosys on a loaded machine (3.2 GB, on e79327c). Yosys makes a module of every instance, so each of the leaves, word ports and merge nodes is optimized and mapped separately. `rh_fetch` alone at the default took 26 minutes.
- The mutant rows M49, M50 and M51, drawn over `rh_tiebreak_context.sv`, survive `test-mtree-f8l4`. Each changes a flag that is written again before it is read (`last_q` at a new request) or a reset value that is cleared before any request can see it (`killed_q`, `check_q`), so each is equivalent by that argument. No formal equivalence check was run, and only one more waiver is allowed, so they are listed here and in `dv/unit/known_issues.txt`.
- With prefixes tied in groups of about four the tied root rate at the default fell from 1.66 to 0.95 records per cycle with the word-serial engines, and to 0.87 with the registered word grants (`make measure`, `uc2_ties_of_four_rate`). The end prefixes of a request then mostly differ, so the engines read word 0 of every item in vain before the tied items' word 1, as the rework note works out (about 1.05). No target applies to this case.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, `rtl/rh_top.f` file list, lint waivers in `rtl/lint/` |
| `dv/` | unit testbenches in `dv/unit/`, top-level testbench in `dv/tb/`, reference model in `dv/model/`, cases in `dv/tests/cases/`, mutants in `dv/mutants/` |
| `formal/` | SymbiYosys harnesses and the SVA checkers |
| `syn/` | elaboration script, ORFS configuration, constraints, RAM macro model |
| `doc/` | specification and design documents |
| `sw/` | register header |
