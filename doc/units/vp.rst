Value Predictor
===============

``sbp_vp`` predicts the values of up to two loads in each fetch block. It holds 4,096 entries in 1,024 sets, and each set has three narrow ways (values that sign-extend from 16 bits) and one wide way (64-bit values). An entry is found by a 6-bit partial tag and the load's offset in its window. A stride prediction is formed in S4 from the entry's last value, its stride and the number of older instances of the same load that are still in flight. It is released to ``sbp_vpv`` in S5 only at full confidence and only while the stride has lasted no longer than its previous run, so that a loop that restarts its array does not mispredict its first element. Trainings arrive from the commit port and land through a training queue and a write-back buffer of hot sets.

The stride component is built. The context component (four values, their recency order and a value-history pattern) and the 2-bit chooser have their fields in every entry, but the pattern table and the chooser logic are not built yet: the pattern and chooser fields are written as zero and every release comes from the stride component.

The RTL is split into ``sbp_vp`` (pipeline, counts and release), ``sbp_vp_store`` (macros, sweep, write-back buffer and landing), ``sbp_vp_record`` (in-flight record) and ``sbp_vp_trainq`` (training queue and drop marks). Types and the training function are in ``sbp_vp_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``cfg_i``
     - in
     - ``en_vp`` enables lookups and training.
   * - ``lookup_i``
     - in
     - S1 lookup. ``valid``, ``pc``, ``ftq_idx`` and ``en.vp`` are used.
   * - ``ctrl_i``
     - in
     - ``kill_s1`` to ``kill_s5``.
   * - ``s3_block_i``
     - in
     - Final range of the block in S3 (``start_pc``, ``end_off``). Must be valid with the same ``ftq_idx`` whenever a block is in S3 and not killed. The range is also used when the redirect of that cycle names the S3 block.
   * - ``commit_i``
     - in
     - Committed loads (``is_load``, ``value``), block ends (``last``) and their positions.
   * - ``redirect_valid_i``, ``redirect_i``
     - in
     - Redirect point (``ftq_idx``, ``offset``).
   * - ``retire_valid_i``, ``retire_idx_i``
     - in
     - Retired FTQ entry.
   * - ``ftq_head_i``
     - in
     - Oldest FTQ entry in flight, for age comparisons.
   * - ``verdict_i[2:0]``
     - in
     - Validation outcome of a released prediction.
   * - ``release_o[1:0]``
     - out
     - Released predictions, lane 0 first in offset order.
   * - ``sweep_req_i``, ``sweep_busy_o``
     - in/out
     - Sweep request and status.
   * - ``perf_sram_rd_o``
     - out
     - Macro reads this cycle.
   * - ``perf_train_drop_o``
     - out
     - One lost training.

Index and layout
----------------

The set is ``pc[14:5]`` and the tag is ``pc[20:15]``. The bank is ``set[1:0]`` and the row is ``set[9:2]``. Every bank holds 256 rows of one set each, in three 256x256 macros read and written together (12 macros in all). A row is 712 bits: ``{way 3, way 2, way 1, way 0}`` from the top, where ways 0 to 2 are narrow and way 3 is wide. The 56 bits above the row are written as zero.

.. list-table:: Fields of a way, from the most significant bit
   :header-rows: 1
   :widths: 22 10 10 58

   * - Field
     - Narrow
     - Wide
     - Meaning
   * - ``valid``
     - 1
     - 1
     - Entry holds a load.
   * - ``tag``
     - 6
     - 6
     - ``pc[20:15]`` of the load.
   * - ``offset``
     - 4
     - 4
     - ``pc[4:1]`` of the load.
   * - ``conf``
     - 3
     - 3
     - Confidence, 0 to 7.
   * - ``chooser``
     - 2
     - 2
     - Stride or context choice (not built, zero).
   * - ``state``
     - 2
     - 2
     - Stride state: 0 init, 1 transient, 2 steady.
   * - ``stride``
     - 16
     - 16
     - Signed stride.
   * - ``run``
     - 9
     - 9
     - Correct trainings since the stride last broke, saturating at 511.
   * - ``run_limit``
     - 9
     - 9
     - Length of the previous run, 511 for no limit.
   * - ``rank[3:0]``
     - 8
     - 8
     - Recency rank of each value slot, 0 for the most recent.
   * - ``pattern``
     - 6
     - 6
     - Value-history pattern (not built, zero).
   * - ``values[3:0]``
     - 64
     - 256
     - Last four distinct values, 16 or 64 bits each.

The *last value* of an entry is the value slot whose rank is 0. A narrow slot is sign-extended to 64 bits when it is read.

Lookup and prediction
---------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - The block *looks up* when ``lookup_i.valid & lookup_i.en.vp & cfg_i.en_vp`` is set and no sweep runs. The bank is read unless the write-back buffer already holds the set.
   * - S2
     - The macro returns the row. The buffer is checked for the set, including a row that is installed in this cycle.
   * - S3
     - The row is taken from the buffer when S2 found it there, else from the macro. A way *matches* when it is valid and its tag equals the block's tag. It is a *candidate* when its offset also lies between ``offset_of(s3_block_i.start_pc)`` and ``s3_block_i.end_off``. The first two candidates in offset order are *picked*. For every way the in-flight count and the uncounted flag are formed, and the block is written into the in-flight record.
   * - S4
     - ``value = last + (count + 1) * stride``, with ``count + 1`` unsigned, ``stride`` signed, the product sign-extended and the sum taken modulo 2^64. The pick is dropped unless ``run_limit`` is 511 or ``run + count + 1 <= run_limit``.
   * - S5
     - Each pick that may be released appears on ``release_o`` with its set and way.

A pick may be released when all of the following hold at S3: ``conf`` is 7, ``state`` is steady, the way is not uncounted, no drop overflow is being recovered and no sweep runs. The S3 view of the entry and its count are sampled from the same registered state, so a training that lands in the S3 cycle is in neither of them.

A block killed in S3 releases nothing. A block in S4 or S5 is dropped by ``kill_s4`` or ``kill_s5``. When the redirect names the block in S4 or S5, its picks with an offset above the redirect offset are dropped in that cycle. A block that looks up while a sweep starts matches nothing.

In-flight count
---------------

Every block that reaches the end of S3 has a record in its FTQ entry until it retires or is squashed. The record holds the set, the tag, the range (start and end offsets) and up to two *slots*, one for each pick, with its offset. A record is written at S3 when S3 is valid and not killed, and also when the redirect of that cycle names the S3 block itself. Then its end is cut to the redirect offset and picks above it get no slot.

The record of an FTQ entry changes in this order within a cycle:

#. Every committed load clears the slot with its offset. Every commit lane sets the start to its offset plus one. A lane with ``last`` set, or at offset 15, clears the record.
#. A redirect clears every record younger than its entry (by age from ``ftq_head_i``). In its own entry it clears slots above the redirect offset and cuts the end to it.
#. A retire clears the record.
#. The S3 write.

For the load of way *w* (set, tag and offset of that way) the count is the number of record slots with that set, tag and offset plus the number of owned trainings in the queue with the same set, tag and offset. The way is *uncounted* when any of these exist:

* a record with the same set and tag whose range holds the offset but that has no slot for it (a gated or skipped lookup, a third load, or a load that missed);
* a queue training of the load that is not owned or carries a mark;
* a drop mark of the load.

Each instance therefore has one owner. It is counted by its record slot until it commits, and by its queue entry until it lands.

Training
--------

Commit lane *l* with ``valid`` and ``is_load`` becomes a training of the load at the set and tag of its FTQ entry's record. It is *owned* when the record has a slot for its offset. While ``en_vp`` is clear or a sweep runs the training is discarded. A validation mismatch (``verdict_i`` valid and not correct) becomes a confidence reset of its set and way.

Queue
~~~~~

The queue holds 16 operations. In each cycle the four commit lanes and then the three verdict ports are offered in that order, and they are accepted while the level at the start of the cycle leaves room. A pop in the same cycle does not make room. Every offered operation that is not accepted is *dropped*.

A dropped training leaves a drop mark of its set, tag and offset unless one exists. The next accepted training of the same load takes the mark: it carries it in the queue and the drop mark is freed. When several are accepted in one cycle, each of them carries it. There are four drop marks. A drop that finds no free mark starts a sweep and holds every release until the sweep ends.

Write-back buffer and landing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer holds eight sets in flops with valid, dirty and recently-used bits. A slot is *pinned* while its set is the set of the block in S1 (when it looks up), S2 or S3. A slot is *reusable* when it is not being installed and it is either invalid or clean and not pinned. In every cycle, in this order:

#. While a sweep runs or starts, the head is popped and discarded, and a starting sweep invalidates the buffer. While ``en_vp`` is clear the head is popped and discarded.
#. If a row was fetched in the last cycle it is installed in its slot as a clean copy. When the head belongs to that set it lands on the installed row in the same cycle.
#. Otherwise the head lands when its set is buffered.
#. A set *can be fetched* when it is neither buffered nor being installed and either the S1 lookup does not read its bank or the S1 lookup reads that same set, in which case the read is shared. A fetch is started for the head's set when it can be fetched, else for the set of the second entry when that set differs from the head's and can be fetched. It needs a reusable slot (an invalid one first, then one not recently used, then any, lowest number first), which is invalidated when the fetch starts. Letting the second entry go first keeps a loop whose lookups read the head's bank in every cycle from stalling the queue.
#. When fewer than two slots are reusable, one dirty slot that is not pinned, not being installed, not written in this cycle and whose bank is free of the lookup and of the fetch is written back and becomes clean (not recently used first, lowest number first).

A landing marks its slot dirty and recently used. When every valid slot is recently used, only the slot just landed stays marked.

A landing applies the head to the row. A confidence reset clears ``conf`` of its way. A training runs as follows:

#. The entry of the load is the way with its tag and offset, narrow or wide. None is a miss.
#. On a miss the new entry has ``conf`` 0, state init, stride 0, ``run`` 0, ``run_limit`` 511, every value slot equal to the value and ``rank[i] = i``.
#. On a hit, ``delta = value - last``. The training is *correct* when the state is not init and ``delta`` equals the sign-extended stride. A correct training sets the state to steady, adds one to ``run`` unless it is 511 and steps ``conf`` (see below). A wrong one clears ``conf`` and ``run``, copies ``run`` into ``run_limit`` when the state was steady, and when ``delta`` fits 16 signed bits it takes it as the stride with state transient, else stride 0 and state init.
#. The value takes the lowest slot that already holds it, else the slot of rank 3. That slot gets rank 0 and every slot of a lower rank than its old rank moves down by one.
#. A narrow value goes to the narrow way of the load, else to a new narrow way (the first invalid one, else the one with the lowest ``conf``, lowest number first), and a wide copy of the load is invalidated. A wide value goes to the wide way, and narrow copies of the load are invalidated. A value slot that does not fit a narrow way is replaced by the new value.

A load thus owns at most one way in its set, and its stride and confidence move with it between the narrow and wide tables.

Confidence
~~~~~~~~~~

A correct training from ``conf`` *c* steps to *c* + 1 when the low *k* bits of the LFSR are zero, with *k* = 0, 1, 2, 2, 3, 3, 4 for *c* = 0 to 6. The LFSR is a 16-bit Galois register shifted right with taps ``0xB400``. It starts at ``0xACE1`` after reset and advances by one step at every landed training. The step decision uses its value before the advance.

Sweep
-----

A sweep writes zero to one row of every bank per cycle and takes 256 cycles. It starts after reset, on ``sweep_req_i``, on a drop with no free mark, and when ``en_vp`` is set again after trainings were discarded while it was clear, because those entries would otherwise predict from a stale last value. A starting sweep empties the queue and the drop marks. ``sweep_busy_o`` is high while it runs.

Performance outputs
-------------------

``perf_sram_rd_o`` is 3 for every row read (a lookup or a fetch), and up to 6 in a cycle. ``perf_train_drop_o`` pulses once for every dropped queue operation and for every training that arrives during a sweep. Losses above one a cycle wait in a backlog of up to 255, so the pulses can trail the losses. Operations emptied from the queue when a sweep starts are not counted.

Storage
-------

``dv/scripts/vp_storage.py`` (``make test-vp_storage``) counts the storage with the Hybrid bit-cost equation of Table 1 in "Cost Effective Value Prediction Microarchitecture using Partial-Tag and Narrow-Width Operands". The partial tag and the load offset are the tag bits, the stride is 16 bits, the pattern table has 64 entries of four 3-bit counters, and valid, chooser, confidence, ``run`` and ``run_limit`` are added on both sides. The full-tag table has the same 4,096 entries with a 35-bit tag (48 - 1 - 12), 64-bit values and a 64-bit stride.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Table
     - Entry bits
     - Total bits
   * - Narrow (3,072 entries)
     - 130
     - 399,360
   * - Wide (1,024 entries)
     - 322
     - 329,728
   * - Full tag, full width (4,096 entries)
     - 395
     - 1,617,920
   * - Pattern table, each side
     -
     - 768

The split table needs 729,856 bits against 1,618,688, which is 45.1% and within the 50% limit.

Verification
------------

``make test-unit_vp`` builds ``dv/unit/vp/tb_sbp_vp.sv`` with assertions on and runs eight scenarios on seeds 1 and 2. The testbench plays the pipeline, the FTQ and the core. It computes every load value from its own program model and checks every released prediction of a committed load against it. It also models the tracker of ``sbp_vpv`` (see :doc:`vpv`) and checks every rename answer and flush request.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Scenario
     - Content and checks
   * - counter
     - One-block loop with one stride load at one block a cycle. No training may be dropped, and at least 80% of committed loads must be released.
   * - landing
     - Negative stride with random commit delays, so that trainings land in varying cycles around lookups of the same entry. At least 50% released.
   * - flush
     - Block with two loads, one of which jumps after runs of 150 and 90 instances in turn. Random branch redirects inside the block (6% of blocks) and gated lookups (4%). At least one redirect must cut a load of its own block and one replay must cut the second load of a two-load block. At least 20% released, and drops are not allowed because blocks are fetched every other cycle.
   * - twin
     - Two loads in one block that both jump after runs of 150 and 90 instances in turn, so that two writebacks mismatch in the same cycle, fetched every other cycle. At least one such cycle and at least 20% released.
   * - cross
     - Loads that count up across 32,767, down across 32,768 and down across -32,768, fetched every other cycle. No drops, at least 40% released.
   * - multiset
     - Twelve windows in a loop, more sets than the buffer holds. No drops, at least 50% released.
   * - hammer
     - One visit to a window, then 40 blocks of a loop on another window in the same bank, so that the queue head's bank is read by every lookup. No drops, at least 50% released.
   * - tracker
     - Two loads per block and a 120-cycle backend stall that fills the tracker, branch redirects, and writebacks of squashed tags one cycle after the squash. The tracker must overflow, a late writeback must be sent and at least 30% must be released. Drops are allowed, because after the stall the backend commits two loads a cycle.

Every scenario fails on a wrong release of a constant-stride load and on a used wrong value of a committed load without a flush request. On seed 1 the counter and landing scenarios release 97% of committed loads, multiset 89% and cross 65%.

Known limitations
-----------------

* The context component, its pattern table and the chooser are not built.
* One queue operation lands per cycle. Code that commits more than one load a cycle for long (two loads per block at one block a cycle) drops trainings, and those loads are then held from release until a later training lands.
* A drop with no free drop mark sweeps the whole table.
* Dropped confidence resets are counted but have no mark.
* The testbench checks released values against the program and the release rule only through them. It does not compare confidence, LFSR steps or the exact cycle of each landing with a model.
* The run limit holds every release past the length of the previous run. A load whose runs vary in length is therefore predicted less often than its confidence would allow.
* The value stages have not been synthesized, so the S3 and S4 slack is not known.
