# Rhine-MSE

Rhine-MSE is a memory-to-memory merge-sort engine for the storage-side card of a seismic data server. It sorts a survey's traces by a key built from their headers and writes the sorted trace index list, and it can then gather the whole traces into sorted order. It is synthesizable SystemVerilog with one clock and an AXI4-Lite register port, one AXI4 master (LANES x 128-bit data) and one interrupt.

```
   AXI4-Lite ──► rh_host ──descriptors──► rh_jobseq ──commands, kill──► units
                    ▲  └── completions ◄──┘     └── windows ──► guard
                    │
   headers ──► rh_extract ──keys──► rh_rungen ──runs──► scratch
   runs    ──► rh_fetch ──leaves──► rh_mtree ──root──► rh_write ──► index list
                  ▲  ▲                  │                 │  └────► rh_check
                  │  └── rows ── rh_tiebreak ◄── ties ────┘
                  └──────────── rows, frees ──────────────┘
   traces  ──► rh_gather ──► trace output
               all requests ──► rh_axi_rd_mux / rh_axi_wr_mux (window guard) ──► AXI4 master
```

## Features

- Key schema of up to eight fields of 1, 2, 4 or 8 bytes, big- or little-endian, unsigned, two's complement or IEEE 754 binary32/binary64 in totalOrder, ascending or descending; keys of 1 to MAX_KEY bytes.
- Stable sort: records with equal keys keep their trace index order.
- High- and normal-priority descriptor rings, a completion ring with tagged entries in any order, one level interrupt.
- Up to four jobs in flight, each with its own schema, key length and trace length; register settings apply from the next accepted job.
- Validation of every descriptor before any memory traffic, and a guard that checks every AXI request against the job's five address windows.
- Run generation with a 16-record odd-even merge sort network and a local merger, merge passes through a FAN_IN-way tree of merge nodes with a merge-path select, suffix tiebreak engines for keys longer than 8 bytes, and an earliest-deadline-first refill scheduler.
- Output check per job (key order, count and index checksum), optional gather of whole traces with byte-lane realignment.
- Abort by descriptor tag and bus-error handling that drain only the affected job.

Configuration is one struct, `rh_pkg::rh_cfg_t` (`fan_in` 8 to 64, `lanes` 2 to 8, `max_key` 8 to 40; default 32, 4, 40). `rtl/top/rh_top_flat.sv` wraps `rh_top` with plain AXI port names and integer parameters. Software sees the registers through `sw/rh_regs.h`. The interface is specified in `doc/interface.rst`, the design in `doc/architecture.rst`, the review of the plan in `doc/design_review.rst` and the tests in `doc/verification.rst`.

## Build and test

The test command is `make ci`, which `.ci/run` calls after installing the Python packages in `dv/requirements.txt`. Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Verible and Python 3 with NumPy.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the small build, Verible format check, register header check |
| `make elab` | Yosys elaboration of both builds: no latch, no combinational loop, no undriven or multiply driven net |
| `make test` | unit testbenches and the top-level tests at both builds |
| `make formal` | SymbiYosys proofs of the merge node and the refill bound, and the same properties as SVA in Verilator |
| `make mutants` | the mutant table of deliberate test bugs, each applied to a copy and run against its test |
| `make coverage` | line coverage of the RTL from the top-level tests |
| `make measure` | the use-case rates at the default build |
| `make synth`, `make pnr` | OpenROAD-flow-scripts on ASAP7, outside CI (see `syn/README.rst`) |

The shipped builds are `default` (FAN_IN 32, LANES 4, MAX_KEY 40) and `small` (FAN_IN 8, LANES 2, MAX_KEY 24).

## Results

RESULTS_TABLE

## Known issues

KNOWN_ISSUES

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, `rtl/rh_top.f` file list, lint waivers in `rtl/lint/` |
| `dv/` | unit testbenches in `dv/unit/`, top-level testbench in `dv/tb/`, reference model in `dv/model/`, cases in `dv/tests/cases/`, mutants in `dv/mutants/` |
| `formal/` | SymbiYosys harnesses and the SVA checkers |
| `syn/` | elaboration script, ORFS configuration, constraints, RAM macro model |
| `doc/` | specification and design documents |
| `sw/` | register header |
