Architecture
============

Starboard-BPU predicts one fetch block per cycle for an 8-wide RV64GC core and predicts the values of up to two loads in each block. It runs on one clock at 333 MHz on ASAP7. Every table over 4 Kbit is a single-port SRAM macro or a 1R1W register-file macro behind a wrapper, and an SRAM read owns a whole pipeline stage.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 15 55 30

   * - Unit
     - Job
     - Storage
   * - ``sbp_top``
     - Ports, unit wiring, reset synchronizer, clock gates of the unit groups
     - none
   * - ``sbp_pipe``
     - S1 to S3 control, next-PC select, S3 override, stall, value-stage control
     - pipeline registers
   * - ``sbp_ubtb``
     - 64-entry fully associative micro-BTB with next-line fallback
     - flops
   * - ``sbp_btb``
     - 4,096-entry 4-way BTB, 12-bit partial tags, two slots, near offsets, 256-entry far-target table, kind hints
     - 4 x 256x256, 2 x 128x64
   * - ``sbp_tage``
     - 16K-entry bimodal base and eight 2-way tagged tables over histories of 5 to 640 bits
     - 4 x 256x32, 16 x 256x64
   * - ``sbp_ittage``
     - Three tagged indirect-target tables on path history
     - 2 x 128x64, 1 x 256x64
   * - ``sbp_ras``
     - 32-entry committed stack and 48-entry speculative linked queue
     - flops
   * - ``sbp_hist``
     - Global and path history buffers and 16 folded registers
     - flops
   * - ``sbp_ftq``
     - 48-entry fetch target queue, fetch port, redirects, in-order retire
     - flops, 1R1W macros for metadata
   * - ``sbp_upd``
     - Commit-time read-modify-write of the branch tables
     - flops
   * - ``sbp_vp``
     - Value tables, stride prediction, confidence, in-flight counts, training
     - macros, flops
   * - ``sbp_vpv``
     - 64-entry validation tracker, rename hand-out, flush requests
     - flops
   * - ``sbp_pwr``
     - APB4 registers, enables, counters, clock enables of the unit groups
     - flops
   * - ``sbp_pwr_filter``
     - Presence filter of the tagged tables for read gating
     - flops (16,384)

Shared types live in ``sbp_pkg`` and units talk through its packed structs.

Prediction pipeline
-------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - The PC register. The micro-BTB answers taken, target, history push and hints in the same cycle and the next-PC mux loads S1 again, so a taken branch costs no bubble. The block is allocated in the FTQ with its S1 prediction and history positions. History advances by the S1 push. Table indexes are formed from the S1 PC and the folded registers and presented to the macros with chip enables from the hints.
   * - S2
     - Macro read of the BTB, target table, bimodal, TAGE, ITTAGE and value tables.
   * - S3
     - BTB tag match, slot decode and target formation, TAGE provider and alternate for both slots, ITTAGE, RAS top. The final prediction is compared with the S1 prediction. On a difference S3 overrides: S1 and S2 are squashed, the FTQ tail returns to the entry after the S3 block, history is rebuilt and S1 restarts at the S3 next PC. This costs two bubbles.
   * - S4, S5
     - Value prediction. S3 matches the value ways, picks up to two loads, checks their confidence and forms the in-flight counts, S4 does the fused multiply-add of the stride prediction and reads the pattern table, and S5 selects the component and inserts into the tracker.

The next PC is chosen in the order backend redirect, predecode redirect, S3 override, S1 answer. When the FTQ is full, S1 holds and no lookup reads a macro, while S2 and S3 drain. Each unit group then stops its clock once it has no work (see the power chapter).

Fetch blocks
------------

A fetch block starts at any halfword inside a 32-byte window and ends at the window's end or just after the first CFI predicted taken. The BTB, the bimodal table and the value tables are indexed by the window. The micro-BTB is tagged by the block start PC, because a block that starts in the middle of a window has different contents. A 4-byte CFI that starts at the last halfword belongs to its block, which then straddles the window end by 2 bytes.

Update and training
-------------------

At retire the FTQ sends one record per block to ``sbp_upd``. The update engine applies read-modify-write to the single-port branch tables in cycles that lookups leave free, and keeps a small write-back buffer of hot rows per table in flops so that a hot loop does not starve its own updates. Value training runs inside ``sbp_vp`` from the commit port through its own queue and write-back buffer. The update engine drops and counts a record only when its queue is full. The value predictor also counts as dropped the committed loads that reach it while its tables sweep.

Reset and initialisation
------------------------

No control state relies on an initial value. After reset every macro is cleared by a sweep of one row per bank per cycle. Until a table's sweep ends its lookups miss and its updates are discarded and counted. Prediction starts at the boot address in the first cycle after reset, served by the micro-BTB and next line. A register command reruns the sweep, and the value predictor also sweeps its tables when it is enabled again after discarding trainings.

The unit documents under ``doc/units/`` give each unit's observable behaviour.
