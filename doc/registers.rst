Registers
=========

You configure Starboard-BPU and read its counters through the APB4 slave of ``sbp_pwr``. Every register is 32 bits wide and word aligned in a 4 KiB space (``paddr[11:0]``). Address bits 1 and 0 are ignored, so a byte address inside a word selects the whole word. ``pprot`` is ignored. The C header ``sw/sbp_regs.h`` gives the same offsets and fields.

APB transfers
-------------

``sbp_pwr`` decodes the address and captures the read data and the error response at the end of the first cycle of a transfer, which is normally the setup phase. The access phase that follows then completes with ``pready`` high in its first cycle, so a transfer that starts with a setup phase takes no wait state. If an access phase arrives without a setup phase seen by ``sbp_pwr`` (the setup phase fell into reset), the capture is made in that cycle and ``pready`` rises one cycle later. No transfer takes more than one wait state. ``pready`` is low throughout reset.

A read returns the register as it was at the end of the capture cycle. A counter value therefore contains every event up to the cycle before the capture cycle. A write takes effect at the end of the cycle in which ``pready`` is high, and the new value is visible to a transfer that starts in the next cycle.

``pslverr`` is asserted together with ``pready`` in these cases, and the transfer then changes nothing:

* any access to an address that is not in the register map,
* a write to a read-only register (``ID``, ``VERSION``, ``STATUS``), whatever the strobes.

A read that fails returns zero. ``pstrb`` selects the bytes that a write changes. A write with ``pstrb`` all zero to a writable register completes without error and changes nothing. A bit of ``CMD`` acts only when the strobe of its byte is set. ``prdata`` is defined only in the cycle in which ``pready`` is high, and it is zero for a write.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x5342_5055
     - Block identifier (ASCII "SBPU").
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - Major version in bits 31:16 (1), minor version in bits 15:0 (0).
   * - 0x010
     - ``CTRL``
     - RW
     - 0x0000_013F
     - Component enables, the read gating enable and the clock force.
   * - 0x014
     - ``STATUS``
     - RO
     - see `STATUS`_
     - Sweep progress per table class, the idle state and the clock enables.
   * - 0x018
     - ``CMD``
     - WO
     - 0x0000_0000
     - Commands. Reads return zero without error.
   * - 0x100 to 0x1EC
     - ``COUNTER_LO/HI[n]``
     - RW
     - 0
     - Performance counter *n* (0 to 29), low word at 0x100 + 8n, high word at 0x104 + 8n.

Every other offset is unmapped and answers with ``pslverr``. Reserved bits of mapped registers read as zero and ignore writes. Every field below is one bit wide. A register marked RO answers a write with ``pslverr``, a WO register acts on writes and reads as zero, and an RW register can be read back as written.

CTRL
~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bit
     - Field
     - Reset
     - Effect when set
   * - 0
     - ``UBTB_EN``
     - 1
     - The micro-BTB answers in S1. When clear, S1 predicts the next line.
   * - 1
     - ``BTB_EN``
     - 1
     - The BTB and the far-target table are read and can hit. When clear, the bimodal and tagged tables are not read either.
   * - 2
     - ``TAGE_EN``
     - 1
     - The tagged tables are read and predict. The bimodal base is not covered by this bit. It is read whenever ``BTB_EN`` is set, and it predicts alone when ``TAGE_EN`` is clear.
   * - 3
     - ``ITTAGE_EN``
     - 1
     - The indirect-target tables are read and predict.
   * - 4
     - ``RAS_EN``
     - 1
     - Returns are predicted from the return stack.
   * - 5
     - ``VP_EN``
     - 1
     - The value tables are read and predictions are released.
   * - 8
     - ``GATE_EN``
     - 1
     - SRAM chip enables are gated by kind hints and the presence filter of the tagged tables (see the power chapter). When clear, every enabled table is read for every block that fires in S1.
   * - 9
     - ``CLK_FORCE``
     - 0
     - Every clock group is enabled in every cycle. When clear, each group is clocked only while it has work (see the power chapter).

``cfg_o`` is the register itself, so a write applies to lookups in S1 from the cycle after the write completes. Blocks already past S1 keep what they read. Clearing an enable also discards that component's updates from the next cycle. To measure the effect of gating, you clear ``GATE_EN`` for one run and set it for the other, and compare ``SRAM_RD_TOTAL`` per 1,000 ``COMMITTED`` instructions. ``CLK_FORCE`` is independent of ``GATE_EN``.

STATUS
~~~~~~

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

``STATUS`` has no stored value. Each bit shows its condition in the capture cycle, and the Reset column gives the value in the first cycle after reset. In that cycle the sweeps keep ``TABLE``, ``UPD`` and ``VP`` enabled and the unstalled S1 keeps ``PIPE`` enabled. ``CLK_VPV`` ("work") is then set only when a rename request, a writeback or a commit lane is valid in that cycle.

Each sweep clears one row of every macro of its tables per cycle and takes 256 cycles. The sweep bits are high for the first 256 cycles after reset, and again for 256 cycles from the cycle after a ``CMD.SWEEP`` pulse. ``VP_SWEEP`` also rises in the cycle after the first cycle with ``CTRL.VP_EN`` set that follows a training discarded because ``VP_EN`` was clear, because those entries would otherwise predict from a stale value (see the value predictor chapter). While a bit is high, lookups of that table miss, even for blocks that read it before the sweep started, and its updates are discarded and counted.

CMD
~~~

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
     - Every counter is loaded with zero at the end of the write cycle.

Writing 0 to a bit does nothing. Both bits can be written in one transfer.

Performance counters
--------------------

Each counter is 64 bits wide and adds the per-cycle increment of its event in every cycle out of reset. The counters wrap at 2\ :sup:`64`.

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
     - Sum of counters 8 to 12, 28 and 29 in the same cycle.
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
     - 1 in every cycle in which the value predictor has an uncounted loss. A loss is a training or confidence reset that the full training queue drops, or a committed load offered to the queue while the value tables sweep. Losses wait in a backlog of up to 255, so the count can trail them, and a loss that finds the backlog full is not counted.
   * - 17
     - 0x188
     - ``VP_USED``
     - Rename lanes that received a value prediction (0 to 2).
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

The increment of counters 0 to 19 comes from the unit that owns the event, through the ``perf_i`` bundle, and that of counters 28 and 29 from the update engine and the FTQ. The unit documents give the exact cycle of each event. Counters 23 to 27 follow the clock enables that ``STATUS[20:16]`` shows. Together, counters 8 to 12, 28 and 29 count every read enable of every SRAM and register-file macro of the design. The power chapter gives the rule and the cycle for each of them. The sweeps only write, so they add no read.

Reading 64-bit values
~~~~~~~~~~~~~~~~~~~~~

A read of a low word also copies the high word of the same counter, sampled at the same instant, into a shared latch. A read of a high word returns the latch when the latest low-word read was of the same counter, and the live high word otherwise. To read a consistent 64-bit value, you read the low word first and then the high word of the same counter. A write to any counter, or ``CMD.CLEAR``, empties the latch, so a high-word read after it returns the live value.

Writing counters
~~~~~~~~~~~~~~~~

A write loads the selected bytes of the addressed word and leaves the other word unchanged. The events of the write cycle are added to the loaded value, so an event is never lost. For example, writing zero to the low word of ``COMMITTED`` in a cycle in which two instructions commit leaves that word at 2. ``CMD.CLEAR`` behaves in the same way for every counter. You can preset a counter near a wrap to test the carry into the high word.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - In one cycle
     - Outcome
   * - Write to ``CTRL`` while blocks are in flight
     - Lookups in S1 use the new value from the next cycle. Blocks past S1 keep what they read.
   * - Write to a counter and an event of that counter
     - The written bytes are loaded and the event is added.
   * - ``CMD.CLEAR`` and events
     - Every counter is loaded with zero and the events of the cycle are added.
   * - ``CMD.SWEEP`` while a sweep is in progress
     - Every table restarts its sweep from the first row. ``STATUS`` stays busy until the restarted sweep ends.
   * - ``CMD.SWEEP`` with lookups or updates in flight
     - In the pulse cycle the branch tables still answer and take updates, and a value lookup matches nothing. From the cycle after the pulse until its sweep ends, every lookup of a table misses and its updates are discarded and counted.
   * - Low-word read of a counter, then a write to any counter or ``CMD.CLEAR``, then the high-word read
     - The write empties the latch, so the high-word read returns the live value.
   * - Write with ``pstrb`` all zero to a writable register
     - The transfer completes without error and changes nothing, not even the latch.
   * - Write to ``CTRL`` that sets ``VP_EN`` after trainings were discarded while it was clear
     - The value tables start a sweep (see `STATUS`_).
   * - Access to an unmapped address, or a write to a read-only register
     - ``pslverr`` is set, nothing changes and a read returns zero.
   * - Reset during a transfer
     - The transfer is lost. A write in its access phase has no effect. If the master holds the access phase through reset, it completes with one wait state after reset and then takes effect.
   * - Access in the first cycle after reset
     - A setup phase in that cycle completes without a wait state. An access phase without a setup phase completes with one wait state.

Clock gating
------------

``sbp_pwr`` forms one clock enable per unit group (``PIPE``, ``TABLE``, ``UPD``, ``VP``, ``VPV``), and each group's instances take their clock through their own ``sbp_clock_gate``. The power chapter gives the members of each group and the work that enables it. ``STATUS[20:16]`` shows the enables of the capture cycle, and ``GATED_PIPE`` to ``GATED_VPV`` count the cycles in which each was low. Setting ``CTRL.CLK_FORCE`` enables every group from the cycle after the write completes. Clock gating never changes a prediction, an update or a counter other than ``STATUS[20:16]`` and counters 23 to 27.

Each counter also has its own clock gate, enabled only in a cycle in which the counter has a non-zero pending increment (the events of the cycle before, which are added one cycle late), is written, or is cleared. A read always returns the counter plus its pending increment, so the delay is not visible. The presence filter has one clock gate per tagged table, enabled in the cycles that write it. Every group gate, counter gate and filter gate is enabled while the synchronized reset is asserted, so every gated flop is cleared by a clocked reset as well. The counters are held at 0 in reset, so this changes no counter. The configuration, status and APB flops of ``sbp_pwr`` are not gated.

The clock-gate wrapper contains the only latch in the design. It latches the enable while the clock is low.

Reset
-----

``sbp_pwr`` is reset by the synchronized block reset. Every register returns to the value in the register map, the counters are cleared, the 64-bit read latch is emptied and ``sweep_req_o`` is low. The tables start their sweep by themselves after reset, so you do not need to write ``CMD.SWEEP`` at start-up.
