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

- Three-stage prediction pipeline. A 64-entry micro-BTB answers in S1 with no bubble on a taken branch, and the main prediction overrides in S3 at two bubbles.
- 4,096-entry 4-way BTB with two branch slots per entry, TAGE with a 16K-entry bimodal base and eight tagged tables over histories of 5 to 640 bits, and a 512-entry three-table ITTAGE.
- 32-entry committed return stack with a 48-entry speculative queue, and history with 16 folded registers, both repaired exactly on a redirect.
- 48-entry FTQ and a commit-time update engine with a 16-entry queue and per-table write-back buffers.
- Load value predictor with 3,072 narrow and 1,024 wide entries, stride and context components, a 3-bit probabilistic confidence and up to two loads a block, confident ones first, a stale bit per entry that holds back an entry whose training was dropped, and a 64-entry tracker that validates the released values.
- APB4 registers with per-component enables and 64-bit counters of every SRAM read enable by class.
- Read gating by kind hints and a presence filter, and clock gating of five unit groups.

## Running

You need Verilator 5.052 (with `verilator_coverage`), slang, Verible, Yosys with `read_slang`, SymbiYosys with Yices for the proofs, and for the workloads `gcc-riscv64-unknown-elf` and `qemu-user` (Debian). Run `make traces` once before a single top-level test such as `make test-top_zero_bubble`, because only `make test` builds the workload traces first. The targets outside CI also need the OpenROAD flow scripts with the ASAP7 platform (`FLOW_HOME`) for `make synth` and `make pnr`, and Icarus Verilog for `make netlist-reset-x`.

Spike, which the requirements name for the commit logs, is not served by any package registry reachable here. QEMU user mode (`qemu-riscv64` from Debian's `qemu-user`) replaces it, as described in [doc/workloads.rst](doc/workloads.rst).

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang over `rtl/sbp.f`, with and without assertions, and a Verible format check |
| `make format` | Formats the RTL in place with Verible |
| `make elab` | Yosys elaboration that fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Builds the traces and runs every unit and top-level test |
| `make coverage` | Runs every test with coverage and checks the figures and cover points |
| `make coverage-report` | Checks the data of the last coverage run without running the tests |
| `make formal` | Runs the nine SymbiYosys proofs and covers of `dv/formal/` |
| `make mutants` | Runs every mutant of `dv/mutants/mutants.tsv` and `dv/mutants/reported.tsv` |
| `make traces` | Builds the workloads and turns their QEMU logs into commit traces |
| `make synth`, `make synth-<unit>` | ASAP7 synthesis and timing (outside CI) |
| `make pnr`, `make pnr-<unit>` | ASAP7 layout of each unit (outside CI) |
| `make netlist-test` | Simulates the whole-design netlist of `make synth` (outside CI) |
| `make netlist-<unit>`, `make netlist-units` | Runs `top_random_1` in lockstep on the RTL top with one unit's netlist of `make synth-<unit>` in place of its RTL, or every unit's in turn (outside CI) |

`bash .ci/run` installs the Debian packages, runs lint, elab, the tests with coverage, the coverage check, the proofs and the mutants, and ends with one `N passed, N failed` line. On a clean clone of `de583c7` with an empty HOME, on two cores with no other job on the machine, it took 4,612 s (76.9 minutes) and ended with `251 passed, 0 failed` (see `doc/verification.rst`, Continuous integration). That misses both the half hour that the requirements aim at and the 45 minutes aimed at for now.

## Measured results

The test figures come from the CI run of `c37a941` above, with fixed seeds and the reference model off (`+no_ref`) in the five target tests. "Whole set" is every workload trace of `make traces`, run with gating on and off.

| Target | Limit | Measured | Make target |
| --- | --- | --- | --- |
| Fetch blocks per unstalled cycle, micro-BTB-resident loop | at least 0.95 | 0.985 (synthetic loop), 0.982 (`ubtb_loop`) | `make test-top_zero_bubble` |
| Backend redirect to first corrected block on the fetch port | at most 2 cycles | 2 cycles in every one of 14,551 samples | `make test-top_redirect_latency` (and `top_latency_full` for a full FTQ) |
| SRAM reads per 1,000 instructions, gating on over off | at most 50% | 41.2% over the whole set (3,412.6 against 8,287.0), with the update engine's and the FTQ's reads, and 31.2% to 51.8% per program | `make test-top_power_reads` |
| Conditional mispredictions per 1,000 instructions, rise with gating | at most 1% | -0.23% over the whole set (19,057 against 19,101) | `make test-top_power_mispredict` |
| Value storage against a full-tag full-width table of 4,096 entries | at most 50% | 45.8% (746,496 against 1,629,184 bits, pattern table, the wide way's recency bits and a stale bit per entry included) | `make test-vp_storage` |
| Correct used value predictions over the workload set | at least 99.5% | 99.841% of 73,695 validated predictions | `make test-top_value_accuracy` |
| Dropped updates per 1,000 blocks, gating on and off together | reported | 0.09 | `make test-top_power_reads` |
| Setup at 333 MHz, before placement | slack not negative | Worst setup slack 381.6 ps as synthesized and after the floorplan repair, no failing endpoint, every path class at least 300 ps | `make synth` on `1fd6bc2` |
| Flop arrays | at most 4,096 bits each | no flop array over 4,096 bits (362 arrays and memories, the largest 4,096 bits) | `make synth` on `1fd6bc2` |
| Routed layout, judged by the full rule: setup and hold, recovery and removal, each at WC and at BC | pass | `sbp_btb` on its own floorplan passes, with 1,055.3 and 1,562.0 ps setup, 105.3 and 35.2 ps hold, 1,210.3 and 1,693.6 ps recovery and 236.2 and 258.0 ps removal at WC and BC. `sbp_pipe` passes with 422.8 and 1,172.1 ps setup, 101.1 and 29.1 ps hold, 1,887.0 and 2,018.1 ps recovery and 255.2 and 308.7 ps removal, and `sbp_ittage` with 1,506.3 and 1,674.6 ps setup, 103.2 and 20.1 ps hold, 1,688.6 and 1,933.4 ps recovery and 243.8 and 298.9 ps removal. No other unit has been laid out since the full rule | `make pnr-btb` on `1fd6bc2`, `make pnr-pipe` on `5dc6fb8`, `make pnr-ittage` on `bdc74e3` |
| Routed layout, earlier runs, not judged by the full rule | pass | Judged on setup at WC and hold at BC (and recovery at WC and removal at BC from `8914c37` on), and their reports are no longer at hand: `sbp_tage` (825.2 ps setup slack at WC, 18.3 ps hold slack at BC), `sbp_ras` (526.1 ps, 9.1 ps), `sbp_pwr` (1,064.9 ps, 35.5 ps), `sbp_ubtb` with 256 hint windows (205.9 ps, 45.7 ps), `sbp_hist` with 7 tables over 512 bits (450.7 ps, 2.0 ps), `sbp_ftq` at 16 entries (720.7 ps, 38.9 ps), `sbp_upd` with a queue of 4 and 4 TAGE lanes (199.6 ps, 36.3 ps), `sbp_pwr_filter` with 2 tables (552.4 ps, 47.1 ps), `sbp_vpv` at 16 entries (184.8 ps, 23.6 ps), `sbp_vp_trainq` at 8 entries (457.9 ps, 24.7 ps), `sbp_vp_pattern` at 128 entries (689.0 ps, 48.6 ps) and `sbp_vp_record` (219.8 ps, 25.3 ps) passed. The value store `sbp_vp_store` at `Banks 2 WbbSlots 2` fails (its detailed router ran out of memory), so the design as a whole does not pass | `make pnr-tage` on `18392c5`, `make pnr-ras` on `f44665f`, `make pnr-pwr` on `5599281`, `make pnr-ubtb` on `f980b86`, `make pnr-hist` on `49ab6be`, `make pnr-ftq` on `c92fc6e`, `make pnr-upd` on `c6f3254`, `make pnr-pwr_filter` on `62db248`, `make pnr-vpv` on `754d87f`, `make pnr-vp PNR_TOPS_vp=<top>` on `0e8e18f` (`sbp_vp_store` on `47c9c1d`) |
| Netlist simulation | pass | `make netlist-reset-x` passes, and `top_random_1` passes in lockstep with 13 of 16 unit netlists in place of their RTL (every unit but the value predictor's pattern table, record and store). The netlists of the pipeline, the BTB and TAGE, whose BTB answer input gained the read flag, are of the present RTL. The other ten were synthesized before that change, which touched no other unit. `make netlist-harness` has no result | `make netlist-reset-x` on `c53638f`, `make netlist-pipe` and `make netlist-btb` on `1fd6bc2`, `make netlist-tage` on `bdc74e3`, the other `make netlist-<unit>` on `88a9634` to `2ab6da4` |

Per-program figures are in `doc/workloads.rst` and `doc/units/pwr.rst`, and every synthesis, layout and netlist run is in `doc/synthesis.rst`, Runs. `1fd6bc2` has the RTL of the present tree.

## Release 1.0

The release has not been cut. Its earlier candidate, `754d87f`, kept drop marks in the value predictor that a load that stops running never frees, so the value predictor now holds a stale bit per entry instead (see `doc/units/vp.rst`, Stale entries), and the next candidate is a commit after that change. The present tree contains every unit of the block diagram (`rtl/sbp.f`), the registers' C header `sw/sbp_regs.h`, the reference model and harness, the 78 tests, 9 proofs, 52 mutants and 112 coverage checks that CI runs, the ASAP7 flows under `syn/` and the user guide. It falls short of the specification's sign-off in two places, each a known issue:

- `make pnr` does not pass as a whole, because the value store `sbp_vp_store` fails its first layout attempt, and only the BTB, the pipeline and ITTAGE have been laid out under the full pass rule.
- The value predictor's pattern table, record and store have no gate-level run, and the whole-design netlist does not build in Verilator (`make netlist-harness`).

No known issue corrupts data or hangs the block.

## Known issues

- The value predictor's landing class has 381.6 ps before placement in `make synth` on `1fd6bc2` and `2ab6da4` and 329.6 ps on `98f00b6`, but it had 256.4 ps on `578edf2` with no change aimed at it, so a later run can fall under the 300 ps aimed at (see `doc/synthesis.rst`, Failing and at-risk paths).
- Under the full pass rule (setup and hold, recovery and removal, each at WC and at BC) `make pnr-btb` passes on `1fd6bc2`, `make pnr-pipe` on `5dc6fb8`, in its third run, after the second stopped in CTS on the flow's hold buffer limit, and `make pnr-ittage` on `bdc74e3`. The earlier passing layouts of `sbp_tage`, `sbp_ras`, `sbp_pwr` and the reduced `sbp_ubtb`, `sbp_hist`, `sbp_ftq`, `sbp_upd`, `sbp_pwr_filter`, `sbp_vpv`, `sbp_vp_trainq`, `sbp_vp_pattern` and `sbp_vp_record` were judged on setup at WC and hold at BC (with recovery at WC and removal at BC from `8914c37` on), their reports are no longer at hand, and none of them has been run again, so they are listed as not judged by the full rule. The reduced value store `sbp_vp_store` (`Banks 2 WbbSlots 2`, 50,839 cells after CTS) failed its first attempt when the detailed router was killed out of memory at 23.6 GB, and a second attempt needs a smaller copy. The reduced `sbp_upd` came to 59,185 cells and 19.7 GB, above the 40,000 cells and 18 GB that a layout is kept to. The one core clock latency of 270 ps makes the BC hold slack of a faster clock tree optimistic, by about 117 ps on the BTB's inputs, and gives a small unit's outputs two or three hold buffers each, so `sbp_pipe` lays out with a hold buffer limit of 40 % of its instances instead of the flow's 20 % (see `doc/synthesis.rst`, Layout flow and Layout figures).
- `make netlist-harness` has no result, because Verilator's front end does not finish on the whole-design netlist in the time tried. The unit netlists of the value predictor's pattern table, record and store have not been run, and a unit's netlist build leaves out the property checkers that read inside that unit (see `doc/synthesis.rst`, Netlist simulation).
- The update engine's drain bound is proved only at a queue of 2, and `TageLanes 4` is not proved (see `doc/units/upd.rst`, Known limitations).
- Two wide loads of one window share the single wide way. A dropped training marks every way of its set stale, so the other loads of the set are not released until their own next trainings land, and a load that stops running after a drop keeps its entry stale until a sweep or a reallocation (see `doc/units/vp.rst`, Known limitations).
- A load that gains the value pick stays uncounted until the blocks in flight retire, so a pick that moves between the loads of a window costs releases. The pattern table gives each load 16 entries, so some value sequences that are not cycles of up to four distinct values lose a context that the earlier index kept (see `doc/units/vp.rst`, Known limitations, and `doc/design_review.rst`, DR-27 to DR-31).
- The training queue head's wait bound, the hold of releases after a discarded training and the run limit have no row in the drawn mutant table, and the faults planted on them in copies outside the project are listed in `doc/units/vp.rst`, Verification. The stale bits have six rows (54 to 59).
- `top_value_mark_burst` needs at least 5 blocks whose confident, counted pick meets a stale entry in S3 in the cycle after a drop of its set, and `top_value_stale_drop` and `top_value_stale_stall` reach their key cases once each. These counts depend on the pipeline and harness timing, and `top_value_wide_age` reads its two wide-way cases from the reference model's state, so the design is held to them only through the lockstep comparison (see `doc/verification.rst`, Known issues).
- `top_value_index` pins the pattern table index only on the entries of its own eight loads (see `doc/verification.rst`, Known issues).
- The whole-set misprediction rise with gating depends on the workload seeds (see `doc/units/pwr.rst`, Choice of scheme).
- Every RTL file with a line a mutant can take has a row in the mutant table. The assertion files, `sbp_ftq_pkg` and the macro models have no such line (see `doc/mutants.rst`).
- Mutants 30 and 57 are waived, the two waivers that the table allows (see `doc/mutants.rst`, Survivors), and the move onto `sbp_bank_port` was not proved equivalent (see `doc/units/btb.rst`, Bank ports).
- A far BTB slot that moves to the other slot position, or a slot whose kind changes at one offset, can answer another CFI's target of the same window until it is taken. A CFI that jumps to itself is never predicted taken (see `doc/units/btb.rst`, Known limitations).
- Every clock gate has its test enable tied low, and the top has no test-enable port, so no scan path is provided through the gates. The requirements name no DFT, and the choice is left to the chip.
- `top_ret_no_stack` counts self-targeted predictions in the reference model, so a design fault shows as a lockstep mismatch rather than as that count (see `doc/verification.rst`, Known issues).
- The coverage exclusions of `sbp_hist` name line ranges (see `doc/verification.rst`, Coverage).
- The macro models in `dv/netlist/models` were generated once and are kept as source (see `doc/synthesis.rst`, Netlist simulation).
- CI took 4,612 s (76.9 minutes) on two cores in its last run, with no other job on the machine, against 2,801 s on `03d31c1`. That is over the 45 minutes aimed at for now and the half hour that the requirements aim at. The test step (2,128 s) took as long as in the earlier run beside layouts, so the two cores set the time (see `doc/verification.rst`, Continuous integration).
- The unit testbenches are not independent of the RTL, unlike the top-level harness and reference model. The micro-BTB's testbench was written from its chapter, but its faults were planted after reading the unit's body (see `doc/verification.rst`, Known issues).

## Documents

The user guide is in `doc/`, starting with [doc/architecture.rst](doc/architecture.rst), with one chapter per unit in `doc/units/`.
