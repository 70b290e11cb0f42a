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
- Load value predictor with 3,072 narrow and 1,024 wide entries, 6-bit partial tags and exclusive allocation. A stride component with in-flight counts and a context component (last four values, a value-history pattern and a shared 256-entry pattern table) are chosen per entry by a 2-bit chooser, behind a 3-bit probabilistic confidence. Entries move between the narrow and wide ways in both directions, and two trainings can land in one cycle. A wide training of another load does not evict a confident or recently trained wide entry, so two wide loads of one window do not replace each other. A drop that finds no free drop mark holds releases for its own set only, and the training queue head waits at most eight cycles for a macro bank that the lookups keep busy. A 64-entry tracker validates the released values.
- APB4 registers with per-component enables, a gating enable, a clock-force bit, a table re-sweep command and 64-bit performance counters, which count every SRAM read enable of the design by class (lookups, the update engine's read-modify-write reads, the value training's row fetches and the FTQ's metadata reads).
- Read gating: SRAM chip enables follow the kind hints of the micro-BTB entry or of a tagged window hint array, and a presence filter in flops (the valid bit and one tag bit of every tagged way) skips a tagged table only when it cannot hit.
- Clock gating: five unit groups (pipeline, tables, update engine, value predictor, tracker) are clocked only while they have work or had it in the cycle before, and every gate is open during reset.

## Release 1.0

Release 1.0 contains the RTL of every unit in the block diagram with every feature listed above (`rtl/`, file list `rtl/sbp.f`), the APB4 registers with their C header `sw/sbp_regs.h`, the C++ reference model and the lockstep harness, the 66 tests, 9 proofs, 30 mutants and 106 coverage checks that CI runs, the ASAP7 synthesis, layout and netlist flows under `syn/`, and the user guide in `doc/`. Its RTL, tests and scripts are those of commit `af10d54`, on which the CI run under Running was made. The commits after it change only documents.

Every target of the specification is met on `af10d54`, each measured by its own make target in that CI run (see Measured results). `make synth` passed on `578edf2`, whose RTL differs from the release only by a comment and by a helper function of the training queue that a Yosys equivalence check proved equal (see the Synthesis and layout chapter). The release falls short of the specification's sign-off in three places, each listed under Known issues with its figures:

- `make pnr` does not pass as a whole. The units that have passed their own layout are listed under Measured results, and the others are either not laid out yet or failed after two attempts.
- The gate-level lockstep test (`make netlist-harness`) has no result, because Verilator's front end does not finish on the whole-design netlist in the time tried.
- One class of `make synth`, in the value predictor, keeps 256.4 ps before placement, under the 300 ps aimed at.

No known issue corrupts data or hangs the block. The value predictor's known faults cost coverage or a value flush that validation requests, and the update engine's `busy_o` gap is covered by the power unit's clock enables.

## Running

The design and tests need Verilator 5.052 (with `verilator_coverage`), slang, Verible, Yosys with `read_slang`, SymbiYosys with Yices for the proofs, and for the workloads `gcc-riscv64-unknown-elf` and `qemu-user` (Debian). Run `make traces` once before a single top-level test such as `make test-top_zero_bubble`, because only `make test` builds the workload traces first. `bash .ci/run` installs the Debian packages and runs `make lint`, `make elab`, `make test COVERAGE=1`, `make coverage-report`, `make formal` and `make mutants`, and ends with one `N passed, N failed` line over all of them. The tests run once, on simulators built with coverage, and the coverage step checks the data of that run. A step that fails does not stop the later ones.

The tests, proofs and mutants run one job per core, and `.ci/run` installs ccache so that the mutants' testbench rebuilds compile only what their line changes. One run on a clean clone of commit `af10d54` with an empty HOME, on two cores (`taskset -c 0,1`) of an 8-core machine that ran a layout on four others, took 2,888 s (48.1 minutes, against the aim of 60) and ended with `212 passed, 0 failed`. The steps took 21 s (lint), 28 s (elab), 1,574 s (test, 66 passed, including the traces and the coverage harness build), 2 s (coverage, 106 passed), 489 s (formal, 9 passed) and 770 s (mutants, 29 passed, with the waived mutant 30 reported as known). The commits after `af10d54` change only documents. An earlier run on `18392c5`, before the last RTL change, took 3,003 s with the same result and the same figures.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang over `rtl/sbp.f`, with and without assertions, and a check that Verible would change no RTL file |
| `make format` | Formats the RTL in place with Verible |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Builds the workload traces, then runs every unit and top-level test and prints `N passed, N failed` |
| `make coverage` | Runs every test with line and branch coverage, then checks the figures and cover points (see the Coverage section of the Verification chapter) |
| `make coverage-report` | Checks the coverage data of the last `make test COVERAGE=1` or `make coverage` without running the tests |
| `make formal` | Runs the nine SymbiYosys proofs and covers of `dv/formal/` in parallel (FTQ order, value-store ownership, update engine applied once, lane waits and drain by induction with covers that fill every buffer, tracker, bank ports) and prints `N passed, N failed` |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy and runs its test (see `doc/mutants.rst`) |
| `make traces` | Builds the RV64GC workloads and turns their QEMU logs into commit traces |
| `make synth`, `make synth-<unit>` | ASAP7 synthesis and timing with the OpenROAD flow (outside CI) |
| `make pnr`, `make pnr-<unit>` | ASAP7 layout of each unit with the OpenROAD flow, from synthesis to the routed design, and one line per run (outside CI) |
| `make netlist-test` | Simulates the netlist of `make synth` in the Verilator harness against the reference model, and from an unknown state through reset in Icarus Verilog (outside CI) |

The top-level tests run in lockstep with the C++ reference model in `dv/model/ref/`, which is written from the documents and compared with the design at every port and on every update record in every cycle (see `doc/reference_model.rst`). Assertions bound into the top (`rtl/core/sbp_top_sva.sv`) check the three invariants of the requirements on the design in every test. The five tests that measure a target judge the design alone, so that each target fails on its own when it regresses, and three `_ref` tests repeat their scenarios in lockstep (`top_power_reads_ref` on the first 40,000 instructions of each workload trace). Every lockstep run finishes with no difference. To run the design alone, call the simulator that the test built with `+no_ref` (for example `build/harness/obj/Vsbp_top +test=top_history +traces=build/traces +no_ref`).

Spike is not served by any package registry reachable here. The commit logs come from QEMU user mode (`qemu-riscv64` from Debian's `qemu-user`) instead, as described in `doc/workloads.rst`.

## Measured results

Each figure names the make target that measured it. The figures come from one run of each test within the CI run of `af10d54` named under Running, with its fixed seeds, the reference model off (`+no_ref`). "Whole set" is every workload trace of `make traces`, run once with gating on and once with it off.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Fetch blocks per unstalled cycle, micro-BTB-resident loop | at least 0.95 | 0.985 (synthetic loop), 0.982 (`ubtb_loop`) | `make test-top_zero_bubble` |
| Backend redirect to first corrected block on the fetch port | at most 2 cycles | 2 cycles in every one of 14,480 samples | `make test-top_redirect_latency` (and `top_latency_full` for a full FTQ) |
| SRAM read enables per 1,000 committed instructions, gating on over off, every macro read enable counted | at most 50% | 41.0% over the whole set (3,421.9 against 8,337.1), with the update engine's and the FTQ's reads; 29.7% to 51.8% per program | `make test-top_power_reads` |
| Conditional mispredictions per 1,000 instructions, rise with gating | at most 1% | +0.41% over the whole set (20,211 against 20,129) | `make test-top_power_mispredict` |
| Value storage by the cost study's bit-cost equations, against a full-tag full-width table of 4,096 entries | at most 50% | 45.6% (742,400 against 1,629,184 bits, pattern table and the wide way's recency bits included) | `make test-vp_storage` |
| Correct used value predictions over the workload set | at least 99.5% | 99.868% of 59,077 validated predictions | `make test-top_value_accuracy` |
| Dropped updates per 1,000 blocks, whole set, runs with gating on and off together | reported | 0.08 | `make test-top_power_reads` |

Value coverage (used predictions per committed load) per program, from `make test-top_value_accuracy` with gating on:

| Program | Coverage | Accuracy |
| --- | --- | --- |
| counter_loop | 96.2% | 99.92% |
| window_straddle | 93.7% | 100% |
| strided_sum | 65.9% | 99.95% |
| narrow_wide | 54.0% | 99.67% |
| hot_chain | 31.2% | 100% |
| jump_table | 9.5% | 99.85% |
| bump_list | 0.56% | 100% |
| hash_probe, many_functions, recursion | under 0.6% | 88.0% to 100% |
| pointer_chase, ubtb_loop | 0% | no prediction used |

`pointer_chase` walks a 512-node ring and `ubtb_loop` cycles through eight values, both more than the four values an entry holds, so neither gets a context prediction. `bump_list` walks a list whose next pointers step by 56 bytes, but its pointer load is the third load of its block and only two loads a block are predicted. In `hot_chain` the chained pointer loads of three hot keys share the single wide way, and the bucket load shares a pattern table entry with the key load of its window (see Known issues). Its coverage comes from the two narrow loads of its request loop. The directed context tests reach 94.4% to 96.9% coverage with at most three wrong values each (`top_value_cycle3`, `top_value_ring`, `top_value_stride_cycle`, `top_value_cycle_cross`, with the reference model off).

Synthesis and layout with the OpenROAD flow on ASAP7 at 3.0 ns (details in `doc/synthesis.rst`):

| Run | Commit | Result |
| --- | --- | --- |
| `make synth`, whole design | `578edf2` (the RTL of the release but for one helper function, see Release 1.0) | Pass. Worst setup slack 256.4 ps as synthesized and after the floorplan repair, no failing endpoint, 910,871 cells, 93,450 registers, 46 macros, no flop array over 4,096 bits. One class under 300 ps (see Known issues) |
| `make synth`, whole design | `d319da2` | Pass. 208.6 ps as synthesized and after the floorplan repair |
| `make synth`, whole design | `a3a5d62` | Pass. 289.7 ps as synthesized and 321.3 ps after the floorplan repair |
| `make synth`, whole design | `d59c67c` | Pass. 76.0 ps as synthesized and after the floorplan repair |
| `make pnr-pipe` | `c53638f` | Pass. Every net routed, no DRC violation, 505.9 ps setup slack at WC, 39.4 ps hold slack at BC |
| `make pnr-ittage` | `0d736ec` | Fail. Every net routed, 1,281.7 ps setup slack at WC, 25.2 ps hold slack at BC, 2 router DRC violations |
| `make pnr-ras` | `16c5767` | Not finished (detailed routing still running when stopped) |
| `make pnr-tage` | `18392c5` | Pass. Every net routed, no DRC violation, 825.2 ps setup slack at WC, 18.3 ps hold slack at BC |
| `make pnr-pwr` | `18392c5` | Not finished (stopped in detailed routing with 779 violations after its second iteration; CTS had no hold violation and the global route no overflow) |
| `make pnr-btb` | `18392c5` | Fail. No hold violation in CTS, then global routing stopped on congestion beside a table macro that sits 2 um from the pin edge |
| `make pnr-tage`, `make pnr-btb` | `b4abde4` | Fail. Ports timed against a core clock latency of 118 ps: `sbp_tage` stopped in CTS on the hold buffer limit, `sbp_btb` in global routing on 28 overflowed edges |
| `make netlist-reset-x` | `c53638f` | Pass |
| `make netlist-harness` | `c53638f`, `a3a5d62` | Not finished (stopped in Verilator's front end at 8.5 GB after 21 minutes, and at 8.76 GB after 62 minutes) |
| `make netlist-harness NETLIST_VFLAGS="-fno-inline --dump-tree"` | `578edf2` | Not finished (stopped after 29 minutes at 9.2 GB; Verilator's stages reached `035_const` in 16 minutes, and the next one made no progress for the other 13) |

Every class that was under 300 ps before placement in one run was restructured for the next: the training queue's drop-mark path and the update engine's SRAM read count of `d59c67c` (76.0 ps and 141.1 ps), the path from the S3 override to the fetch block fields of `a3a5d62` (289.7 ps), and the drop-mark path again on `d319da2` (208.6 ps), whose marks are now assigned side by side instead of one drop after another. On `578edf2` the worst path runs from the training queue's head entry through the value store's landing decision to the queue level (256.4 ps), the value macros' inputs have 1,156.4 ps and the micro-BTB's S1 loop 1,555.3 ps.

## Known issues

- `make synth` passes on the RTL of `578edf2`, but one class, `unit_u_vp`, has 256.4 ps as synthesized and after the floorplan repair, under the 300 ps that a path should keep before placement. The path runs from the training queue's head entry through the value store's landing decision (whether the head lands, and whether the second entry lands with it) into the pop and the queue level. It is the second restructure of this class's worst path (the drop-mark path had 208.6 ps on `d319da2` and is no longer among the 40 worst endpoints), and the change proposed next is to form the level for each pop count in parallel and let the pop select one. The new drop-mark logic was checked against the old by simulation, and by a bounded equivalence check at a queue of four that covered five cycles from reset before it was stopped; neither equivalence check finished.
- Layout covers part of the design. `make pnr-pipe` and `make pnr-tage` pass. `make pnr-btb` fails in global routing after two attempts, on 28 and then 34 overflowed edges, nearly all on the left edge of the die at the corner of a table macro that the macro placer put 2 um from that edge among the pins (the second attempt, with the overflow allowed, stopped after the slew repair on `GRT-0232`). Keeping the macros off the pin edges is the next change to try. `make pnr-ittage` fails on two metal spacing violations at the die edge between the `clk_i` pin and two `fwd_i` pins, which the pin placer put one track apart, after two attempts (the first stopped on the hold buffer limit in CTS before the ports were timed against the virtual core clock). The layout flow now keeps eight free tracks on each side of `clk_i`, which the runs of `sbp_tage` and `sbp_btb` used, and `make pnr-ittage` has not been run again. `make pnr-ras` and `make pnr-pwr` have not finished routing (one attempt each). `sbp_ubtb`, `sbp_hist`, `sbp_ftq`, `sbp_upd`, `sbp_vpv` and the four value predictor submodules have not been laid out, and neither has `sbp_pwr_filter`, which has a layout target at two tables. The reduced layout sizes are estimates from a generic Yosys synthesis. A layout of `sbp_tage` (17,105 cells) took 70 minutes with a peak of 17.5 GB.
- The virtual core clock of the layout constraints has 270 ps of source latency, the insertion delay at BC of a flop of `sbp_btb`, and the flow repairs hold at both corners against that one figure. For a unit whose tree is faster (the table macros of `sbp_ittage` were reached 118 ps after the clock pin at BC), the BC hold slack of its input paths is optimistic by the difference. The runs of `sbp_pipe` and `sbp_ittage` used the earlier 118 ps.
- The gate-level lockstep run (`make netlist-harness`) has not finished on the whole-design netlist. Verilator's front end was stopped after 21 minutes at 8.5 GB on the netlist of `c53638f` and after 62 minutes at 8.76 GB on that of `a3a5d62`, both times without writing any C++. On the netlist of `578edf2`, with module inlining off (`-fno-inline`) to cut the memory, the front end wrote its stage dumps up to `035_const` (after V3Inst) in 16 minutes and then stayed in the next stage for the 13 minutes left of a 29-minute run, at 9.2 GB. Memory stays under half of the 20 GB limit, so the limit is the time of one front end pass on a netlist of 910,871 cells, not its memory. The stage dumps do not name the pass, and the build without them was stopped after 6.5 minutes at 8.74 GB. The reset test from an unknown state (`make netlist-reset-x`) passed on the netlist of `c53638f`.
- `RowsNeedWork_A` of the update engine is false: when an ageing pass ends with a row still marked for eviction, `busy_o` can fall while the row requests its bank. The power unit keeps the update engine's clock on for every bank request, so the write-back is done, but `busy_o` alone does not cover it. The assertion stays in simulation, where no test reaches the case (see `doc/units/upd.rst`).
- The drain proof of the update engine holds for a queue of 2 with 2 buffer rows. Larger sizes are checked in simulation only. The reduced layout copy of the update engine (`TageLanes 4`) is simulated by `make test-unit_upd_depths` but not proved.
- Two wide loads of one window share the single wide way, so only one of them is predicted while both run. After a set's hold ends, the load whose training was lost can release one wrong value, which validation catches at the cost of a value flush. Under sustained overflow a hold has no bound in cycles (309 cycles in the `overflow` scenario of `unit_vp`, 620 in `top_value_mark_burst`).
- Only the first two loads of a block are predicted, so the next-pointer load of `bump_list`, the third load of its block, is almost never used (0.56% coverage). The pattern table index lets two loads of one window share an entry when their patterns differ in the bits of their offsets, and in `hot_chain` the bucket load never reaches confidence for this reason. Both are listed in `doc/units/vp.rst`.
- A drop mark is freed only by the next accepted training of its load or by a sweep, so marks of loads that stop running stay, and once four are left every later drop loses its mark and holds its set. After a lost mark whose hold another load ended, the load's next training takes the missing instance for a break of its stride and sets the run limit, and the load is then not released past that run length until its stride really breaks (a training that carries the drop mark or the unhold flag leaves the limit alone).
- The bound on the training queue head's wait for its bank is reached in the unit scenario `hammerpair` and, at the top level, only in `top_random_1` (3 lookups given up) and `top_sweep` (9). The rule that holds releases until the sweep after a discarded training is checked by the unit scenario `pause` and by `top_value_pause`, which sees only discards of commit lanes, not of queued trainings. No mutant lies on these rules, because the mutant table is drawn at random and not edited.
- The port model of the harness fails a run when a second rename request for the same load answers differently from the first, which the interface allows when the first came before the release. The harness renames late enough that this has not been hit.
- `top_value_mark_burst` reaches a confident prediction of the held set in S4 or S5 at the start of a hold only twice. No top-level test has the earlier of two narrow entries that turn wide lose the wide way, or a takeover at the fourth training of a resident below full confidence (`unit_vp` covers the takeover at the bound).
- The whole-set misprediction rise with gating depends on the workload seeds, which follow the programs' order: adding two programs moved it from -0.20% to about +0.4% (+0.41% in the CI run named under Running) against the limit of 1%.
- The mutant draw (`dv/mutants/draw.py`) reads only the files its own table maps to a unit test, so `sbp_pwr_filter.sv`, `sbp_vp_pattern.sv` and `sbp_ftq_pkg.sv` can never receive a mutant. The table was drawn before those files existed and later draws only add rows, and none has been made since.
- Mutant 30 is waived with its reason in `doc/mutants.rst`. The table-unit refactor that added `sbp_bank_port` was checked by the unit and top-level tests, not by an equivalence proof.
- The coverage exclusions of `sbp_hist` name line ranges, so they must follow any edit above them.
- The micro-BTB has no unit testbench of its own; `unit_pipe` and the top-level tests exercise it.
- The macro simulation models of the netlist test (`dv/netlist/models`) were written once by a shell loop and are kept as source; that loop is not part of the project.
- The unit testbenches were written alongside their RTL, so their reference models are not independent of the design. The top-level harness and the reference model were written from the documents alone.

## Documents

`doc/` holds the user guide in reStructuredText: `architecture.rst`, `interface.rst` (ports and collision rules), `registers.rst` (with the C header `sw/sbp_regs.h`), one document per unit under `doc/units/` (the power chapter is `doc/units/pwr.rst`), `verification.rst`, `reference_model.rst`, `workloads.rst`, `synthesis.rst`, `mutants.rst` and `design_review.rst`.
