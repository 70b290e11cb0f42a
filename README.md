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
      |                      v           v                        +-------------+
  +------------------------------+   +---------+   +-----------+        | enables
  | sbp_pipe  S1 -> S2 -> S3     |   | sbp_upd |   | sbp_ubtb  |        v
  | next PC, boot address        |<->| queue,  |   | sbp_hist  |   all units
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
  | stride, confidence     |<-- commit     +-----------------------------+
  +------------------------+    training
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
- Load value predictor with 3,072 narrow and 1,024 wide entries, 6-bit partial tags, exclusive allocation, stride prediction with in-flight counts, probabilistic confidence, and a 64-entry validation tracker.
- APB4 registers with per-component enables, a gating enable, a table re-sweep command and 64-bit performance counters. SRAM chip enables are gated by kind hints and a per-block tagged-table mask.

## Running

The design and tests need Verilator 5.052, slang, Yosys with `read_slang`, and for the workloads `gcc-riscv64-unknown-elf` and `qemu-user` (Debian). `bash .ci/run` installs the Debian packages and runs everything that CI runs. On an 8-core machine it took 23 minutes and ended with `58 passed, 0 failed`, with five tests listed as known failures in `dv/known_failures.txt` (most of the time goes to the mutant builds and one equivalence proof).

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang over `rtl/sbp.f` |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Builds the workload traces, then runs every unit and top-level test and prints `N passed, N failed` |
| `make traces` | Builds the RV64GC workloads and turns their QEMU logs into commit traces |
| `make synth`, `make synth-<unit>` | ASAP7 synthesis and timing with the OpenROAD flow (outside CI) |

Spike is not served by any package registry reachable here. The commit logs come from QEMU user mode (`qemu-riscv64` from Debian's `qemu-user`) instead, as described in `doc/workloads.rst`.

## Measured results

Each figure names the make target that measured it. The top-level figures come from one run of each target with its fixed seed (`+verilator+seed+7`); "whole set" is every workload trace of `make traces`, run once with gating on and once with it off.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Fetch blocks per unstalled cycle, micro-BTB-resident loop | at least 0.95 | 0.986 (synthetic loop), 0.979 (`ubtb_loop`) | `make test-top_zero_bubble` |
| Backend redirect to first corrected block on the fetch port | at most 2 cycles | 2 cycles in every sample of every test, including a full FTQ | `make test-top_latency_full` and every top-level test |
| SRAM read enables per 1,000 committed instructions, gating on over off | at most 50% | 34.7% over the whole set; 11.9% to 46.0% per program except `many_functions` at 57.1% | `make test-top_workloads` |
| Conditional mispredictions per 1,000 instructions, rise with gating | at most 1% | 1.50% over the whole set (18,835 against 18,557), **not met** | `make test-top_workloads` |
| Value storage by the cost study's bit-cost equations, against a full-tag full-width table of 4,096 entries | at most 50% | 45.1% (729,856 against 1,618,688 bits) | `make test-vp_storage` |
| Correct used value predictions over the workload set | at least 99.5% | 99.884% of 104,132 used predictions | `make test-top_workloads` |
| Dropped updates per 1,000 blocks, gating on, whole set | reported | 0.89 | `make test-top_workloads` |

Value coverage (used predictions per committed load) per program, from `make test-top_workloads` with gating on:

| Program | Coverage | Accuracy |
| --- | --- | --- |
| counter_loop | 96.3% | 99.94% |
| strided_sum | 65.7% | 99.94% |
| narrow_wide | 54.9% | 99.74% |
| window_straddle | 93.8% | 100% |
| jump_table | 5.2% | 99.87% |
| hash_probe, many_functions, recursion | under 0.5% | 100% |
| pointer_chase, ubtb_loop | 0% | no prediction used |

Only the stride component predicts values, so loads whose values repeat in a cycle (`ubtb_loop`) or follow pointers (`pointer_chase`) get no prediction.

Synthesis with the OpenROAD flow on ASAP7 at 3.0 ns (`make synth`, commit 9239645, details in `doc/synthesis.rst`): 649,161 standard cells and 46 macros, 133,165 um2 with macros. After synthesis the S1 loop, the redirect cycle, the S3 override and the three value stages meet 3,000 ps (worst of these 552 ps of slack), but the whole netlist did not: the synchronized reset was used as data in S1 (-25,956 ps) and a value-store read count reached the counters combinationally from the commit port (-1,430 ps). Both were fixed in the RTL afterwards (S1 now uses a registered copy of the synchronizer, and the read count is registered), and the design has not been synthesized again. A third path, from the commit port through the value predictor's in-flight record and training queue (74 cells, -1,144 ps with the 600 ps input delay), is still open. Placement, routing and `make pnr` were not run.

## Known issues

- Gating raises conditional mispredictions by 1.50% over the workload set, above the 1% limit, and `many_functions` reads 57.1% of its ungated SRAM reads, above 50%. Two designs of the tagged-table mask were measured (a fill of every table bit after each misprediction, and the current epoch mask with bits set on allocation); the better one is kept. Small loops show large relative rises (`counter_loop` 190 against 78 mispredictions). `make test-top_workloads` fails on this and is listed in `dv/known_failures.txt`.
- The value predictor's context component, its pattern table and the chooser are not built. Their fields are laid out in the entry and written as zero, so only stride predictions are released.
- The value predictor lands one training a cycle. Two loads a cycle sustained drops trainings (counted in `TRAIN_DROP`), and the `pairs` program of `top_value_tracker_full` is spaced to stay below that rate.
- The reference model checks the ports exactly but does not yet model the predictors, so predictions are not compared bit-exactly. Update and training arbitration (design-review finding DR-6) is specified in the unit documents but not computed by the top-level model.
- Mutant 24 (value predictor, redirect into a block in S4 with a load past the redirect offset) and mutant 32 (micro-BTB S1 CFI size) survive their tests and are listed as known failures. Mutants 23 and 30 are waived with their reasons in `doc/mutants.rst`. The equivalence proof of mutant 20 uses Yosys's equivalence passes because eqy did not finish within 10 minutes.
- The update engine still drops a few updates when every buffered row of a lane is dirty on a bank that a loop reads every cycle (8.3 per 1,000 blocks on `counter_loop`).
- Timing is not met: the commit-port path into the value predictor's training queue fails by about 540 ps even without input delay, and should be registered. The design has not been synthesized since the two timing fixes above, the flop-array check has not been rerun since the update engine split its largest array, and no layout has been made. Coverage and formal targets do not exist yet.
- Several unit testbenches (FTQ, RAS, history, pipeline, BTB, TAGE, ITTAGE, update engine, value predictor, power unit) were written alongside their RTL, so their reference models are not independent of the design. The top-level harness and its port model were written from the specification alone.

## Documents

`doc/` holds the user guide in reStructuredText: `architecture.rst`, `interface.rst` (ports and collision rules), `registers.rst` (with the C header `sw/sbp_regs.h`), one document per unit under `doc/units/`, `verification.rst`, `workloads.rst`, `synthesis.rst`, `mutants.rst` and `design_review.rst`.
