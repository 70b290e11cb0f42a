# Starboard-BPU

Starboard-BPU is the branch- and value-prediction subsystem of an 8-wide RV64GC out-of-order core. It predicts one 32-byte fetch block per cycle with up to two conditional branches, and predicts the values of up to two loads per block. It is written in SystemVerilog for one clock at 333 MHz on ASAP7, with every table over 4 Kbit in an SRAM macro behind a wrapper.

## Block diagram

```
  backend redirect   predecode     commit x4                           APB4
         |               |             |                                 |
         v               v             v                                 v
  +--------------------------------------------+                  +-------------+
  | sbp_ftq  48 entries, checkpoints, retire   |--> fetch port    | sbp_pwr     |
  +--------------------------------------------+                  | registers,  |
      ^ S1 alloc, S3 write   | redirect  | retire record          | counters    |
      |                      v           v                        | filter      |
  +------------------------------+   +---------+   +-----------+ +-------------+
  | sbp_pipe  S1 -> S2 -> S3     |   | sbp_upd |   | sbp_ubtb  |   | chip and clock
  | next PC, boot address        |<->| queue,  |   | sbp_hist  |   v enables, all units
  +------------------------------+   | buffers |   +-----------+
      | S1 index, chip enables       +---------+
      v                                  | read-modify-write
  +---------+ +----------+ +------------+|+---------+
  | sbp_btb | | sbp_tage | | sbp_ittage ||| sbp_ras |
  +---------+ +----------+ +------------+ +---------+
      | S1 index                                   rename x2   writeback x3
      v                                                |            |
  +------------------------+  S5 release   +-----------------------------+
  | sbp_vp  value tables,  |-------------->| sbp_vpv  64-entry tracker   |--> value flush
  | stride, context,       |<-- commit     +-----------------------------+
  | chooser, confidence    |    training
  +------------------------+
```

## Features

- Three-stage prediction pipeline. A 64-entry micro-BTB answers in S1 with no bubble on a taken branch, and the main prediction overrides in S3 at a cost of two bubbles.
- 4,096-entry 4-way BTB with 12-bit partial tags, two branch slots per entry, 12-bit near-target offsets and a 256-entry shared far-target table, plus has-conditional, has-indirect, has-far-target and has-load hints.
- TAGE-class direction prediction: a 16K-entry bimodal base and eight 2-way tagged tables of 1,024 entries over geometric histories of 5 to 640 bits, with alternate prediction, use-alt-on-new-allocation, usefulness ageing and allocation in up to two tables on a misprediction.
- 512-entry three-table ITTAGE on path history.
- 32-entry committed return stack plus a 48-entry speculative linked queue, with exact repair from per-entry checkpoints.
- Speculative global and path history in circular buffers with 16 folded registers that advance by up to two bits a cycle and are recomputed in one cycle on a redirect.
- 48-entry FTQ with in-order retire, exactly once per entry.
- Commit-time update engine with a 16-entry queue, per-table write-back buffers and counted drops.
- Load value predictor with 3,072 narrow and 1,024 wide entries, 6-bit partial tags and exclusive allocation. A stride component with in-flight counts and a context component (last four values, a value-history pattern and a shared 256-entry pattern table) are chosen per entry by a 2-bit chooser, behind a 3-bit probabilistic confidence. Entries move between the narrow and wide ways in both directions, and two trainings can land in one cycle. A wide training of another load does not evict a confident or recently trained wide entry, so two wide loads of one window do not replace each other. A drop that finds no free drop mark holds releases for its own set only. A 64-entry tracker validates the released values.
- APB4 registers with per-component enables, a gating enable, a clock-force bit, a table re-sweep command and 64-bit performance counters, which count every SRAM read enable of the design by class (lookups, the update engine's read-modify-write reads, the value training's row fetches and the FTQ's metadata reads).
- Read gating: SRAM chip enables follow the kind hints of the micro-BTB entry or of a tagged window hint array, and a presence filter in flops (the valid bit and one tag bit of every tagged way) skips a tagged table only when it cannot hit.
- Clock gating: five unit groups (pipeline, tables, update engine, value predictor, tracker) are clocked only while they have work or had it in the cycle before, and every gate is open during reset.

## Running

The design and tests need Verilator 5.052 (with `verilator_coverage`), slang, Verible, Yosys with `read_slang`, and for the workloads `gcc-riscv64-unknown-elf` and `qemu-user` (Debian). `bash .ci/run` installs the Debian packages and runs `make lint`, `make elab`, `make test COVERAGE=1`, `make coverage-report`, `make formal` and `make mutants`, and ends with one `N passed, N failed` line over all of them. The tests run once, on simulators built with coverage, and the coverage step checks the data of that run. A step that fails does not stop the later ones.

One run on a clean clone of commit `fcb22b5` with an empty HOME, on an 8-core machine that was also running a layout, took 57 minutes and ended with `207 passed, 0 failed`. The steps took 97 s (lint), 182 s (elab), 1,576 s (test, 65 passed), 2 s (coverage, 105 passed), 799 s (formal, 6 passed, one proof after another) and 752 s (mutants, 29 passed, with the waived mutant 30 reported as known). The later commits change only documents. CI has not been timed on two cores: a run under `taskset -c 0,1` on an earlier commit, on a machine loaded by other jobs, took 5,414 s for its test step alone and was stopped before its mutants, so whether it fits well inside 120 minutes there is not known.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang over `rtl/sbp.f`, with and without assertions, and a check that Verible would change no RTL file |
| `make format` | Formats the RTL in place with Verible |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Builds the workload traces, then runs every unit and top-level test and prints `N passed, N failed` |
| `make coverage` | Runs every test with line and branch coverage, then checks the figures and cover points (see the Coverage section of the Verification chapter) |
| `make coverage-report` | Checks the coverage data of the last `make test COVERAGE=1` or `make coverage` without running the tests |
| `make formal` | Runs the SymbiYosys proofs of `dv/formal/` (FTQ order, value-store ownership, update engine applied once and drain, tracker, bank ports) and prints `N passed, N failed` |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy and runs its test (see `doc/mutants.rst`) |
| `make traces` | Builds the RV64GC workloads and turns their QEMU logs into commit traces |
| `make synth`, `make synth-<unit>` | ASAP7 synthesis and timing with the OpenROAD flow (outside CI) |
| `make pnr`, `make pnr-<unit>` | ASAP7 layout of each unit with the OpenROAD flow, from synthesis to the routed design, and one line per run (outside CI) |
| `make netlist-test` | Simulates the netlist of `make synth` in the Verilator harness against the reference model, and from an unknown state through reset in Icarus Verilog (outside CI) |

The top-level tests run in lockstep with the C++ reference model in `dv/model/ref/`, which is written from the documents and compared with the design at every port and on every update record in every cycle (see `doc/reference_model.rst`). Assertions bound into the top (`rtl/core/sbp_top_sva.sv`) check the three invariants of the requirements on the design in every test. The five tests that measure a target judge the design alone, so that each target fails on its own when it regresses, and three `_ref` tests repeat their scenarios in lockstep. Every lockstep run finishes with no difference. Pass `+no_ref` to the simulator to run the design alone.

Spike is not served by any package registry reachable here. The commit logs come from QEMU user mode (`qemu-riscv64` from Debian's `qemu-user`) instead, as described in `doc/workloads.rst`.

## Measured results

Each figure names the make target that measured it. The figures come from one run of each test within the CI run named under Running, with its fixed seeds, the reference model off (`+no_ref`). "Whole set" is every workload trace of `make traces`, run once with gating on and once with it off.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Fetch blocks per unstalled cycle, micro-BTB-resident loop | at least 0.95 | 0.985 (synthetic loop), 0.982 (`ubtb_loop`) | `make test-top_zero_bubble` |
| Backend redirect to first corrected block on the fetch port | at most 2 cycles | 2 cycles in every one of 14,480 samples | `make test-top_redirect_latency` (and `top_latency_full` for a full FTQ) |
| SRAM read enables per 1,000 committed instructions, gating on over off, every macro read enable counted | at most 50% | 42.1% over the whole set (3,606.1 against 8,555.8), with the update engine's and the FTQ's reads; 29.8% to 52.3% per program | `make test-top_power_reads` |
| Conditional mispredictions per 1,000 instructions, rise with gating | at most 1% | -0.20% over the whole set (18,312 against 18,349) | `make test-top_power_mispredict` |
| Value storage by the cost study's bit-cost equations, against a full-tag full-width table of 4,096 entries | at most 50% | 45.6% (742,400 against 1,629,184 bits, pattern table and the wide way's recency bits included) | `make test-vp_storage` |
| Correct used value predictions over the workload set | at least 99.5% | 99.850% of 53,830 validated predictions | `make test-top_value_accuracy` |
| Dropped updates per 1,000 blocks, gating on, whole set | reported | 0.11 | `make test-top_power_reads` |

Value coverage (used predictions per committed load) per program, from `make test-top_value_accuracy` with gating on:

| Program | Coverage | Accuracy |
| --- | --- | --- |
| counter_loop | 96.4% | 99.91% |
| window_straddle | 93.9% | 100% |
| strided_sum | 65.8% | 99.95% |
| narrow_wide | 54.4% | 99.71% |
| jump_table | 9.5% | 99.88% |
| hash_probe, many_functions, recursion | under 0.6% | 81.6% to 100% |
| pointer_chase, ubtb_loop | 0% | no prediction used |

`pointer_chase` walks a 512-node ring and `ubtb_loop` cycles through eight values, both more than the four values an entry holds, so neither gets a context prediction. The directed context tests reach 94.4% to 96.9% coverage with at most three wrong values each (`top_value_cycle3`, `top_value_ring`, `top_value_stride_cycle`, `top_value_cycle_cross`, with the reference model off).

Synthesis with the OpenROAD flow on ASAP7 at 3.0 ns (details in `doc/synthesis.rst`): `make synth` on the whole design of commit `c53638f` finished its Yosys step in 3,803 s with 89,389 registers, 46 macros and no flop array over 4,096 bits. As synthesized it fails by 325.3 ps (3,071 endpoints) on two paths, the value store's bank arbitration behind the S1 lookup valid, which the S3 override decides late, and the power unit's 64-bit add of `SRAM_RD_TOTAL` behind the TAGE chip enables (-252.4 ps). The floorplan repair brought the worst slack to -2.0 ps with 10 failing endpoints, all on the first path, and the target did not pass. Both paths were restructured afterwards without a change at the ports: the store computes its arbitration for every case of the lookup and the late valid only selects, and the counters add their events one cycle late behind a pending increment that every read includes. The FTQ's allocation decision and the tracker's free-slot search were registered or restructured as well. Units synthesized alone after these changes (`make synth-<unit>`, 600 ps port delays, before placement) have 60.9 ps of slack in `sbp_vp` (the training queue's drop-mark path), 623.5 ps in `sbp_vpv`, 1,543.1 ps in `sbp_pwr`, 635.1 ps in `sbp_upd` and 1,051.4 ps in `sbp_ftq`. A later run on commit `191c7ef`, before those two changes but with the two new read counters, failed by 708.1 ps as synthesized on the same counter add and by 351.1 ps on the store. The whole design has not been synthesized on the final commit. `make pnr-pipe` placed and routed `sbp_pipe` (commit `c53638f`) with every net routed, no DRC violation, 505.9 ps of setup slack at WC and 39.4 ps of hold slack at BC. `make pnr-ras` (33,009 instances, commit `16c5767`) passed placement and clock-tree synthesis and had not finished detailed routing when these figures were written. `make pnr-ittage` failed in CTS, where the hold repair reached the flow's buffer limit on paths from input ports at their 100 ps minimum delay (worst -29.9 ps at BC). No other unit has been laid out. On the whole-design netlist of `c53638f`, the reset test from an unknown state in Icarus Verilog passed (`make netlist-reset-x`), and the lockstep harness run (`make netlist-harness`) has not finished.

## Known issues

- Timing is not met on the whole design as last measured. `make synth` on commit `c53638f` fails by 325.3 ps as synthesized, and on `191c7ef` by 708.1 ps, on the value store's bank arbitration behind the S1 lookup valid and on the power unit's 64-bit add of `SRAM_RD_TOTAL`. Both were restructured afterwards, and the whole design has not been synthesized again on the final commit (see above). In `make synth-vp` the training queue's drop-mark path from the store's sweep flag has only 60.9 ps of slack, and `s1_index_hash` had 303.9 ps in the whole-design run, so both are at risk after placement.
- Layout covers only part of the design. `make pnr-pipe` passes, `make pnr-ras` had not finished routing, `make pnr-ittage` fails hold repair in CTS (the flow's buffer limit on input paths whose 100 ps minimum delay does not cover the propagated clock at the macros, worst -29.9 ps at BC), and the other units have not been laid out. `make pnr` as a whole has not been run. `sbp_ubtb`, `sbp_hist`, `sbp_vpv` and `sbp_upd` are past about 40,000 cells and take their sizes from package constants, so they can only be laid out whole.
- The gate-level lockstep run (`make netlist-harness`) has not finished on the whole-design netlist: Verilator's front end held 8.5 GB after 21 minutes and was stopped. The reset test from an unknown state (`make netlist-reset-x`) passed on the netlist of `c53638f`.
- CI on two cores has not been timed in full. A run under `taskset -c 0,1` on an earlier commit, on a machine loaded by other jobs, took 5,414 s for its test step alone and was stopped before its mutants.
- `sbp_hist` reaches 82.8% of its line points. All five missed points are in constant functions that run only at elaboration, so no test can reach them, and they are not excluded.
- The update engine's drain bound is checked by `make formal` only to 32 cycles from reset, which covers no drain that starts with full buffers, and `RowsNeedWork_A`, the argument for dropping the busy output's buffer-row term, is checked in simulation only.
- Two wide loads of one window share the single wide way, so only one of them is predicted while both run. After a set's hold ends, the load whose training was lost can release one wrong value, which validation catches at the cost of a value flush. Under sustained overflow a hold has no bound in cycles (309 cycles in the `overflow` scenario of `unit_vp`).
- `top_value_mark_burst` reaches a confident prediction of the held set in S4 or S5 at the start of a hold only twice. No top-level test has the earlier of two narrow entries that turn wide lose the wide way, or a takeover at the fourth training of a resident below full confidence (`unit_vp` covers the takeover at the bound).
- Mutant 30 is waived with its reason in `doc/mutants.rst`. The table-unit refactor that added `sbp_bank_port` was checked by the unit and top-level tests, not by an equivalence proof.
- The micro-BTB has no unit testbench of its own; `unit_pipe` and the top-level tests exercise it.
- The macro simulation models of the netlist test (`dv/netlist/models`) were written once by a shell loop and are kept as source; that loop is not part of the project.
- The unit testbenches were written alongside their RTL, so their reference models are not independent of the design. The top-level harness and the reference model were written from the documents alone.

## Documents

`doc/` holds the user guide in reStructuredText: `architecture.rst`, `interface.rst` (ports and collision rules), `registers.rst` (with the C header `sw/sbp_regs.h`), one document per unit under `doc/units/` (the power chapter is `doc/units/pwr.rst`), `verification.rst`, `reference_model.rst`, `workloads.rst`, `synthesis.rst`, `mutants.rst` and `design_review.rst`.
