Update engine
=============

``sbp_upd`` trains the BTB, the far-target table, the bimodal base, the eight tagged TAGE tables and the three ITTAGE tables from the blocks that retire. Each retired block arrives as one ``upd_record_t``. The engine turns the record into at most one operation per table, holds the operations in a 16-entry update queue and applies them as read-modify-writes through the single port of each macro, in the cycles that lookups leave free.

Every read-modify-write table has its own *lane*: the BTB, the bimodal base, each tagged TAGE table and each ITTAGE table, 13 lanes in all. A lane owns a write-back buffer of four rows in flops. An operation whose row is in the buffer changes the row in place in one cycle. An operation that misses reads the row once and installs it, and a dirty row is written back only when it is evicted. Lanes run in parallel, so a slow table never holds up the others, and a hot loop whose rows stay in the buffers is trained at one block a cycle without touching the macros. Lookups see the buffered rows through ``fwd_o``.

The far-target table is written blind through two small write queues, one per bank.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset.
   * - ``cfg_i``
     - in
     - Component enables. ``en_btb``, ``en_tage`` and ``en_ittage`` are used.
   * - ``record_valid_i``, ``record_i``
     - in
     - One retired block per cycle at most.
   * - ``sweep_busy_i``
     - in
     - Sweep status of the BTB (with the target table), bimodal, TAGE and ITTAGE macros.
   * - ``btb_bank_req_o``, ``btb_bank_gnt_i``, ``btb_bank_rdata_i``
     - out/in
     - One request port per BTB bank.
   * - ``tgt_bank_req_o``, ``tgt_bank_gnt_i``, ``tgt_bank_rdata_i``
     - out/in
     - One write port per target-table bank. The read data is not used.
   * - ``bim_bank_req_o``, ``bim_bank_gnt_i``, ``bim_bank_rdata_i``
     - out/in
     - One request port per bimodal bank.
   * - ``tage_bank_req_o``, ``tage_bank_gnt_i``, ``tage_bank_rdata_i``
     - out/in
     - One request port per bank of each tagged table.
   * - ``itt_bank_req_o``, ``itt_bank_gnt_i``, ``itt_bank_rdata_i``
     - out/in
     - One request port per ITTAGE table.
   * - ``fwd_o``
     - out
     - Rows held in the write-back buffers (``upd_fwd_t``).
   * - ``tage_install_o``
     - out
     - Pulse: tagged tables in which an allocation was applied and counted as allocated (see `Install pulse`_).
   * - ``busy_o``
     - out
     - The engine holds work that needs its clock in a cycle without a record (see `Busy output`_).
   * - ``perf_drop_o``
     - out
     - Pulse: a record was dropped because the queue was full.
   * - ``perf_discard_o``
     - out
     - Pulse: part of a record was discarded because its table was disabled or sweeping.
   * - ``perf_sram_rd_o``
     - out
     - One flag per bank port (4 BTB, 4 bimodal, 16 TAGE and 3 ITTAGE, in that order): a read request granted on that bank in the cycle. At most 23 are set. The power unit registers the flags and adds their count to ``SRAM_RD_UPDATE`` (see the power chapter).

The bank requests follow the protocol of the table units. A request is formed from flops only and never depends on the grant of its cycle. A granted read returns the row on ``data`` of the read-data input in the next cycle. A granted write lands at the end of its cycle.

The read-data inputs of the BTB, bimodal, TAGE and ITTAGE banks (``*_bank_rsp_t``) also report lookup reads. In the cycle after a lookup read a bank, ``lookup`` is set, ``row`` is the macro row the lookup read and ``data`` holds that row. The engine uses these reports to fill its buffers (see `Lanes`_).

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Parameter
     - Value
     - Where
   * - Update queue depth *D*
     - 16
     - ``UpdQueueDepth``, the default of the parameter ``QueueDepth`` of ``sbp_upd``
   * - Write-back buffer rows per lane
     - 4
     - ``UpdWbbEntries``, the default of the parameter ``BufferRows`` of ``sbp_upd``
   * - Tagged tables with a lane
     - 8
     - ``TageTables``, the default of the parameter ``TageLanes`` of ``sbp_upd``
   * - Far-target write queue depth per bank
     - 4
     - ``TgtFifoDepth``
   * - Failed allocations that start usefulness ageing
     - 256
     - ``AgeThreshold``
   * - Use-alt counter width
     - 4
     - ``UseAltWidth``

``QueueDepth`` can be set to any power of two of at least 2, so that the engine can be checked at small sizes. It sizes the queue slots alone. ``BufferRows`` (2 to 4) sets the rows of every lane's write-back buffer, and the rows past it are offered on ``fwd_o`` as invalid. Every other size, and every rule of this chapter, stays the same, with *D* in place of 16 and the row count in place of 4.

``TageLanes`` (1 to 8) builds lanes for the first ``TageLanes`` tagged tables only. The work of every other tagged table is discarded and counted in ``perf_discard_o``, as for a disabled table, and its bank requests and rows on ``fwd_o`` stay invalid. It exists for layout at a reduced size, not for use in the design.

The unit is laid out at ``QueueDepth`` 4, ``BufferRows`` 2 and ``TageLanes`` 4 (about 35,900 cells). The table gives the cells of a generic Yosys synthesis (``read_slang`` with the top parameters, then ``synth -top sbp_upd`` and ``stat``), which is not the ASAP7 flow. These counts were measured while the engine still stored a start PC in every queue slot for the micro-BTB mask port, and have not been measured since the port became the install pulse.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - ``QueueDepth``
     - ``BufferRows``
     - ``TageLanes``
     - Cells
   * - 16
     - 4
     - 8
     - 127,666 (default)
   * - 4
     - 4
     - 8
     - 96,547
   * - 4
     - 2
     - 8
     - 50,309
   * - 2
     - 2
     - 8
     - 45,088
   * - 2
     - 2
     - 6
     - 38,472
   * - 4
     - 2
     - 4
     - 35,930

The buffer rows hold most of the cells, so the queue and rows alone cannot bring the unit under 40,000 cells, and the tagged lanes are cut as well. The reduced unit keeps the structure of every path class. Each lane still has two rows, so the victim choice, the limit of two fills, the eviction mark and the request priority over rows are built. The BTB lane keeps its four banks, its 256-bit rows and the far-target queues that hold up its apply, so the worst path of the unit (``sweep_busy_i.btb`` through the flush and the bank requests to ``perf_sram_rd_o``) keeps its logic. The queue keeps the per-slot storage, the search for each lane's next slot and the head copies. Each of these chains is shorter than at full size, where they cover four rows and 16 slots, so the reduced layout measures the paths of one lane and of the queue, not the full depth of those chains.

RTL structure
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``sbp_upd``
     - Intake checks and pulses, the far-target write queues, one write-back buffer per lane, the install pulse, usefulness ageing, ``busy_o`` and the read count
   * - ``sbp_upd_decode``
     - Decode of a record into one operation per table and the tables that have work (see `Table updates`_)
   * - ``sbp_upd_queue``
     - Queue slots and their pending bits, the stored operations, and the current and next operation of every lane
   * - ``sbp_upd_wbb``
     - One lane's write-back buffer with its bank requests and grants
   * - ``sbp_upd_pkg``
     - Operation types and the functions that apply an operation to a row

Record intake
-------------

In the cycle a record arrives, the engine decodes the work of every table from the record alone (see `Table updates`_). A table whose work is proved silent by the prediction-time metadata gets no operation, so its row is never read. The tables are then checked against their enables:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Table
     - Its work is discarded when
   * - BTB and target table
     - ``!cfg_i.en_btb || sweep_busy_i.btb``
   * - Bimodal base
     - ``sweep_busy_i.bim``
   * - TAGE tagged tables
     - ``!cfg_i.en_tage || sweep_busy_i.tage``
   * - ITTAGE tables
     - ``!cfg_i.en_ittage || sweep_busy_i.ittage``

Let *work* be the set of lanes that have an operation after discards, and *occupancy* the number of queue slots in use at the start of the cycle. Then, in the same cycle:

* With no work, the record is not queued and nothing is dropped.
* With work and an occupancy of *D*, the record is dropped whole and ``perf_drop_o`` is asserted.
* Otherwise the record takes the tail slot and each lane in *work* gets one pending operation in that slot. The operation can be applied from the next cycle.
* ``perf_discard_o`` is asserted when a table's work was discarded and the record was not dropped.

A record whose only work is discarded raises ``perf_discard_o`` even though the queue is full. The two pulses are never asserted together.

Queue slots
-----------

The slots form a circular queue. A slot is freed at its head: in a cycle where the queue is not empty and the head slot has no pending operation at the start of the cycle, the head advances and the occupancy drops by one at the end of the cycle. At most one slot is freed and one taken per cycle. A record whose last operation is applied in cycle *c* frees its slot in cycle *c* + 1 at the earliest, if it is at the head, and a record arriving in cycle *c* + 2 can use it.

Drain bound
~~~~~~~~~~~

Let cycle *c* be the first of a run of cycles without a record, without a lookup on any bank of the BTB, far-target, bimodal, TAGE and ITTAGE tables, and without a sweep. The queue is then empty at the start of cycle *c* + 12 *D* + 2 at the latest (194 cycles for *D* = 16). The bound holds because every bank request is granted in the cycle it is raised:

* A lane applies its current operation at most 10 cycles after the operation became current. This covers fills already under way, marking and writing back a dirty victim, taking the row, its read (a lower-numbered reading row of the same bank goes first), the install and the apply. The number of buffer rows does not enter, because an operation needs at most one write-back and one fill.
* The BTB lane waits at most one cycle for room in the far-target queues, because each queue then writes one entry a cycle and an apply adds at most one.

No other operation waits once its row is valid. Every lane has therefore applied its at most *D* operations within 11 *D* + 1 cycles, and the slots are freed one per cycle from the head after that. The bound is for the queue slots alone. Far-target writes still queued then drain at one a cycle per bank, usefulness ageing goes on without a slot, and dirty rows stay in the buffers until they are evicted.

Lanes
-----

Each cycle, a lane works on its *current operation*, which is its oldest pending operation counted from the head slot. The pending operation after it is the lane's *next operation*. A TAGE lane with nothing pending works on an ageing operation instead while its table is ageing (see `Usefulness ageing`_), and it then has no next operation. An operation names a row by its *key*: the BTB set for the BTB, ``{bim_row, bim_bank}`` for the bimodal base, the 9-bit index for a tagged table and the row for an ITTAGE table. The bank is the low bits of the key (two for the BTB and bimodal base, one for TAGE, none for ITTAGE) and the macro row is the rest.

A buffer row is *empty*, *reading* (fill pending), *waiting* (read granted, data next cycle) or *valid*. A valid row is *dirty* when an apply has changed it since it was installed or last written back, and it may be marked for *eviction*. At most two rows of a lane are reading or waiting, and at most one is marked for eviction. No key is held twice. The rows have a replacement order from 0 (most recent) to 3 (least recent), which starts as the row number after reset.

In every cycle the lane does the following, all from the state at the start of the cycle:

1. **Apply.** When a valid row holds the current key and the operation is ready, the new row is computed and written back into the buffer. The row becomes dirty if its contents changed and moves to the front of the replacement order. The operation is done, and its pending bit clears at the end of the cycle. The BTB lane is ready when neither far-target write queue is full. Every other operation, a TAGE allocation included, is always ready.
2. **Miss.** The current operation *misses* when no row holds its key in any state and fewer than two rows are reading or waiting, and a fill is then started for its key. When the current operation does not miss, a fill is started for the next key under the same conditions, provided the two keys differ.
3. **Row choice.** A fill takes the lowest-numbered empty row. Without an empty row, the candidate is the least recent valid row that does not hold the current key. A clean candidate is taken and its contents are dropped. A dirty candidate is marked for eviction, unless a row is already marked, and the fill is tried again in a later cycle. A taken row enters the reading state with the new key. At most one fill is started per cycle.
4. **Requests.** Each bank gets at most one request. A row marked for eviction writes its contents back, and it takes precedence over a reading row of the same bank. Of two reading rows on one bank, the lower-numbered row goes first.
5. **Grants.** A granted write-back clears the eviction mark and the dirty bit, but a row that was also changed by an apply in the same cycle stays dirty. A granted read moves the row to the waiting state, unless the row installs in the same cycle from a lookup read (step 6).
6. **Install.** A row installs when it is waiting, or when it is reading and its bank's read data reports a lookup read (``lookup`` set) whose ``row`` equals the row's own macro row. The row captures its bank's ``data``, becomes valid and clean, and moves to the front of the replacement order. The new row can be applied from the next cycle. Moves in the replacement order are made for installs first, lower-numbered row first, and then for the apply.

An install from a lookup read takes the row as a read granted in the previous cycle would have returned it. The row is reading at the start of the cycle, so its key was in no row of the buffer in the previous cycle, and any write-back of that key was granted earlier still. The macro row that the lookup read is therefore current. A row that is reading can install from a lookup read in its first cycle in that state. The read request the row still raises in that cycle can be granted, and its data is then ignored. A waiting row never meets a lookup read of its bank, because its own read held the bank in the previous cycle.

Operations are applied strictly in queue order within a lane, so filling the next row early changes when an operation lands but never the contents that result.

While the lane's table is sweeping, every row of its buffer becomes empty at the end of each cycle, and the lane applies nothing, picks nothing and requests nothing. Its pending operations stay queued and are applied after the sweep. A row that was dirty when the sweep began is lost with the rest of the table.

Buffered rows and lookups
-------------------------

``fwd_o`` offers every valid row of every buffer with its key (``btb``, ``bim``, ``tage[t]`` and ``itt[t]``). A lookup must use the buffered copy of its row when one is offered. The table units compare the block's key in S2 with ``fwd_o`` as it is in that cycle and load the buffered row into their S3 flops instead of the macro row. A row changed in the buffer after the block's S2 cycle is seen by later blocks only. This is exact because a row is removed from the buffer only in a cycle where its bank is not read by a lookup, so a lookup either sees the row in the buffer in S2 or reads it from the macro after the write-back. A row that installs from a lookup read is not offered in its install cycle, when that lookup is in S2 and uses the macro row, which holds the same contents. Later lookups see the buffered copy.

Far-target writes
-----------------

When a BTB operation is applied, it can produce one far-target write per slot (see `BTB`_). Each write goes into the queue of its bank (the slot number), 4 entries deep. A queue requests its bank whenever it holds an entry and the BTB is not sweeping, and it writes its entries in order. A BTB sweep empties both queues.

Busy output
-----------

``busy_o`` asks the power unit for the engine's clock in cycles that bring no record. It is formed from flops only. It is set in a cycle when, at the start of the cycle, any of these holds:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - State
     - What the clock is needed for
   * - The update queue holds a slot (the occupancy is not 0)
     - Applying the slot's pending operations, the reads, installs and write-backs of their buffer rows, and freeing the slot at the head. A slot whose last operation was applied in cycle *c* is freed in cycle *c* + 1, so ``busy_o`` is still set in *c* + 1.
   * - A far-target write queue holds an entry
     - Writing the entry when its bank is granted
   * - A tagged table is ageing
     - The ageing operations of its lane, with the reads, installs and write-backs of their rows
   * - A buffer row is reading, waiting or marked for eviction
     - Its read, the install of its data or its write-back

Every operation that a lane works on is pending in an occupied slot, so the first row covers every lane with a current operation. The failed-allocation count changes only when such an operation is applied. A valid row that is not marked for eviction changes only by an operation or a sweep, and a sweep in progress enables the clock by itself (see the power chapter), as does a record. When ``busy_o`` is low, no bank request is raised and no flop of the engine changes until a record arrives or a sweep starts.

A reading or waiting row is covered by the first and third rows as well. A lane starts a fill only for its current operation or for the next one, and both are pending in the queue, or for an ageing operation while its table is ageing. The row holds the key of that operation until its read data installs, and the operation cannot be applied before, because no other row holds the key. A reading or waiting row is therefore held only while its lane has a current operation or its table is ageing (``RowsFillForWork_A``).

A row marked for eviction needs the row term, because its mark can outlive the operation that made it. The mark is made for a missing operation when the least recent row is dirty, and it stays until the write-back is granted. When the ageing operation of a TAGE lane makes the mark, a queued operation whose key is the marked row's can arrive, apply to that row and move it to the front of the replacement order. The ageing operation then takes another, clean row. If its set is the last of the pass, the table stops ageing with the mark still set, and only the row term keeps ``busy_o`` set until the write-back is granted.

The row term was chosen over holding the ageing pass open until the mark is written back, because it is an OR of the buffer flops that already form the bank requests, which reach the power unit's clock enable by the same route, and so it adds no longer path. Holding the pass would put the marks into the ready of every TAGE lane, on the apply path behind the buffer hit.

Table updates
-------------

The rules below use these terms. A *committed CFI* is a valid ``record_i.slot[i]`` whose kind is not ``CFI_NONE``. A committed conditional *i* is *known* when ``record_i.meta_valid`` is set and a predicted slot *j* (``record_i.pred_slot[j]``) is valid, a conditional and at the same offset. The metadata of slot *j* then describes it. When both predicted slots qualify, *j* is the lower one. A saturating step never moves a counter past its limits.

BTB
~~~

The BTB operation is skipped as silent when all of these hold: ``meta_valid``, ``btb_hit``, no ``mispredict``, no stale slot (below), every committed CFI matches a predicted slot in offset, kind and ``rvc``, and either ``has_value_load`` is clear or ``hints.has_load`` is set. Otherwise there is an operation when the record has a committed CFI, ``has_value_load`` or a stale slot.

A predicted slot *j* is *stale* when ``btb_hit`` is set, the slot is valid, no committed CFI has its offset and no committed taken CFI lies at a lower offset. The block ran past it, so it is not a CFI. The rule relies on the FTQ, which gives a predicted slot past the end of its entry as invalid (see the FTQ chapter). A backend redirect at an instruction that is not a CFI (a replay, for example) cuts its block below such a slot, and the block never reached it.

The operation on the set of ``btb_set(start_pc)``:

1. The way whose ``valid`` is set and whose tag equals ``btb_tag(start_pc)`` is used, the lowest one if several match. Without a match, a way is allocated only when the record has a committed CFI or ``has_value_load``: the lowest invalid way, else the pseudo-LRU victim. The allocated way starts valid, with the tag and with no slots or hints.
2. Slots of the way at the offset of a stale slot are cleared.
3. The candidates are taken in this order: committed CFI 0, committed CFI 1, then way slot 0 and way slot 1 unless a committed CFI has the same offset. The first two valid candidates become the new slots, ordered by offset.
4. A committed CFI that is taken and not a return carries its target. The halfword distance from the CFI's own address (``branch_pc``) to the target is stored in ``near`` when ``near_fits`` holds, and otherwise ``far`` is set and ``near`` is zero. A committed CFI without a target keeps the ``far`` and ``near`` of the way slot at the same offset, or gets zero for both.
5. ``has_cond``, ``has_ind`` and ``has_far`` are set from the new slots. ``has_load`` becomes ``has_load | has_value_load``.
6. The way is written and the pseudo-LRU is moved away from it.

For every new slot *s* that came from a committed CFI with a target and ``far`` set, a far-target write of ``{valid = 1, tag = tgt_tag(start_pc), target = target[47:1]}`` goes to row ``tgt_row(start_pc)`` of bank *s*. A far slot that only moves from one slot position to the other keeps no target, because the engine does not read the target table.

The pseudo-LRU is the 3-bit ``pad`` of way 0. Bit 0 selects the pair (0 for ways 0 and 1), bit 1 the way within ways 0 and 1, and bit 2 the way within ways 2 and 3, where a 0 names the lower way. The victim is the way these bits point at. Using way *w* sets bit 0 to the other pair and the bit of *w*'s pair to the other way.

Bimodal base
~~~~~~~~~~~~

Every committed conditional steps the counter at its offset in row ``{bim_row, bim_bank}`` of ``start_pc`` towards its outcome (0 to 3, saturating). There is no operation when every committed conditional is known and its prediction-time counter (``meta.tage.bim_ctr[j]``) is already 3 for a taken branch or 0 for a branch not taken.

TAGE tagged tables
~~~~~~~~~~~~~~~~~~

For each known conditional *i* with metadata slot *j*, let *taken* be its outcome, *p* the provider identifier, *a* the alternate identifier (identifier *t* + 1 is table *t*, 0 the bimodal base) and *pred* the TAGE direction: the alternate direction when ``use_alt[j]``, the provider's counter bit 2 when *p* is not 0, else bit 1 of ``bim_ctr[j]``. The operation of table *t* collects these steps:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Rule
   * - Provider counter
     - When *p* is not 0: ``ctr[j]`` of table *p* - 1 steps towards *taken*, unless ``provider_ctr[j]`` is already 7 (taken) or 0 (not taken).
   * - Alternate counter
     - When *p* is not 0, ``provider_new[j]`` is set and *a* is not 0: ``ctr[j]`` of table *a* - 1 steps towards *taken*.
   * - Usefulness
     - When *p* is not 0 and the provider direction differs from ``alt_taken[j]``: ``useful`` of table *p* - 1 steps up if the provider was right and down if not, unless ``provider_useful[j]`` is already 3 (up) or 0 (down).
   * - Use-alt counter
     - Under the same condition and with ``provider_new[j]``: ``pad[3:0]`` of way 0 of the row in table *p* - 1 steps up if ``alt_taken[j]`` equals *taken* and down if not (0 to 15). Only the first qualifying slot trains it.
   * - Allocation
     - For the first known conditional with *pred* different from *taken*: the first two tables *t* at or above *p* (that is, longer than the provider) with ``meta.tage.hit[t]`` clear.

The counter and usefulness steps apply to way ``hit_way[t]`` only when that way is still valid with tag ``meta.tage.tag[t]``, and slot 0's steps come before slot 1's. The use-alt step applies to the row regardless.

An allocation in table *t* first looks for a way with tag ``meta.tage.tag[t]``. When one exists, nothing is written, and the table counts as allocated. Otherwise the victim is the lowest invalid way, else the lowest way with ``useful`` 0. The victim gets ``valid``, the tag, ``useful`` 0 and, for each slot, 4 if the known conditional of that slot was taken and 3 otherwise. Its ``pad`` is kept. When both ways are valid and useful, nothing is allocated, both ``useful`` fields step down, and the allocation counts as failed.

Operations go to the row of ``meta.tage.idx[t]``. A table gets an operation only when some step or an allocation is collected for it.

Install pulse
~~~~~~~~~~~~~

``tage_install_o`` (``tage_install_t``) tells the presence filter of the power unit which tagged tables gained an entry in the cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ``valid``
     - Set when any bit of ``set_mask`` is set.
   * - ``set_mask``
     - Bit *t* is set when the lane of table *t* applies an allocation in this cycle and the allocation counts as allocated.

Each TAGE lane applies its allocation when the row is valid in its buffer, independently of the other lanes, so the bits of several tables can be set in one cycle. A failed allocation sets no bit, and neither does any other operation. The pulse comes in the cycle in which the allocation changes the buffered row, which the presence filter relies on (see the power chapter, Presence filter).

Usefulness ageing
~~~~~~~~~~~~~~~~~

A 9-bit counter adds the failed allocations of each cycle while no table is ageing. In the cycle the sum reaches 256, the counter is cleared and every tagged table starts ageing at set 0. An ageing table's lane, when nothing is pending for it, applies an ageing operation to the row of its current set through the buffer like any other operation. The operation halves ``useful`` in both ways (a right shift by one) and the table moves on to the next set. After set 511 the table stops ageing. Failed allocations are not counted while any table is ageing. A TAGE sweep clears the counter and stops the ageing of every table.

ITTAGE tables
~~~~~~~~~~~~~

Only a committed taken indirect jump or call (``CFI_IND``, ``CFI_ICALL``) with ``meta_valid`` trains ITTAGE. Let *p* be ``meta.itt.provider`` (0 for no hit, *t* + 1 for table *t*) and *T* the committed target.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Operation
     - Rule
   * - Provider
     - Table *p* - 1, when *p* is not 0, unless ``provider_conf`` is 3, ``provider_useful`` is set and the record has no ``mispredict``. If the entry is valid with tag ``meta.itt.tag[p-1]``: a matching target steps ``conf`` up (0 to 3) and sets ``useful``. A different target replaces the target when ``conf`` is 0 and steps ``conf`` down otherwise.
   * - Allocation
     - Table *p* (the next longer one, or table 0 without a hit), when the record has ``mispredict`` and *p* is at most 2. An entry that is invalid, not useful or already tagged ``meta.itt.tag[p]`` is overwritten with ``valid``, the tag, *T*, ``conf`` 0, ``useful`` 0 and ``pad`` 0. Otherwise its ``useful`` is cleared.

The row is ``meta.itt.idx[t]`` cut to the table's 7 or 8 row bits.

Reset
-----

Reset empties the queue, the buffers and the far-target queues, clears the ageing counter and stops ageing. Buffered rows are not written back. The tables are swept after reset in any case.

Verification
------------

``make test-unit_upd`` builds the testbench in ``dv/unit/upd`` and runs it on seeds 1 to 6. The testbench holds the macros of every table as memories and grants a request only in cycles that its lookup generator leaves free, with a chosen busy percentage per table. A lookup reads a random row of its bank, or one fixed row per bank in the hotrow phase, and the next cycle's read data reports that row with its contents, as the table units do. A read captured in the wrong cycle or from a lookup of another row is therefore caught. The target table's lookups still return random values. A reference written in the testbench from the rules of this chapter applies every accepted record, in order, to its own copy of the tables. Nothing in the reference is taken from the design, except which records were dropped: a dropped record must have had work, and one that was dropped without a pulse, or applied after a pulse, shows up in the comparison.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Phase
     - What it checks
   * - sparse
     - 300 random records with free banks. No record may drop.
   * - mixed
     - 1,500 records every other cycle with the banks 50% busy. Then one far jump while the target-table banks are taken for 100 cycles, so that its far-target write waits after the queue has emptied.
   * - flood
     - 600 records back to back with the banks 90% busy. The queue must fill and drop.
   * - hot
     - One window, warmed up with 300 records, then 2,000 records back to back with the BTB, bimodal, TAGE and ITTAGE banks 95% busy. No record may drop.
   * - hotrow
     - Every table swept, so the buffers are empty. Then lookups read one fixed row per bank in every cycle on the BTB, bimodal, TAGE and ITTAGE banks (the rows of one window, the target table 20% busy), and 1,000 records of that window arrive back to back. No record may drop, and the rows are compared while the lookups still run. No read of these banks is ever granted, so every fill must come from a lookup read.
   * - discard
     - TAGE disabled and the bimodal base sweeping. ``perf_discard_o`` must match the reference in every cycle.
   * - capacity
     - Every table swept, then 24 records with every bank taken by lookups of rows that no record uses, so no operation can finish. Exactly records 17 to 24 must drop.
   * - ageing
     - A TAGE sweep, then 256 failing allocations in one table. Every tagged table must be halved.
   * - agemark
     - A TAGE sweep, then 256 failing allocations, with only one set of table 0 useful: the set that is least recent in the buffer when the last set of the pass misses (set 507 at four rows). That miss marks its dirty row for eviction, and lookups of the last set's macro row then hold its bank. A record for the marked set applies to the marked row and moves it to the front, and the last set takes a clean row, which it fills from the lookups' reads. Every pass must end with the mark still set. Twenty cycles later the lookups stop, and the row must be written back to its macro and ``busy_o`` must fall.
   * - final
     - 1,000 mixed records, then the install pulses of each table are counted and compared with the allocations that the reference counts as allocated.
   * - reset
     - Reset after 300 of 600 back-to-back records, with records continuing through the reset and in the first cycle after it. The testbench stands in for the post-reset sweep by loading fresh contents into the memories and the reference while the engine is in reset.

The engine takes its clock through ``sbp_clock_gate``, enabled only in reset and in cycles with a record, a sweep or ``busy_o``. The power unit also enables the clock for bank requests and for one cycle after the last work, so leaving those out here checks ``busy_o`` alone. The bank models grant nothing while the clock is stopped, because the engine could not see the grant. Work that ``busy_o`` does not cover is then never done, and the table comparison finds it. The testbench also fails on a bank request in a cycle in which the clock is stopped, and it checks after every drain that ``busy_o`` is low. Each seed stops the clock in 40,508 to 40,664 cycles. A copy of the design without the ageing term or without the far-target term in ``busy_o`` fails seed 1, in the ageing phase's table comparison and in the mixed phase's far jump.

Without the row term in ``busy_o``, seed 1 fails in the agemark phase. The clock stops while the marked row still requests its bank, and the testbench reports it in every stopped cycle from 536,565 ns on. The row is never written back, its macro row differs from the reference, and ``RowsNeedWork_A`` fails at 566,775 ns, when the next record clocks the engine again.

In every cycle the testbench compares the number of flags set in ``perf_sram_rd_o`` with the number of read requests its bank models grant, and checks that ``tage_install_o.valid`` is set exactly when a bit of ``set_mask`` is. It also checks the drain bound: from the first cycle without a record, a lookup or a sweep, the queue must be empty within 12 *D* + 2 cycles. The longest drain on seeds 1 to 6 was 48 cycles against a bound of 194.

``make formal`` proves the drain bound for *D* = 2 with two buffer rows per lane, for runs of any length (``upd_wait`` and ``upd_drain``), together with the rule for reading and waiting rows (``RowsFillForWork_A``) and the rule that ``busy_o`` is set while any row reads, waits or writes back (``RowsNeedWork_A``), and reaches a drain that starts with a full queue and every row valid (``upd_rows_cover`` and ``upd_drain_cover``). ``RowsNeedWork_A`` follows from the row term of ``busy_o``, so its proof guards that term and needs no deeper invariant. The case that makes the term necessary is reached by the agemark phase, not by the proof. The formal section of the verification chapter describes these proofs and what they leave out.

``make test-unit_upd_depths`` builds the testbench at four sizes and runs seeds 1 and 2 on each: ``QueueDepth`` 4 and 2 with four buffer rows, ``QueueDepth`` 2 with two rows (the size of the proofs) and ``QueueDepth`` 4 with two rows and ``TageLanes`` 4 (the layout size). The testbench's reference discards and counts the work of a tagged table without a lane, and its ageing phase uses a table that has one. At these depths the hot and hotrow phases may drop records, so only their tables are compared, and the capacity phase expects the first drop at record *D* + 1.

After each phase the banks are left idle for 3,000 cycles and every row that a lookup would see (the memory, overlaid with the rows offered on ``fwd_o``) is compared with the reference. ``perf_discard_o`` is compared with the reference for every record. The concurrent assertions of the unit and its buffers are on.

The testbench does not check the cycle in which an operation lands, only the final contents and the order of operations within a table. A fault that only changes when rows are filled or written back, such as a wrong look-ahead key, therefore passes it. The number of records dropped is checked exactly only in the capacity phase. Elsewhere the testbench checks that no record drops (sparse, hot) or that some do (flood).

Synthesis
~~~~~~~~~

``make synth-upd`` synthesizes the unit alone on ASAP7 with 600 ps port delays. After synthesis it reports a worst setup slack of +667.9 ps at the slow corner for the 3.0 ns clock, no failing endpoint, 18,769 registers and a largest flop array of 3,120 bits (the queued BTB operations). The worst path runs from ``sweep_busy_i.btb`` through the BTB lane's flush and bank requests to ``perf_sram_rd_o``. The path classes of the submodules have from +763.9 ps (the BTB lane) upwards, the queue +856.4 ps and the TAGE lanes at least +910.4 ps. After the floorplan step the slacks are the same, and the run ends with its path-class check passed. The run used ``SYNTH_CORES=1`` and took about 55 minutes. A later run with ``SYNTH_CORES=2`` (synthesis step only) reported +635.1 ps on the same BTB path and +828.0 ps on the install pulse, then named ``ubtb_mask_set_o.valid``. Both runs were made while the engine still had the micro-BTB mask port, with a start PC in every queue slot, an owner choice among the TAGE lanes and a compare of their start PCs, and the unit alone has not been synthesized since that logic was removed. In ``make synth`` of the whole design on commit ``98f00b6``, which has the install pulse, the unit has 144,325 cells after the floorplan repair and its worst class (``unit_u_upd``, from the BTB's sweep flag into a TAGE lane's buffer state) has 552.7 ps.

Known limitations
-----------------

* A lane applies one operation at a time and looks ahead by one operation only. A miss in a lane whose bank is busy holds every later operation of that lane, and through the queue slots it can hold the intake of every table. In the mixed phase of ``make test-unit_upd`` (seed 1: banks 50% busy, a record every other cycle, rows spread over many sets) no record drops. In the flood phase (banks 90% busy, a record every cycle) 363 of the 600 records drop.
* A fill from a lookup read needs a lookup of the same row. A bank that lookups read every cycle at other rows (two blocks of a loop on one bank, for example) still leaves a fill waiting for a free bank cycle. A write-back of an evicted dirty row still needs a cycle in which no lookup reads the victim's bank, so a lane with no empty or clean row to replace waits for such a cycle before it can start a fill.
* On commit ``e512665``, ``make test-top_zero_bubble`` dropped 136 of the 32,122 records of its loop program (4.2 per 1,000 blocks), around cycles 2,900 to 4,000 while the history of the loop settled. A run of that test with the long waits of each lane printed (a display added to a copy of the buffer) showed three waits of more than 100 cycles, all in TAGE lanes. In each, the four buffered rows were valid, dirty and on the one bank that the loop's lookups read in every cycle, so no eviction could be written back. In two of them the lookups read the wanted row in every cycle, so a fill from a lookup read would have succeeded had a row been free.
* The first operation of a lane on a row that is not buffered, in a loop whose bank is busy 95% of the time, waits on average 20 cycles for each free bank cycle it needs (one for a write-back, one for the read). The hot phase therefore warms up before it measures.
* The drain bound is proved only at a queue of 2 slots with two buffer rows per lane. At queue depths 16, 4 and 2 with four rows it is checked in simulation by ``make test-unit_upd`` and ``make test-unit_upd_depths``, whose random phases reach drains of at most 48 cycles, far below the bound of 194.
* ``TageLanes`` below 8 is simulated at 4 by ``make test-unit_upd_depths`` and not proved.
* Timing has been checked after synthesis and after the floorplan step only, so no timing after placement exists for the unit.
