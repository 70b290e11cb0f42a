Power control
=============

Starboard-BPU saves power in two ways. Read gating keeps the chip enable of a table macro low for a lookup that cannot use its answer, and clock gating stops the clock of a unit group that has no work. ``sbp_pwr`` holds the registers that control both (see the register chapter), ``sbp_pipe`` forms the read enables in S1, ``sbp_pwr_filter`` keeps the presence filter of the tagged tables, and ``sbp_top`` places one clock gate per unit group.

Gating
------

Read enables
~~~~~~~~~~~~

Every lookup that fires in S1 (``lookup.valid``) carries the read enables ``lookup.en``. A table reads only for a lookup that fires, so a held S1 block reads nothing. When ``CTRL.GATE_EN`` is clear, every enabled table is read. When it is set, the enables are:

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Enable
     - ``GATE_EN`` set
     - ``GATE_EN`` clear
   * - ``btb``
     - ``BTB_EN``
     - ``BTB_EN``
   * - ``tgt``
     - ``BTB_EN`` and ``has_far``
     - ``BTB_EN``
   * - ``bim``
     - ``BTB_EN`` and ``has_cond``
     - ``BTB_EN``
   * - ``tage[t]``
     - ``BTB_EN`` and ``TAGE_EN`` and ``has_cond`` and ``present[t]``
     - ``BTB_EN`` and ``TAGE_EN``
   * - ``ittage``
     - ``ITTAGE_EN`` and ``has_ind``
     - ``ITTAGE_EN``
   * - ``vp``
     - ``VP_EN`` and ``has_load``
     - ``VP_EN``

The kind hints (``has_cond``, ``has_ind``, ``has_far``, ``has_load``) come from the micro-BTB answer of the same cycle: from the hit entry on a hit and from the window hint array on a miss. ``present[t]`` comes from the presence filter of the same cycle. The BTB is read for every lookup, because its answer keeps the hints current.

A write to ``CTRL`` applies to lookups in S1 from the cycle after the write completes. Blocks past S1 keep the read enables they were given. ``RAS_EN`` is not one of them (see the registers chapter, CTRL). The presence filter and the hints are kept up to date whatever ``GATE_EN`` holds, so you can toggle the bit with blocks in flight.

Kind hints
~~~~~~~~~~

The BTB hints of a window describe the CFIs in its two slots and whether a committed load was seen in it (see the BTB chapter). A micro-BTB training carries the S3 BTB hints, or 0 when the BTB missed and the block hit the micro-BTB. A micro-BTB entry keeps the hints of its block as follows:

* An allocation writes the training's hints.
* A rewrite of a matching entry ORs the training's hints into the entry's hints. A hint bit of an entry is therefore cleared only when the entry is allocated again or invalidated.

A rewrite in the same cycle as a lookup of the entry takes effect for the lookups of the next cycle.

The window hint array is written for every block that goes from S3 and read the BTB, with the BTB hints on a hit, together with PC bits ``[18:15]`` of the window (see the micro-BTB chapter). On a BTB miss it is written with 0 when the block hit the micro-BTB and with all ones when it missed. A micro-BTB miss whose PC bits ``[18:15]`` differ from the stored ones takes all ones, so a window never reads with the hints of another window 32 KiB away. A window whose BTB entry does not yet exist therefore reads every table on its next micro-BTB miss. With hints of 0 instead, that lookup skipped the direction tables of a branch whose BTB entry had just been allocated, and in ``make test-top_gating_loop_exit`` this alone raised the conditional mispredictions from 260 to 356 (see `Verification`_). A window that holds neither a CFI nor a load never gets a BTB entry, so it reads every table on each micro-BTB miss.

A block whose ``has_cond`` is clear reads neither the bimodal table nor a tagged table. Its conditional slots then take the weak not-taken counter, as described in the TAGE chapter.

Presence filter
~~~~~~~~~~~~~~~

The filter keeps, in flops, a copy of the valid bit and the lowest tag bit of every way of every tagged table. It has one array per table of 512 sets of two ways, each way ``{valid, tag[0]}``, which is 2,048 flops per table and 16,384 flops for the eight tables. The arrays are reset to 0. The number of tag bits is the parameter ``TagBits`` of ``sbp_pwr_filter`` (1). Its ``Tables`` parameter (default 8) builds the arrays of the first tables only, for the layout at reduced size.

In S1 the filter computes, for each table *t*, the index ``tage_idx(t, pc, folds.idx[t])`` and the tag ``tage_tag(pc, folds.tag[t])`` of the lookup with the functions of ``sbp_hash_pkg`` and the folded history of the same cycle, exactly as ``sbp_tage`` does. ``present[t]`` is set when any of these holds:

#. A way of the filter set at that index is valid and its stored bit equals ``tag[0]``.
#. A valid row of the update engine's write-back buffer for table *t* (``upd_fwd.tage[t][e]``) has that index, and one of its two ways is valid with the full 12-bit tag.
#. The update engine installs an entry in table *t* in this cycle (``tage_install.valid`` and ``tage_install.set_mask[t]``).

Rule 3 covers an allocation that reaches the write-back buffer at the end of the lookup's S1 cycle, because S2 takes the buffered row over the macro row. A table with ``present[t]`` clear holds no valid way with the lookup's tag, neither in the macro nor in the buffer, so reading it would miss. The filter never clears a bit that could have hit, so it changes no prediction. ``sbp_pwr_filter`` asserts this for the buffer: a table skipped in S1 has no valid buffered row in S2 with the lookup's index and a way with its tag. The update engine raises ``tage_install`` in the cycle in which the write-back buffer applies the allocation, so the lookup of that cycle reads the table.

The filter is written in these cases:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event, in one cycle
     - Change at the end of the cycle
   * - ``sweep_req`` pulses
     - Every way of every table becomes 0. A macro write granted in the same cycle is not copied, because the sweep that starts clears its row.
   * - A granted update write to table *t*, bank *b* (``tage_bank_req[t][b].valid``, ``.write`` and ``tage_bank_gnt[t][b]``)
     - The set ``{row, b}`` of table *t* takes ``valid`` and ``tag[0]`` of both ways of ``wdata`` (way *w* is ``wdata[32w+31:32w]``).
   * - Anything else
     - Nothing changes. Each table array has its own clock gate, enabled only in the cycles above and in reset.

Only the update engine and the sweeps write the tagged macros. An update that changes counters or usefulness leaves valid and tag as they were, so the filter stays equal to the macros in the fields it keeps.

Exactness
~~~~~~~~~

A table that is not read predicts nothing and is not trained from the lookup: its hit bit in the metadata is 0, so the update engine neither updates it as provider or alternate nor counts it as a hit when it allocates. A value lookup that is not read leaves the value predictor's uncounted mark, so no value entry is trained or released from it (see the value predictor chapter).

A block whose ``has_cond`` was clear reads no tagged table, so its metadata shows no hit. When such a block mispredicts, the update engine allocates as if every table had missed, and it installs nothing in a row that already holds the tag (see the update engine chapter).

The presence filter therefore changes no prediction by itself. The read gating as a whole can still change predictions in two ways: a block reads no direction table while its hints lack a conditional branch it holds, and updates land in other cycles because gated lookups leave bank cycles free.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - In one cycle
     - Outcome
   * - Write to ``CTRL.GATE_EN`` with blocks in flight
     - Lookups in S1 from the next cycle use the new value. Blocks past S1 keep their enables.
   * - An install in table *t* and a lookup whose set it changes
     - The lookup reads table *t* (rule 3).
   * - A granted update write and a lookup of the same table
     - They use different banks, because a lookup that reads a bank blocks its grant. The lookup checks the filter as it was before the write.
   * - ``sweep_req`` and a lookup
     - The lookup uses the filter as it was. The tables answer no hit while they sweep.
   * - Reset
     - The filter is cleared, and the tables sweep after reset.

Choice of scheme
~~~~~~~~~~~~~~~~

The cause analysis below shows that the tagged-table mask accounted for 37 of the 500 gated mispredictions in the gating classes, and the kind hints of micro-BTB entries for 428. The mask candidates (fill the mask after a misprediction, keep the mask with the window hints, never gate the last provider and alternate) act only on the 37, so none of them can bring the rise under 1% alone. The filter removes the mask cases without a prediction change, and the OR of the entry hints removes most hint cases.

The number of filter tag bits was chosen by measurement over the workload set (seed 26) on an earlier state of the other units, with the workload test that ``top_power_reads`` and ``top_power_mispredict`` later replaced. With three tag bits (32,768 flops) the whole set read 0.222 of its ungated reads, with one (16,384 flops) 0.243, and the conditional mispredictions were the same (18,569 gated, 18,557 ungated), as they must be for an exact filter. One bit is used.

The table below was printed by ``make test-top_power_mispredict`` (seed 26) within the CI run of commit ``98f00b6``, with the reference model not run. ``make test-top_power_reads`` runs the same gated and ungated phases and printed the same figures in that run.

.. list-table::
   :header-rows: 1
   :widths: 24 12 12 12 12 12 16

   * - Trace
     - Reads per 1,000 gated
     - Reads per 1,000 ungated
     - Read ratio
     - Conditional mispredictions gated
     - Conditional mispredictions ungated
     - Rise
   * - ``bump_list``
     - 2,775.0
     - 7,459.5
     - 0.372
     - 341
     - 343
     - −0.58%
   * - ``counter_loop``
     - 2,660.1
     - 5,702.3
     - 0.467
     - 92
     - 95
     - −3.16%
   * - ``hash_probe``
     - 4,422.6
     - 10,786.1
     - 0.410
     - 4,700
     - 4,740
     - −0.84%
   * - ``hot_chain``
     - 1,983.2
     - 6,359.7
     - 0.312
     - 1,222
     - 1,222
     - 0.00%
   * - ``jump_table``
     - 1,273.0
     - 3,702.4
     - 0.344
     - 30
     - 30
     - 0.00%
   * - ``many_functions``
     - 7,198.8
     - 22,615.1
     - 0.318
     - 379
     - 377
     - 0.53%
   * - ``narrow_wide``
     - 4,021.5
     - 7,759.1
     - 0.518
     - 166
     - 167
     - −0.60%
   * - ``pointer_chase``
     - 9,568.6
     - 18,669.5
     - 0.513
     - 11,908
     - 11,908
     - 0.00%
   * - ``recursion``
     - 1,637.3
     - 5,066.8
     - 0.323
     - 91
     - 91
     - 0.00%
   * - ``strided_sum``
     - 3,317.1
     - 8,674.0
     - 0.382
     - 66
     - 66
     - 0.00%
   * - ``ubtb_loop``
     - 2,150.9
     - 5,388.1
     - 0.399
     - 42
     - 42
     - 0.00%
   * - ``window_straddle``
     - 1,445.6
     - 3,825.8
     - 0.378
     - 20
     - 20
     - 0.00%
   * - Whole set
     - 3,413.1
     - 8,287.0
     - 0.412
     - 19,057
     - 19,101
     - −0.23%

The limits apply to the whole set: a read ratio of at most 0.5 and a rise of at most 1%. Writing all ones for a window whose BTB missed (see `Kind hints`_) raised the whole-set read ratio from 0.241 to 0.330 and lowered the rise from 0.80% to 0.07%. The rise of a single program with few mispredictions is noisy, because a few branches that resolve in other cycles change its count. Giving the predicted slots past the end of a cut entry as invalid (see `Stale window hints`_) lowered the whole-set rise from 0.98% (18,603 against 18,423) to −0.20%. The whole-set rise also depends on the workload seeds, because each program takes the next seed in the order of the set, so a program added to the set changes the seeds of the programs after it. Adding ``bump_list`` and ``hot_chain`` moved the rise from −0.20% to about +0.4%, and the CI run of commit ``578edf2`` gave 0.41%. The CI run of ``98f00b6`` gives −0.23% (in the table) with the same seeds, after changes to the design and the testbench between the two commits.

Causes of the misprediction rise
--------------------------------

The earlier scheme gated the tagged tables by a per-block mask kept in the micro-BTB and trimmed every 4,096 lookups. It met the read limit (0.347 of the ungated reads over the workload set) but raised conditional mispredictions by 1.50% (limit 1%). Every conditional misprediction of the workload set (the test then called ``top_workloads``) was classified in a gated and an ungated run. A copy of the design read every tagged table behind each lookup without using the result, so the direction that the ungated lookup would have given was known for each block. A misprediction was then put in the first class of the table below that fits.

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 28

   * - Class
     - Gated
     - Ungated
     - Cause
   * - The mispredicted branch had no BTB slot in the block at S3
     - 6,277
     - 6,342
     - Not gating
   * - The block read no direction table because its micro-BTB entry's ``has_cond`` was clear
     - 428
     - 0
     - Kind hint wrong (entry)
   * - As above, with hints from the window hint array
     - 35
     - 0
     - Kind hint wrong (window)
   * - As above, with a window hint written by another window (alias)
     - 0
     - 0
     - Window-hint alias
   * - A tagged table that was not read would have been the provider
     - 37
     - 0
     - Table not read (mask)
   * - A tagged table that was not read would have been the alternate
     - 0
     - 0
     - Table not read (mask)
   * - The ungated lookup would have mispredicted too
     - 12,058
     - 12,215
     - Table state that differs, because unread tables are not trained and lookups free bank cycles for updates
   * - Total
     - 18,835
     - 18,557
     -

Of the 37 provider cases, 7 came from an entry whose mask had been trimmed at the end of the epoch in which the entry was allocated (mask lost by replacement) and 30 from a full epoch without a hit (mask trimmed). The gated run has 278 more conditional mispredictions than the ungated one, and 500 of its mispredictions fall in the gating classes, so some of those branches would have been mispredicted without gating as well. The wrong ``has_cond`` of micro-BTB entries is the main cause (428). A training rewrote the entry with hints that lacked the conditional, and the next lookups of the block skipped both direction tables and predicted the branch not taken. The counter, strided and narrow/wide loops lose most, with 145, 103 and 87 such cases.

The redesign therefore keeps the hints of an entry for as long as the entry lives and replaces the mask with the presence filter, which skips a tagged table only when it cannot hit.

Counting SRAM reads
-------------------

The SRAM read counters count read enables, one for each macro that is read in a cycle. A read enable is a chip enable raised with the write enable low, so the sweeps, the update engine's write-backs and the far-target writes add nothing. ``SRAM_RD_TOTAL`` is the sum of the seven counters below in the same cycle, and it therefore counts every read of every SRAM and register-file macro of the design, whatever raised it. You compare it per 1,000 ``COMMITTED`` instructions between a run with ``CTRL.GATE_EN`` set and one with it clear. Both runs count the update engine and FTQ reads in the same way.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Counter
     - Read enables counted
     - Cycle
   * - ``SRAM_RD_BTB``
     - The BTB bank and the two target-table banks read by a lookup (0, 1 or 3, see the BTB chapter)
     - The S1 cycle of the lookup
   * - ``SRAM_RD_BIM``
     - The bimodal bank read by a lookup (0 or 1, see the TAGE chapter)
     - The S1 cycle of the lookup
   * - ``SRAM_RD_TAGE``
     - The bank of each tagged table read by a lookup (0 to 8, see the TAGE chapter)
     - The S1 cycle of the lookup
   * - ``SRAM_RD_ITTAGE``
     - The three ITTAGE macros read by a lookup (0 or 3, see the ITTAGE chapter)
     - The S1 cycle of the lookup
   * - ``SRAM_RD_VP``
     - Three macros for every value-table row read by a lookup or by a training's row fetch (0 to 6, see the value predictor chapter)
     - The cycle after the read
   * - ``SRAM_RD_UPDATE``
     - Every bank of the BTB, bimodal, TAGE and ITTAGE tables whose update request is valid, is a read (``write`` clear) and is granted in the cycle, that is ``btb_bank_req[b].valid & !btb_bank_req[b].write & btb_bank_gnt[b]`` and the same for ``bim_bank``, ``tage_bank[t]`` and ``itt_bank``. The target-table banks add nothing, because the update engine only writes them. At most two reads are granted to the BTB and to the bimodal base, because at most two buffer rows of a lane are reading, so the count is 0 to 23.
     - The grant cycle, in which the macro is read
   * - ``SRAM_RD_FTQ``
     - 5, one for each metadata register file of the FTQ, when an entry retires (``retire_valid`` of the FTQ), and 0 otherwise
     - The retire cycle, one cycle before the update record reaches the update engine

A granted update read is counted even when its row installs from a lookup read in the same cycle and the read data is ignored (see the update engine chapter), because the macro is still read. A lookup and an update never read one bank in the same cycle, because a lookup of a bank blocks its grant, so no read is counted twice.

Over the whole workload set, ``make test-top_power_reads`` counted 3,413.1 reads per 1,000 instructions with gating and 8,287.0 without, a ratio of 0.412 against the limit of 0.5, and ``make test-top_power_mispredict``, which runs the same phases, counted 19,057 conditional mispredictions with gating and 19,101 without, a rise of −0.23% against the limit of 1% (both within the CI run of commit ``98f00b6``). Most update operations find their row in the write-back buffer or install it from a lookup read, which the lookup counters count. Two programs are above 0.5 on their own, ``narrow_wide`` (0.518) and ``pointer_chase`` (0.513). The FTQ and update reads are added to both runs, which moves every ratio towards 1, most where it was already high or where the FTQ reads are large against the lookup reads. In the same run the FTQ's metadata reads added about 1,116 and the update engine's reads about 25 per 1,000 instructions to both runs over the set. Without them ``pointer_chase`` would read 0.485 of its ungated reads and ``narrow_wide`` 0.404, and ``narrow_wide`` has about 1,485 FTQ reads per 1,000 instructions. These figures are computed from the ``SRAM_RD_FTQ``, ``SRAM_RD_UPDATE`` and ``SRAM_RD_TOTAL`` counters that ``make test-top_power_reads`` prints for each program and phase.

Counter timing
--------------

The SRAM read enables settle late in the cycle, after the chip-enable logic of the tables, so ``sbp_pwr`` does not add them to a counter in the cycle they arrive. It registers every counter event of a cycle (``perf_i``, the two read counts, ``stall_i`` and the inverted clock enables, and a bit that is 1 in every cycle out of reset) and adds the increment formed from these flops one cycle later. The sum of seven read counts for ``SRAM_RD_TOTAL`` and every 64-bit add then start from flops.

The value that software sees is the counter plus its pending increment, so nothing changes at the APB port. A read, the high-word latch, a counter write and ``CMD.CLEAR`` all act on that sum. A write or a clear loads the counter with the new value, and the events of the write cycle become the next pending increment, so they are added to the written value as the register chapter describes. The pending flops are cleared by reset and run on the ungated clock. A counter's own clock gate opens in the cycle in which its pending increment is non-zero, in which it is written or cleared, and in reset.

``SYNTH_CORES=2 make synth-pwr`` synthesizes the unit alone with 600 ps on every port. After synthesis it reports a worst setup slack of +1,543.1 ps at the slow corner (``work_i`` to ``clock_en_o``) and no failing endpoint. Every path into a counter flop has at least +1,802.9 ps, and the worst of them starts at the APB address. The event inputs reach only the pending flops. In ``make synth`` of the whole design on commit ``578edf2`` the worst path into ``sbp_pwr`` (class ``unit_u_pwr``) has 778.0 ps after the floorplan repair (see the Synthesis and layout chapter).

Clock gating
------------

``sbp_pwr`` forms one clock enable per unit group, and ``sbp_top`` passes each through its own ``sbp_clock_gate`` to the clock pins of the group's instances. The enable of a cycle decides whether the group's flops take the clock edge at the end of that cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Group
     - Instances
     - Work
   * - ``PIPE``
     - ``sbp_pipe``, ``sbp_ubtb``, ``sbp_hist``, ``sbp_ras``
     - S1 not stalled (``stall`` of the pipeline clear), a block in S2 to S5, a redirect, or a retire
   * - ``TABLE``
     - ``sbp_btb``, ``sbp_tage``, ``sbp_ittage``
     - A lookup that fires, a block in S2 or S3, a bank request of the update engine, a sweep in progress, or a sweep request
   * - ``UPD``
     - ``sbp_upd``
     - A retire record, a bank request of the update engine, ``busy_o`` of ``sbp_upd``, a sweep in progress, or a sweep request
   * - ``VP``
     - ``sbp_vp``
     - A lookup that fires, a block in S2 to S5, a commit lane, a redirect, a retire, a load writeback, ``busy_o`` of ``sbp_vp``, a sweep in progress, or a sweep request
   * - ``VPV``
     - ``sbp_vpv``
     - A value release, a rename request, a load writeback, a redirect, a retire, a commit lane, a pending value flush, or a value flush request on the port

A retire is an FTQ retire or a return-stack retire, and a sweep in progress is any bit of ``STATUS[4:0]``. The enable of a group in a cycle is ``CLK_FORCE``, or work of the group in that cycle (the table above), or work of the group in the cycle before. The flop that keeps the work of the cycle before is reset to 0 and runs the same way while ``CLK_FORCE`` is set. A group is therefore enabled for exactly one cycle after its last work.

Every group is also enabled while the synchronized reset is asserted, and so are the clock gates of the counters and of the presence filter. The flops behind the gates then see clock edges during reset and are cleared whatever the enables were when reset arrived, so the reset does not depend on the gate enables. This matters in simulation at power-on. Verilator applies an asynchronous reset on an edge of its net, and a synchronized reset net that starts low has no edge, so a flop whose clock stayed off would keep its random initial value. ``sbp_pwr`` and ``sbp_pwr_filter`` take the reset term from the ``ready_o`` output of the reset synchronizer, a flop copy of its last stage, so the reset net itself reaches only asynchronous pins. The gated-cycle counters are held at 0 during reset, and in the first cycle out of reset the enables follow the work alone, because the flop of the cycle before is still 0.

That one cycle is needed because a group's registered answers are set by the clock edge at the end of a cycle with work and must fall back to 0 at the end of the next cycle. The tracker's rename answer is the example you meet first: a rename request in cycle *t* gives the hit in *t+1*, and the hit must be cleared at the end of *t+1*, or the next rename port sees a hit on a lane that made no request. The tracker's writeback verdicts and ``VP_CORRECT`` increments, the snoop flags of the table macros and a write-back buffer row that waits for the data of a read granted in the cycle before behave the same way.

The ports of ``sbp_upd`` and ``sbp_vp`` do not show all of their work, so each unit gives its own ``busy_o``. The update engine sets it while its queue holds a slot, a far-target write queue holds an entry a tagged table is ageing, or a buffer row reads, waits or is marked for eviction (see the update engine chapter). The value predictor sets it while a training is staged or queued, an eviction or sweep is pending, or a registered input still has to be consumed (see the value predictor chapter). ``sbp_ftq``, ``sbp_pwr`` and the reset synchronizer always run. The presence filter and each counter have their own gates.

While fetch stalls (the FTQ is full) and no redirect, retire, commit, writeback or rename arrives, no lookup reads a macro, and the groups stop one cycle after the blocks in S2 to S5 have drained and ``sbp_upd`` and ``sbp_vp`` have cleared ``busy_o``. The update engine and the value training keep reading and writing their macros until their pending work is done (queued records, buffered rows, the usefulness ageing of the tagged tables), and ``UPD`` and ``TABLE`` stay enabled for that time. The update engine's reads are counted in ``SRAM_RD_UPDATE`` and the value training's row fetches in ``SRAM_RD_VP`` (see `Counting SRAM reads`_).

Setting ``CTRL.CLK_FORCE`` enables every group in every cycle. ``STATUS[20:16]`` gives the enables of the capture cycle, and the counters ``GATED_PIPE`` to ``GATED_VPV`` count the cycles in which each enable was low (see the register chapter).

``sbp_top`` asserts that a group whose enable is low has no work: ``PIPE`` no block in S1 that fires and none in S2 to S5 and no redirect, ``TABLE`` no lookup, block in S2 or S3, bank request or sweep, ``UPD`` no record, bank request or ``busy_o``, ``VP`` no lookup, commit, block in S4 or S5 or ``busy_o``, ``VPV`` no release, writeback, rename or flush request. It also asserts that a rename hit on a lane follows a request on that lane in the cycle before.

A run of the workload set on an earlier state of the other units gave the same counters and cycle counts with ``CLK_FORCE`` set from reset as with clock gating, apart from ``STATUS[20:16]``.

Verification
------------

``make test-unit_pwr`` runs two testbenches on seeds 1 to 3. The register testbench starts in reset without a reset edge, as a synchronized reset net can at power-on, and checks that every enable is high in reset and that every counter reads 0 after it. It checks every register, counter and clock enable of ``sbp_pwr`` against its own model in every cycle, including 1,000 stalled cycles in which every group stops, the one-cycle tail after a record, a rename and a writeback, the ``busy_o`` inputs, and ``CLK_FORCE``. The filter testbench also starts in reset without an edge. It drives random lookups, macro writes, write-back buffer fills, installs and evictions, and sweeps into ``sbp_pwr_filter``. In every cycle it checks ``present`` against the three rules above and that no table that would hit is skipped.

``make test-unit_pipe`` checks the read enables of every lookup against the enable table with a presence answer that the testbench drives, and covers the kept entry hints (``hint_keep``) and the tagged window hints (``hint_alias``) (see the pipeline chapter).

``make test-top_power_reads`` and ``make test-top_power_mispredict`` measure the two limits over the workload set (see `Choice of scheme`_). ``make test-top_idle`` and ``make test-top_idle_forced`` stall fetch in mid-traffic and check the read enables and the gated-cycle counters, without and with ``CLK_FORCE``. ``make test-top_gating_loop_exit`` and ``make test-top_gating_ubtb_overflow`` check the misprediction count of a loop exit held in one tagged table and of code larger than the micro-BTB against the same run without gating. Both runs write ``CTRL`` and hold commits until the write completes, even when the gated run keeps the reset value, so the two runs see the same stimulus cycle for cycle until gating changes a prediction. Both pass. In the CI run of commit ``98f00b6``, ``top_gating_loop_exit`` (seed 47) had 33 conditional mispredictions gated and 33 ungated, and ``top_gating_ubtb_overflow`` (seed 48) 316 and 316. `Stale window hints`_ gives the cause of the earlier failure of ``top_gating_ubtb_overflow``.

The following was measured on copies of the design and the testbench, with seed 7 and the reference model not run. Forcing a table class on means reading it on every lookup whatever the hints say.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Variant
     - ``loop_exit`` gated / ungated
     - ``block_ring`` gated / ungated
   * - Design before the window hint change, earlier testbench (``CTRL`` written in the ungated run only)
     - 301 / 260
     - 615 / 554
   * - As above with ``CLK_FORCE`` set in both runs
     - 301 / 260
     - 615 / 554
   * - As above, ``tgt``, ``ittage``, ``vp`` or the presence filter forced on (each alone)
     - 301 / 260
     - 632, 615, 615, 615 / 554
   * - As above, every class forced on
     - 301 / 260
     - 538 / 554
   * - Design before the change, ``CTRL`` written in both runs
     - 356 / 260
     - 615 / 554
   * - As above, every class forced on
     - 260 / 260
     - 554 / 554
   * - As above, only ``bim`` and the tagged tables (by the filter) forced on
     - 260 / 260
     - 573 / 554
   * - Design with the window hint change, ``CTRL`` written in both runs
     - 260 / 260
     - 577 / 554
   * - Design with the window hint change, earlier testbench
     - 360 / 260
     - 590 / 554

With ``CTRL`` written in both runs and every class forced on, the gated run matches the ungated one in every cycle, so the comparison is then exact. Clock gating changes no figure. The rise on ``loop_exit`` came from lookups that read no direction table, and the window hint change (see `Kind hints`_) removes it. On ``block_ring`` 319 lookups still skipped the direction tables of a window whose BTB entry held a conditional before the change, and forcing ``tgt`` as well as the direction tables on is needed to reach 554. With the earlier testbench, the one-write difference moved ``loop_exit`` by 55 to 100 mispredictions. The testbench now writes ``CTRL`` in both runs.

Stale window hints
~~~~~~~~~~~~~~~~~~

``make test-top_gating_ubtb_overflow`` failed with 577 conditional mispredictions gated and 554 ungated, and the cause was traced on a copy of the design that logs every block in S3 (the test's seeds, the reference model not run). In the gated run 129 blocks read no direction table although their BTB way held a conditional in the block. All of them missed the micro-BTB, so their hints came from the window hint array. In each case the previous S3 of the window had seen a BTB way with no slot and only ``has_load``, and the way got its conditional slot back when that earlier block committed, after its S3. The next lookup of the window therefore still read the old window hint.

The slot had been lost to the update engine's stale-slot rule (see the update engine chapter). A backend redirect that names an instruction that is not a CFI (the testbench's extra redirects, or a value replay) cuts its block at that instruction, but the update record still held the slots predicted past the cut, and the rule cleared them as if the block had run past them. In the gated run BTB ways lost ``has_cond`` this way 129 times.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Variant of the copy
     - Gated
     - Ungated
   * - As the design was
     - 577
     - 554
   * - Direction tables read on every lookup
     - 548
     - 554
   * - Direction tables and target table read on every lookup
     - 554
     - 554
   * - Testbench without the extra backend redirects
     - 317
     - 317

Without the extra redirects no BTB way lost ``has_cond`` and the two runs were equal. The FTQ now gives every predicted slot past the end of its entry as invalid (see the FTQ chapter), so the rule no longer clears a slot that the block never reached. With that change ``make test-top_gating_ubtb_overflow`` has 316 conditional mispredictions gated and 316 ungated in the CI run of commit ``98f00b6``, and it passes in lockstep with the reference model.
