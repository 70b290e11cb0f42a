Value Predictor
===============

``sbp_vp`` predicts the values of up to two loads in each fetch block. It holds 4,096 entries in 1,024 sets, and each set has three narrow ways (values that sign-extend from 16 bits) and one wide way (64-bit values). An entry is found by a 6-bit partial tag and the load's offset in its window. Each entry feeds two components. The stride component predicts the last value plus a stride for every older instance still in flight. The context component keeps the last four distinct values and a pattern of which of them came last, and a shared pattern table of per-value counters names the value that follows the pattern. A 2-bit chooser per entry selects the component, and a prediction is released to ``sbp_vpv`` in S5 only at full confidence. Trainings arrive from the commit port, two cycles later enter a training queue, and land through a write-back buffer of hot sets at up to two a cycle.

The RTL is split into ``sbp_vp`` (pipeline, counts, prediction and release), ``sbp_vp_store`` (macros, sweep, write-back buffer and landing), ``sbp_vp_pattern`` (pattern table), ``sbp_vp_record`` (in-flight record and commit stages) and ``sbp_vp_trainq`` (training queue). Types and the training functions are in ``sbp_vp_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset.
   * - ``cfg_i``
     - in
     - ``en_vp`` enables lookups and training.
   * - ``lookup_i``
     - in
     - S1 lookup. ``valid``, ``pc``, ``ftq_idx`` and ``en.vp`` are used.
   * - ``s1_next_pc_i``
     - in
     - S1 PC of the next cycle, from the pipeline's next-PC select (``s1_next_pc_o``). Only its set bits are used (see Write-back buffer and landing).
   * - ``ctrl_i``
     - in
     - ``kill_s1`` to ``kill_s5``.
   * - ``s3_block_i``
     - in
     - Final range of the block in S3 (``start_pc``, ``end_off``). Must be valid with the same ``ftq_idx`` whenever a block is in S3 and not killed. The range is also used when the redirect of that cycle names the S3 block.
   * - ``commit_i``
     - in
     - Committed loads (``is_load``, ``value``), block ends (``last``) and their positions. Registered on entry.
   * - ``redirect_valid_i``, ``redirect_i``
     - in
     - Redirect point (``ftq_idx``, ``offset``).
   * - ``retire_valid_i``, ``retire_idx_i``
     - in
     - Retired FTQ entry. Registered on entry.
   * - ``ftq_head_i``
     - in
     - Oldest FTQ entry in flight, for age comparisons.
   * - ``verdict_i[2:0]``
     - in
     - Validation outcome of a released prediction (set, tag and offset of the load).
   * - ``release_o[1:0]``
     - out
     - Released predictions, lane 0 first in offset order, each with the set and tag of its entry.
   * - ``sweep_req_i``, ``sweep_busy_o``
     - in/out
     - Sweep request and status.
   * - ``perf_sram_rd_o``
     - out
     - Macro reads of the last cycle.
   * - ``perf_train_drop_o``
     - out
     - One lost training.
   * - ``busy_o``
     - out
     - Asserted while the predictor holds work that needs its clock (see Clock requests).

Index and layout
----------------

The set is ``pc[14:5]`` and the tag is ``pc[20:15]``. The bank is ``set[1:0]`` and the row is ``set[9:2]``. Every bank holds 256 rows of one set each, in three 256x256 macros read and written together (12 macros in all). A row is 722 bits: ``{keep, way 3, way 2, way 1, way 0}`` from the top, where ways 0 to 2 are narrow, way 3 is wide and ``keep`` is the 2-bit recency of the wide way (see Wide way). The 46 bits above the row are written as zero.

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
     - Component choice, 0 to 3. Values 2 and 3 choose the context component.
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
     - Correct stride trainings since the stride last broke, saturating at 511.
   * - ``run_limit``
     - 9
     - 9
     - Length of the previous run, 511 for no limit.
   * - ``rank[3:0]``
     - 8
     - 8
     - Recency rank of each value slot, 0 for the most recent.
   * - ``pattern``
     - 8
     - 8
     - Value slots of the last four trainings. Bits 1:0 hold the newest, bits 7:6 the oldest.
   * - ``values[3:0]``
     - 64
     - 256
     - Last four distinct values, 16 or 64 bits each.

The *last value* of an entry is the value slot whose rank is 0. A narrow slot is sign-extended to 64 bits when it is read. In the rest of this document *s0* to *s3* are the slot numbers in ``pattern[1:0]`` to ``pattern[7:6]``.

Pattern table
~~~~~~~~~~~~~

The pattern table is a flop array of 256 entries, each with four 3-bit counters ``ctr[0]`` to ``ctr[3]``, one per value slot (3,072 bits). It is indexed by the load and a pattern. The set and tag are folded to eight bits, and the offset and a 4-bit code of the pattern are placed beside each other and XORed onto the fold::

   fold              = set[7:0] ^ {tag, set[9:8]}
   index(load, pattern) = fold ^ {offset, s0, s1 ^ mul2(s2) ^ mul3(s3)}
   mul2({x1, x0})    = {x1 ^ x0, x1}
   mul3({x1, x0})    = {x0, x1 ^ x0}

The offset fills bits 7:4 of the second operand, so two loads of one window, which share the fold, never share an entry, whatever their patterns. Bits 1:0 are a sum over GF(4) of *s1*, *s2* and *s3* with the weights 1, 2 and 3 (``mul2`` and ``mul3`` multiply by the field elements 2 and 3). With *s0* beside it, the code differs between every two rotations of a cycle of up to four distinct values, so the patterns that the context component confirms for one load always fall on different entries. The 256 patterns of one load fold onto 16 entries, and patterns of one load that agree in *s0* and in the sum share an entry. A cycle of four values in which a value repeats, such as *a*, *b*, *c*, *c*, can put two of its rotations on one entry.

An entry *names* slot *i* when ``ctr[i]`` is 7. The update rule below keeps at most one counter of an entry at 7. Reset and the start of a sweep clear every counter.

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
     - The row is taken from the buffer when S2 found it there, else from the macro. A way *matches* when it is valid and its tag equals the block's tag. It is a *candidate* when its offset also lies between ``offset_of(s3_block_i.start_pc)`` and ``s3_block_i.end_off``. Up to two candidates are *picked*: the candidates with ``conf`` 7 come first and then the others, each group in offset order, and the first two of that order are taken. The two picks are then kept in offset order, for the record slots and the release lanes alike, so a block with one confident load and two others picks the confident one and the first of the others. For every way the in-flight count and the uncounted flag are formed, and the block is written into the in-flight record.
   * - S4
     - The stride value is computed and the pattern table is read for the context value (both below).
   * - S5
     - The chooser selects the component, and each pick that may be released appears on ``release_o`` with its set and tag.

A pick is *eligible* when all of the following hold at S3: ``conf`` is 7, the way is neither uncounted nor stale (see Stale entries), no sweep runs and no training has been discarded because ``en_vp`` was clear since the last sweep started. A discarded commit lane still clears its record slot, so until the sweep that follows a discard, the in-flight count of its load can be one short. The S3 view of the entry and its count are sampled from the same registered state, so a training that lands in the S3 cycle is in neither of them. The pattern table is read in S4 as it stands at the start of the S4 cycle.

In the formulas below *k* is the in-flight count of the pick.

Stride value
~~~~~~~~~~~~

The stride value is ``last + (k + 1) * stride``, with ``k + 1`` unsigned, ``stride`` signed, the product sign-extended and the sum taken modulo 2^64. The stride value is *usable* when ``state`` is steady and either ``run_limit`` is 511 or ``run + k + 1 <= run_limit``. The run limit keeps a loop that restarts its array from mispredicting its first element.

Context value
~~~~~~~~~~~~~

With no older instance in flight (*k* = 0) the context value is the value slot that the table entry ``index(load, pattern)`` names, and it is usable when that entry names a slot.

With older instances in flight (*k* > 0) the value must be the one that follows the history as it will be after those instances. The component therefore predicts only when the pattern repeats with a short period and the table confirms every step of the repetition, so that the future patterns are known without waiting for the older trainings:

#. The *period* *p* is the smallest of 1 (when *s0* = *s1* = *s2* = *s3*), 2 (when *s0* = *s2* and *s1* = *s3*) and 3 (when *s0* = *s3*). When none holds, the context value is not usable.
#. Extend the slots periodically, ``slot(m) = s[(-m) mod p]`` for any integer *m*, where ``slot(0)`` is *s0*, ``slot(-1)`` is *s1* and ``slot(1)`` is the slot expected from the next instance. The pattern after *r* more instances is ``P(r) = {slot(r-3), slot(r-2), slot(r-1), slot(r)}`` (bits 7:6 down to 1:0), so ``P(0)`` is the stored pattern.
#. The repetition is *confirmed* when, for every *r* from 0 to *p* - 1, the table entry ``index(load, P(r))`` names ``slot(r+1)``.
#. When it is confirmed, the context value is value slot ``slot(k+1)``, which is ``s[(p - ((k+1) mod p)) mod p]``, and it is usable.

If the older instances take the values that the table predicts, the history after them is ``P(k)`` and its entry names ``slot(k+1)``, so the released value equals the value that a prediction with no instance in flight would give at that point. If an older instance breaks the repetition, its training resets the confidence before any younger instance trains (see Training), and a released younger prediction is caught by validation. The unit testbench checks every released context value of a committed load against the program. The context component cannot confirm a repetition of four distinct values while older instances are in flight.

Release
~~~~~~~

The chosen component is the context component when ``chooser`` is 2 or 3, else the stride component. A pick is released in S5 when it is eligible and the value of the chosen component is usable. The released value is that component's value.

A block killed in S3 releases nothing. A block in S4 or S5 is dropped by ``kill_s4`` or ``kill_s5``. When the redirect names the block in S4 or S5, its picks with an offset above the redirect offset are dropped in that cycle. A block that looks up while a sweep starts matches nothing.

In-flight count
---------------

Every block that reaches the end of S3 has a record in its FTQ entry until it retires or is squashed. The record holds the set, the tag, the range (start and end offsets) and up to two *slots*, one for each pick, with its offset. A record is written at S3 when S3 is valid and not killed, and also when the redirect of that cycle names the S3 block itself. Then its end is set to the redirect offset, also when that lies past the end of the S3 range, and picks above it get no slot.

The commit lanes and the retire input are registered when they arrive. In the next cycle the *registered* lanes read the records, and the record of an FTQ entry changes in this order within a cycle:

#. Every registered committed load clears the slot with its offset. Every registered lane sets the start to its offset plus one. A lane with ``last`` set, or at offset 15, clears the record.
#. A redirect clears every record younger than its entry (by age from ``ftq_head_i``). In its own entry it clears slots above the redirect offset and sets the end to it. The end can move up, because the block runs on to the redirect offset when that lies past its predicted end, and a load between the two ends must then stay uncounted.
#. A registered retire clears the record.
#. The S3 write.

A registered lane with ``valid`` and ``is_load`` becomes a training of the load at the set and tag of its FTQ entry's record. It is *owned* when the record has a slot for its offset. The trainings of a cycle are held in a *commit stage* of four lanes for one cycle and are offered to the training queue in the cycle after. A load committed in cycle *t* is thus in the record up to cycle *t* + 1, in the commit stage in cycle *t* + 2 and in the queue from cycle *t* + 3.

For the load of way *w* (set, tag and offset of that way) the count is the number of record slots with that set, tag and offset, plus the number of owned commit stage lanes and owned queue trainings of the same set, tag and offset. The way is *uncounted* when any of these exist:

* a record with the same set and tag whose range holds the offset but that has no slot for it (a gated or skipped lookup, a load that was not picked, or a load that missed), or
* a commit stage lane or queue training of the load that is not owned.

Each instance therefore has one owner. It is counted by its record slot until its registered commit is applied, then by its commit stage lane, then by its queue entry until it lands.

Training
--------

A registered lane is discarded when ``en_vp`` is clear in the cycle it reads the record, and a commit stage lane is discarded when it is offered while a sweep runs. A validation mismatch (``verdict_i`` valid and not correct) that arrives while ``en_vp`` is set becomes a confidence reset of the load named by its set, tag and offset. It is registered and offered to the queue in the next cycle, and it is discarded when a sweep runs in that cycle. Every queue offer thus comes from a register, which keeps the ports off the queue's accept chain. Whether a sweep runs in the cycle of the offer is known a cycle early from the store's next sweep state, and it is registered with the commit stage lanes and the confidence resets, so the offer valids are flops and the sweep flag, which drives every macro input, is not on the accept chain.

Queue
~~~~~

The queue holds 16 operations. In each cycle the four commit stage lanes and then the three registered confidence resets are offered in that order, and they are accepted while the level at the start of the cycle leaves room. A pop in the same cycle does not make room. Every offered operation that is not accepted is *dropped*.

A dropped training sets the stale bits of its set (see Stale entries). A dropped confidence reset is only counted.

Stale entries
~~~~~~~~~~~~~

A dropped training takes an instance out of the in-flight counts, but its entry never learns the value, so a stride or context value of that load made afterwards would be one instance short. Each entry therefore has a *stale* bit, and a stale entry releases nothing until a training younger than the drop has landed on it. The bits are flops, one per way of every set (4,096 bits in four arrays of 1,024, one per way). Reset and every starting sweep clear all of them.

**Drop.** A training that is dropped in cycle *t* sets the stale bits of all four ways of its set. The way of the dropped load is not known without reading the row, so the whole set is marked, and each other load of the set clears its own bit with its next fresh training (see below). A dropped confidence reset sets nothing. A sweep that starts in cycle *t* clears every bit, including those that the drops of cycle *t* would set.

**Barrier.** Every queue operation carries a ``fresh`` bit. An operation accepted in a cycle in which no training is dropped is fresh. In a cycle in which a training is dropped, the operations accepted in that cycle and every operation already in the queue lose ``fresh``. Accepted offers are a prefix in port order, so all of them are older than the dropped training, and the operations that are not fresh are exactly those older than the latest drop. Trainings still in the commit stages are younger. They reach the queue later and are fresh unless a later drop clears them.

**Landing.** Let *v* be the four stale bits of the set at the start of the landing cycle and *f* the ``fresh`` bit of a training that lands as the head or as the second of a pair. The outcomes are those of Landing a training and Wide way.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Outcome of the training
     - Stale bits after it
   * - Hit in way *h* that stays in *h*
     - ``v[h] & !f``
   * - Hit in way *h* that moves to way *w* (a narrow entry that takes the wide way, or a wide one that moves back)
     - ``v[w]`` becomes ``v[h] & !f``, and ``v[h]`` is cleared with the invalidation of *h*
   * - Miss that takes way *w* (a narrow victim or the wide way)
     - ``v[w]`` becomes ``!f``
   * - Training that loses the wide way
     - A narrow hit clears ``v[h]`` with the invalidation of *h*. The resident's bit is unchanged.
   * - Confidence reset
     - No change

A fresh training thus leaves its load in a fresh entry, also when it allocates one. A training from before the barrier keeps a stale entry stale, and an entry that it allocates starts stale, because it can be an older instance of the dropped load itself. The two trainings of a pair work on different ways, and each follows the table on *v*. A drop of the set in the same cycle wins over any of these, so all four bits end set.

**When the bits count.** The bits at the start of cycle *t* + 1 include every drop and landing of cycle *t* and of the cycles before. The block in S3 in cycle *t* + 1 and a landing in cycle *t* + 1 see them. The block in S3 in cycle *t* still sees a training dropped in cycle *t*, because that training is a commit stage lane in cycle *t*, which counts the instance or, when it is not owned, makes the way uncounted. Cycle *t* + 1 is therefore the first whose S3 block misses the dropped instance, and no check is needed in S4 or S5.

A stale entry releases nothing. A load that keeps running clears its own bit with its next fresh training, and a load that never runs again leaves only its own entry stale, until a sweep or until a fresh training of another load takes its way. Nothing runs out, and nothing needs the clock (see Clock requests).

Write-back buffer and landing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer holds eight sets in flops with valid, dirty and recently-used bits. A slot is *pinned* while its set is the set of the block in S1 (when it looks up), S2 or S3. A slot is *reusable* when it is not being installed, no training lands on it in this cycle (steps 2 to 4), and it is either invalid or clean and not pinned. In every cycle, in this order:

#. While a sweep runs or starts, the head is popped and discarded, and a starting sweep invalidates the buffer. While ``en_vp`` was clear in the previous cycle the head is popped and discarded. One operation is discarded per cycle.
#. If a row was fetched in the last cycle it is installed in its slot as a clean copy. When the head belongs to that set it lands on the installed row in the same cycle.
#. Otherwise the head lands when its set is buffered.
#. The second queue entry lands in the same cycle as the head when the head lands, both are trainings of the same set, the head finds its entry in the row (a hit, see below) and keeps its table, and one of the following holds:

   * the second also hits, keeps its table and its entry is in a different way from the head's;
   * the second is a training of another load (another tag or offset) that loses the wide way (see Wide way), judged on the row as the head leaves it.

   An entry keeps its table when it is narrow and the trained value is narrow, or when it is wide and one of its four values after the training is wide. A training that takes a way, moves between tables or loses the wide way as the head lands alone. The row, the pattern table and the LFSR end as if the head had landed first and the second had landed on its result, so the second reads the pattern table entry as the head left it and uses the LFSR after one advance. When the head trained the wide way, it has set ``keep`` to 3, so a second that wants the wide way always loses it and ages ``keep`` to 2.
#. A set *can be fetched* when it is neither buffered nor being installed and either the S1 lookup does not read its bank or the S1 lookup reads that same set, in which case the read is shared. A fetch is started for the head's set when it can be fetched, else for the set of the second entry when that set differs from the head's and can be fetched. It needs a reusable slot (an invalid one first, then one not recently used, then any, lowest number first), which is invalidated when the fetch starts. A clean slot that the head lands on in the same cycle is never taken, because the fetch would invalidate it and the training would be lost. The fetch then waits for a slot. Letting the second entry go first keeps a loop whose lookups read the head's bank in every cycle from stalling the queue.

   The head's wait is bounded as well. A wait count rises by one, up to 8, in every cycle in which no sweep runs or starts, ``en_vp`` was set in the previous cycle, the head's set is neither buffered nor being fetched or installed, and no fetch starts for the head's set. It is cleared in every other cycle and by reset. In a cycle that starts with the count at 8, a block in S1 whose set is not buffered and lies in the bank of the head's set does not look up: it goes on exactly as a block whose ``en.vp`` is clear, and the bank is left to the head's fetch. Without this bound, a one-block loop whose lookups read the head's bank in every cycle keeps the head from fetching for as long as it runs, and when the second entry belongs to the head's set, the whole queue waits with it and the loop's own trainings are dropped.
#. When fewer than two slots are reusable, one dirty slot that is not pinned, not being installed, not written in this cycle and whose bank is free of the lookup and of the fetch is written back and becomes clean (not recently used first, lowest number first).

The S1 lookup's valid settles late in the cycle, because an S3 override squashes the S1 block in the same cycle. The store therefore works out steps 5 and 6 and the macro controls in parallel for every case of the lookup (none, one that the buffer serves, and a read of each of the four banks) from registered state and the S1 set, and the valid only selects one of the six answers in front of the macro pins.

Everything that the arbitration needs of the S1 address is registered a cycle early from the pipeline's next-PC select (``s1_next_pc_i``): the S1 set itself, whether each buffer slot holds it (compared with the slot's set of the next cycle, which is the fetched set where a fetched row installs), and whether the head and the second queue entry belong to it (compared by the queue for every entry that can be its next head or second, before the pop picks one). The S1 PC therefore reaches no arbitration logic and no macro pin. The registers always agree with the S1 PC, because the pipeline's clock group never loads a new S1 PC in a cycle in which the predictor's clock is stopped (a lookup, a redirect and an S3 block each keep it running), and assertions check them against the S1 set in every cycle outside a sweep.

A landing marks its slot dirty and recently used. When every valid slot is then recently used, only the slot just landed stays marked. This check sees the slots after the install of step 2 and before the fetch of step 5. A fetch clears the recently-used bit of the slot it invalidates, and a starting sweep clears every bit, so an installed row starts clean and not recently used.

Landing a training
~~~~~~~~~~~~~~~~~~

A confidence reset clears ``conf`` of the way whose tag and offset match, narrow or wide. Nothing changes when no way matches. A training runs as follows, on the row before the landing:

#. The entry of the load is the way with its tag and offset, narrow or wide. None is a miss.
#. On a miss the new entry has ``conf`` 0, ``chooser`` 0, state init, stride 0, ``run`` 0, ``run_limit`` 511, ``pattern`` 0, every value slot equal to the value and ``rank[i] = i``. The pattern table is not changed.
#. On a hit, the stride component is *correct* when the state is not init and ``value - last`` equals the sign-extended stride. The context component is *correct* when the table entry ``index(load, pattern)`` names a slot and that slot holds the value.
#. The chosen component (by ``chooser`` before the training) decides the confidence. When it is correct, ``conf`` steps (see Confidence), else ``conf`` becomes 0.
#. The chooser is trained only when exactly one component was correct. It counts up, saturating at 3, when the context component was correct, and down, saturating at 0, when the stride component was.
#. The stride fields follow the stride outcome. A correct stride sets the state to steady and adds one to ``run`` unless it is 511. A wrong one clears ``run``, copies ``run`` into ``run_limit`` when the state was steady and the entry was not stale at the start of the landing cycle (after a dropped training of the load, the break can be the missing instance alone), and when ``delta`` fits 16 signed bits it takes it as the stride with state transient, else stride 0 and state init.
#. The value takes the lowest slot that already holds it (it is *found*), else the slot of rank 3. That slot gets rank 0 and every slot of a lower rank than its old rank moves down by one. The slot number is shifted into ``pattern`` from the bottom, ``pattern = {pattern[5:0], slot}``.
#. The pattern table entry ``index(load, old pattern)`` is updated. When the value was found, ``ctr[slot]`` counts up to at most 7. When it was not, ``ctr[slot]`` becomes 0. Every other counter of the entry counts down to at least 0.

The trained entry is narrow when all four of its values sign-extend from 16 bits, else wide. The entry is then written as follows:

* A narrow entry that was narrow stays in its way. A narrow miss takes a new narrow way (the first invalid one, else the one with the lowest ``conf``, lowest number first).
* A wide entry that was wide stays in the wide way.
* A wide entry whose four values are all narrow again moves back. It takes a new narrow way chosen as for a miss, and the wide way is invalidated in the same write.
* A wide entry that was narrow, or a wide miss, *wants the wide way*, which is taken or lost as described under Wide way.

An entry that moves carries all of its fields (values, ranks, pattern, stride state, chooser and confidence). A load thus owns at most one way in its set. An assertion in S3 checks that no two matching ways share an offset, and an assertion on every row written into the buffer checks that no load has two entries in it.

Wide way
~~~~~~~~

The load in the wide way is its *resident*. A training that wants the wide way takes it when the wide way is invalid, or when the resident has ``conf`` below 7 and ``keep`` at 0. The resident is then replaced by the trained entry, and when the training was a narrow hit its narrow way is invalidated in the same write.

Otherwise the training *loses* the wide way and allocates nothing. Its only effect on the wide way is one ageing step of the resident: ``keep`` counts down by one when it is not 0, else ``conf`` counts down by one (from 7 to 6). All other fields of the resident stay as they were. When the losing training was a narrow hit, its narrow way is invalidated in the same write, so the load loses its entry and allocates again at a later training like a miss. A losing narrow hit updates the pattern table as every hit does (step 8 above), and a losing training advances the LFSR as every landed training does.

``keep`` is set to 3 by every training that leaves its load in the wide way, which is a wide hit that stays wide and a training that takes the wide way. No other operation changes it. A confidence reset, a narrow training and an entry that moves back to a narrow way leave it as it was, and a sweep writes it as zero. ``keep`` has no effect while the wide way is invalid.

A resident that gets no training of its own therefore loses the wide way to the fifth training of other loads that want it, at the latest. From ``keep`` 3 and ``conf`` 7 the first three age ``keep`` to 0, the fourth ages ``conf`` to 6 and the fifth takes the way. A resident below full confidence is replaced by the fourth, and a training of the resident in between sets ``keep`` back to 3. Two wide loads of one window thus share the wide way without replacing each other. The one that holds it keeps it as long as no more than three trainings of the other come between two of its own, and the other is not predicted.

When two narrow entries of one set turn wide, the later training is judged on the row that the earlier one left, because a training that takes a way never lands as the second entry and lands alone as the head, and a losing training lands only after the head. When the earlier one takes the wide way it sets ``keep`` to 3, so the later one loses: its narrow way is invalidated and ``keep`` ages to 2. When the earlier one loses, it ages the resident, and the later one is judged on the aged resident. In every case at most one of the two ends in the wide way, and a load that loses it has no entry left, so no load owns two ways.

Confidence
~~~~~~~~~~

A step from ``conf`` *c* raises it to *c* + 1 when the low *k* bits of the LFSR are zero, with *k* = 0, 1, 2, 2, 3, 3, 4 for *c* = 0 to 6, and leaves 7 at 7. The LFSR is a 16-bit Galois register shifted right with taps ``0xB400``. It starts at ``0xACE1`` after reset and advances by one step at every landed training, so by two steps when two land in one cycle. A landing uses its value before its own advance.

Sweep
-----

A sweep writes zero to one row of every bank per cycle and takes 256 cycles. It starts after reset, on ``sweep_req_i``, and in the first cycle with ``en_vp`` set after a training was discarded because ``en_vp`` was clear (a registered lane discarded, or a queue head discarded outside a sweep), because those entries would otherwise predict from a stale last value. A starting sweep empties the queue, clears the pattern table and clears every stale bit. ``sweep_busy_o`` is high while it runs.

Performance outputs
-------------------

``perf_sram_rd_o`` is 3 for every row read (a lookup or a fetch) of the last cycle, and up to 6. ``perf_train_drop_o`` pulses once for every dropped queue operation and for every commit stage lane offered during a sweep. Losses above one a cycle wait in a backlog of up to 255, so the pulses can trail the losses. Operations emptied from the queue when a sweep starts are not counted.

Clock requests
--------------

``busy_o`` is asserted from registered state only. It is set in every cycle in which any of the following holds:

* a block is in S2, S3, S4 or S5;
* a registered commit lane, retire or confidence reset is still to be applied;
* a commit stage lane is valid or the training queue is not empty;
* a fetched row is being installed, or a sweep runs or starts after discarded trainings;
* seven or more buffer slots are valid and dirty, so that a slot is cleaned in the next cycle;
* ``perf_sram_rd_o`` is not zero or lost trainings wait in the drop backlog.

The stale bits need no clock of their own. A stale bit is cleared only by a landing, which needs a queue entry, and the registered writes of Synthesis notes are applied by every reader of the bits. Inputs that arrive in the current cycle (a lookup, a commit lane, a retire, a redirect, a verdict or ``sweep_req_i``) are not included. The clock enable must also be set in every cycle with one of them, because each of them changes state at the next edge. With the ports idle ``busy_o`` falls once the queue has drained, and it stays low until the next input.

Storage
-------

``dv/scripts/vp_storage.py`` (``make test-vp_storage``) counts the storage with the Hybrid bit-cost equation of Table 1 in "Cost Effective Value Prediction Microarchitecture using Partial-Tag and Narrow-Width Operands". The partial tag and the load offset are the tag bits, the stride is 16 bits, the pattern index is 8 bits, the pattern table has 256 entries of four 3-bit counters, and valid, chooser, confidence, ``run`` and ``run_limit`` are added on both sides. The 2-bit ``keep`` of the wide way is added to the split table only. The full-tag table has the same 4,096 entries with a 35-bit tag (48 - 1 - 12), 64-bit values and a 64-bit stride.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Table
     - Entry bits
     - Total bits
   * - Narrow (3,072 entries)
     - 132
     - 405,504
   * - Wide (1,024 entries)
     - 326
     - 333,824
   * - Full tag, full width (4,096 entries)
     - 397
     - 1,626,112
   * - Pattern table, each side
     -
     - 3,072

The split table needs 742,400 bits against 1,629,184, which is 45.6% and within the 50% limit.

Synthesis notes
---------------

The stale bits are kept off the late paths. In the S2 cycle the four bits of the S2 set are read into a register, with the drops and the landing of that cycle applied, so the S3 pick sees a flop. The new bits of a landing and the sets of the dropped trainings of a cycle are registered and written into the arrays in the next cycle, so neither the late pop nor the accept chain reaches the 4,096 flops. Both readers, the S2 read and the landing's read of the head's set, apply these registered writes first, so the rule of Stale entries holds in every cycle. The accept chain drives only the ``fresh`` bits of the queue, the copies of its head and second entries, and the registered drops. The synthesis figures below are of commits before the stale bits.

``make synth-vp`` timed ``sbp_vp`` with 60.9 ps of setup slack at the slow corner, with the 600 ps port delays, before the queue's offers and the S1 set were registered. Its worst path ran from the store's ``sweep_busy_o`` flop through the training queue's accept chain and drop mark assignment into a drop mark flop, and the whole-design run of commit ``d59c67c`` had the same path as its worst (76.0 ps, 76 cells). In that run the value macros were reached from ``u_pipe/s1_pc_q`` through the S1 set in 40 cells with 1,077.9 ps (class ``s1_index_hash``). The whole-design synthesis of commit ``a3a5d62``, which registered the queue's offers and the S1 set, gave the drop-mark path 444.5 ps, and that of ``d319da2`` gave the same path 208.6 ps with no change to the queue. The drops then took their marks side by side, from counted ranks and free marks, and on ``578edf2`` no path into the marks was among the 40 worst endpoints. The worst class of the predictor there (``unit_u_vp``, 256.4 ps as synthesized and after the floorplan repair) runs from the queue's head entry through the store's landing decision into the pop and the queue level. ``s1_index_hash`` has 1,156.4 ps and ``value_s3`` 734.5 ps. The unit has not been placed. On these commits the holds of lost drop marks, which the stale bits replace, added a 1,024-to-1 select and four set compares in S3 and four in S4, and none of them was on a reported worst path. ``make synth-vp`` on commit ``8901bc8``, with the confident-first pick and the folded pattern table index, passes with 290.8 ps of setup slack as synthesized and after the floorplan repair, 16,071 registers, 12 macros and a largest flop array of 3,168 bits. Its worst path is the same class as on ``578edf2``, from the queue's head entry through the store's landing decision into the queue level (69 cells). The landing's update of the pattern table is the worst path of class ``unit_u_pattern`` (417.5 ps), and the pick is on none of the reported paths. ``make synth`` of the whole design on commit ``98f00b6`` gives the queue class 329.6 ps (71 cells), ``value_s3`` 520.8 ps and ``s1_index_hash`` 1,116.2 ps, so no class of the predictor is under 300 ps. The pick finds the first two candidates and the first two confident candidates side by side from one set of offset compares and adds one select level between them, ahead of the S4 lane flops and the record write. The index adds two XOR levels behind the pattern in S4. At a landing the index of every way is formed beside the tag compare and the found way selects one, so the pattern code stays off the compare.

Sizes of a layout copy
----------------------

The value predictor is laid out as its four submodules, each as its own top. Each takes its sizes as parameters whose defaults are the package constants, so the whole design does not change, and a layout can set smaller sizes with ``VERILOG_TOP_PARAMS`` on that module alone. The cells below are the ASAP7 cells of each submodule in the whole-design synthesis of commit ``d59c67c``, and the copy's cells are that figure scaled by the ratio of two generic Yosys syntheses (``synth`` with the macros as black boxes) of the module at full and at reduced size.

.. list-table::
   :header-rows: 1
   :widths: 14 18 14 12 42

   * - Module
     - Parameters (default)
     - Layout copy
     - Cells, full and copy
     - What the copy keeps
   * - ``sbp_vp_store``
     - ``Banks`` (4), ``WbbSlots`` (8)
     - ``Banks 2 WbbSlots 2``
     - 84,805 and about 36,000
     - The three macros per bank, the 722-bit row, both landings with the training and the pairing, and every case of the arbitration with the S1 registers. A case's chain from the slot state through the fetch, the write-back choice and the bank compare to the macro pins is the same logic, but its slot searches cover two slots instead of eight, and the landing selects its row from two slots, so the copy's slack on those paths is too high by a few cells. With two banks a row holds two sets that differ in ``set[9]``, which a layout does not mind. Four slots keep more of the searches but come to about 53,000 cells.
   * - ``sbp_vp_trainq``
     - ``Depth`` (16)
     - ``Depth 8``
     - 53,864 and about 35,800
     - The four commit stage lanes and three resets, the accept chain over the seven offers, and the logic of each entry. The head and second entries are read from eight entries instead of sixteen, and the in-flight count adds eight entries.
   * - ``sbp_vp_record``
     - ``Depth`` (48)
     - The full size
     - 28,542
     - Everything. A copy of fewer records takes the low bits of an FTQ index, and its in-flight count has fewer adder levels.
   * - ``sbp_vp_pattern``
     - ``Entries`` (256)
     - ``Entries 128``
     - 71,925 and about 35,300
     - The eight read ports and two write ports and the logic of each entry. Each read selects from 128 entries instead of 256, one mux level less, and a copy takes the low bits of an index.

The generic counts are 61,449 and 26,108 for the store, 43,759 and 29,105 for the queue, 40,135 for the record and 70,987 and 34,877 for the pattern table. A depth of the queue must be a power of two of at least four, the store needs at least two banks and two slots, each a power of two, the record holds 2 to 48 records, and the pattern table a power of two of entries up to 256. Other sizes stop the elaboration with an error.

Verification
------------

``make test-unit_vp`` builds ``dv/unit/vp/tb_sbp_vp.sv`` with assertions on and runs its scenarios on seeds 1 and 2. The testbench plays the pipeline, the FTQ and the core. It computes every load value from its own program model and checks every released prediction of a committed load against it. It also models the tracker of ``sbp_vpv`` (see :doc:`vpv`) and checks every rename answer and flush request.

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
   * - hammerpair
     - As hammer with two loads in the first window, so that the head and the second queue entry belong to one set that the loop's lookups keep from its bank. At least one lookup yields to the head's fetch, the queue never fills, no drops, at least 90% released.
   * - tracker
     - Two loads per block and a 120-cycle backend stall that fills the tracker, branch redirects, and writebacks of squashed tags one cycle after the squash. The tracker must overflow, a late writeback must be sent and at least 30% must be released. Drops are allowed, because after the stall the backend commits two loads a cycle.
   * - context
     - One-block loop at one block a cycle with a load that cycles through three values with no constant stride and a load that alternates between two. Both must be released by the context component with older instances in flight, with no wrong release.
   * - switch
     - A stride load that turns into a repeating cycle of three values after 1,500 instances. The chooser must move to the context component so that cycle values are released, and at most four wrong releases are allowed.
   * - widen
     - A load that cycles through three values, one of them wide, and every 600 instances switches to a cycle of three other narrow values and back. The entry moves to the wide way and back to a narrow way with its values held. Both moves must be seen, cycle values must be released on both sides, and at most three wrong releases are allowed for each switch.
   * - dual
     - One-block loop at one block a cycle with two stride loads in every block, for 10,000 blocks. No training may be dropped, at least 80% must be released, and pairs of trainings must land together.
   * - cut
     - A loop over two windows. Redirects name a first-window block while it is in S4 at offset 5, below its load at offset 12, while S3 holds a second-window block whose loads lie below offset 5. No load past a redirect may be released, and at least one such redirect must meet an eligible steady load past its offset.
   * - overflow
     - Eight windows of three loads, fetched every other cycle until the entries are confident, then a burst of 300 blocks at one block a cycle, which offers three trainings a cycle against at most two landings, so that trainings are dropped. At least one drop must make a set stale, no sweep may start, every entry that holds a load at the first drop of the burst (at least one of them confident) must still hold it 512 cycles later, and no load may end on a stale entry. At least 30% must be released. Drops are allowed.
   * - stalereset
     - Eight windows of three stride loads, fetched every other cycle, with a burst of 300 blocks at one block a cycle. From the start of the burst until 200 blocks after it, the testbench adds a mismatch verdict on the third verdict port in 40% of the cycles in which the tracker leaves that port idle. Half of these verdicts name a load whose entry is stale, when the chosen load has one, and the others a random load of the program. At least one confidence reset must be dropped and at least one must be accepted while its load's entry is stale, and no load may end on a stale entry. At least 20% released. Drops are allowed.
   * - stalepipe
     - Four windows of three loads in a random order, with a burst of 100 blocks at one block a cycle in every 400 blocks. At least one confident, counted pick of a stale way must be in S3 in the cycle after the drop that made it stale. No sweep may start, no load may end on a stale entry, and at least 20% must be released. Drops are allowed.
   * - stalestop
     - Four windows of three loads, and a fifth window with stride loads at offsets 2 and 15 and a load at offset 9 whose hashed values never make it confident, so that both stride loads are picked. All five are fetched every other cycle for 2,000 blocks. A burst of 120 blocks of the four windows at one block a cycle drops the trainings of their loads at offset 15, and the four windows then stop. Then five bursts of 60 blocks of the fifth window, 460 blocks apart, drop trainings of its load at offset 15 (the fifth load) while the load at offset 2 of the same set keeps training. The last training of each of the four loads at offset 15 must have been dropped, and their four entries must still be stale at the end. The fifth load must have a dropped training and a confident, counted pick of its stale way in S3, at least 50 of its instances fetched after the last fresh landing that cleared its way must be released, no release may be wrong and no load that kept running may end on a stale entry. At least 20% released. Drops are allowed.
   * - stalestall
     - The fifth window of stalestop alone, fetched every other cycle, with a burst of 100 blocks at one block a cycle from block 1,500. No lane commits for 3,000 cycles from the first cycle in which a training of the load at offset 15 is dropped. That load's entry must still be stale when the stall ends, at least 50 of its instances fetched after the stall must be released, no release may be wrong and no load may end on a stale entry. At least 20% released. Drops are allowed.
   * - wideswap
     - One window with two wide stride loads at one block a cycle for 800 blocks, then 400 blocks in which only the second load runs. The second load must lose the wide way while the first trains, and take it at exactly the training that the bound of Wide way names (the fifth after the first load's last training at ``conf`` 7, else the fourth). No training may be dropped, and at least 35% must be released.
   * - pairs
     - The program of ``top_value_two_per_cycle``: one-block loop at one block a cycle with a wide stride load and a narrow one that turns wide after 2,048 instances and then loses the wide way, for 16,000 blocks. No training may be dropped, and at least 50% must be released.
   * - twowide
     - One window with two narrow stride loads in different narrow ways whose values turn wide at the same instance (the 700th). The earlier training must take the wide way and the later one must lose it, leaving ``keep`` at 2 and no entry of its own, and the second load must never take the way afterwards. No training may be dropped, at most two wrong releases are allowed at the switch, and at least 40% must be released.
   * - runlimit
     - Two windows in different sets with three stride loads each, and a burst of one block a cycle that drops trainings of predicted loads while their runs are short. For every load whose last dropped training was followed by a landing on its stale entry, at least 100 instances from 512 after the gap must be checked and at least half of them released. Every gap in the landed instances of a followed load must land on a stale entry, no load may end on a stale entry, and at least one such load must occur.
   * - pause
     - The counter loop with ``en_vp`` clear in cycles 1000 and 1001, which discards commit lanes, and again in cycle 2000 with no load committed in cycle 1999, so that only a queued training is discarded (in cycle 2001). The sweeps must start in cycles 1002 and 2002, a block must be in S3 between each discard and its sweep, and no wrong value may be released. Drops are allowed, because lanes offered during a sweep are dropped.
   * - third
     - One block with three loads, fetched every other cycle. The loads at offsets 2 and 6 take hashed narrow values and never become confident, and the load at offset 11 steps a wide pointer by 56, as the next-pointer load of ``bump_list`` does. At least 90% of the pointer load's instances from its 500th on must be released with the right value, and at least 25% of all committed loads.
   * - cycles
     - One-block loop at one block a cycle with two loads of one window at offsets 1 and 10, which cycle through two and three values. Their value slots repeat as 0, 3 and as 0, 3, 2, so the patterns 8'h33 of the first load and 8'h38 of the second differ in exactly the bits in which the offsets differ. At least 90% of the instances of each load from its 1,000th on must be released by the context component with the right value, and at least 50% of all committed loads.
   * - reuse
     - A directed case on a second ``sbp_vp_store`` driven without the pipeline. Eight sets fill the buffer, and the cleaner leaves two of them clean. In one cycle a lookup pins one clean slot, the head lands on the other and the second queue entry needs a fetch. The fetch must not take the landed slot, and every training must be found in its row afterwards.
   * - waitbound
     - A directed case on the second ``sbp_vp_store``. A training of set 72 (bank 0) heads the queue while lookups of set 76, in the same bank and never buffered, read the bank in every cycle, and the second entry, in set 73 of bank 1, fetches at once. Exactly the ninth lookup must yield, and the head's fetch must start in its cycle. A second head, in set 80, meets a lookup of the buffered set 68 of bank 0 in the cycle at the bound. No lookup may yield, and the head must fetch in that cycle.

In every cycle of every scenario the testbench also checks three rules of the write-back buffer on the internal state of ``sbp_vp_store``: no fetch starts in a slot that a training lands on in the same cycle, a slot whose fetch started in the last cycle is not recently used, and when fewer than two slots are reusable the write-back takes the slot that the order of step 6 names. The multiset scenario checks more than 5,000 fetches and write-backs on each seed. The testbench also keeps a model of the stale bits (Stale entries), with a copy of the queue and its ``fresh`` bits. In every cycle it compares with the model the stale bits of every set, with the registered writes of Synthesis notes applied, the bits that the S3 pick and the landing read, and the ``fresh`` bits of the head, the second entry and every accepted operation. It fails when a pick whose way was stale at S3 is released.

Four more models are compared with the design in every cycle of every scenario:

* The wait count of the queue head is counted as step 5 of Write-back buffer and landing gives it and must equal the store's count. Every S1 block must look up unless it starts its cycle at the bound with an unbuffered set in the head's bank.
* The offers that the queue accepts follow Queue.
* Every landed training must leave ``run`` and ``run_limit`` as step 6 of Landing a training gives them, with the stale bit of the model, and every lane in S4 must find the stride usable exactly when Stride value says so.
* A sweep must start in the first cycle with ``en_vp`` set after a discarded commit lane or queue head (see Sweep), and in no other cycle after reset. A block that was in S3 between such a discard and its sweep must release nothing.

Assertions in ``sbp_vp`` check in every cycle that the second pick lies above the first in offset order and that a confident candidate is left out only when both picks are confident.

After its last block every scenario idles the ports and waits for ``busy_o`` to fall. It fails when ``busy_o`` is still set after 320 cycles, when it falls while the queue holds an operation, a sweep runs, ``perf_sram_rd_o`` is not zero or ``perf_train_drop_o`` is set, and when it rises again within eight idle cycles. This checks that the flag drains. It does not check, by stopping the clock, that every state change is covered by it. One term is checked with the clock stopped at the top level: ``top_value_idle_resweep`` clears ``VP_EN``, holds fetch until ``STATUS`` shows the value predictor's clock stopped with discarded trainings pending, and then sets ``VP_EN``, so that only the sweep that must start after discarded trainings can ask for the clock. The sweep must show in ``STATUS`` three cycles after that write at the latest.

Every scenario fails on a used wrong value of a committed load without a flush request and on a wrong release of a committed load, with the following allowances. A load with a constant stride gets none. A load whose values jump (flush, twin and twowide) is forgiven for the 64 instances from each of its jumps, the allowance after a change of a load's pattern in the Verification chapter (Tests). The scenarios switch, widen and twowide also keep their limits in the table above. On seed 1 the 16 wrong releases of flush lie at most six instances after a jump, and the 17 of twin and the two of twowide fall on the jump itself. The released shares below count every release of a committed load, right or wrong. On seed 1 the counter, landing, hammer, tracker, context, cycles and cut scenarios release 97% of committed loads, dual 99%, switch 94%, hammerpair 93%, multiset 89%, pause 82%, widen 81%, cross 73%, twowide 65%, stalestall 61%, runlimit 59%, stalestop 56%, pairs 55%, wideswap 54%, overflow 54%, flush 49%, stalepipe 32%, third 32%, twin 32% and stalereset 31%, and the context scenario releases every value with older instances in flight. The pointer load of third is released on all of its instances from the 500th on, and both loads of cycles are released by the context component on all of theirs from the 1,000th on, on both seeds. The overflow scenario drops 465 trainings on seed 1, and the 24 entries (all confident) at the first drop of the burst are all still there 512 cycles later. In stalepipe a confident, counted pick of a stale way is in S3 in the cycle after its drop 1,265 times on seed 1 and 878 times on seed 2. In stalestop, on both seeds, the four loads that stop lose their last trainings and stay stale, the fifth load drops 246 trainings, 240 of its confident, counted picks find its way stale in S3, and 347 of its instances fetched after the last fresh landing that cleared its way are released. In stalestall, on both seeds, the load is still stale when the stall of 3,000 cycles ends, and 1,336 of its instances fetched after the stall are released. In runlimit all 5 gaps land on a stale entry. Only hammerpair reaches the head's wait bound among the scenarios with a program, with one yielded lookup on each seed. In flush and twin the run limit stops the stride in 1,491 and 1,980 lanes in S4 on seed 1. The stalereset scenario drops 192 and 191 confidence resets on seeds 1 and 2 and accepts 104 and 88 while their load's entry is stale. In wideswap the second load takes the wide way at the fifth of its trainings after the first load's last one, and pairs lands 15,999 pairs with no drop.

The release checks of stalestop and stalestall were also run against the RTL of commit ``88a9634``, which had the drop marks, in a copy of the project outside it. In that copy the testbench's comparisons with the stale and ``fresh`` bits of the design, its check of releases from stale ways and its run-field model, which all follow the stale rule, were taken out. With the old RTL, stalestop fails on seeds 1 and 2 in cycle 4152, where the release check of constant-stride loads finds instance 411 of the fifth load released as 3,944 against a committed 3,948, one stride short. Its count check fails as well, on that wrong release. stalestall passes with the old RTL on both seeds, because the drop marks have no timer. It guards against a stale bit or mark that a timer frees.

Planted faults
~~~~~~~~~~~~~~

The mutant table is drawn at random (see the Mutation testing chapter), and no row of it lies on the head's wait bound, the discard rule of Sweep, the drop marks or the run limit. These four were probed with the deliberate test bugs below instead. Each fault changes one line of the RTL in a copy of the project outside it, one fault to a copy, and ``make test-unit_vp`` was run in that copy. No fault is in ``rtl/``, and none can be switched on in the product. The line numbers are those of commit ``c6f3254``. Before gives the result with the testbench of that commit and After the result with the testbench of ``88a9634``, the last before the stale bits, each with the scenario, the cycle and the check that failed first on seed 1. Every kill comes from a check of the testbench, never from a design assertion. With the testbench of ``88a9634`` each run took 30 s to 62 s on two cores, most of it the build. The drop marks and their models are gone since the stale bits replaced them, and the faults of the stale bits are listed under Stale bits below.

.. list-table::
   :header-rows: 1
   :widths: 10 16 30 20 24

   * - Mechanism
     - Line
     - Change
     - Before
     - After
   * - Wait bound
     - ``sbp_vp_store.sv:365``
     - The count is full at ``FetchWaitLimit - 1``, so a lookup yields after seven cycles
     - survived
     - killed in hammerpair, cycle 21, by the S1 lookup check of the wait count model
   * - Wait bound
     - ``sbp_vp_store.sv:369``
     - ``!(arb.fetch && arb.head_first)`` becomes ``!arb.fetch``, so a fetch for the second entry clears the count
     - survived
     - killed in hammer, cycle 16, by the wait count check
   * - Wait bound
     - ``sbp_vp_store.sv:376``
     - ``!s1_hit &&`` is removed, so a buffered lookup yields too
     - survived
     - killed in waitbound by its second head
   * - Discard rule
     - ``sbp_vp.sv:473``
     - ``&& !stale_q`` is removed from the eligibility
     - killed in pause, cycle 1009, by a wrong release
     - killed in pause, cycle 1003, by the release check after a discard
   * - Discard rule
     - ``sbp_vp.sv:600``
     - ``|| (head_discard && !sweep_busy)`` is removed, so a discarded queue head starts no sweep
     - survived
     - killed in pause, cycle 2002, by the sweep check
   * - Discard rule
     - ``sbp_vp.sv:594``
     - ``(cfg_i.en_vp && stale_q)`` becomes ``stale_q``, so the sweep starts while ``en_vp`` is clear
     - survived
     - killed in pause, cycle 1001, by the sweep check
   * - Drop marks
     - ``sbp_vp_trainq.sv:165``
     - ``entry[k].mark = 1'b1`` becomes ``1'b0``, so the mark is freed but not carried
     - killed in overflow, cycle 4842, by a wrong release
     - killed in overflow, cycle 53, by the mark model
   * - Drop marks
     - ``sbp_vp_trainq.sv:215``
     - ``rank[k] <`` becomes ``rank[k] <=``, so a drop with no free mark neither marks nor loses
     - killed in overflow, cycle 4869, by a wrong release
     - killed in overflow, cycle 4815, by the mark model
   * - Drop marks
     - ``sbp_vp_trainq.sv:186``
     - ``&& offer[k].op == OP_TRAIN`` is removed, so a dropped confidence reset takes a mark
     - survived
     - killed in markreset, cycle 2422, by the mark model
   * - Drop marks
     - ``sbp_vp_trainq.sv:83``
     - ``op.op == OP_TRAIN &&`` is removed from ``same_load``, so an accepted confidence reset takes the mark
     - survived
     - killed in markreset, cycle 2790, by the mark model
   * - Run limit
     - ``sbp_vp.sv:523``
     - ``position <=`` becomes ``position <``
     - survived
     - killed in flush, cycle 826, by the S4 stride check
   * - Run limit
     - ``sbp_vp.sv:522``
     - ``+ 1'b1`` is removed from ``position``
     - survived
     - killed in flush, cycle 828, by the S4 stride check
   * - Run limit
     - ``sbp_vp_pkg.sv:503``
     - ``&& !after_drop`` is removed, so a training after a drop sets the limit
     - killed in runlimit by its release floors
     - killed in overflow, cycle 4839, by the run field check
   * - Run limit
     - ``sbp_vp_pkg.sv:504``
     - ``run_limit`` takes ``run + 1``
     - survived
     - killed in flush, cycle 379, by the run field check

The ten faults that survived the earlier testbench changed no value that it checked. Only hammerpair reached the wait bound, where a yield one cycle early or late changes no released value. The pause scenario discarded only commit lanes, in a single cycle with ``en_vp`` clear. No scenario offered a confidence reset while drop marks were held. Under a run limit, one release too many is one stride off, which flush and twin allow, and one release too few is not checked. The models of the wait count, the drop marks, the run fields and the sweeps, with the scenarios waitbound and markreset of that testbench, closed these gaps. With them ``make test-unit_vp`` took 23.1 s against 22.2 s before, on two cores with the build cached, and the scenarios alone took 35.3 s against 32.9 s in a run on shared cores.

Three more faults were planted in the same way on commit ``62db248`` to probe the allowance of jumping loads, each with the testbench of that commit. When a wrong training keeps its confidence (``sbp_vp_pkg.sv:481``), the constant-stride check kills the fault in overflow at cycle 5152, and in the markreset and holdpipe scenarios of that testbench, on both seeds. When a mismatch verdict never becomes a confidence reset (``sbp_vp.sv:348``), markreset kills it on seed 1 by its count of dropped and marked resets. Neither fault puts a wrong release of flush or twin more than six instances after a jump, because a broken stride turns transient and is used again only after the two trainings that follow the jump have landed. The jump allowance therefore cannot kill them, and the confidence reset is a second guard for these loads. When the stride value leaves out the ``+ 1`` of the in-flight count (``sbp_vp.sv:521``), twin, whose two loads both jump, fails first on the release of instance 71, before the first jump at instance 150 (cycle 152 on seed 1), with 31 wrong releases past the allowance on each seed, and flush has 18. The coverage floor of both scenarios fails as well.

Stale bits
^^^^^^^^^^

Seven faults were planted on the stale bits of commit ``7c38fce`` in the same way, one to a copy of the project outside it, and ``make test-unit_vp`` was run in each copy. The first failure of that run comes from a design assertion for five of them. The failing scenario was then run again in the same copy with ``+verilator+noassert``, and the last column gives the first check of the testbench in that run, on seed 1. These are deliberate test bugs, and none is in ``rtl/``.

.. list-table::
   :header-rows: 1
   :widths: 16 30 22 32

   * - Line
     - Change
     - First failure
     - First testbench check, assertions off
   * - ``sbp_vp.sv:541``
     - ``!s3_stale_q[pick_way[l]] &&`` is removed from the eligibility
     - overflow, ``ReleaseStale_A``
     - overflow, cycle 4821, a release from a stale way, then values one stride short from cycle 4826 (stalestop from cycle 4023)
   * - ``sbp_vp_trainq.sv:139``
     - ``!train_drop`` becomes ``1'b1``, so an operation accepted beside a drop is fresh
     - overflow, ``DropClearsFresh_A``
     - overflow, cycle 37, the ``fresh`` bit of an accepted offer
   * - ``sbp_vp_trainq.sv:197``
     - The queued operations keep ``fresh`` when a training is dropped
     - overflow, ``HeadCopy_A``
     - overflow, cycle 39, the ``fresh`` bit of the head (stalestop releases a value one stride short in cycle 4152)
   * - ``sbp_vp.sv:513``
     - The drops of the S2 cycle are not applied to the S3 bits
     - stalepipe, ``S3StaleRead_A``
     - stalepipe, cycle 1123, the S3 bits, then a wrong value in cycle 1142
   * - ``sbp_vp_pkg.sv:671``
     - An entry that a training from before the barrier allocates starts fresh
     - overflow, cycle 39, the stale bits of set 7
     - the same
   * - ``sbp_vp_pkg.sv:490``
     - ``&& !stale`` is removed, so a landing on a stale entry sets the run limit
     - overflow, cycle 4835, the run field check
     - the same
   * - ``sbp_vp.sv:457``
     - A landing wins over a drop of its set in the same cycle
     - overflow, ``DropSetsWay_A``
     - overflow, cycle 4820, the stale bits of set 6

Faults 2, 5 and 7 release no wrong value in overflow, stalestop or stalepipe, each run with assertions off, so only the comparisons with the model find them. Fault 6 releases nothing wrong either, but it lowers the released share of overflow from 54% to 41% and of runlimit from 59% to 32%.

Known limitations
-----------------

* The testbench checks released values against the program and the release rule only through them. It does not compare confidence, LFSR steps, pattern table counters, ``keep`` or the exact cycle of each landing with a model. Only the stale and ``fresh`` bits, the accepted offers, the head's wait count, the run fields, the sweeps after a discard and the wide-way takeover bound are compared with a model.
* The run limit holds every stride release past the length of the previous run. A load whose runs vary in length is therefore predicted less often than its confidence would allow. A landing on a stale entry leaves the limit alone, so after a drop of its set a load whose stride really breaks at its next training keeps its old limit, or none, for one more run.
* The context component predicts a repetition of four distinct values only when no older instance is in flight, and it never predicts a load that cycles through more than four values (a long pointer ring or an eight-entry table walk).
* A second training lands with the head only when both are in the same set, so two loads a cycle from different windows land at one a cycle.
* Two loads of one window whose values are both wide share the single wide way. The one that holds it keeps it, and the other is not predicted while no more than three of its trainings come between two trainings of the first.
* Trainings offered while the reset sweep runs are discarded and counted by ``perf_train_drop_o``. ``top_value_two_per_cycle`` therefore starts fetch after the sweep, and it counts no drop.
* At most two loads of a block are picked, so a block with three confident loads leaves the one with the highest offset unpredicted, and a block with two confident loads and a third that is still learning gives the third no record slot, so it stays uncounted while those blocks are in flight.
* The pattern table folds the 256 patterns of one load onto 16 entries (see Pattern table). The earlier index gave every pattern of a load its own entry, so a load whose values do not follow a cycle of up to four distinct values can now lose a context that it used to predict. A load that repeats 10, 20, 10, 20, 30 from a new entry puts its values in slots 0, 3, 0, 3, 2, and the patterns ``8'he3`` (followed by slot 0) and ``8'h33`` (followed by slot 2) then share an entry, so that load never reaches full confidence through the context component with no instance in flight. Which patterns share an entry depends on the slots that the values took, and so on the load's history.
* A load whose pick changes from one block of its window to the next is uncounted until the blocks already in flight retire, because their records hold no slot for it. When one load of a window with three loads falls below full confidence and climbs back, the picks move away from it and back, and each move costs the load that gains the pick one drain of the blocks in flight. With many blocks in flight, a load whose stride breaks often can therefore be released less often than under a pick in plain offset order.
* When the redirect of the S3 cycle names the S3 block itself, the picks are made on the whole candidate range before the record is cut to the redirect offset. A confident pick above the cut then takes a place that a load below the cut could have used, and that load stays uncounted while the record lives. Only coverage is lost.
* A drop marks all four ways of its set stale, so the other loads of the set are not released until their own next fresh trainings land. On seed 1 of ``make test-unit_vp`` the scenarios with drops release 54% of committed loads in overflow, 32% in stalepipe, 31% in stalereset and 59% in runlimit, against 45%, 31% (holdpipe), 34% (markreset) and 60% with the drop marks. Those scenarios ran the same programs, and markreset aimed half of its verdicts at loads with a drop mark instead of a stale entry. Every drop takes ``fresh`` from every training in the queue, so while a burst keeps dropping into a set, the set stays stale until a training of each load accepted after the last drop has landed. A load that stops running after a drop leaves its own entry stale until a sweep or a fresh allocation takes the way. Only coverage is lost.
* A confidence reset that is dropped is counted and sets nothing. The load keeps releasing from its entry until a later mismatch's reset lands or its next training breaks the chosen component.
