Architecture
============

Starboard-BPU predicts one fetch block per cycle for an 8-wide RV64GC core and predicts the values of up to two loads in each block. It runs on one clock at 333 MHz on ASAP7. Every table over 4 Kbit is a single-port SRAM macro or a 1R1W register-file macro behind a wrapper (``sbp_sram_sp``, ``sbp_rf_1r1w``), and an SRAM read owns a whole pipeline stage.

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
     - S1 to S3 control, next-PC select, S3 override, stall, read enables, value-stage control
     - pipeline registers
   * - ``sbp_ubtb``
     - 64-entry fully associative micro-BTB with next-line fallback, kind hints of 1,024 windows
     - flops
   * - ``sbp_btb``
     - 4,096-entry 4-way BTB, 12-bit partial tags, two slots, near offsets, 256-entry far-target table, kind hints
     - 4 x 256x256, 2 x 128x64
   * - ``sbp_tage``
     - 16K-entry bimodal base and eight 2-way tagged tables over histories of 5 to 640 bits
     - 4 x 256x32, 16 x 256x64
   * - ``sbp_ittage``
     - Three tagged indirect-target tables of 128, 128 and 256 entries on path history
     - 2 x 128x64, 1 x 256x64
   * - ``sbp_ras``
     - 32-entry committed stack and 48-entry speculative linked queue
     - flops
   * - ``sbp_hist``
     - Global and path history buffers and 16 folded registers
     - flops
   * - ``sbp_ftq``
     - 48-entry fetch target queue, fetch port, redirects, in-order retire
     - flops, 5 x 64x64 1R1W for metadata
   * - ``sbp_upd``
     - Commit-time read-modify-write of the branch tables, 16-entry queue, write-back buffers
     - flops
   * - ``sbp_vp``
     - Value tables, stride and context components, chooser, confidence, in-flight counts, training
     - 12 x 256x256, flops
   * - ``sbp_vpv``
     - 64-entry validation tracker, rename hand-out, flush requests
     - flops
   * - ``sbp_pwr``
     - APB4 registers, enables, counters, clock enables of the unit groups
     - flops
   * - ``sbp_pwr_filter``
     - Presence filter of the tagged tables for read gating
     - flops (16,384)

Shared types live in ``sbp_pkg`` and units talk through its packed structs. The value predictor's types are in ``sbp_vp_pkg``, and the index, tag and target functions that the tables and the update engine share are in ``sbp_hash_pkg``. The BTB, TAGE and ITTAGE units place each macro behind ``sbp_bank_port``, which chooses between the sweep, the lookup and an update. Several units are split into submodules, which their chapters name, and ``rtl/sbp.f`` lists every file of the design.

Prediction pipeline
-------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - The PC register. The micro-BTB answers taken, target, history push and hints in the same cycle and the next-PC select loads S1 again, so a taken branch costs no bubble. A block that fires is allocated in the FTQ with its S1 prediction and history positions, and history advances by its S1 push. Table indexes are formed from the S1 PC and the folded registers and presented to the macros with chip enables that follow the hints and the presence filter while ``CTRL.GATE_EN`` is set.
   * - S2
     - Macro read of the BTB, target table, bimodal, TAGE, ITTAGE and value tables. A row that an update or training write-back buffer holds is taken from the buffer instead.
   * - S3
     - BTB tag match, slot decode and target formation, TAGE provider and alternate for both slots, ITTAGE, RAS top. The final prediction is written to the FTQ and compared with the S1 prediction. On a difference S3 overrides: S1 and S2 are squashed, the FTQ tail returns to the entry after the S3 block, history is rebuilt and S1 restarts at the S3 next PC. This costs two bubbles. The value predictor matches the block's value ways, picks up to two loads and forms their in-flight counts.
   * - S4
     - The value predictor computes the stride value of each pick and reads the pattern table for its context value.
   * - S5
     - The chooser selects the component, and each pick that may be released goes to ``sbp_vpv``, which keeps it in its tracker for rename.

The next S1 PC is chosen in the order redirect, S3 override, S1 prediction of a block that fires, and otherwise S1 holds its PC. A redirect is a backend redirect or a predecode correction that the FTQ applies one cycle after the request, and the FTQ keeps the backend request when both arrive in one cycle. When the FTQ cannot allocate, which is the case from 47 valid entries unless a redirect has been applied since its last allocation (see the FTQ chapter), S1 holds and no lookup reads a macro, while S2 and S3 drain. Each unit group then stops its clock once it has no work (see the power chapter).

Fetch blocks
------------

A fetch block starts at any halfword inside a 32-byte window and ends at the window's end or just after the first CFI predicted taken. Every table but the micro-BTB is indexed by the window, and the tagged TAGE and ITTAGE tables also by history. The micro-BTB is tagged by the block start PC, because a block that starts in the middle of a window has different contents. A 4-byte CFI that starts at the last halfword (offset 15) belongs to its block, which then straddles the window end by 2 bytes. A 4-byte instruction at offset 15 that is not a CFI also belongs to the block in which it starts, but the block does not straddle and the next block starts at the window end (see :doc:`interface`).

Update and training
-------------------

At retire the FTQ sends one record per block to ``sbp_upd``, one cycle after the retire. The update engine queues up to 16 records and applies read-modify-write to the single-port branch tables in cycles that lookups leave free. It keeps a write-back buffer of four hot rows per table in flops, so that a hot loop does not starve its own updates. The far-target table is written without a read, through two small write queues. Value training runs inside ``sbp_vp`` from the commit port through its own queue and write-back buffer.

The update engine drops a record, and counts it in ``UPDATE_DROP``, only when its queue is full. The value predictor counts in ``TRAIN_DROP`` every training that its queue drops and every committed load that reaches it while its tables sweep.

Reset and initialisation
------------------------

No control state relies on an initial value. After reset every table macro (BTB, far-target, bimodal, tagged, ITTAGE and value) is cleared by a sweep of one row per bank per cycle, which takes 256 cycles. Until a table's sweep ends its lookups miss and its updates are discarded and counted, in ``UPDATE_DISCARD`` for the branch tables and in ``TRAIN_DROP`` for the value tables. The FTQ's metadata register files are not swept, because an update record takes its metadata from them only when the block's S3 write was stored (``meta_valid``). Prediction starts at ``boot_addr_i`` in the first cycle after reset. The micro-BTB is empty then, so the first block runs to its window end and is not taken. Writing 1 to ``CMD.SWEEP`` reruns every sweep, and the value predictor also sweeps its tables when it is enabled again after discarding trainings (see :doc:`registers`).

Each unit has its own chapter under ``doc/units/``, which gives its observable behaviour. The power chapter also covers ``sbp_pwr_filter`` and the clock gates of ``sbp_top``, and :doc:`interface` gives the ports of ``sbp_top``.
