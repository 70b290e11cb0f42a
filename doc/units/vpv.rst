Value Validation
================

``sbp_vpv`` keeps every released value prediction until the core validates it, hands predictions out to rename, and requests a flush when a loaded value differs from the prediction the core used. It holds 64 entries in flops. The tags of an entry (FTQ index, offset, and the set and tag of the value entry) are kept apart from its 64-bit value, so the value array is exactly 4,096 bits. The entry number is the *tracker tag* that the core carries to the writeback port.

Parameters
----------

The depth is the parameter ``Depth`` of ``sbp_vpv``, which defaults to ``VpTrackerDepth`` of ``sbp_pkg`` (64) and must be a power of two from 2 to 64. The entry number has log2(``Depth``) bits. The unit takes those low bits of a writeback's tracker tag and extends the tag of a rename answer with zeros. The core never sends a tag of ``Depth`` or more. ``RuleWritebackTagHeld_A`` of the bound checker ``sbp_vpv_props`` checks this in simulation, and the formal proof assumes it. The proof uses a depth of 4, and a smaller depth is also used to lay the unit out on its own (see the section on units at reduced size in the Synthesis and layout chapter). This chapter gives the figures for 64.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset.
   * - ``release_i[1:0]``
     - in
     - Predictions released by ``sbp_vp`` in S5.
   * - ``rename_req_i[1:0]``, ``rename_rsp_o[1:0]``
     - in/out
     - Hand-out, answered in the next cycle.
   * - ``load_wb_i[2:0]``
     - in
     - Writebacks of used predictions.
   * - ``vflush_valid_o``, ``vflush_o``
     - out
     - Flush request after a mismatching load.
   * - ``vflush_pending_o``, ``vflush_pending_idx_o``
     - out
     - FTQ entry that must not retire yet.
   * - ``redirect_valid_i``, ``redirect_i``
     - in
     - Redirect point (``ftq_idx``, ``offset``).
   * - ``retire_valid_i``, ``retire_idx_i``
     - in
     - Retired FTQ entry.
   * - ``ftq_head_i``
     - in
     - Oldest FTQ entry, for age comparisons.
   * - ``verdict_o[2:0]``
     - out
     - Validation outcome per writeback port, to ``sbp_vp``, naming the load by set, tag and offset.
   * - ``perf_used_o``, ``perf_correct_o``, ``perf_flush_o``
     - out
     - Rename hits, matching writebacks and flush requests of the cycle.
   * - ``cfg_i``
     - in
     - Not used. The tracker drains released predictions whatever the enables say.

Age
---

A load is ordered by ``{ftq_age(ftq_idx, ftq_head_i), offset}``, where ``ftq_age`` is the distance from the head modulo 48 (``sbp_pkg``). A load is *younger than a redirect* at (index, offset) when its FTQ age is larger than the redirect's, or when it is in the redirected entry at a larger offset.

Operation
---------

Every cycle the tracker does the following, all from the state at the start of the cycle:

#. **Insert.** Release lane 0 and then lane 1 take the lowest-numbered free entries. A release that finds no free entry is dropped, and a release younger than a redirect of the same cycle is not inserted. An entry freed in this cycle cannot be reused before the next cycle.
#. **Rename.** A lane hits an entry that is valid, has the same FTQ index and offset, and is neither squashed nor retired in this cycle. The next cycle carries ``hit``, the entry's value and the entry number as ``tag``. A lane that misses answers ``hit`` low.
#. **Writeback.** A writeback to a valid entry validates it. The entry is freed, ``verdict_o`` of that port carries the set, tag and offset of the load and whether the value matched, and ``perf_correct_o`` counts the matches. A match is not counted when the redirect applied in the next cycle squashes its load, because that redirect was presented on a port in the cycle of the writeback and the squash wins. A writeback to an invalid entry is ignored.
#. **Flush request.** Among the mismatching writebacks whose load is not younger than a redirect of the same cycle, the oldest is chosen. It raises ``vflush_valid_o`` in the next cycle with its FTQ index, offset and the written value. This holds in every cycle with such a mismatch, also while an older request is pending.
#. **Squash and retire.** Entries younger than a redirect are freed. Entries of a retiring FTQ entry are freed, whether rename asked for them or not.

Pending request
~~~~~~~~~~~~~~~

The oldest requested load is *pending* from the cycle its request is raised until a redirect arrives whose entry is older than the pending one, or that names the pending entry at or below the pending offset (the replay itself). ``vflush_pending_o`` and ``vflush_pending_idx_o`` show it, and the FTQ holds that entry from retiring. A new request becomes the pending one when nothing is pending or when its load is older than the pending load, so a younger request never releases the hold of an older one. A redirect in the same cycle clears the pending state before this comparison.

Outputs
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Timing
   * - ``rename_rsp_o``
     - Registered, one cycle after the request.
   * - ``vflush_valid_o``, ``vflush_o``
     - One cycle after the writeback, from a register. ``vflush_valid_o`` is dropped when the redirect of that cycle squashes the load, because the core presented that redirect in the cycle of the writeback.
   * - ``vflush_pending_o``, ``vflush_pending_idx_o``
     - Registered. They fall in the cycle after the redirect that ends the pending request. A request dropped by a redirect can leave them high for that one cycle. They are not masked by the redirect, because the FTQ's retire decision and its redirect depend on each other in that cycle.
   * - ``verdict_o``
     - Combinational, in the writeback cycle.
   * - ``perf_used_o``
     - Hits on ``rename_rsp_o`` in the same cycle.
   * - ``perf_correct_o``
     - One cycle after the writebacks, less the matches that the redirect of that cycle squashes.
   * - ``perf_flush_o``
     - Equal to ``vflush_valid_o``.

Assertions
----------

The tracker asserts that no load is inserted twice, that two writeback ports never carry the same tag in one cycle, that every flush request follows a mismatching writeback, and that the pending load is never younger than a new request.

Verification
------------

``make test-unit_vp`` runs ``sbp_vpv`` together with ``sbp_vp`` (see :doc:`vp`). The testbench holds its own copy of the tracker rules above and checks every rename answer (hit, value and tag), every flush request (cycle, index, offset and value) and the pending outputs in every cycle against it. The tracker scenario fills the tracker during a backend stall and sends writebacks of squashed loads one cycle after their squash. Squashes, retires and flush requests that meet in one cycle occur in the flush and tracker scenarios. The twin scenario makes both loads of a block mispredict together, so that two writebacks mismatch in one cycle and the older one must be chosen.
