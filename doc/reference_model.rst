Reference model
===============

The reference model is a cycle-level C++17 model of ``sbp_top`` in ``dv/model/ref/``. It is written from the unit chapters, :doc:`interface`, :doc:`registers` and the types of ``sbp_pkg`` and ``sbp_vp_pkg``, and it reads nothing from the design. It takes the register offsets and counter indexes from ``sw/sbp_regs.h`` and the port structs from ``dv/model/sbp_ports.h``, which the harness also uses. Its predictions, table updates and value flush requests are meant to be bit-exact, and it computes bank arbitration and the cycle in which each update and training lands from the port inputs and its own state.

Structure
---------

The model is split into one class per design unit, so that each class can be read against its chapter. Every class keeps the state of its unit, including its table arrays in the documented row layout, and has an evaluate step that forms the outputs of a cycle from its state and inputs, and a clock step for the rising edge. The signals between the units use the structs of ``ref_pkg.h``, which mirrors the types of the two packages in namespace ``sbp::ref``. A type keeps its SV name in camel case without the suffix (``fetch_block_t`` is ``FetchBlock``), and its fields keep their SV names. ``cfi_kind_e`` is the trace's ``Kind`` (``dv/model/sbp_trace.h``), with the same values. ``upd_reads_t`` and the value store's internal types ``vp_ctx_plan_t``, ``vp_find_t`` and ``vp_landing_t`` have no mirror.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Class
     - File
     - Unit and contents
   * - ``RefTop``
     - ``ref_top``
     - ``sbp_top``: wiring, the two-stage reset synchronizer, the order of evaluation and the invariant checks. It implements the harness ``Dut`` interface.
   * - ``RefPipe``
     - ``ref_pipe``
     - ``sbp_pipe``: S1 to S5, read enables, the S3 final prediction and override, next PC, kills and stall.
   * - ``RefFtq``
     - ``ref_ftq``
     - ``sbp_ftq``: entries, fetch port and bypass, registered redirects and their corrected push, commit accumulation, retire, update records.
   * - ``RefPwr``
     - ``ref_pwr``
     - ``sbp_pwr``: APB4 transfers, ``CTRL``, ``STATUS``, ``CMD``, the 30 counters, the high-word latch and the clock-group enables, each held for one cycle after the last work of its group.
   * - ``RefUbtb``, ``RefHist``, ``RefRas``
     - ``ref_ubtb``, ``ref_hist``, ``ref_ras``
     - Micro-BTB and window hints, global and path history with the folds, return stack.
   * - ``RefBtb``, ``RefTage``, ``RefIttage``
     - ``ref_btb``, ``ref_tage``, ``ref_ittage``
     - Table units with their macros, sweeps and bank ports.
   * - ``RefPresenceFilter``
     - ``ref_tage``
     - ``sbp_pwr_filter``: the presence filter of the tagged tables.
   * - ``RefUpd``
     - ``ref_upd``
     - ``sbp_upd``: update queue, lanes, write-back buffers, bank requests, allocation and ageing.
   * - ``RefSweep``
     - ``ref_sweep``
     - The row counter of a table sweep, shared by ``RefBtb``, ``RefTage`` and ``RefIttage``.
   * - ``RefVp``, ``RefVpv``
     - ``ref_vp``, ``ref_vp_store``, ``ref_vpv``
     - Value predictor and its tracker.

Within a cycle ``RefTop`` evaluates the units in the order of the design's combinational paths. It reads the flop outputs first (configuration, FTQ pointers and retire, value flush hold), then the update engine's requests, the S1 answers of the micro-BTB and the presence filter, the S3 table answers, the pipeline's S3 write, the redirect of the FTQ with the return-stack top of its checkpoint, the pipeline with that redirect, the fetch port, the S1 table lookups, the grants of the update engine's bank requests, the value predictor and the tracker, and last the counter events. The clock step then advances every unit with the signals of that cycle. While the synchronized reset is asserted every output is low and every unit is held in its reset state.

Lockstep comparison
-------------------

Every top-level test except the five that measure a target runs the design and the model side by side. Those five judge the design alone, and three of them are repeated in lockstep by twins named with a ``_ref`` suffix (see :doc:`verification`). ``RefCompare`` (``ref_compare``) wraps the Verilated design and a ``RefTop``, drives both with the same port inputs in every cycle and compares their outputs before the clock edge. The first difference stops the test and fails it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Compared
   * - ``fetch_valid_o``, ``fetch_block_o``
     - In every cycle. Every field of the block while it is valid.
   * - ``fetch_flush_valid_o``, ``fetch_flush_idx_o``
     - In every cycle. The index while the flush is valid.
   * - ``rename_rsp_o``
     - ``hit`` of both lanes in every cycle, value and tag on a hit.
   * - ``vflush_valid_o``, ``vflush_o``
     - In every cycle. Index, offset and value while the request is valid.
   * - ``apb_rsp_o``
     - ``pready`` in every cycle, ``pslverr`` and ``prdata`` in the cycle that completes a transfer. Every counter read over APB, including ``UPDATE_DROP``, ``UPDATE_DISCARD`` and ``TRAIN_DROP``, is therefore compared exactly.
   * - ``upd_valid``, ``upd_record`` (wires of ``sbp_top``)
     - In every cycle. Every field of the record while it is valid. The offset, kind, size and taken bit of a slot in ``pred_slot`` or ``slot`` are skipped when the slot is invalid on both sides. Both entries of ``target`` are always compared.

The predictions, overrides and redirects of each FTQ entry reach the ports as fetch blocks and flushes, and the counters carry the update and training drops, so all of them are covered by these comparisons. The update record is the one internal signal that is compared. The FTQ sends it to the update engine one cycle after each retire, and the design marks the two wires ``verilator public_flat_rd`` so that the harness can read them. The harness takes the record from the Verilated model as a packed ``upd_record_t``. ``ref_record`` packs the model's record into the same layout, the field order of ``sbp_pkg`` with the first field at the most significant bit, and reads every field of both sides by its position, so that a lost, extra or wrong record is reported in the cycle it leaves the FTQ.

To run a test, you use its usual target, for example ``make test-top_apb``. To run the design alone, you run the simulator command that the target prints and add ``+no_ref``, for example ``build/harness/obj/Vsbp_top +test=top_apb +traces=build/traces +no_ref``. A run in lockstep ends with a line that gives the number of cycles and of update records compared.

Thirteen tests take part of their checks from the model's state and fail with ``+no_ref``: ``top_tage_useful``, ``top_value_rename_early``, ``top_ret_no_stack``, ``top_value_wide_swap``, ``top_value_wide_pair``, ``top_value_wide_age``, ``top_value_mark_burst``, ``top_value_stale_drop``, ``top_value_stale_stall`` and ``top_value_pause`` follow the model's tables or releases, ``top_value_idle_resweep`` checks that the model has a resweep due and runs its sweep while fetch is held, ``top_value_inflight`` counts its ``young_redirects`` cover from the model's pipeline, and ``top_btb_sweep_hints`` places its sweeps and finds the lookups that it measures from the model's pipeline. ``top_value_pick`` and ``top_value_index`` print their model figures only in lockstep and pass without them. ``make test`` runs none of these with ``+no_ref``.

Reading a mismatch report
~~~~~~~~~~~~~~~~~~~~~~~~~

A mismatch prints the cycle, the FTQ index (-1 for the rename and APB outputs, which name none), the field, the value on each side and the last eight blocks that fetch took from the design:

.. code-block:: text

   lockstep mismatch at cycle 19016, FTQ index 1, field fetch_block
     design: idx 1 start 0x615956640fde end 15 cfi 0 kind 0
     model:  idx 1 start 0 end 15 cfi 0 kind 0
     last blocks taken by fetch:
       cycle 19013: idx 2 start 0x800101c0 end 15 cfi 0 kind 0
       cycle 19014: idx 3 start 0x800101e0 end 15 cfi 0 kind 0

``kind`` is the ``cfi_kind_e`` value (1 conditional, 2 jump, 3 call, 4 return, 5 indirect, 6 indirect call), and a block that is straddling or taken shows ``straddle`` or ``taken`` after its end offset. The cycle is counted from the first cycle of the test, reset included, and runs on through every program and gating phase of the test. To see the redirects and commits that led there, you run the same test with ``SBP_VERBOSE=1`` and look at the cycles before the mismatch. The verbose trace counts its cycles from the start of each phase, so its cycle numbers equal those of the report only in the first phase. A wrong start address usually comes from a redirect or an S3 override two cycles earlier, a wrong range or direction from the tables of the block's S3 cycle, and a wrong counter from the unit that owns its event.

A difference in the update record names the first differing field (for example ``upd_record.mispredict`` or ``upd_record.meta.tage.idx[3]``), lists every differing field with its value on each side, and adds the block, the committed slots and the flags of each record.

Invariant checks
----------------

The model checks the three invariants of the requirements, and a few of its own, on its own state in every cycle. A breach fails the test with the text ``reference model invariant``, followed by the cycle and what was found.

* ``RefHist`` recomputes every fold from its buffer after each S1 push, override and redirect and compares it with the fold it keeps. After a redirect it also compares its positions and its global and path history with the S1 history of the redirected entry plus the corrected outcome.
* ``RefRas`` keeps a 32-level stack beside its pointers, with a copy for each FTQ entry at S3. After every S3 push or pop, every redirect (from the entry's copy plus the corrected call or return) and every other cycle, it compares its pointers and top with that stack. It also reports a push past the 48 entries of the speculative queue and a retired push that finds the queue empty.
* ``RefVp`` checks after every training that lands that no set holds two entries of one load across the narrow and wide ways.
* ``RefVpv`` reports a load inserted into the tracker twice, and two writeback ports that carry one tracker tag in one cycle, which the interface forbids the core.
* ``RefTop`` keeps the allocation order of the live FTQ entries. Every retire must name the oldest live entry, every redirect and override must name a live entry and squash exactly the younger ones, and the number of live entries must equal the valid entries of ``RefFtq``.

Self-test
---------

``make test-harness_selftest`` builds the harness with the model and no RTL. It checks that every synthetic program of the harness is one consistent path and that the port model reports a set of broken port sequences. It then checks the comparison itself: a model with one output changed in one cycle (fetch valid, block, flush, rename hit, value flush, ``pready``, ``upd_valid``) or with one bit of its first valid update record changed must be reported, and an unchanged model must not. The short run of this check commits its first block, so that a record is sent and compared. Last, it runs 15 of the top-level tests against ``RefTop`` alone, each cut to at most 30,000 instructions, with their checks but without their bounds and their two override covers.

Readings of the specification
-----------------------------

Where a chapter leaves a detail open, the model takes the reading below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Detail
     - Reading
   * - "A retire" in the work of the ``VP`` and ``VPV`` clock groups
     - An FTQ retire or a return-stack retire, as the ``PIPE`` row defines it.
   * - Fields of an invalid slot in the S3 slot predictions and in the committed slots of an entry
     - All zero in the model. The chapters leave them open, so the comparison of the update record skips them.
   * - "The set of the block in S1 (when it looks up), S2 or S3" that pins a value buffer slot
     - A block in S2 or S3 pins its set only when it looked up in S1, because a block that did not look up reads no row.
   * - An operation that lands in the cycle of a drop
     - It lands with the ``fresh`` bit that it had at the start of that cycle. A drop of its set in that cycle sets all four stale bits after the landing.

Limits
------

* Values that the design takes from flops without reset are not modelled. The model starts its table and stack arrays at zero, and the design must never let such a value reach a port.
* The simulated design starts from random flop state, and an asynchronous reset acts in simulation only on an edge of the synchronized reset net. The design opens every clock gate while the synchronized reset is asserted, so a flop behind a gate is cleared by the clock edges in reset even when that net starts low at power-on. Should a gated flop ever keep its random value, the model reports the difference where it first reaches a compared output, for example on the first counter read.
* ``prdata`` is not compared while ``pready`` is low.
* The bank requests, write-back buffers and table rows of the design are not compared, because they are not visible at the ports. A record that arrives right but is applied wrong shows only when it changes a later prediction or a counter.
* The update record is compared only while it is valid, and the offset, kind, size and taken bit of a slot that is invalid on both sides are not compared.
