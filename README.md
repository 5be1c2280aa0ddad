# Rhine-MSE

Rhine-MSE is a memory-to-memory merge-sort engine for a seismic data server. It sorts a survey's traces by a key built from their headers, writes the sorted trace index list and can gather the traces in sorted order. It has one clock, an AXI4-Lite register port, an AXI4 master of LANES x 128 bits and one interrupt.

```
                 +------ completions ------+
                 v                         |
AXI4-Lite --> rh_host --descriptors--> rh_jobseq --commands, kill--> units

headers --> rh_extract --keys--> rh_rungen --runs--> scratch
runs    --> rh_fetch --leaves--> rh_mtree --root--> rh_write --> index list
             ^    |                ^   |             |    |
             |    +--words--> rh_tiebreak            |    +--> rh_check
             +------------ granules, frees ----------+
traces  --> rh_gather --> sorted traces

all requests --> rh_axi_rd_mux, rh_axi_wr_mux (window guard) --> AXI4 master
```

## Features

- Key schema of up to eight fields of 1, 2, 4 or 8 bytes, either byte order, unsigned, two's complement or IEEE 754 binary32/binary64 in totalOrder, ascending or descending.
- Keys of 1 to MAX_KEY bytes, merged on an 8-byte prefix with a suffix tiebreak, in stable order.
- Two descriptor rings and a completion ring with tagged entries in any order.
- Up to four jobs in flight with different schemas, key lengths and trace lengths.
- Descriptors validated before any write, and each AXI request checked against its job's windows.
- Output check of key order, count and index checksum per job.
- Optional gather of whole traces with byte-lane realignment.
- Aborts and bus errors drain only the affected job.

## Configuration

The block takes one struct, `rh_pkg::rh_cfg_t`, with `fan_in` (8, 16, 32 or 64), `lanes` (2, 4 or 8) and `max_key` (8 to 40). The default, `rh_pkg::RhCfgDefault`, is 32, 4 and 40. `rtl/top/rh_top_flat.sv` wraps `rh_top` with plain AXI ports and the integer parameters `FanIn`, `Lanes` and `MaxKey`. The register header is `sw/rh_regs.h`.

The interface is specified in `doc/interface.rst` and the design in `doc/architecture.rst`. `doc/design_review.rst` holds the review of the plan, `doc/verification.rst` the tests, proofs, coverage and mutants, and `syn/README.rst` synthesis, layout and gate-level simulation.

## Build and test

`.ci/run` installs `make` and `ccache` where they are missing, checks the other tools, installs `dv/requirements.txt` with pip and runs the test command, `make ci`, on three quarters of the cores. The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices, Verible, gcc, ccache and Python 3 with NumPy. `make synth` and `make pnr` use OpenROAD-flow-scripts on ASAP7, and `make gate` also uses Icarus Verilog 13.

| Target | In CI | Action |
|---|---|---|
| `lint` | yes | Verilator `-Wall`, slang, Verible, register header |
| `elab` | yes | Yosys, no latch, combinational loop, undriven or multiply driven net |
| `test` | yes | `test-top`, `measure` and `test-units` |
| `coverage` | yes | lines, branches and cover bins of the list `top` |
| `formal` | yes | proofs, and their properties as SVA in Verilator |
| `mutants` | yes | deliberate test bugs, each on a copy |
| `regress` | no | all unit tests, random cases, list `regress`, use cases over seeds, more builds |
| `synth`, `pnr`, `gate` | no | see `syn/README.rst` |

The shipped builds are `default` (FAN_IN 32, LANES 4, MAX_KEY 40) and `small` (8, 2, 24). A clean `.ci/run` must stay under 180 core-minutes of CPU time, so that it passes within 120 minutes on two cores. A clean `.ci/run` of 725691e with an empty HOME passed on eight cores in 29 min 50 s (`make ci` 1,788 s) and used 174 core-minutes of CPU, while two layouts ran on four of the cores.

## Results

Figures are from the default build unless stated. Synthesis is at 400 MHz, slow corner, before placement. Unit area targets are those of the architecture manual (Budgets).

| Figure | Target | Measured | `make` | Commit |
|---|---|---|---|---|
| Use case 1, records per cycle | at least 3.6 | 3.91 | `measure` | 061273f |
| Use case 2, records per cycle, first or second suffix word deciding | at least 1.0 | 1.56 and 1.26 | `measure` | 061273f |
| Use cases 1 and 2 over five named seeds, lowest | at least 3.6 and 1.0 | 3.89 (use case 1), 1.56 and 1.25 (use case 2, first or second suffix word deciding) | `measure-seeds` | 90575f5 |
| Use case 3, idle write cycles, second job's runs ready or still generating | at most 256 | 74 ready, 3,395 and 8,639 generating (missed) | `measure` | 061273f |
| Use case 4, cycles from ABORT to completion, mid-pass, mid-gather alone and beside two jobs | at most 4,096 | 19, 56 and 117 | `measure` | 061273f |
| Use case 4, queued aborts, held reads, ARREADY low and aborts in mid-group, both builds | at most 4,096 | 14 to 510 | `test-top` | 061273f |
| Use case 4, a job aborted while queued behind another job's extraction, run generation or final pass, both builds | at most 4,096 | 14 to 111 | `test-top` | 849acbe |
| Exact against the reference model | all jobs exact | 46 cases (default) and 57 (small) on 725691e, 13 random at each build on e79327c | `test-top`, `test-random` | 725691e, e79327c |
| Index order against NumPy lexsort | equal | equal in the same cases | `test-top`, `test-random` | 061273f, e79327c |
| Whole block slack, 8/2/24 | at least 0 | +300.1 ps | `sta-small` | e79327c |
| Whole block slack, linked netlists | at least 0 | +147.7 ps | `sta-linked-default` | 61ecb15, 96837a4 |
| Coverage, lines and branches | 90 % | 95.8 and 97.4 % (default), 94.9 and 97.7 % (small, without the known-issue case that ends on its watchdog), every cover bin hit but one excluded at the default with its reason | `coverage` | 725691e |
| Mutants | 30 rows, at most 2 waived | 43 rows, 39 killed by a test, M01 proven equivalent by eqy and M49 to M51 by an SBY miter, none waived | `mutants` | 725691e |
| Merge node proofs, with tie model and untied | proof | bounded, 7 cycles, untied 10 (order) and 9 (count) | `formal` | 061273f |
| Refill bound, 4 decisions, 4 leaves | proof | unbounded | `formal` | 061273f |
| Small netlist from X | outputs known | from the second edge | `gate-reset` | e79327c |
| Small netlist, one case | passes | passes | `gate-top` | e79327c |
| `rh_host` with the multiplexers, `rh_jobseq`, `rh_check`, `rh_gather` | slack at least 0 | +595.6, +426.8, +654.3 and +184.3 ps | `syn-unit-synth-<unit>` | 9c433c1, 752d9bf |
| `rh_extract` | 150,000 cells | 182,340 cells (missed), 14,019 flops, +294.8 ps | `syn-unit-synth-rh_extract` | f7d01c1 |
| `rh_rungen` | 500,000 cells, 115,000 flops | 542,804 cells, 123,702 flops (both missed), +1,003.3 ps | `syn-unit-synth-rh_rungen` | bf1a822 |
| `rh_fetch` | 350,000 cells | 470,518 cells (missed), 36,261 flops, +151.7 ps | `syn-unit-synth-rh_fetch` | 61ecb15 |
| `rh_mtree_node` | 50,000 cells | 46,354 cells, 12,528 flops, +371.2 ps | `syn-unit-synth-rh_mtree_node` | 61ecb15 |
| `rh_tiebreak` | 200,000 cells | 151,045 cells, 23,274 flops, +83.2 ps | `syn-unit-synth-rh_tiebreak` | 5327042 |
| `rh_write` | 80,000 cells | 66,245 cells, 9,804 flops, +493.6 ps | `syn-unit-synth-rh_write` | 035f160 |

## Layout

`make pnr` lays out both builds unit by unit, every unit whole: at the default up to 40,000 cells, otherwise at 8/2/24 (the merge node at 32/2/40, `rh_jobseq` at the default), and prints a PASS or MISS line per unit. Ports launch at a pin of the unit's own clock tree no later than its earliest sink at each corner. Each wire between units is budgeted once, half the cycle less the uncertainty on each side, with per-wire rows where a unit passes an input straight to an output, and `rst_ni` is timed, so recovery and removal are checked. `syn/README.rst` gives every run's figures.

- Routed with every check met (`syn-unit-<run>`, flow of f84b67b, RTL of a89ebfd): `rh_check`, `rh_host` alone, the read multiplexer alone and the write multiplexer alone (its wrapper of a89ebfd, without the slot hold of `rh_top`), at the default.
- `rh_write`, the merge node, `rh_gather` and `rh_jobseq` reached global routing. The first two lost detailed routing to the out-of-memory killer while five layouts shared the machine.
- `rh_tiebreak`, `rh_extract`, `rh_fetch`, `rh_mtree` and `rh_rungen` pass input ports to output ports with no flop (worst -602.8 ps in `rh_rungen`, `pnr-synth-<unit>` at 8/2/24), so they cannot pass a layout yet.

## Known issues

Failing tests are listed in `dv/tests/known_issues.txt` and `dv/unit/known_issues.txt` and print KNOWN-FAIL.

- Use case 3 is missed while the second job still generates runs, because its final pass then needs about 760 cycles to its first write.
- Run generation gives 0.994 records per cycle against 1.0 for 16-byte records (`test-rungen`), because each stage moves one record per cycle.
- The tied root rate of the 8-way tree is 0.974 against 1.0 (`test-mtree-rate-tied`, 78d39aa). Every refusal follows the grant rules of the banks, and the root reads lose most cycles to other reads of their leaf output class (671) and to the other root read of their port (656).
- `rh_extract` misses its target, mostly in the span assembler (78,711 cells).
- `rh_fetch` misses its target, mostly in the word banks (about 204,000 cells).
- `rh_rungen` misses both targets, because its flops hold records that cannot shrink without losing rate.
- `make pnr` does not pass, for the units listed under Layout.
- `make pnr` does not lay out the whole block at FAN_IN 8, LANES 2, as the requirements ask, because detailed routing of its one million cells would need about 260 to 300 GB by the 10.2 to 12.7 GB measured for 35,000 to 50,000 cells, and this machine has 24 GB.
- `rh_tiebreak` passes `tie_req_valid_i` to `tie_req_ready_o` and `word_credit_i` to `word_req_o` with no flop (-472.9 ps at 8/2/24, -791.7 ps at the default). Registering its request grant cost tied rate (0.974 to 0.927 in `test-mtree-rate-tied`) and was not taken. `rh_extract`, `rh_fetch`, `rh_mtree` and `rh_rungen` pass their kill inputs to their quiet outputs with no flop (-241.3 ps at f7d01c1, -313.6 and -204.4 ps at a89ebfd, and -287.7 ps at bf1a822), and `rh_rungen` also to `wr_req_valid_o`, `rpt_valid_o` and `key_ready_o` (-602.8 ps at bf1a822). A cut of the tree's kill must keep `rh_tiebreak` refusing a request of the killed slot in the kill's cycle, because it marks only contexts already busy at the kill.
- A killed context of `rh_tiebreak` holds its slot until its word reads are answered, and those reads wait in the word ports of `rh_fetch` behind the reads of other jobs on the same leaf, whose grant order is fixed. No bound inside 4,096 cycles follows from the grant rules for a tied job that keeps re-reading that leaf. Found by reading, with no test.
- While the memory holds a write response of one pass, `rh_write` reports no later group, because it reports OK groups in order from the head of its group table. The next pass of a later job, and the completion of a later job whose final pass is written, wait for that response. `bus_error_pair_writer_two_jobs` holds job 0's response until job 1 presents an index-list burst, which at the small build needs job 1's first pass to be reported, so the case cannot finish there. It passes at the default build, where job 1 has one pass.
- `make synth` was not run on this RTL here. Its `sta-default` needs about 18 GB, and the default is otherwise timed with unit models good to about 65 ps.
- Detailed routing needs 10 to 13 GB for 30,000 to 50,000 cells, so `rh_mtree`, `rh_extract`, `rh_fetch` and `rh_rungen` at 8/2/24 (92,000 to 408,000 cells) are past what a 24 GB machine can route.
- 28 BC Liberty arcs of HAxp5, XOR2 and XNOR2 have no WC match, and their BC timing is not checked.
- `make gate-top` needs about 9 GB, and the `rh_rungen` netlist does not fit in `gate-units-top`.
- The node proof with ties reaches no tied step and no second group, which only `formal-sva` checks. `formal-induct` fails for want of invariants.
- The refill bound is proven for starved leaves at four leaves only, against a model of its caller that must follow `rh_fetch`.
- An abort waits for the job's write responses, the read bursts of `rh_extract` and `rh_gather` and ARREADY, so a memory that holds them delays it. No case reads STATUS while such a burst is held.
- A refused read holds the shared grant queue until earlier bursts of its client and slot return. Only `gather_index_window_fault` reaches a refusal at the top level, with no other burst of its client and slot held.
- Clients that reuse one tag across jobs are held at a change of slot for up to one memory round trip.
- `rh_gather` takes a command only after the previous one reports, which costs about two read latencies per job.
- The register port spaces writes two cycles apart, so `descriptor_read_ctrl_race` cannot place a CTRL write in the cycle a descriptor read is decided.
- The tree testbench models write reads as random bank-pair holds, not as the reads of `rh_write`.
- Prefixes tied in groups of four give 0.87 records per cycle (`uc2_ties_of_four_rate` in `regress`), with no target.
