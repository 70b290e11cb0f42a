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
- Load value predictor with 3,072 narrow and 1,024 wide entries, 6-bit partial tags and exclusive allocation. A stride component with in-flight counts and a context component (last four values, a value-history pattern and a shared 256-entry pattern table) are chosen per entry by a 2-bit chooser, behind a 3-bit probabilistic confidence. Entries move between the narrow and wide ways in both directions, two trainings can land in one cycle, and a 64-entry tracker validates the released values.
- APB4 registers with per-component enables, a gating enable, a clock-force bit, a table re-sweep command and 64-bit performance counters.
- Read gating: SRAM chip enables follow the kind hints of the micro-BTB entry or of a tagged window hint array, and a presence filter in flops (the valid bit and one tag bit of every tagged way) skips a tagged table only when it cannot hit.
- Clock gating: five unit groups (pipeline, tables, update engine, value predictor, tracker) are clocked only while they have work or had it in the cycle before, and every gate is open during reset.

## Running

The design and tests need Verilator 5.052 (with `verilator_coverage`), slang, Verible, Yosys with `read_slang`, and for the workloads `gcc-riscv64-unknown-elf` and `qemu-user` (Debian). `bash .ci/run` installs the Debian packages and runs `make lint`, `make elab`, `make test COVERAGE=1`, `make coverage-report`, `make formal` and `make mutants`, and ends with one `N passed, N failed` line over all of them. The tests run once, on simulators built with coverage, and the coverage step checks the data of that run. A step that fails does not stop the later ones.

One run on a clean clone of commit `77712f9` (this branch merged with the main line of that time) on the 8-core machine took 83 minutes and ended with `172 passed, 19 failed`. The steps took 88 s (lint), 159 s (elab), 2,996 s (test), 7 s (coverage), 0 s (formal) and 1,715 s (mutants). Other jobs shared the machine at a load average of 25 to 30 for the whole run, so these times are an upper bound. The failures were the four random tests, `unit_pwr` and `unit_pipe` in the test step, 11 checks of the coverage step (the missing `unit_pwr` data and 10 cover points of the random tests), the missing `make formal` target, and mutant 13, whose test is `unit_pwr`. `unit_pipe` stopped on a Verilator warning of its coverage build, which the next commit turns off. A run under `taskset -c 0,1` (two cores) on another clean clone of the same commit, started at the same time, took 44 s (lint), 141 s (elab) and 5,414 s (test), with the same test and coverage results. It was stopped as its mutants step began, 100 minutes after the start, so no full two-core time was measured. Its mutants run one at a time there, and they took 1,715 s four at a time on eight cores, so the whole run on two cores would not finish well inside 120 minutes under that load.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang over `rtl/sbp.f`, with and without assertions, and a check that Verible would change no RTL file |
| `make format` | Formats the RTL in place with Verible |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Builds the workload traces, then runs every unit and top-level test and prints `N passed, N failed` |
| `make coverage` | Runs every test with line and branch coverage, then checks the figures and cover points (see the Coverage section of the Verification chapter) |
| `make coverage-report` | Checks the coverage data of the last `make test COVERAGE=1` or `make coverage` without running the tests |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy and runs its test (see `doc/mutants.rst`) |
| `make traces` | Builds the RV64GC workloads and turns their QEMU logs into commit traces |
| `make synth`, `make synth-<unit>` | ASAP7 synthesis and timing with the OpenROAD flow (outside CI) |
| `make pnr`, `make pnr-<unit>` | ASAP7 layout of each unit with the OpenROAD flow, from synthesis to the routed design, and one line per run (outside CI) |
| `make netlist-test` | Simulates the netlist of `make synth` in the Verilator harness against the reference model, and from an unknown state through reset in Icarus Verilog (outside CI) |

The top-level tests run in lockstep with the C++ reference model in `dv/model/ref/`, which is written from the documents and compared with the design at every port and on every update record in every cycle (see `doc/reference_model.rst`). Assertions bound into the top (`rtl/core/sbp_top_sva.sv`) check the three invariants of the requirements on the design in every test. The five tests that measure a target judge the design alone, so that each target fails on its own when it regresses, and three `_ref` tests repeat their scenarios in lockstep. Every lockstep run finishes with no difference. Pass `+no_ref` to the simulator to run the design alone.

Spike is not served by any package registry reachable here. The commit logs come from QEMU user mode (`qemu-riscv64` from Debian's `qemu-user`) instead, as described in `doc/workloads.rst`.

## Measured results

Each figure names the make target that measured it. The figures come from one run of each test on the design of this commit, with its fixed seeds, the reference model off (`+no_ref`). "Whole set" is every workload trace of `make traces`, run once with gating on and once with it off.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Fetch blocks per unstalled cycle, micro-BTB-resident loop | at least 0.95 | 0.985 (synthetic loop), 0.982 (`ubtb_loop`) | `make test-top_zero_bubble` |
| Backend redirect to first corrected block on the fetch port | at most 2 cycles | 2 cycles in every one of 14,480 samples | `make test-top_redirect_latency` (and `top_latency_full` for a full FTQ) |
| SRAM read enables per 1,000 committed instructions, gating on over off | at most 50% | 33.3% over the whole set (2,465.4 against 7,411.7); 16.4% to 48.1% per program | `make test-top_power_reads` |
| Conditional mispredictions per 1,000 instructions, rise with gating | at most 1% | -0.20% over the whole set (18,312 against 18,348) | `make test-top_power_mispredict` |
| Value storage by the cost study's bit-cost equations, against a full-tag full-width table of 4,096 entries | at most 50% | 45.4% (740,352 against 1,629,184 bits, pattern table included) | `make test-vp_storage` |
| Correct used value predictions over the workload set | at least 99.5% | 99.862% of 53,803 validated predictions | `make test-top_value_accuracy` |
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

Synthesis with the OpenROAD flow on ASAP7 at 3.0 ns (details in `doc/synthesis.rst`): `make synth` on the whole design (commit `d35da27`, ABC area script) finished its Yosys step in 3,278 s with 89,388 registers, 46 macros and no flop array over 4,096 bits, but fails timing as synthesized by 218,124.4 ps, and the run was stopped in the floorplan step. Yosys had merged the reset synchronizer's data copy into its last stage, so the 37,403-load reset net also fed the S1 logic; its slew spoils most other paths too (worst path without the synchronizer -1,230.5 ps). The value predictor's S3 path fails by 658.6 ps through the record's 48-entry count. Both causes were changed afterwards (a self-holding copy in `sbp_reset_sync`, a tree of pairs for the count) and not synthesized again. Units synthesized alone with `make synth-<unit>` (600 ps port delays, before placement): `sbp_pipe` 972.8 ps, `sbp_ubtb` 738.6, `sbp_btb` 1,513.2, `sbp_tage` 1,214.2, `sbp_ittage` 1,494.7, `sbp_pwr` 1,568.1, `sbp_upd` 336.8 and `sbp_vpv` 77.6 ps of slack on `d35da27`; `sbp_vp` fails by 514.8 ps on a later commit, on the count path above. `make pnr-pipe` placed and routed `sbp_pipe` (commit `c53638f`) with every net routed, no DRC violation, 505.9 ps of setup slack at WC and 39.4 ps of hold slack at BC. `make pnr-ittage` failed in CTS, where the hold repair reached the flow's buffer limit on paths from input ports at their 100 ps minimum delay (worst -29.9 ps at BC, `bank_req_i[76]` to a table macro's `wd_in[2]`). No other unit has been laid out yet. On the whole-design netlist of `c53638f`, the reset test from an unknown state in Icarus Verilog passed (`make netlist-reset-x`), and the lockstep harness run (`make netlist-harness`) has not been run.

## Known issues

- `top_value_two_per_cycle` drops trainings: two trainings land in one cycle only when they hit different ways of one set, and the test's two wide loads share the single wide way of their set (listed in `dv/known_failures.txt`).
- The SRAM read figures count lookup chip enables and the value training's row fetches, not the update engine's read-modify-write accesses or the sweeps.
- The value predictor holds its releases after a drop that finds no free drop mark. The `overflow` scenario of `unit_vp` loses marks, but no test has a confident prediction in S4 or S5 when a hold starts, and the scenario also passes on the design before the hold was added.
- Of the four terms of the update engine's busy output, the testbench shows that the ageing and far-target terms are needed; a copy without the buffer-row term still passes.
- The top-level assertions compare return-stack levels below the top only when they come back to the top.
- Mutant 30 is waived with its reason in `doc/mutants.rst`. The table-unit refactor that added `sbp_bank_port` was checked by the unit and top-level tests, not by an equivalence proof.
- Timing is not met on the whole design: the last `make synth` fails by 218,124.4 ps on the reset net and by 658.6 ps on the value predictor's S3 path (see above). Both were changed after the run and not synthesized again, and `sbp_vp` alone failed by 514.8 ps before the count change. Of the units, only `sbp_pipe` has been placed and routed, `sbp_ittage` fails hold repair in CTS, and the gate-level lockstep run of the whole-design netlist (`make netlist-harness`) has not been run (see `doc/synthesis.rst`). `sbp_ubtb`, `sbp_hist`, `sbp_vpv` and `sbp_upd` are past about 40,000 cells and take their sizes from package constants, so they can only be laid out whole.
- The micro-BTB has no unit testbench of its own; `unit_pipe` and the top-level tests exercise it.
- `sbp_upd.sv` has about 730 lines of code and `sbp_ftq.sv` about 610, past the 600 lines at which a module should be split.
- On commit `77712f9`, `make coverage` fails. `unit_pwr` stops because `sw/sbp_regs.h` names 30 counters and the register package 28, and the four random tests stop at a read of counter 28 or 29 that answers `pslverr`, so their cover points `resets`, `replays` and some `validated` read zero. Line and branch coverage are 98.5% and 99.3%, and `sbp_hist` (82.8% of line points, all in constant functions evaluated at elaboration) and `sbp_pwr` (86.7% of branch points) are under 90% (see the Coverage section of the Verification chapter).
- `make formal` does not exist on that commit, so CI counts its step as one failure.
- The unit testbenches were written alongside their RTL, so their reference models are not independent of the design. The top-level harness and the reference model were written from the documents alone.

## Documents

`doc/` holds the user guide in reStructuredText: `architecture.rst`, `interface.rst` (ports and collision rules), `registers.rst` (with the C header `sw/sbp_regs.h`), one document per unit under `doc/units/` (the power chapter is `doc/units/pwr.rst`), `verification.rst`, `reference_model.rst`, `workloads.rst`, `synthesis.rst`, `mutants.rst` and `design_review.rst`.
