Registers
=========

You configure Starboard-BPU and read its counters through the APB4 slave of ``sbp_pwr``, which ``sbp_top`` brings out as ``apb_req_i`` and ``apb_rsp_o``. Every register is 32 bits wide and word aligned in a 4 KiB space (``paddr[11:0]``). Address bits 1 and 0 are ignored, so a byte address inside a word selects the whole word, and ``pprot`` is ignored. The C header ``sw/sbp_regs.h`` gives the offsets, the field masks, the reset values of ``ID``, ``VERSION`` and ``CTRL``, and the counter indexes (``enum sbp_counter``). It does not give access types, field meanings or side effects, which are given here.

APB transfers
-------------

``sbp_pwr`` decodes the address and captures the read data and the error response at the end of the first cycle of a transfer, which is normally the setup phase. The access phase that follows then completes with ``pready`` high in its first cycle, so a transfer that starts with a setup phase takes no wait state. If an access phase arrives without a setup phase seen by ``sbp_pwr`` (the setup phase fell into reset), the capture is made in that cycle and ``pready`` rises one cycle later. No transfer takes more than one wait state. A new setup phase can follow a completing access phase in the next cycle. ``pready`` is low throughout reset.

A read returns the value that the register holds in the capture cycle. A counter value contains every event up to the cycle before the capture cycle, and ``STATUS`` shows the conditions of the capture cycle. A write takes effect at the end of the cycle in which ``pready`` is high, and the new value is visible to a transfer that starts in the next cycle. Only one transfer is in progress at a time, so two register writes never meet in one cycle.

``pslverr`` is asserted together with ``pready`` in these cases, and the transfer then changes nothing, the 64-bit read latch included:

* any access to an address that is not in the register map,
* a write to a read-only register (``ID``, ``VERSION``, ``STATUS``), whatever the strobes.

A read that fails returns zero. ``prdata`` is zero when a write completes, and you should sample it only in the cycle in which ``pready`` is high. Reads have no side effect, except that a read of a counter's low word loads the 64-bit read latch (see `Reading 64-bit values`_).

``pstrb`` selects the bytes that a write changes. A bit of ``CMD`` acts only when the strobe of its byte is set. A write with ``pstrb`` all zero to a writable register completes without error and changes no register value. A write to a counter word still empties the 64-bit read latch when all its strobes are zero, because the latch is emptied by every completed counter write.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 8 14 38

   * - Offset
     - Name
     - Bits
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - 32
     - RO
     - 0x5342_5055
     - Block identifier (ASCII "SBPU").
   * - 0x004
     - ``VERSION``
     - 32
     - RO
     - 0x0001_0000
     - Major version in bits 31:16 (1), minor version in bits 15:0 (0).
   * - 0x010
     - ``CTRL``
     - 32
     - RW
     - 0x0000_013F
     - Component enables, the read gating enable and the clock force.
   * - 0x014
     - ``STATUS``
     - 32
     - RO
     - see `STATUS`_
     - Sweep progress per table class, the fetch stall and the clock enables.
   * - 0x018
     - ``CMD``
     - 32
     - WO
     - 0x0000_0000
     - Commands. Reads return zero without error.
   * - 0x100 + 8\ *n*
     - ``COUNTER_LO[n]``
     - 32
     - RW
     - 0
     - Bits 31:0 of performance counter *n* (0 to 29), ``SBP_COUNTER_LO(n)``.
   * - 0x104 + 8\ *n*
     - ``COUNTER_HI[n]``
     - 32
     - RW
     - 0
     - Bits 63:32 of performance counter *n* (0 to 29), ``SBP_COUNTER_HI(n)``.

The unmapped offsets are 0x008 to 0x00F, 0x01C to 0x0FF and 0x1F0 to 0xFFF, and every access to them answers with ``pslverr``. Reserved bits of ``CTRL``, ``STATUS`` and ``CMD`` read as zero and ignore writes. Every field below is one bit wide.

CTRL
~~~~

Every field of ``CTRL`` is RW.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 68

   * - Bit
     - Field
     - Reset
     - Effect when set
   * - 0
     - ``UBTB_EN``
     - 1
     - The micro-BTB answers in S1. When clear, S1 predicts the next line. The micro-BTB is still trained, so its entries are current when you set the bit again.
   * - 1
     - ``BTB_EN``
     - 1
     - The BTB and the far-target table are read and can hit. When clear, the bimodal and tagged tables are not read either.
   * - 2
     - ``TAGE_EN``
     - 1
     - The tagged tables are read and predict. The bimodal base is not covered by this bit. It is read under ``BTB_EN`` (and the kind hints when ``GATE_EN`` is set), and it predicts alone when ``TAGE_EN`` is clear.
   * - 3
     - ``ITTAGE_EN``
     - 1
     - The indirect-target tables are read and predict.
   * - 4
     - ``RAS_EN``
     - 1
     - Returns are predicted from the return stack. When clear, the stack is still pushed, popped and repaired. A return uses the bit as it stands in its block's S3 cycle.
   * - 5
     - ``VP_EN``
     - 1
     - The value tables are read and predictions are released. When clear, value trainings are discarded.
   * - 8
     - ``GATE_EN``
     - 1
     - SRAM chip enables are gated by kind hints and the presence filter of the tagged tables (see the power chapter). When clear, every enabled table is read for every block that fires in S1.
   * - 9
     - ``CLK_FORCE``
     - 0
     - Every clock group is enabled in every cycle. When clear, each group is clocked only while it has work (see the power chapter).

``cfg_o`` is the register itself, so a write applies to lookups in S1 from the cycle after the write completes. Blocks already past S1 keep the read enables they were given, and ``RAS_EN`` acts in S3 as its row states. The update engine checks ``BTB_EN``, ``TAGE_EN`` and ``ITTAGE_EN`` when a retire record arrives, so clearing one of them discards the work of that table for records that arrive from the next cycle on, and counts it in ``UPDATE_DISCARD``. Work already queued is still applied. The bimodal base is updated whatever ``BTB_EN`` holds. Clearing ``VP_EN`` discards the value trainings from the next cycle, and setting it again after a training was discarded starts a sweep of the value tables (see `STATUS`_). To measure the effect of gating, you clear ``GATE_EN`` for one run and set it for the other, and compare ``SRAM_RD_TOTAL`` per 1,000 ``COMMITTED`` instructions. ``CLK_FORCE`` is independent of ``GATE_EN``.

STATUS
~~~~~~

Every field of ``STATUS`` is RO.

.. list-table::
   :header-rows: 1
   :widths: 8 20 10 62

   * - Bit
     - Field
     - Reset
     - Meaning
   * - 0
     - ``BTB_SWEEP``
     - 1
     - The BTB and far-target tables are being cleared.
   * - 1
     - ``BIM_SWEEP``
     - 1
     - The bimodal table is being cleared.
   * - 2
     - ``TAGE_SWEEP``
     - 1
     - The tagged TAGE tables are being cleared.
   * - 3
     - ``ITTAGE_SWEEP``
     - 1
     - The ITTAGE tables are being cleared.
   * - 4
     - ``VP_SWEEP``
     - 1
     - The value tables are being cleared.
   * - 8
     - ``IDLE``
     - 0
     - Fetch is stalled in this cycle (S1 holds because the FTQ is full).
   * - 16
     - ``CLK_PIPE``
     - 1
     - The ``PIPE`` clock group is enabled in this cycle.
   * - 17
     - ``CLK_TABLE``
     - 1
     - The ``TABLE`` clock group is enabled in this cycle.
   * - 18
     - ``CLK_UPD``
     - 1
     - The ``UPD`` clock group is enabled in this cycle.
   * - 19
     - ``CLK_VP``
     - 1
     - The ``VP`` clock group is enabled in this cycle.
   * - 20
     - ``CLK_VPV``
     - work
     - The ``VPV`` clock group is enabled in this cycle.

``STATUS`` has no stored value. Each bit shows its condition in the capture cycle, and the Reset column gives the value in the first cycle after reset. In that cycle the sweeps keep ``TABLE``, ``UPD`` and ``VP`` enabled and the unstalled S1 keeps ``PIPE`` enabled. ``CLK_VPV`` ("work") is then set only when a rename request, a writeback or a commit lane is valid in that cycle. ``SBP_STATUS_SWEEP_MASK`` covers bits 4:0 and ``SBP_STATUS_CLK_MASK`` bits 20:16.

Each sweep clears one row of every macro of its tables per cycle and takes 256 cycles. The bimodal and tagged tables share one sweep, so ``BIM_SWEEP`` and ``TAGE_SWEEP`` always read the same. The sweep bits are high for the first 256 cycles after reset, and again for 256 cycles from the cycle after a ``CMD.SWEEP`` pulse. ``VP_SWEEP`` also starts after a value training was discarded because ``VP_EN`` was clear (see the value predictor chapter), because those entries would otherwise predict from a stale value. If the write that sets ``VP_EN`` completes in cycle *t*, the value sweep starts in cycle *t* + 1, or in cycle *t* + 2 when the discarded training is the queue head popped in cycle *t* + 1, and ``VP_SWEEP`` is set from the cycle after the start. While a bit is high, lookups of that table miss, even for blocks that read it before the sweep started, and its updates are discarded and counted.

CMD
~~~

Every field of ``CMD`` is WO and reads as zero.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Bit
     - Field
     - Action on writing 1
   * - 0
     - ``SWEEP``
     - ``sweep_req_o`` pulses for one cycle, the cycle after the write completes. The value predictor's sweep starts in the pulse cycle, so a block that looks up then matches nothing. Every table restarts its sweep from the first row in the cycle after the pulse.
   * - 1
     - ``CLEAR``
     - Every counter is loaded with zero at the end of the write cycle, and the 64-bit read latch is emptied.

Writing 0 to a bit does nothing. Both bits can be written in one transfer, and then the counters are cleared at the end of the write cycle and the sweep pulse follows in the next cycle. Two ``CMD`` writes complete at least two cycles apart, so the sweep pulses of two writes never touch.

Performance counters
--------------------

Each counter is 64 bits wide and adds the per-cycle increment of its event in every cycle out of reset. The counters wrap at 2\ :sup:`64`. A read of ``CYCLE`` whose capture cycle is cycle *k* after reset (the first cycle after reset being cycle 0) returns *k*, because it counts every cycle before the capture cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 12 24 58

   * - n
     - Low word
     - Name
     - Increment per cycle
   * - 0
     - 0x100
     - ``LOOKUP``
     - 1 when a block fires in S1 (``perf.lookup``).
   * - 1
     - 0x108
     - ``OVERRIDE``
     - 1 when S3 overrides the S1 prediction.
   * - 2
     - 0x110
     - ``REDIRECT_BACKEND``
     - 1 for an applied backend redirect, in the cycle after it was presented.
   * - 3
     - 0x118
     - ``REDIRECT_PREDECODE``
     - 1 for an applied predecode correction, in the cycle after it was presented.
   * - 4
     - 0x120
     - ``REDIRECT_IGNORED``
     - 1 for a backend redirect or predecode correction that is ignored (see :doc:`interface`), in the cycle after it was presented. A correction dropped because a backend redirect came in the same cycle is not counted.
   * - 5
     - 0x128
     - ``MISPREDICT_COND``
     - 1 when an applied backend redirect of a ``CFI_COND`` is a misprediction (see :doc:`interface`).
   * - 6
     - 0x130
     - ``MISPREDICT_IND``
     - 1 when an applied backend redirect of a ``CFI_IND`` or ``CFI_ICALL`` is a misprediction.
   * - 7
     - 0x138
     - ``MISPREDICT_RET``
     - 1 when an applied backend redirect of a ``CFI_RET`` is a misprediction.
   * - 8
     - 0x140
     - ``SRAM_RD_BTB``
     - Chip enables of BTB and far-target macros for lookups (0, 1 or 3).
   * - 9
     - 0x148
     - ``SRAM_RD_BIM``
     - Chip enables of bimodal macros for lookups (0 or 1).
   * - 10
     - 0x150
     - ``SRAM_RD_TAGE``
     - Chip enables of tagged TAGE macros for lookups (0 to 8).
   * - 11
     - 0x158
     - ``SRAM_RD_ITTAGE``
     - Chip enables of ITTAGE macros for lookups (0 or 3).
   * - 12
     - 0x160
     - ``SRAM_RD_VP``
     - Chip enables of value-table macros for lookups and for the training's row fetches (0 to 6, three macros a row).
   * - 13
     - 0x168
     - ``SRAM_RD_TOTAL``
     - Sum of the increments of counters 8 to 12, 28 and 29 in the same cycle.
   * - 14
     - 0x170
     - ``UPDATE_DROP``
     - 1 when a retire record is dropped because the update queue is full.
   * - 15
     - 0x178
     - ``UPDATE_DISCARD``
     - 1 when the work of a retire record for some table is discarded because that table is disabled or sweeping, and the record is not dropped.
   * - 16
     - 0x180
     - ``TRAIN_DROP``
     - 1 in every cycle in which the value predictor has an uncounted loss. A loss is a training or confidence reset that the full training queue drops, or a committed load offered to the queue while the value tables sweep. Losses wait in a backlog of up to 255, so the count can trail them, and a loss that finds the backlog full is not counted. Operations that the queue holds when a sweep starts are emptied without a count.
   * - 17
     - 0x188
     - ``VP_USED``
     - Rename answers with ``hit`` set (0 to 2), in the cycle of the answer.
   * - 18
     - 0x190
     - ``VP_CORRECT``
     - Writebacks that matched their predicted value (0 to 3), one cycle after the writebacks. A writeback whose load is squashed by a redirect presented on the backend or predecode port in the same cycle is not counted, because the squash wins.
   * - 19
     - 0x198
     - ``VP_FLUSH``
     - 1 when a value flush request is raised.
   * - 20
     - 0x1A0
     - ``COMMITTED``
     - Committed instructions (``commit_count_i``, 0 to 8).
   * - 21
     - 0x1A8
     - ``IDLE``
     - 1 in every cycle in which fetch stalls, as ``STATUS.IDLE`` shows it.
   * - 22
     - 0x1B0
     - ``CYCLE``
     - 1 in every cycle.
   * - 23
     - 0x1B8
     - ``GATED_PIPE``
     - 1 when the ``PIPE`` clock group is not enabled.
   * - 24
     - 0x1C0
     - ``GATED_TABLE``
     - 1 when the ``TABLE`` clock group is not enabled.
   * - 25
     - 0x1C8
     - ``GATED_UPD``
     - 1 when the ``UPD`` clock group is not enabled.
   * - 26
     - 0x1D0
     - ``GATED_VP``
     - 1 when the ``VP`` clock group is not enabled.
   * - 27
     - 0x1D8
     - ``GATED_VPV``
     - 1 when the ``VPV`` clock group is not enabled.
   * - 28
     - 0x1E0
     - ``SRAM_RD_UPDATE``
     - Read enables of BTB, bimodal, TAGE and ITTAGE macros granted to the update engine (0 to 23). The update engine only writes the far-target table.
   * - 29
     - 0x1E8
     - ``SRAM_RD_FTQ``
     - Read enables of the FTQ's metadata register-file macros (0 or 5).

Counters 0 to 12 and 14 to 20 take their increment from the ``perf_i`` bundle, each from the unit that owns the event and ``COMMITTED`` from ``commit_count_i``. ``sbp_pwr`` forms counter 13 itself as the sum above. Counter 21 follows the fetch stall, counters 23 to 27 follow the clock enables that ``STATUS[20:16]`` shows, and counters 28 and 29 come from the update engine and the FTQ. The unit documents give the exact cycle of each event. Together, counters 8 to 12, 28 and 29 count every read enable of every SRAM and register-file macro of the design. The power chapter gives the rule and the cycle for each of them. The sweeps only write, so they add no read.

Reading 64-bit values
~~~~~~~~~~~~~~~~~~~~~

A read of a low word also copies the high word of the same counter, sampled at the same instant, into a single latch shared by all counters. A read of a high word returns the latch when the latest low-word read was of the same counter and the latch has not been emptied since, and the live high word otherwise. A high-word read does not empty the latch. To read a consistent 64-bit value, you read the low word first and then the high word of the same counter, with no counter write or ``CMD.CLEAR`` between them. A read of the high word first gives no such guarantee.

The latch is emptied by reset, by ``CMD.CLEAR`` and by every completed write to a counter word, whichever counter it names and whatever its strobes. A read that answers with ``pslverr`` and a write to ``CTRL`` or ``CMD`` without ``CLEAR`` leave it as it is.

Writing counters
~~~~~~~~~~~~~~~~

A write loads the selected bytes of the addressed word and keeps the other bytes and the other word. The events of the write cycle are then added to the whole 64-bit value, so an event is never lost. For example, writing zero to the low word of ``COMMITTED`` in a cycle in which two instructions commit leaves that word at 2. An event added to a low word that was written near 2\ :sup:`32` carries into the high word, and a carry of the low word in the cycle of a high-word write is added to the written high word. ``CMD.CLEAR`` behaves in the same way for every counter.

A 64-bit counter is written in two transfers, and the counter keeps counting between them, so a carry out of the low word between the two writes can leave the high word one off. To preset a counter, you write the low word with zero, then the high word, then the low word. This lets you preset a counter near a wrap to test the carry into the high word.

Requests that meet
------------------

The table gives the outcome of every meeting on one register, and the test that checks it. The tests are named as ``make list-tests`` prints them.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - In one cycle
     - Outcome
     - Checked by
   * - A low-word read captured in a cycle in which the counter counts
     - The read returns the value up to the cycle before, and the event shows in the next read.
     - ``unit_pwr``, and ``CYCLE`` in the counter check of every top-level run without resets
   * - A low-word read captured in a cycle in which the low word carries into the high word
     - The latch takes the high word of the same instant as the low word, so the pair is consistent.
     - ``unit_pwr`` (every counter preset near the carry, halves read 40 cycles apart with events running)
   * - Write to a counter and an event of that counter
     - The written bytes are loaded and the event is added to the 64-bit value.
     - ``unit_pwr``. No top-level test writes a counter.
   * - ``CMD.CLEAR`` and events
     - Every counter is loaded with zero and the events of the cycle are added.
     - ``unit_pwr`` (random traffic)
   * - ``CMD`` with ``SWEEP`` and ``CLEAR`` in one write
     - The counters are cleared at the end of the write cycle and the sweep pulse follows in the next cycle.
     - ``unit_pwr`` (random traffic)
   * - Low-word read of a counter, then a write to any counter or ``CMD.CLEAR``, then the high-word read
     - The write empties the latch, so the high-word read returns the live value.
     - No directed check. The ``unit_pwr`` model follows the rule in every cycle, and its random traffic can reach the sequence, but how often it does is not reported.
   * - Write with ``pstrb`` all zero to ``CTRL``, ``CMD`` or a counter
     - Completes without error. No register value changes. A write to a counter word empties the latch, and a write to ``CTRL`` or ``CMD`` leaves it.
     - ``unit_pwr`` (``CTRL`` and ``CMD`` directed, counters in random traffic only), ``top_random_1`` to ``top_random_4`` (``CMD``)
   * - Access to an unmapped address, or a write to a read-only register
     - ``pslverr`` is set, nothing changes and a read returns zero.
     - ``unit_pwr``, ``top_apb``, ``top_random_1`` to ``top_random_4``
   * - Write to ``CTRL`` while blocks are in flight
     - Lookups in S1 use the new value from the next cycle. Blocks past S1 keep the read enables they were given, and a return in S3 uses ``RAS_EN`` as it stands. Records that reach the update engine from the next cycle are judged by the new enables.
     - ``top_value_pause``, and the lockstep comparison of every top-level test, each of which writes ``CTRL`` at its start
   * - Write to ``CTRL`` that sets ``VP_EN`` after a training was discarded while it was clear
     - The value tables start a sweep one or two cycles later (see `STATUS`_), also when every clock group was stopped: the discarded trainings alone ask for the value predictor's clock.
     - ``top_value_pause``, ``top_value_idle_resweep`` (with fetch held and ``CLK_VP`` read clear before the write), ``unit_vp`` (``pause`` scenario)
   * - ``CMD.SWEEP`` pulse and the start of the value tables' own sweep
     - They never fall in one cycle. The own sweep starts one or two cycles after the ``CTRL`` write that sets ``VP_EN`` completes. A ``CMD`` write completes at least two cycles before or after that write, and its pulse follows one cycle later, so the pulse comes at least two cycles before the own sweep starts or at least one cycle after it.
     - Needs no test, because the spacing of APB transfers rules it out
   * - ``CMD.SWEEP`` while a sweep is in progress
     - Every table restarts its sweep from the first row. ``STATUS`` stays busy until the restarted sweep ends.
     - ``unit_btb`` (BTB only). No test restarts the other tables or reads ``STATUS`` through a restart.
   * - ``CMD.SWEEP`` with lookups or updates in flight
     - In the pulse cycle the branch tables still answer and take updates, and a value lookup matches nothing. From the cycle after the pulse until its sweep ends, every lookup of a table misses and its updates are discarded and counted.
     - ``top_sweep``, ``unit_btb`` and ``unit_tage`` (sweep request under traffic)
   * - Access while a sweep runs
     - The sweep does not hold the APB port. Every register can be read and written, ``STATUS`` shows the sweep bits and the counters keep counting.
     - ``top_sweep``, ``top_value_pause``
   * - Reset during a transfer
     - A transfer cut by reset has not taken effect. If the master holds the access phase through reset, the transfer completes with one wait state after reset and then takes effect. ``pready`` stays low in reset.
     - ``unit_pwr``, ``top_reset`` and ``top_random_1`` to ``top_random_4`` (``pready`` low with ``psel`` toggling in reset)
   * - Access in the first cycle after reset
     - A setup phase in that cycle completes without a wait state. An access phase without a setup phase completes with one wait state.
     - ``unit_pwr``, ``top_reset`` and ``top_random_1`` to ``top_random_4`` (``ID`` read)

Clock gating
------------

``sbp_pwr`` forms one clock enable per unit group (``PIPE``, ``TABLE``, ``UPD``, ``VP``, ``VPV``), and each group's instances take their clock through their own ``sbp_clock_gate``. The power chapter gives the members of each group and the work that enables it. ``STATUS[20:16]`` shows the enables of the capture cycle, and ``GATED_PIPE`` to ``GATED_VPV`` count the cycles in which each was low. Setting ``CTRL.CLK_FORCE`` enables every group from the cycle after the write completes. Clock gating changes no prediction, update or counter other than ``STATUS[20:16]`` and counters 23 to 27.

Each counter also has its own clock gate, enabled only in a cycle in which the counter has a non-zero pending increment (the events of the cycle before, which are added one cycle late), is written, or is cleared. A read always returns the counter plus its pending increment, so the delay is not visible. The presence filter has one clock gate per tagged table, enabled in the cycles that write it. Every group gate, counter gate and filter gate is enabled while the synchronized reset is asserted, so every gated flop is cleared by a clocked reset as well. The counters are held at 0 in reset, so this changes no counter. The configuration, status and APB flops of ``sbp_pwr`` are not gated, so the registers answer whatever the groups do.

The clock-gate wrapper contains the only latch in the design. It latches the enable while the clock is low.

Reset
-----

``sbp_pwr`` is reset by the synchronized block reset. Every register returns to the value in the register map, the counters are cleared, the 64-bit read latch is emptied and ``sweep_req_o`` is low. The tables start their sweep by themselves after reset, so you do not need to write ``CMD.SWEEP`` at start-up.

Verification
------------

``make test-unit_pwr`` first compares 63 constants of ``sw/sbp_regs.h`` with ``sbp_pwr_pkg`` (offsets, field bits, reset and identification values, every counter index, and ``SBP_STATUS_SWEEP_MASK`` and ``SBP_STATUS_CLK_MASK`` against the ``STATUS`` fields they cover). The register testbench then runs seeds 1 to 3 and compares ``pready``, ``pslverr``, ``prdata``, ``cfg_o``, ``sweep_req_o`` and the clock enables with its own model in every cycle. Its directed steps read every register after reset (``CYCLE`` and four gated-cycle counters are read but not compared, because they count from reset), write every read-only register and eleven unmapped addresses, write ``CTRL``, ``CMD`` and both words of a counter with partial strobes, pulse ``CMD.SWEEP``, preset every counter near the carry into its high word and read it through the latch, and reset the block in the access phase of a write, which then completes with one wait state. 4,000 random transfers with random events follow on each seed. The same target then runs the testbench of the presence filter on seeds 1 to 3.

``make test-top_apb`` reads ``ID`` and the ``CTRL`` reset value, writes ``CTRL`` and reads it back, writes one byte of ``CTRL`` with ``pstrb`` 0x2, reads 0xFFC and writes ``ID`` (both must answer ``pslverr``), nine accesses in all, and its run in lockstep compares every APB answer with the reference model. The random top-level tests add random accesses (see the harness in :doc:`verification`).

No test wraps a counter at 2\ :sup:`64`, and no top-level test writes a counter with ``pstrb`` all zero.
