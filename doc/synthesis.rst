Synthesis and layout
====================

Starboard-BPU is synthesized for the ASAP7 PDK with the stock OpenROAD flow and timed for one clock of 333 MHz (3,000 ps) at the slow corner (WC), with hold checked at the fast corner (BC). Every table over 4 Kbit is an ASAP7 fakeram or fakeregfile macro, which the RAM wrappers in ``rtl/prim`` select when ``SBP_ASAP7_MACROS`` is defined, and all other logic is mapped to the RVT standard cells. Three flows share the sources and the settings. ``make synth`` synthesizes the whole design, and ``make synth-<unit>`` one unit, and both time the result up to the floorplan, so its figures include no placement or wire delay. ``make pnr`` places and routes one unit at a time. ``make netlist-test`` simulates the whole-design netlist of ``make synth``. None of them is part of CI.

Running the flows
-----------------

You need the OpenROAD flow scripts with ``FLOW_HOME`` pointing at their ``flow`` directory, Yosys with the ``read_slang`` frontend, and OpenROAD. The netlist targets also need Verilator 5.052 and Icarus Verilog. Run the targets from the repository root.

.. csv-table::
   :header-rows: 1
   :widths: 25 75

   Target, Work
   ``make synth``, "Synthesizes ``sbp_top`` with one module kept per unit, and times it as synthesized and after the floorplan repair"
   ``make synth-<unit>``, "Synthesizes one unit as its own top with the same settings and constraints (``pipe``, ``ubtb``, ``hist``, ``ras``, ``ftq``, ``btb``, ``tage``, ``ittage``, ``upd``, ``vp``, ``vpv``, ``pwr``, ``pwr_filter``)"
   ``make pnr-<unit>``, "Lays out one unit from synthesis to the routed design and prints its summary line (the same units)"
   ``make pnr``, "Lays out every unit, one after another, and then prints one line per run"
   ``make pnr-summary``, "Prints one line for every run in the layout work directory, without running the flow, and fails when the directory holds no run"
   ``make netlist-harness``, "Runs one top-level test on the netlist of ``make synth`` in the Verilator harness, in lockstep with the reference model"
   ``make netlist-reset-x``, "Simulates the same netlist in Icarus Verilog from an unknown state through reset"
   ``make netlist-test``, "Both netlist targets"
   ``make netlist-<unit>``, "Runs one top-level test in lockstep on the RTL top with the unit's netlist of ``make synth-<unit>`` in place of its RTL (the units of ``make synth-<unit>``, and ``vp_trainq``, ``vp_pattern``, ``vp_record`` and ``vp_store``)"
   ``make netlist-units``, "Runs ``make netlist-<unit>`` for every unit, one after another"

The scripts ``syn/orfs/run.sh`` and ``syn/pnr/run.sh`` read the sources from the file list each time they run, start from an empty work directory, print each step as it starts and ends, and keep the log of each step as ``<work>/<top>/<step>.log``. They set ``TMPDIR`` to ``/tmp``, and ``TERM`` to ``xterm`` when it is unset or ``dumb``, because ABC can hang under a dumb terminal with a long temporary path. They also clear the caller's make flags, so the flow sees only its own settings. You can change their inputs with these variables.

.. csv-table::
   :header-rows: 1
   :widths: 22 18 60

   Variable, Default, Meaning
   ``SYNTH_FILELIST``, ``rtl/sbp.f``, "File list to synthesize, for example a copy of another commit's sources"
   ``SYNTH_TIME_LIMIT``, 10800, "Limit of each synthesis step in seconds. A step that reaches it fails the target."
   ``SYNTH_WORK``, ``build/synth``, "Work directory, with one subdirectory per top"
   ``SYNTH_CORES``, ``nproc``, "Cores the flow may use, at most 4"
   ``PNR_FILELIST``, ``rtl/sbp.f``, "File list to lay out"
   ``PNR_TIME_LIMIT``, 7200, "Limit of each layout step in seconds"
   ``PNR_WORK``, ``build/pnr``, "Work directory, with one subdirectory per top"
   ``PNR_CORES``, 4, "Cores the flow may use, at most 4"
   ``PNR_PARAMS_<unit>``, "As set in ``syn/synth.mk`` for ``ftq``, ``ubtb``, ``hist``, ``vpv``, ``upd`` and ``pwr_filter``, else empty", "Parameters of the top as names and values, for a layout at reduced size. ``PNR_PARAMS_<module>`` of a top module, where set (the value predictor's submodules), is used instead of the unit's list. ``make pnr-<unit>`` passes them to ``syn/pnr/run.sh`` as ``PNR_PARAMS``, so a ``PNR_PARAMS`` of your own is used only when you call the script directly."
   ``NETLIST``, see `Netlist simulation`_, "Netlist to simulate"
   ``NETLIST_TEST``, ``top_zero_bubble``, "Test that ``netlist-harness`` runs"
   ``NETLIST_INSTS``, 30000, "Instructions of each program that ``netlist-harness`` runs"
   ``NETLIST_VFLAGS``, empty, "Extra Verilator options of the ``netlist-harness`` and ``netlist-<unit>`` builds (for example ``-fno-inline``)"
   ``NETLIST_UNIT_TEST``, ``top_random_1``, "Test that ``netlist-<unit>`` runs"
   ``SYNTH_STOP_AFTER``, empty, "``yosys`` stops ``syn/orfs/run.sh`` after the Yosys step, for a netlist that is only simulated"

Allow for long runs. The Yosys step of the whole design took 3,803 s on commit ``c53638f`` and 5,123 s on ``191c7ef``, and the floorplan repair of ``c53638f`` took 6,431 s, so the default limit of a step is three hours. ABC maps the kept modules one after another on one core, so the Yosys step takes the sum of their times. A unit layout of 30,000 cells takes about an hour to route, and one of 60,000 cells needs about 18 GB, so you should run one layout at a time.

Synthesis flow
--------------

``make synth`` and ``make synth-<unit>`` run these steps of ``syn/orfs/run.sh``.

.. csv-table::
   :header-rows: 1
   :widths: 20 80

   Step, Work
   ``yosys``, "The flow's synthesis, which also stops on any inferred memory over 4,096 bits"
   ``flop_arrays``, "Lists every register variable and inferred memory of the elaborated design with its size in ``flop_arrays.txt``"
   ``timing_synth``, "Times the netlist as Yosys wrote it"
   ``floorplan``, "The flow's ``2_1_floorplan`` step, which repairs setup by resizing cells, swapping pins and removing buffers"
   ``timing_floorplan``, "Times the repaired netlist"

Each timing step writes ``sbp_timing_1_synth.rpt`` or ``sbp_timing_2_1_floorplan.rpt`` in the flow's report directory, with the worst setup and hold slack, the 40 worst setup endpoints and the worst path of each path class (see `Path classes`_). ``syn/orfs/summary.py`` then reads the report, the flow's cell statistics and ``flop_arrays.txt`` and writes ``summary_1_synth.txt`` or ``summary_2_1_floorplan.txt`` in the work directory. The summary lists the cells, area and sequential area of every module and of every unit below the top, the flop arrays over the limit, the register and macro counts, the slacks, and one line per class with its slack, cell count, start, end and the units it crosses. The target fails when a step fails or times out, or when a report, a cell statistic or a class is missing. After the floorplan step it also fails when a flop array is over 4,096 bits or when the worst setup slack is negative.

Settings
~~~~~~~~

``syn/orfs/config.mk`` holds the flow settings, and ``syn/orfs/constraint.sdc`` the constraints. Both serve the whole design and every unit.

.. csv-table::
   :header-rows: 1
   :widths: 35 65

   Setting, Value
   ``SYNTH_HDL_FRONTEND``, ``slang``
   ``SYNTH_ARGS``, "``-noabc``, so the flow maps with ABC once, after its own generic synthesis"
   ``ABC_AREA``, "1, the flow's area script (see `Mapping script`_)"
   ``SYNTH_HIERARCHICAL``, "1, so every unit above the platform's size threshold stays a module and is reported on its own"
   ``VERILOG_DEFINES``, ``-D SBP_ASAP7_MACROS``
   "``CORNER``, ``CORNERS``", "``WC``, and ``WC BC``"
   "``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``", "The seven macros of the wrappers: ``fakeram7_256x256``, ``fakeram_256x128``, ``fakeram_256x64``, ``fakeram7_256x32``, ``fakeram7_128x64``, ``fakeregfile_64x64``, ``fakeregfile_128x64``"
   ``ADDER_MAP_FILE``, "Empty, so adders go to the generic mapping"
   ``GDS_ALLOW_EMPTY``, ``fake.*``
   "``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``", "30 %, 1, 2 um"
   ``MACRO_PLACE_HALO``, "2 um by 2 um"

The fakeram macros have no write mask, and the fakeregfile macros have separate read and write clocks. The wrappers tie the register-file mask to all ones and both of its clocks to ``clk_i``.

Mapping script
~~~~~~~~~~~~~~

The flow's speed script repeats its structural synthesis and mapping five times on every module, and on this design it fails in two ways. ABC stops on an internal assertion (``Gia_ManAppendAnd``) in the SOP balancing (``&if -g``) of the value record, and the five rounds do not fit the whole design into the step limit. The area script computes choices once, maps once and then sizes the gates. The table gives the ABC time of each script on the ABC input that Yosys wrote for each module (node count in brackets), mapped again by hand with ``yosys-abc`` on a busy machine. The record's and the tracker's inputs come from the two whole-design runs that did not finish (the record before its rewrite), and the store's from ``make synth-vp`` on commit ``d35da27``.

.. csv-table::
   :header-rows: 1
   :widths: 30 45 25

   Module, Speed script, Area script
   "``u_vp.u_record`` (38,160 nodes)", "Stops on the assertion after 134 s, in its second round", 176 s
   "``u_vp.u_store`` (59,551 nodes)", "1,742 s for the first two of five rounds (``&synch2`` 627 s and 461 s), not run to the end", "1,484 s"
   "``u_vpv`` (65,871 nodes)", Not run, 530 s

Constraints and reset timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All figures are in picoseconds, the unit of the ASAP7 libraries.

.. csv-table::
   :header-rows: 1
   :widths: 40 25 35

   Constraint, Value, Applies to
   Clock period, 3000, ``clk_i``
   "Input delay, maximum and minimum", "600, 100", "Every input except ``clk_i``"
   "Output delay, maximum and minimum", "600, 100", Every output
   Driving cell, ``BUFx2_ASAP7_75t_R``, "Every input except ``clk_i``"
   Load, 2 fF, Every output

The maximum delays give the surrounding core 20 % of the cycle on each side of a port, and the minimum delays assume that it holds its flops at least 100 ps after the edge. Clocks are ideal and nets have no parasitics before placement, so the synthesis hold figures only check the library hold times against the shortest logic.

The only exception is a false path to every asynchronous set and clear pin. Before placement the reset nets are unbuffered, so their recovery and removal checks would only measure the missing reset tree. The layout removes the exception once the tree is built (see `Layout flow`_). The synchronized reset must reach asynchronous pins only. Logic that needs reset as data takes the ``ready_o`` copy of ``sbp_reset_sync``, a separate flop that holds itself set. The copy's next state differs from the last stage's, because Yosys merges two flops with the same input, clock and reset, and a ``(* keep *)`` attribute does not stop the merge.

Path classes
~~~~~~~~~~~~

Besides the worst endpoints, ``syn/orfs/report_timing.tcl`` gives the worst setup path of each class below. The first class starts at the reset synchronizer (``u_reset_sync``). Every later class is timed with a false path through the synchronizer's outputs, so that a reset used as data cannot hide the other paths. A class without a start pattern starts at every input and every register or macro output. A class whose pattern matches no pin fails the summary, except the reset class in a unit synthesized alone, which has no synchronizer. The S1, redirect, S3 and value classes are reported for ``sbp_top`` only.

.. csv-table::
   :header-rows: 1
   :widths: 30 35 35

   Class, From, To
   ``reset_as_data``, ``u_reset_sync``, Every endpoint
   ``without_reset_sync``, Every start, "Every endpoint (the 40 worst, then the worst path)"
   "``s1_loop_pc``, ``s1_loop_ubtb``", "S1 PC (``u_pipe/s1_pc_q``), every ``u_ubtb`` start", S1 PC
   ``s1_fold_advance``, Every start, "Folded history (``u_hist/folds_*``)"
   "``s1_index_hash``, ``s1_index_hash_folds``", "S1 PC, folded history", Macro inputs
   "``redirect_to_folds``, ``redirect_to_pc``", "Every ``u_ftq`` start", "Folded history, S1 PC"
   ``s3_override_pc``, "Pipeline S3 registers (``u_pipe/s3_q``)", S1 PC
   ``s3_tables_to_pc``, "Every ``u_tage`` start (pattern ``u_t*``)", S1 PC
   ``s3_to_ftq``, Pipeline S3 registers, "Every ``u_ftq`` endpoint"
   "``value_s3``, ``value_s4``, ``value_s5``", "Every start, value S4 registers, value S5 registers", "Value S4 registers, value S5 registers, every endpoint"
   ``unit_<instance>``, Every start, "Registers and macro inputs of one unit"

Macros and flop arrays
~~~~~~~~~~~~~~~~~~~~~~

The design contains 46 macros, and no table over 4 Kbit is left in flops.

.. csv-table::
   :header-rows: 1
   :widths: 16 40 10 34

   Unit, Macro, Count, Use
   ``sbp_btb``, ``fakeram7_256x256``, 4, BTB banks
   ``sbp_btb``, ``fakeram7_128x64``, 2, Far-target table banks
   ``sbp_tage``, ``fakeram7_256x32``, 4, Bimodal banks
   ``sbp_tage``, ``fakeram_256x64``, 16, "Tagged tables, two banks each"
   ``sbp_ittage``, "``fakeram7_128x64``, ``fakeram_256x64``", "2, 1", Tagged tables
   ``sbp_ftq``, ``fakeregfile_64x64``, 5, Retire-time metadata
   ``sbp_vp``, "``fakeram7_256x256``, ``fakeram_256x128``", "8, 4", Value store banks

Every register variable and every memory that Yosys infers must hold at most 4,096 bits. ``syn/orfs/flop_arrays.py`` counts the bits of each one in the elaborated design, folds the elements of an unpacked array into the array, and lists every array of 1,024 bits or more. An array whose flops Yosys named after an output port is listed under the port.

Layout flow
-----------

``make pnr-<unit>`` runs ``syn/pnr/run.sh`` for each top of the unit. The script records ``git describe --always --dirty`` in ``commit.txt`` and the parameters in ``params.txt``, and lays out a copy of the sources in ``<work>/<top>/src``, because the flow checks the sources again at every step and would start again from synthesis after an edit. It runs the flow's ``synth``, ``floorplan``, ``place``, ``cts``, ``route`` and ``finish`` steps, then ``report``, which loads the routed design with the extracted parasitics and propagated clocks and writes ``sbp_layout.rpt`` and ``sbp_layout_paths.rpt`` in the flow's report directory. A failed or timed-out step ends the run, and the run is still summarized.

``sbp_layout.rpt`` holds one figure a line, with slacks in picoseconds. ``sbp_layout_paths.rpt`` gives the worst setup and hold paths of each corner with the clock tree expanded, the worst recovery and removal paths of each corner and the slew and capacitance violators.

.. csv-table::
   :header-rows: 1
   :widths: 25 75

   Figure, Meaning
   ``cells``, "Standard cells, without fill, tap and end cells"
   ``macros``, Macros
   ``unrouted_nets``, Signal nets with two or more pins and no wire
   "``setup_wns_wc``, ``setup_wns_bc``, ``hold_wns_wc``, ``hold_wns_bc``", "Worst setup and hold slack at each corner"
   "``recovery_wns_wc``, ``recovery_wns_bc``, ``removal_wns_wc``, ``removal_wns_bc``", "Worst recovery and removal slack at each corner, at the asynchronous reset pins of the registers. A corner with no timed path to those pins writes no line."

``syn/pnr/config.mk`` includes ``syn/orfs/config.mk``, so the layout uses the same macros, corners, mapping script and floorplan size, and changes the following.

.. csv-table::
   :header-rows: 1
   :widths: 35 65

   Setting, Value
   ``SDC_FILE``, ``syn/pnr/constraint.sdc``
   ``PRE_CTS_TCL``, "``syn/pnr/tree_timing.tcl``, which removes the reset false path and moves the port delays to the virtual clock ``clk_core``"
   ``POST_CTS_TCL``, "``syn/pnr/clock_timing.tcl``, which propagates the clocks"
   "``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``", "20 ps and 50 ps, because the repairs work on estimated wires and the final figures come from the routed ones. Hold aims higher because the detailed route took 25.3 ps and 23.3 ps from output ports of ``sbp_ittage`` and ``sbp_vpv`` after a 20 ps repair, and the runs up to commit ``49ab6be`` used 20 ps."
   ``GLOBAL_ROUTE_ARGS``, "The flow's arguments with ``-allow_congestion``, so that the detailed router, whose violation count decides the run, clears the few overflowed edges that the global route of ``sbp_btb`` stopped on (28, beside its pins)"
   ``PLACE_DENSITY_LB_ADDON``, "0.10, to leave room for the repair buffers"
   ``PLACE_PINS_ARGS``, "``-min_distance 1 -min_distance_in_tracks``, because a unit alone has far more ports per cell than the whole design (the 1,888 pins of ``sbp_pipe`` did not fit its die at the default two tracks)"
   ``PRE_IO_PLACEMENT_TCL``, "``syn/pnr/clock_pin.tcl``, which places ``clk_i`` in the middle of the bottom edge and keeps every other pin eight tracks away from it, because CTS routes the clock with wider wires and a pin one track away broke the M5 spacing rule in ``make pnr-ittage``"
   "``CORE_UTILIZATION``, ``DIE_AREA``, ``CORE_AREA``, ``MACRO_PLACEMENT_TCL``, ``IO_PLACER_H``", "For ``sbp_btb`` only, a die sized from its macros, the macro placement of ``syn/pnr/btb_macros.tcl`` and side pins on M4 and M6 (see `Floorplan of the BTB`_)"

``syn/pnr/constraint.sdc`` has the clock, driving cell, load and reset false path of the synthesis constraints. It gives every port the same budget, 600 ps maximum and 100 ps minimum, twice: against the ideal clock ``clk_i`` and against a virtual clock ``clk_core`` of the same period with a source latency of 270 ps. The flops of the surrounding core hang on the same clock tree as the unit's own, so once the tree exists they see its insertion delay too. Against the ideal clock, every input would need a tree's worth of hold buffers that a real neighbour does not impose, and this is what stopped ``make pnr-ittage`` in CTS (see `Layout figures`_).

One figure serves every unit, and the flow repairs hold at both corners against it. The first figure, 118 ps, was the clock latency at a table macro of ``sbp_ittage`` at BC. The CTS runs since then reached the flops and macros much later: ``sbp_btb`` reached its table macros 159 ps to 165 ps and a flop 271 ps after the clock pin at BC (232 ps and 378 ps at WC), and the CTS report of ``sbp_tage`` gives 410 ps at a table macro. Against 118 ps, ``make pnr-tage`` stopped in CTS on the buffer limit and ``make pnr-btb`` needed 3,032 hold buffers. The figure is now 270 ps, the insertion delay of that ``sbp_btb`` flop at BC. For a unit whose tree is faster than that, the BC hold slack of its input paths is optimistic by the difference, and its outputs need hold buffers instead. A figure that follows each corner would need the port delays referred to a pin of the tree, which the flow's constraints do not carry. The run of ``sbp_ittage`` on ``0d736ec`` used the earlier 118 ps, and the first run of ``sbp_pipe``, on ``c53638f``, was made before the ports were timed against ``clk_core`` at all. Its third run, on ``5dc6fb8``, is timed against the present figure.

Until CTS, every path of ``clk_core`` is false and the ports are timed against ``clk_i`` as in synthesis. Placement buffers the reset nets, so the reset false path is needed only up to placement as well. The flow writes the constraints out again after every step and reads that copy in the next, so a condition inside the SDC would be evaluated only once. The hook that runs before CTS therefore removes the reset exception, the ``clk_i`` port delays and the ``clk_core`` exceptions, so that CTS repairs hold, recovery and removal against the real trees, and the hook after CTS propagates the clocks. The changes are kept in the constraints that CTS writes, and every later step, the final report included, times the ports against ``clk_core`` and times recovery and removal with propagated clocks. The global router warns that it skips ``updated_clks.sdc`` because there are two clocks, and STA warns that the virtual clock cannot be propagated. Both warnings are expected.

Floorplan of the BTB
~~~~~~~~~~~~~~~~~~~~

Every other unit takes its die from ``CORE_UTILIZATION`` and its macro placement from the flow's macro placer. ``sbp_btb`` has four ``fakeram7_256x256`` bank tables (33.25 um by 84 um) and two ``fakeram7_128x64`` target tables (16.72 um by 21.6 um) beside about 10,000 cells and 7,160 ports. On a die sized by utilization the macro placer put a bank table 2 um from the left edge, and both runs of the unit failed in global routing among the port pins beside it (see `Layout figures`_). ``syn/pnr/config.mk`` therefore gives the BTB a die of its own, and ``syn/pnr/btb_macros.tcl`` places its macros before the macro placer runs, so that the placer finds nothing left to place.

.. csv-table::
   :header-rows: 1
   :widths: 25 75

   Item, Value
   Die, "128.5 um by 261 um, with the core 2 um inside it"
   Macros, "Two columns, each with two bank tables and a target table on top, stood back to back around a 12 um channel"
   Clearance, "25 um from every die edge to the nearest macro, and 10 um between stacked macros"
   Orientation, "The left column as drawn in the LEF (R0) and the right column mirrored (MY). Every signal pin of these macros is on one side edge, which then faces the nearest side of the die."
   Port pins, "M4 and M6 on the left and right edges, M5 on the top and bottom edges"

The port logic of each bank is placed between its column and the side of the die, and the pin placer puts the bank ports beside it, so most connected pins land on the left and right edges. The ports that no cell reads, most of them fields of ``fwd_i`` that the BTB does not use, fill the bottom edge. The script fails the floorplan when the unit has other macros than these six, when a column runs into the top clearance, or when the columns leave less than 10 um between them. If the RTL changes the number or size of the BTB's tables, the die and the script must be changed with it.

Pass criteria
~~~~~~~~~~~~~

A layout run passes when all of these hold on the routed design.

- Every signal net with two or more pins has a wire.
- The detailed router's last iteration reports no DRC violation, and ``5_route_drc.rpt`` lists the same count.
- The worst setup and hold slacks are not negative at WC and at BC.
- The worst recovery and removal slacks at the asynchronous reset pins are not negative at WC and at BC.

``syn/pnr/summary.py`` reads each run and prints one line with the unit (and its parameters), the cell count, the eight slacks, the DRC count, the unrouted nets and the result. A missing report, a missing figure or a line it cannot parse fails the run, so a run whose report was written before all eight slacks were reported fails until its report step is run again on its routed database. The runs before commit ``1fd6bc2`` were judged on setup at WC, hold at BC, recovery at WC and removal at BC alone, and `Layout figures`_ says which of them have the other four figures. Timing fixes for a failing unit go into its RTL. The clock period, the port budgets and the macro timing are requirements and are not eased to make a unit pass.

Unit by unit and at reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit of 60,000 cells already needs about 18 GB, so the whole design cannot be laid out in one piece on a 24 GB machine. Each unit is laid out as its own top instead, and the flow is kept to tops of up to about 40,000 cells. The cell counts below come from ``make synth`` on commit ``d59c67c`` (918,804 cells in all).

.. csv-table::
   :header-rows: 1
   :widths: 28 20 52

   Unit, Cells, Laid out as
   "``sbp_pipe``, ``sbp_btb``, ``sbp_tage``, ``sbp_ittage``, ``sbp_pwr``, ``sbp_ras``", "4,279 to 31,799", The whole unit
   ``sbp_vp``, "261,858", "Its four submodules (``PNR_TOPS_vp`` in ``syn/synth.mk``), each with its own parameters: the value store with 2 banks and 2 buffer slots instead of 4 and 8 (``Banks 2 WbbSlots 2``), the training queue with 8 entries instead of 16 (``Depth 8``), the pattern table with 128 entries instead of 256 (``Entries 128``) and the record at full size. Each copy keeps every port, lane, landing and arbitration case with the logic of a full-size entry, and its selects and searches cover fewer entries (see the value predictor chapter, section Sizes of a layout copy). The glue logic of ``sbp_vp`` itself is not laid out."
   ``sbp_pwr_filter``, "116,148", "Two tagged tables instead of eight (``Tables 2``). Each table keeps its 512 sets with the full write decode, sweep clear, set read and tag compare, and its index hash has the same form in every table, so the paths to the set flops and to ``present_o`` are the same logic. Only the fan-out of the lookup PC and the sweep request is a quarter of the full unit's. Three tables would come to about 43,300 cells."
   ``sbp_ftq``, "105,065", "The whole unit at a depth of 16 entries instead of 48 (``PNR_PARAMS_ftq``). The entries hold most of its cells, so this copy should come to about a third."
   ``sbp_ubtb``, "63,971", "All 64 entries with 256 hint windows instead of 1,024 (``PNR_PARAMS_ubtb``, ``HintWindows 256``). The 64-way compare, the one-hot select, the next-PC and the replacement are unchanged, and the hint read keeps its indexed select, tag compare and all-ones default, two select levels shorter."
   ``sbp_hist``, "61,273", "Seven folded tables over 512 history bits instead of eight over 1,024 (``Tables 7 GlobalBits 512``). Fourteen of the sixteen folds keep their update, leaving-bit reads and restore. The restore rotate and the buffer reads are one level shorter, and the longest history is 320 bits, one XOR level less."
   ``sbp_vpv``, "75,164", "16 entries instead of 64 (``Depth 16``). The per-entry squash, retire and rename compares and the two chained lowest-free searches are the same logic over fewer entries."
   ``sbp_upd``, "156,013", "A queue of 4 entries, 2 buffer rows per lane and lanes for the first 4 tagged tables (``QueueDepth 4 BufferRows 2 TageLanes 4``). Each lane keeps two rows, so the victim choice, the two-fill limit, the eviction and the request priority are all built. The BTB lane keeps the unit's worst path from the sweep flag through its flush and bank requests, the queue keeps its per-slot storage and next-slot search, and the install pulse keeps four lanes. The work of the tables without a lane is discarded and counted as a discard."

The reduced sizes were chosen from a generic Yosys synthesis of each unit alone (``synth -flatten``), scaled by the unit's ratio of ASAP7 cells to generic cells in the run of ``9239645``. The estimates are about 23,100 cells for ``sbp_ubtb``, 28,400 for ``sbp_hist`` and 21,300 for ``sbp_vpv``. The presence filter has 85,614 generic cells at full size and 21,391 with two tables. Scaled by its ratio in the run of ``d59c67c`` (116,148 ASAP7 cells, 1.36 per generic cell), the copy comes to about 29,000 cells. A filter of fewer than eight tables was checked once by hand, with Verilator's lint and slang's elaboration at one and two tables. Only ``make pnr-pwr_filter`` builds it, and no test simulates it. For the value predictor, the ASAP7 cells of each submodule in the run of ``d59c67c`` are scaled by its ratio of generic cells at reduced and full size, which gives about 36,000 cells for the store, 35,800 for the training queue and 35,300 for the pattern table. The update engine's copy has 35,930 generic cells (127,666 at full size), and ``TageLanes`` 4 is simulated by ``make test-unit_upd_depths`` but not proved. Of these copies the micro-BTB (32,232 ASAP7 cells), the history unit (32,114), the tracker (19,600), the FTQ (36,924), the update engine (59,185) and the presence filter (32,821), the training queue (34,652) and the pattern table (36,520) have been laid out, and the value store's has not. Fewer history tables alone do not reach the limit, because the history buffer's rotate and writes hold most of the cells, and 640 bits of history with 96 bits in flight need a buffer of 1,024 bits. The full-size timing of every unit is measured by ``make synth``.

The flow passes every parameter of ``PNR_PARAMS`` to the top, and the frontend ignores one that the top lacks without a warning. ``make pnr-<unit>`` therefore takes the list ``PNR_PARAMS_<module>`` of a top where it is set and ``PNR_PARAMS_<unit>`` otherwise. The value predictor needs this, because the record and the training queue both take a ``Depth``.

Netlist simulation
------------------

``make netlist-test`` simulates the whole-design netlist of ``make synth``. ``NETLIST`` defaults to ``1_synth.v`` or, where the flow writes none, ``1_2_yosys.v`` in ``build/synth/sbp_top/results/asap7/sbp_top/base``, and both targets fail when it does not exist. The netlist's top is renamed ``sbp_top_gates`` in ``build/netlist``.

``netlist-harness`` builds the netlist into the Verilator harness of the top-level tests, from the same C++ sources, and runs ``NETLIST_TEST`` in lockstep with the reference model with all of its checks, at most ``NETLIST_INSTS`` instructions of each program, and the random initial state and seed of the RTL tests. ``dv/netlist/sbp_top_shell.sv`` is a top named ``sbp_top`` with the RTL's ports that instantiates the netlist and shows the update record under its RTL names (``upd_valid``, ``upd_record``), taken from the input ports of the netlist's ``u_upd`` module. The instruction count leaves the throughput check of ``top_zero_bubble`` enough cycles after its measurement start (cycle 4,000). On the RTL harness with ``+max_insts``, 20,000 instructions measure 0.908 and fail the check, and 30,000 measure 0.972 and 0.975 in 16,950 cycles.

``netlist-reset-x`` runs ``dv/netlist/sbp_reset_x_tb.sv``, whose port declarations ``dv/netlist/ports.py`` writes from the netlist. Every flop and memory starts unknown. The testbench holds ``rst_ni`` low for 16 cycles, with every other input at zero except ``fetch_ready_i`` (one) and ``boot_addr_i``, and releases it. In the middle of each of the 1,000 cycles after reset it checks that seven control outputs are known: ``fetch_valid_o``, ``fetch_flush_valid_o``, ``vflush_valid_o``, the hit bit of each of the two rename lanes, and ``pready`` and ``pslverr`` of the APB response.

.. csv-table::
   :header-rows: 1
   :widths: 28 36 36

   Cells, Verilator, Icarus Verilog
   Combinational standard cells, "The platform's models (``AO``, ``INVBUF``, ``OA``, ``SIMPLE``)", The platform's models
   "Flops, latches and clock gates", ``dv/netlist/models/asap7_seq_cells.v``, "The platform's models (``SEQ``)"
   fakeram and fakeregfile macros, ``dv/netlist/models``, ``dv/netlist/models``

The platform's sequential cells are built from sequential UDP tables and the delayed signals of their timing checks, which Verilator does not simulate, so the harness uses models with the same ports and function, in which set wins over clear as in the platform's flop. Icarus Verilog reads the platform's cells without ``-gspecify`` and makes the delayed signals copies of the originals. The macro models behave as the behavioural RAM models in ``rtl/prim`` against which the design was verified. A fakeram reads a row when it is enabled and not writing, writes the whole row when it is enabled and writing, and holds its read data otherwise. A fakeregfile writes the masked bits and reads on its read enable. The platform's own macro models are not used, because its ``fakeram7_128x64`` is an empty black box, its fakeregfile models have the ports of a single-port RAM, and its other fakeram models make the read data unknown whenever the macro is disabled, read during a write, and store the OR of the new and the old row.

The seven macro files in ``dv/netlist/models`` each instantiate one of the two shared models (``sbp_fakeram_model``, ``sbp_fakeregfile_model``) with the macro's size. They were generated once by a shell loop that is not part of the project and are kept as source, so a new macro needs its file written by hand.

Unit netlists
~~~~~~~~~~~~~

``make netlist-<unit>`` simulates the netlist of one unit inside the RTL top, and every other unit stays RTL. It takes the Yosys netlist (``1_synth.v``, or ``1_2_yosys.v`` where the flow writes none) from ``build/synth/sbp_<unit>``, so you must run ``make synth-<unit>`` first. The netlist is at the unit's default parameters, which are the ones ``sbp_top`` uses. The target builds the Verilator harness of the top-level tests in ``build/netlist/<unit>`` from the same C++ sources. It then runs ``NETLIST_UNIT_TEST`` (``top_random_1`` by default) in lockstep with the reference model over its whole length, with all of its checks and cover points and with the random initial state and seed of the RTL test. It prints the cell count, the build time and peak memory, and the run time. It fails when the build, the shell check or the test fails. ``make netlist-units`` runs every unit in turn and lists the ones that failed.

The value predictor is simulated as its four submodules (``vp_trainq``, ``vp_pattern``, ``vp_record`` and ``vp_store``), each inside the RTL ``sbp_vp``. No make target synthesizes them alone, so each is synthesized as its own top with ``syn/orfs/run.sh sbp_vp_<part>``.

The simulation needs only the Yosys step. With ``SYNTH_STOP_AFTER=yosys``, ``syn/orfs/run.sh`` and so ``make synth-<unit>`` stop after that step, and the flop-array count, both timing steps and the floorplan repair are skipped, for example:

.. code-block:: sh

   SYNTH_STOP_AFTER=yosys make synth-ras
   make netlist-ras

``dv/netlist/shell.py`` adds the suffix ``_gates`` to every module that the netlist defines and to their instances, so that they sit beside the RTL modules. These modules are the unit's top and the RAM wrappers that Yosys kept. It then writes a shell named after the unit that copies the RTL module's header, with its parameters and struct ports, and connects every port to the netlist by name. Yosys writes each packed port as one flat vector of the same name and width, so one script serves every unit. The script stops when a port is missing on either side, and the target stops when Verilator warns of a width or pin mismatch in the shell. The shell replaces the unit's RTL file in the build and holds no logic.

The unit's own assertions are not in its netlist, and a checker that binds to nets inside the replaced unit cannot be built. Such checkers are left out of that unit's build only.

.. csv-table::
   :header-rows: 1
   :widths: 25 75

   Replaced unit, Checkers left out
   ``ftq``, "``sbp_ftq_props`` and ``sbp_top_sva``"
   "``hist``, ``ras``, ``vp_store``", ``sbp_top_sva``
   ``upd``, "``sbp_upd_props``, ``sbp_upd_drain_props`` and ``sbp_upd_queue_props``"
   ``vpv``, ``sbp_vpv_props``

Note that ``sbp_top_sva`` reads the FTQ, the history unit, the return stack and the value store together. The builds of those four units therefore also lose its checks of the other three.

Every run below passed with 87,985 cycles and 18,320 update records compared and no mismatch, and reached all 12 cover points of the test. The Yosys step was stopped with ``SYNTH_STOP_AFTER=yosys``. Cells are the total of the synthesis report, in which each macro counts as one cell. The peak is that of the largest single process of the build. The machine ran other builds and layouts at the same time. Between ``88a9634`` and ``2ab6da4`` only the value predictor's files and ``sbp_vp_pkg`` changed under ``rtl/``, and ``sbp_vpv`` uses none of the changed package items, so every netlist matches the RTL beside which it ran. ``top_random_2``, ``top_random_3`` and ``top_random_4`` also passed on each of the 13 harnesses. ``vp_pattern``, ``vp_record`` and ``vp_store`` have not been run, because no synthesis slot was free for them, and ``sbp_vp`` as a whole was not tried. A netlist with a flop's input tied to its own inverted output, applied to a copy of the ``sbp_pipe`` netlist as a deliberate test bug, failed the test with a mismatch in cycle 7.

.. csv-table:: ``make netlist-<unit>``, ``top_random_1`` in lockstep
   :header-rows: 1
   :widths: 13 22 10 10 10 10 9 9

   Unit, Commit, Cells, "Yosys step (s)", "Build (s)", "Build peak (MB)", Result, "Run (s)"
   ``pipe``, ``88a9634``, "4,723", 10, 123, 575, Pass, 6
   ``pwr``, ``88a9634``, "16,556", 42, 159, 636, Pass, 6
   ``ras``, ``88a9634``, "31,265", 24, 306, 862, Pass, 13
   ``ittage``, ``88a9634``, "4,398", 12, 177, 565, Pass, 8
   ``btb``, ``88a9634``, "9,765", 17, 151, 620, Pass, 7
   ``tage``, ``88a9634``, "10,993", 18, 168, 639, Pass, 8
   ``ubtb``, ``88a9634``, "63,307", 61, 308, "1,331", Pass, 9
   ``hist``, ``88a9634``, "60,255", 70, 531, "1,340", Pass, 8
   ``vpv``, ``88a9634``, "75,040", 102, 449, "1,531", Pass, 8
   ``vpv``, "``2ab6da4``, netlist of ``88a9634``", "75,040", , 356, "1,531", Pass, 9
   ``ftq``, ``88a9634``, "104,956", 170, 540, "2,057", Pass, 13
   ``pwr_filter``, "``47c9c1d``, netlist of ``88a9634``", "115,949", 194, 633, "2,245", Pass, 9
   ``upd``, "``1711ea3``, netlist of ``88a9634``", "143,047", 265, 595, "2,920", Pass, 11
   ``vp_trainq``, "``2ab6da4``, netlist of ``1711ea3``", "34,407", 42, 173, 768, Pass, 9
   ``pipe``, ``1fd6bc2``, "4,578", 22, 219, 581, Pass, 14
   ``btb``, ``1fd6bc2``, "9,735", 31, 163, 589, Pass, 11
   ``tage``, ``bdc74e3``, "10,993", 23, 176, 694, Pass, 13

Current figures
---------------

Every figure below is at the slow corner for setup and the fast corner for hold, in picoseconds, with the make target and commit that measured it. `Runs`_ lists every run.

Whole design
~~~~~~~~~~~~

``make synth`` on commit ``1fd6bc2``, with the BTB answer's read flag, passes. Its RTL is that of the present tree. The Yosys step took 1,987 s, the timing as synthesized 277 s, the floorplan repair 1,666 s and its timing 160 s, on four cores beside a layout and a CI run, with a peak of 5.3 GB. The design has 912,885 cells, 95,643 registers as synthesized (95,451 after the repair) and 46 macros, and no flop array is over 4,096 bits (362 arrays and memories, the largest 4,096 bits). The worst setup slack is 381.6 ps both as synthesized and after the repair, with no failing endpoint, in the class ``unit_u_vp`` from the training queue's head ``u_trainq/head_o[81]`` to the value store's buffer ``u_store/wbb_narrow_q[119]`` (72 cells). Every other class has 520.1 ps or more after the repair (``unit_u_pwr_filter``, from the BTB's sweep flag). The worst hold slack with ideal clocks is 8.4 ps.

``make synth`` on commit ``2ab6da4``, with the stale bits of the value predictor, passes. Its synthesized RTL differs from the present tree only in the BTB answer's read flag and the window hint write. The Yosys step took 1,190 s, the timing as synthesized 101 s, the floorplan repair 883 s and its timing 111 s, on four cores beside a CI run on two others, with a peak of 5.3 GB. The design has 913,525 cells and 46 macros, and no flop array is over 4,096 bits (362 arrays and memories, the largest 4,096 bits, the four stale arrays 1,024 bits each). The worst setup slack is 379.4 ps as synthesized and 381.6 ps after the floorplan repair, with no failing endpoint, and the worst hold slack with ideal clocks is 8.4 ps. Every class has at least 300 ps. The worst, ``unit_u_vp``, runs over 72 cells from the training queue's head entry ``u_trainq/head_o`` through the store's landing decision into a write-back buffer row (381.6 ps), ``value_s3`` has 560.9 ps and ``s1_index_hash`` 1,172.1 ps. The table below and the paragraphs that follow it give the run on ``98f00b6``, before the stale bits.

``make synth`` on commit ``98f00b6`` passes. Its RTL holds the value predictor's confident-first pick, pattern table index and record end, the update engine's busy flag and install pulse, and the BTB's rule that a near slot with a zero distance has no target. The Yosys step took 1,438 s, the timing as synthesized 185 s, the floorplan repair 1,145 s and its timing 196 s, on four cores of a machine that ran a CI run on two others, with a peak of 5.2 GB. The design has 898,158 cells, 92,682 registers as synthesized (92,490 after the repair) and 46 macros, and no flop array is over 4,096 bits (362 arrays and memories, the largest 4,096 bits). The worst setup slack is 329.6 ps both as synthesized and after the floorplan repair, with no failing endpoint, and the worst hold slack with ideal clocks is 8.4 ps. Every class has at least 300 ps (see `Failing and at-risk paths`_).

.. csv-table:: Worst path of each class, ``make synth`` on ``98f00b6``, after the floorplan repair
   :header-rows: 1
   :widths: 24 10 7 29 30

   Class, Slack, Cells, Start, End
   ``unit_u_vp``, 329.6, 71, ``u_vp/u_trainq/head_o[81]``, ``u_vp/u_trainq/level_q[4]``
   ``without_reset_sync``, 329.6, 71, ``u_vp/u_trainq/head_o[81]``, ``u_vp/u_trainq/level_q[4]``
   ``unit_u_pwr_filter``, 519.9, 67, ``u_btb/sweep_busy_o``, ``u_pwr_filter/g_table[5].set_q[400]``
   ``value_s3``, 520.8, 67, ``u_btb/sweep_busy_o``, ``u_vp/s4_lane_q[697]``
   ``unit_u_vpv``, 548.6, 56, ``u_ftq/head_o[5]``, ``u_vpv/vflush_pending_idx_o[4]``
   ``unit_u_upd``, 552.7, 65, ``u_btb/sweep_busy_o``, ``u_upd/g_tage[2].g_lane.u_tage_wbb/state_q[1]``
   ``unit_u_hist``, 579.7, 63, ``u_btb/sweep_busy_o``, ``u_hist/ghist_q[112]``
   ``unit_u_pwr``, 700.0, 62, ``u_btb/sweep_busy_o``, ``u_pwr/increment[135]``
   ``unit_u_tage``, 723.0, 60, ``u_btb/sweep_busy_o``, ``u_tage/g_table[2].g_bank[0]`` macro
   ``unit_u_ftq``, 801.9, 62, ``u_btb/sweep_busy_o``, ``u_ftq/head_ready_q``
   ``unit_u_ubtb``, 816.3, 47, ``u_ftq/u_redirect.entry_idx_o[1]``, ``u_ubtb/entry_q[762]``
   ``s1_fold_advance``, 857.3, 57, ``u_btb/sweep_busy_o``, ``u_hist/folds_o[127]``
   ``unit_u_ittage``, 882.6, 56, ``u_btb/sweep_busy_o``, ``u_ittage/g_table[1]`` macro
   ``unit_u_btb``, 921.2, 56, ``u_btb/sweep_busy_o``, ``u_btb/g_btb_bank[1]`` macro
   ``unit_u_pipe``, "1,016.5", 36, ``boot_addr_i[11]``, ``u_pipe/s1_pc_q[47]``
   ``redirect_to_folds``, "1,055.7", 49, ``u_ftq/u_redirect.entry_idx_o[1]``, ``u_hist/folds_o[82]``
   ``unit_u_ras``, "1,095.8", 49, ``u_btb/sweep_busy_o``, ``u_ras/spec_q[27][45]``
   ``redirect_to_pc``, "1,096.8", 43, ``u_ftq/head_o[1]``, ``u_pipe/s1_pc_q[5]``
   ``s1_index_hash``, "1,116.2", 38, ``u_pipe/s1_pc_q[14]``, ``u_vp/u_store/g_bank[0]`` macro
   ``s1_loop_pc``, "1,555.3", 36, ``u_pipe/s1_pc_q[11]``, ``u_pipe/s1_pc_q[47]``
   ``s3_to_ftq``, "1,571.2", 39, ``u_pipe/s3_q[77]``, ``u_ftq/head_ready_q``
   ``s3_tables_to_pc``, "1,588.6", 49, ``u_tage/meta_o[20]``, ``u_pipe/s1_pc_q[35]``
   ``value_s4``, "1,617.2", 35, ``u_vp/s4_lane_q[660]``, ``u_vp/s5_lane_q[256]``
   ``reset_as_data``, "1,859.7", 22, ``u_reset_sync.ready_o``, ``u_vp/u_store/g_bank[0]`` macro
   ``s1_index_hash_folds``, "1,862.7", 28, ``u_hist/folds_o[105]``, ``u_tage/g_table[1].g_bank[0]`` macro
   ``s1_loop_ubtb``, "1,894.3", 29, ``u_ubtb/valid_q[57]``, ``u_pipe/s1_pc_q[47]``
   ``value_s5``, "1,986.2", 26, ``u_vp/s5_idx_q[0]``, ``u_vpv/tag_q[1012]``
   ``s3_override_pc``, "2,070.9", 30, ``u_pipe/s3_q[79]``, ``u_pipe/s1_pc_q[35]``

The micro-BTB's S1 loop is unchanged: ``s1_loop_pc`` has 1,555.3 ps as on ``578edf2``, against 1,558.3 ps on ``a3a5d62`` and 1,547.7 ps on ``d59c67c``, and ``s1_loop_ubtb`` 1,894.3 ps against 1,894.4 ps in the runs before.

The runs on ``578edf2``, ``d319da2`` and ``a3a5d62`` also passed. On ``578edf2`` the worst setup slack was 256.4 ps as synthesized and after the repair, on the same class as now (74 cells), with 910,871 cells and 93,450 registers, and ``make synth-vp`` on ``8901bc8`` gave that class 290.8 ps. On ``a3a5d62`` the worst path ran from the BTB's sweep flag through the S3 override and the FTQ to ``fetch_block_o[4]`` (289.7 ps as synthesized, 321.3 ps after the repair, 913,818 cells). On ``d319da2``, which holds the FTQ change, the ports have more than 400 ps, and the worst path was the training queue's drop-mark path (208.6 ps as synthesized and after the repair, 917,766 cells, Yosys 1,760 s, floorplan 1,182 s). The run of ``d59c67c`` passed with 76.0 ps (Yosys 1,602 s, floorplan 1,099 s, 918,804 cells, 93,211 registers). Its worst classes were the training queue's drop-mark path (76.0 ps, ``u_vp/u_store/sweep_busy_o`` to ``u_vp/u_trainq/marks_q[62]``), the update engine's read count in front of ``u_pwr/rd_update_q`` (141.1 ps) and ``unit_u_hist`` (497.7 ps).

.. csv-table:: Cells of each unit, ``make synth`` on ``d59c67c``
   :header-rows: 1
   :widths: 30 20 20

   Unit, Cells, Macros
   ``u_vp``, "261,858", 12
   ``u_upd``, "156,013", 0
   ``u_pwr_filter``, "116,148", 0
   ``u_ftq``, "105,065", 5
   ``u_vpv``, "75,164", 0
   ``u_ubtb``, "63,971", 0
   ``u_hist``, "61,273", 0
   ``u_ras``, "31,799", 0
   ``u_pwr``, "17,742", 0
   ``u_tage``, "10,981", 20
   ``u_btb``, "9,818", 6
   ``u_pipe``, "4,596", 0
   ``u_ittage``, "4,279", 3

Failing and at-risk paths
~~~~~~~~~~~~~~~~~~~~~~~~~

No class fails, and a class with less than 300 ps before placement is treated as at risk, because placement spreads the 46 macros over the die and adds wire delay. Every at-risk path found so far was restructured and synthesized again:

- The training queue's drop-mark path ran from the value store's sweep flag into ``u_trainq/marks_q`` (76.0 ps on ``d59c67c``). The queue's offer valids were registered with the sweep's next state, and on ``a3a5d62`` the path from the queue level through the accept chain to the marks had 444.5 ps. The same path had 208.6 ps on ``d319da2``, with no change to the queue, because the synthesis of the chain varies from run to run. The drops were then given their marks side by side, from counted ranks and free marks, instead of one after another through all seven offers. On ``578edf2`` no path into ``marks_q`` is among the 40 worst endpoints.
- The update engine's SRAM read count ran through the lookups' chip enables and the bank grants into a serial count (141.1 ps on ``d59c67c``). The update engine now hands the power unit one flag per bank port, which the power unit counts in a tree in the next cycle, and ``unit_u_pwr`` has 778.0 ps.
- The fetch port path ran from the BTB's sweep flag through the S3 override into the FTQ's field select of ``fetch_block_o`` (289.7 ps on ``a3a5d62``). The FTQ now selects the fields on its queue state alone, so the override reaches only ``fetch_valid_o``. On the netlist of ``a3a5d62`` the worst port outside ``fetch_block_o`` was ``fetch_flush_valid_o`` with 412.8 ps (an STA run by hand), and on ``d319da2`` and ``578edf2`` no port is among the 40 worst endpoints.

On ``98f00b6`` no class is under 300 ps. The worst, ``unit_u_vp``, has 329.6 ps over 71 cells from the training queue's head entry ``u_trainq/head_o`` through the value store's landing decision (whether the head lands, and whether the second entry lands with it, which needs the head's trained entry) into the pop and the queue level ``u_trainq/level_q``. The same class had 256.4 ps on ``578edf2`` and 290.8 ps in ``make synth-vp`` on ``8901bc8``, and no change since was aimed at it, so a later run can give it less. The level could be formed for a pop of zero, one and two in parallel, with the pop selecting one at the end, as the other pop-dependent registers already are. The value store's macro inputs have 1,116.2 ps (``s1_index_hash``), because the store's S1 set and its buffer compares are registered from the next-PC select.

The new drop-mark logic was checked against the old one by simulation (``unit_vp``, whose overflow scenario loses hundreds of marks on each seed, and the top-level value tests in lockstep with the reference model, which was not changed). A bounded equivalence check of the two queues at four entries (``abc bmc3``, every output and the marks compared) found no difference in the first five cycles from reset and was stopped at the sixth after 25 minutes, and a Yosys ``equiv_simple`` run at full size did not finish in 25 minutes. Neither check is part of the project.

Units alone
~~~~~~~~~~~

Each unit was synthesized alone by ``make synth-<unit>`` with 600 ps on every port, so the worst path is often port to port and spends 1,200 ps on the port delays. A commit written as "from X" was not recorded with the run. It is the last commit that changed the unit before the figure was written down. Every unit has changed since its run alone, so these figures are of older RTL. The full-size timing of the current RTL comes from ``make synth``. The runs marked speed used the flow's speed script and were not repeated.

.. csv-table::
   :header-rows: 1
   :widths: 12 14 9 9 9 47

   Unit, Commit, Synthesis, Floorplan, Registers, Worst path
   ``sbp_pipe``, ``c53638f``, 950.4, 950.4, 321, "``btb_rsp_i[140]`` to ``ctrl_o[41]`` through the S3 override, port to port, 28 cells"
   ``sbp_ubtb``, ``d35da27``, 738.6, 738.6, "11,327", "``lookup_i[52]`` to ``rsp_o[55]``, the S1 loop, port to port, 24 cells"
   ``sbp_hist``, ``c53638f``, "1,359.5", "1,359.5", "1,870", "``redirect_i[36]`` to ``folds_o[152]``, 27 cells"
   ``sbp_ras``, "before ``0537536``, speed", "1,246.6", Not run, "4,144", Redirect to the restored top
   ``sbp_ftq``, ``274a632``, "1,051.4", "1,051.4", "14,749", "``vflush_pending_idx_i[3]`` to ``fetch_block_o[34]`` through the retire and the redirect's apply check, port to port, 18 cells"
   ``sbp_btb``, ``d35da27``, "1,513.2", "1,513.2", 591, "``lookup_i[67]`` to ``bank_gnt_o[3]``, port to port, 7 cells"
   ``sbp_tage``, ``d35da27``, "1,214.2", "1,214.2", 853, "``lookup_i[67]`` to ``perf_sram_rd_tage_o[2]``, port to port, 15 cells"
   ``sbp_ittage``, ``d35da27``, "1,494.7", "1,494.7", 315, "``lookup_i[67]`` to ``bank_gnt_o[0]``, port to port, 7 cells"
   ``sbp_upd``, "from ``97867ae``", 635.1, Not run, Not recorded, "``sweep_busy_i.btb`` through the BTB lane's flush and bank requests to ``perf_sram_rd_o``"
   ``sbp_vp``, "from ``a0786f9``", 60.9, 60.9, Not recorded, "``u_store/sweep_busy_o`` to ``u_trainq/marks_q``, the drop-mark assignment"
   ``sbp_vpv``, "from ``4f35762``", "623.5, stage not recorded", Not recorded, Not recorded, Not recorded
   ``sbp_pwr``, "from ``a51ac09``", "1,543.1", Not recorded, Not recorded, "``work_i`` to ``clock_en_o``, port to port"
   ``sbp_pwr_filter``, "``0537536``, speed", "1,066.1", Not run, "16,384", "Lookup PC through the index hash, set read and tag compare to ``present_o``, 16 cells"

Layout figures
~~~~~~~~~~~~~~

The runs below are judged by the full rule of `Pass criteria`_, with every slack in picoseconds.

.. csv-table:: Runs judged by the full rule
   :header-rows: 1
   :widths: 10 8 7 7 7 7 7 7 7 7 7 5 6 8

   Unit, Commit, Cells, "Setup, WC", "Setup, BC", "Hold, WC", "Hold, BC", "Recovery, WC", "Recovery, BC", "Removal, WC", "Removal, BC", DRC, Unrouted, Result
   ``sbp_btb``, ``1fd6bc2``, "17,637", "1,055.3", "1,562.0", 105.3, 35.2, "1,210.3", "1,693.6", 236.2, 258.0, 0, 0, "Pass, own floorplan"
   ``sbp_pipe``, ``5dc6fb8``, "6,315", 422.8, "1,172.1", 101.1, 29.1, "1,887.0", "2,018.1", 255.2, 308.7, 0, 0, "Pass, hold buffers up to 40 %"
   ``sbp_ittage``, ``bdc74e3``, "6,483", "1,506.3", "1,674.6", 103.2, 20.1, "1,688.6", "1,933.4", 243.8, 298.9, 0, 0, Pass

The earlier runs in the next table were judged on setup at WC, hold at BC, recovery at WC and removal at BC alone, and their reports are no longer at hand, so they are not judged by the full rule. No run of that table has a recovery figure at BC or a removal figure at WC. Setup at BC and hold at WC were written down only for ``sbp_tage`` on ``18392c5`` (1,330.2 ps and 65.5 ps), ``sbp_btb`` on ``88a9634`` (1,556.6 ps and 104.4 ps) and ``sbp_ittage`` on ``8914c37`` (1,674.6 ps and 103.2 ps).

.. csv-table::
   :header-rows: 1
   :widths: 14 9 9 9 8 9 8 6 8 20

   Unit, Commit, Cells, "Setup, WC", "Hold, BC", "Recovery, WC", "Removal, BC", DRC, Unrouted, Result
   ``sbp_pipe``, ``c53638f``, "5,294", 505.9, 39.4, "2,210.9", 57.5, 0, 0, Pass
   ``sbp_ittage``, ``0d736ec``, "5,983", "1,281.7", 25.2, Not recorded, Not recorded, 2, 0, "Fail, two router DRC violations"
   ``sbp_ras``, ``16c5767``, "33,009 instances after placement", Not reached, Not reached, Not reached, Not reached, Not reached, Not reached, Not finished
   ``sbp_tage``, ``b4abde4``, Not reached, Not reached, Not reached, Not reached, Not reached, Not reached, Not reached, "Fail in CTS, hold buffer limit"
   ``sbp_btb``, ``b4abde4``, Not reached, Not reached, Not reached, Not reached, Not reached, Not reached, Not reached, "Fail in global routing, 28 overflowed edges"
   ``sbp_tage``, ``18392c5``, "17,105", 825.2, 18.3, "1,025.1", 221.1, 0, 0, Pass
   ``sbp_btb``, ``18392c5``, Not reached, Not reached, Not reached, Not reached, Not reached, Not reached, Not reached, "Fail in global routing, congestion after the repair"
   ``sbp_pwr``, ``18392c5``, Not reached, Not reached, Not reached, Not reached, Not reached, Not reached, Not reached, "Not finished, detailed routing stopped"
   ``sbp_ittage``, ``771aeb0``, "6,128", "1,517.2", -5.3, Not recorded, Not recorded, 0, 0, "Fail, hold at the output ``meta_o[3]``"
   ``sbp_ras``, ``f44665f``, "30,133", 526.1, 9.1, "2,168.0", 246.5, 0, 0, Pass
   ``sbp_pwr``, ``5599281``, "17,096", "1,064.9", 35.5, "1,216.1", 222.9, 0, 0, Pass
   "``sbp_ubtb``, ``HintWindows 256``", ``f980b86``, "32,232", 205.9, 45.7, 493.8, 252.2, 0, 0, Pass
   "``sbp_vpv``, ``Depth 16``", ``49ab6be``, "19,362", 192.7, -3.3, "2,007.7", 270.4, 0, 0, "Fail, hold at the output ``vflush_o[6]``"
   "``sbp_hist``, ``Tables 7 GlobalBits 512``", ``49ab6be``, "32,114", 450.7, 2.0, "1,268.5", 263.9, 0, 0, Pass
   "``sbp_ftq``, ``Depth 16``", ``c92fc6e``, "36,924", 720.7, 38.9, "2,070.2", 212.6, 0, 0, Pass
   "``sbp_upd``, ``QueueDepth 4 BufferRows 2 TageLanes 4``", ``c6f3254``, "59,185", 199.6, 36.3, "1,650.2", 226.8, 0, 0, Pass
   "``sbp_pwr_filter``, ``Tables 2``", ``62db248``, "32,821", 552.4, 47.1, 741.4, 216.3, 0, 0, Pass
   "``sbp_vpv``, ``Depth 16``", ``754d87f``, "19,600", 184.8, 23.6, "2,003.3", 269.9, 0, 0, Pass
   "``sbp_vp_trainq``, ``Depth 8``", ``0e8e18f``, "34,652", 457.9, 24.7, Not recorded, Not recorded, 0, 0, Pass
   "``sbp_vp_pattern``, ``Entries 128``", ``0e8e18f``, "36,520", 689.0, 48.6, Not recorded, Not recorded, 0, 0, Pass
   "``sbp_vp_record``, full size", ``0e8e18f``, "30,278", 219.8, 25.3, Not recorded, Not recorded, 0, 0, Pass
   ``sbp_ittage``, ``8914c37``, "6,483", "1,506.3", 20.1, "1,688.6", 298.9, 0, 0, Pass
   ``sbp_btb``, ``88a9634``, "17,363", 948.5, 41.3, "1,237.6", 251.0, 0, 0, "Pass, own floorplan"

``make pnr-pipe`` took 46 s for synthesis, 154 s for the floorplan, 522 s for placement, 84 s for CTS and 2,320 s for routing on a shared machine. Its worst setup path runs from ``btb_rsp_i[140]`` to ``ctrl_o[4]``, port to port, and its worst hold path from ``s2_q[24]`` to ``s3_q[24]``. Its worst recovery slack is 2,210.9 ps at WC (``rst_ni`` to ``boot_q``) and its worst removal slack 57.5 ps at BC (``rst_ni`` to ``s1_pc_q[23]``). The finish and report steps of this run were run from its routed database with the flow's ``do-`` targets, because its first finish step found newer sources after a merge and started again from synthesis, which the copy of the sources now prevents.

The second run of ``make pnr-pipe``, on commit ``1fd6bc2`` with the BTB answer's read flag and the port delays against ``clk_core``, fails in CTS. The hold repair found 409 endpoints with hold violations, the worst -34.3 ps, every one of them an output port (``ubtb_train_o``, ``ctrl_o``, ``lookup_o``, ``ftq_alloc_o`` and ``vp_s3_block_o`` among them). It had met hold at zero slack after 1,079 buffers and stopped on the flow's buffer limit (``RSZ-0060``) after 1,111 buffers with 19.6 ps, short of the 50 ps margin. The limit is 20 % of the instances, and a unit of 5,300 cells with about 400 output ports needs two or three buffers on each output path against the 270 ps of ``clk_core``. ``syn/pnr/tree_timing.tcl`` therefore passes ``-max_buffer_percent`` to the flow's hold repair when ``SBP_HOLD_BUFFER_PERCENT`` is set, and ``syn/pnr/config.mk`` sets it to 40 for ``sbp_pipe`` alone. Run again on the placed design of that run, the CTS step inserted 1,135 buffers and met the 50 ps margin (50.1 ps), which is only a check of the setting, because the third run lays out the unit from synthesis.

The third run of ``make pnr-pipe``, on commit ``5dc6fb8`` (the RTL of ``1fd6bc2`` with the buffer limit of ``0c7e717``), passes by the full rule. The hold repair of CTS found the same 409 endpoints and inserted 1,135 buffers, and the detailed router went from 806 violations after its first iteration to 82, 64, 9 and none. The unit routed every net, and its worst slacks are 422.8 ps setup at WC (from ``itt_rsp_i[48]`` to ``s1_next_pc_o[12]``, port to port), 1,172.1 ps setup at BC, 101.1 ps hold at WC, 29.1 ps hold at BC (from ``s3_q[66]`` to the output ``ubtb_train_o[65]``), 1,887.0 ps recovery at WC, 2,018.1 ps recovery at BC (both ``rst_ni`` to ``boot_q``), 255.2 ps removal at WC and 308.7 ps removal at BC. The detailed route took 21 ps of the 50 ps hold margin from that output, as it did from outputs of ``sbp_ittage`` and ``sbp_vpv``. It has 6,315 cells and no macro. The run took 17 s for synthesis, 41 s for the floorplan, 72 s for placement, 33 s for CTS, 332 s for routing, 35 s for the finish and 9 s for the report on four cores, with a peak of 3.0 GB.

``make pnr-ittage`` on commit ``0d736ec``, the first run with the ports timed against ``clk_core`` from CTS on, passed CTS without hold buffers on the input paths (the hold repair found no violation) and routed every net, and it meets timing at both corners with recovery and removal. It fails on two metal spacing violations on M5 that the detailed router left after its last iteration. Both sit at the bottom edge of the die, between the pin of ``clk_i`` and the pins of ``fwd_i[1222]`` and ``fwd_i[1224]``, which the pin placer put one track away. The unit has over 1,300 ports, which is why the pins are one track apart (see `Layout flow`_). The run took 27 s for synthesis, 94 s for the floorplan, 880 s for placement, 271 s for CTS, 1,283 s for routing and 235 s for the finish on four cores of a shared machine. Its clock tree reaches a flop 146.9 ps after the clock pin at WC (a recovery path to ``s3_entry_q[92]``), and the CTS report gives 203.8 ps at ``sweep_row_q[0]`` and 169.0 ps at a table macro, against the 118 ps BC figure of the constraints. This is the second layout attempt of the unit, so it is listed as a known issue. The flow has since kept eight free tracks on each side of ``clk_i`` (``PRE_IO_PLACEMENT_TCL`` in `Layout flow`_), which the runs of ``sbp_tage`` and ``sbp_btb`` on ``b4abde4`` and ``18392c5`` used.

The third run of ``make pnr-ittage``, on commit ``771aeb0`` with the core clock latency of 270 ps and the free tracks at ``clk_i``, routed every net with no router DRC violation and meets setup with 1,517.2 ps at WC (1,675.7 ps at BC), but it misses hold at BC by 5.3 ps on the output ``meta_o[3]``, and it is listed as a known issue. The path runs from the flop ``meta_o[3]`` through an inverter and the output buffer to the port. The unit's tree reaches that flop 79.7 ps after the clock pin at BC, against the 270 ps of ``clk_core``, so the output needs 190 ps of hold delay that a neighbour with the unit's own tree would not ask for (see `Layout flow`_). The hold repair of CTS inserted 125 buffers and that of the global route 26 more, both with the flow's 20 ps margin, and the detailed route then took the margin of this path below zero. The run took 18 s for synthesis, 36 s for the floorplan, 225 s for placement, 83 s for CTS, 1,194 s for routing and 99 s for the finish on four cores, with a peak of 4.2 GB, and the unit has 6,128 cells and 3 macros.

The fourth run of ``make pnr-ittage``, on commit ``8914c37`` with the 50 ps hold margin, passes. It routed every net with no router DRC violation, and its worst slacks are 1,506.3 ps setup at WC (from the flop ``sweep_busy_o`` to the output ``rsp_o[17]``), 20.1 ps hold at BC (from the flop ``s3_entry_q[174]`` to the output ``rsp_o[40]``), 1,688.6 ps recovery at WC and 298.9 ps removal at BC (both from ``rst_ni`` to ``s3_entry_q`` flops). Setup at BC has 1,674.6 ps and hold at WC 103.2 ps. The hold repair of CTS found 177 endpoints and inserted 458 buffers, and the repair after the global route found 46 endpoints and inserted 48 more. The unit's tree reaches the flop of the worst hold path 76.0 ps after the clock pin at BC, against the 270 ps of ``clk_core``, and the routed figure is 29.9 ps under the 50 ps that the repair aimed at, as in the second run of ``sbp_vpv``. The detailed router went from 815 violations after its first iteration to none after its fourth. It has 6,483 cells and 3 macros. The run took 14 s for synthesis, 33 s for the floorplan, 169 s for placement, 70 s for CTS, 325 s for routing and 77 s for the finish on four cores, with a peak of 4.2 GB in the detailed router. Its report step was then run again on the routed database with the present ``syn/pnr/report.tcl``, which added the recovery and removal figures and left the others as they were. They agree with the recovery and removal paths in the ``sbp_layout_paths.rpt`` of the run's first report step.

The fifth run of ``make pnr-ittage``, on commit ``bdc74e3``, whose ITTAGE RTL and layout settings are those of ``8914c37``, passes by the full rule. The hold repair of CTS again found 177 endpoints and inserted 458 buffers, and every figure of the fourth run came out the same. Its new figures are 1,933.4 ps recovery at BC and 243.8 ps removal at WC. The run took 17 s for synthesis, 49 s for the floorplan, 327 s for placement, 144 s for CTS, 559 s for routing, 112 s for the finish and 18 s for the report on four cores, with a peak of 4.4 GB.

The earlier run on commit ``3d44577``, with the ports timed against the ideal clock, failed in CTS. The hold repair found 464 endpoints with hold violations, inserted 1,372 hold buffers and stopped on the flow's buffer limit (``RSZ-0060``) with -1.8 ps left at ``s3_entry_q[56]``. The violations come from paths that leave an input port at its 100 ps minimum delay and end at a sink whose propagated clock arrives later, which the port delays, referred to the ideal clock, do not cover. A rerun of CTS on the placed design, stopped before the repair, gives these worst hold paths at BC.

.. csv-table::
   :header-rows: 1
   :widths: 25 55 20

   Start, End, Slack
   ``bank_req_i[76]``, "``g_table[1]`` macro, ``wd_in[2]`` (50 ps hold time, 118 ps clock latency)", -29.9
   ``rst_ni``, "``s3_entry_q[162]``, removal", -22.6

The first runs of ``sbp_tage`` and ``sbp_btb``, on commit ``b4abde4``, still timed the ports against a core clock latency of 118 ps. ``make pnr-tage`` stopped in CTS: the hold repair found 1,720 endpoints, the worst -190.4 ps at the chip enable of a bimodal macro, and stopped on the buffer limit (``RSZ-0060``) after 4,102 buffers. ``make pnr-btb`` passed CTS with 3,032 hold buffers (745 endpoints, the worst -92.7 ps) and then stopped in global routing with 28 overflowed edges, most of them on the left edge of the die among the ``fwd_i`` and ``bank_req_i`` pins. Both led to the 270 ps latency and the global route setting of `Layout flow`_.

``make pnr-tage`` on commit ``18392c5`` passes. The hold repair in CTS found 84 endpoints, the worst -81.2 ps at the address of a bimodal macro, and inserted 103 buffers. The global route had no overflow, and the detailed router went from 4,198 violations after its first iteration to none. The run took 28 s for synthesis, 123 s for the floorplan, 628 s for placement, 233 s for CTS, 2,770 s for routing and 383 s for the finish, on four cores beside a CI run on two others, with a peak of 17.5 GB in the detailed router. Its worst setup path runs from ``cfg_i[4]`` to ``perf_sram_rd_tage_o[2]``, port to port (825.2 ps at WC), and its worst hold path from ``sweep_row_q[0]`` to a bimodal macro (18.3 ps at BC). The worst recovery slack is 1,025.1 ps at WC and the worst removal slack 221.1 ps at BC, both from ``rst_ni`` to ``meta_o`` flops. Setup at BC has 1,330.2 ps and hold at WC 65.5 ps.

``make pnr-btb`` on commit ``18392c5`` fails in global routing again. The hold repair in CTS found no violation. The global route, now allowed to leave overflow, ended with 34 overflowed edges, every one of them within 10 um of the left edge of the die at about 80 um to 90 um up. That is the top corner of a BTB table macro (``fakeram7_256x256``, 33.25 um by 84 um) that the macro placer put 2 um from the left edge, so the pins one track apart along that edge have only the macro's halo to route through. The repair after the global route then buffered 184 nets for slew (418 buffers), and the incremental global route that follows stopped after about 50 minutes with ``GRT-0232`` (routing congestion too high). The step took 67 minutes in all. This is the second layout attempt of the unit, so it is listed as a known issue. Keeping the macros away from the pin edges, for example with a larger macro halo at the die boundary, is the change to try next.

The third run of ``make pnr-btb``, the first on the unit's own floorplan (see `Floorplan of the BTB`_), passes. It laid out the RTL of commit ``88a9634`` with the floorplan settings of ``syn/pnr/config.mk`` and ``syn/pnr/btb_macros.tcl``, which commit ``a33f691`` holds unchanged. The RTL of ``sbp_btb`` is the same in both commits. Before the run, the floorplan was checked twice with a copy of ``syn/pnr/run.sh`` that stops after the pin placement, and the macros and pins were read from ``3_2_place_iop.odb``. Every macro was where the script puts it, and no signal pin was nearer than 25 um to a macro. Of the 3,631 pins with a sink, 1,502 were on the left edge, 1,893 on the right, 238 on the top and 1 on the bottom, and the densest 20 um of an edge held 290 of them. With M4 alone, those 290 pins would take 70 % of the M4 tracks along that stretch, so the side edges were given M6 as well, and the second check put 2,216 of the right edge's 2,790 pins on M4 and 574 on M6.

In the run, the hold repair of CTS found 1,485 endpoints and inserted 3,317 buffers. The global route ended with no overflow, using 11.3 % of the routing resources, and the repair after it inserted 13 more hold buffers and no slew buffer. The detailed router went from 2,231 violations after its first iteration to 161, 69 and none. The unit routed every net, and its worst slacks are 948.5 ps setup at WC (from the flop ``sweep_busy_o`` to the output ``rsp_o[65]``), 41.3 ps hold at BC (from ``sweep_row_q[0]`` to the address of a bank macro), 1,237.6 ps recovery at WC (``rst_ni`` to ``sweep_busy_o``) and 251.0 ps removal at BC (``rst_ni`` to ``s3_line_q[19]``). Setup at BC has 1,556.6 ps and hold at WC 104.4 ps. It has 17,363 cells and 6 macros, against 9,759 cells as synthesized, because the flow added 3,628 port buffers and 3,330 hold buffers. The run took 20 s for synthesis, 44 s for the floorplan, 540 s for placement, 139 s for CTS, 1,710 s for routing, 144 s for the finish and 15 s for the report on four cores, 43.6 minutes in all, with a peak of 12.2 GB in the detailed router.

On this die the unit's clock tree reaches its flops about 153 ps after the clock pin at BC (``sweep_row_q[0]`` at 152.9 ps) and its bank macros at 183.1 ps, well before the 270 ps of ``clk_core``, which was taken from a flop of the BTB on the earlier die. Its outputs therefore needed hold buffers (the worst output path, to ``bank_rdata_o[794]``, has 47.4 ps), and the BC hold slack of its input paths is optimistic by about 117 ps (see `Layout flow`_).

The fourth run of ``make pnr-btb``, on commit ``1fd6bc2``, laid out the RTL with the BTB answer's read flag on the same floorplan and is the first run judged by the full rule (see `Pass criteria`_). It passes. The hold repair of CTS found 1,524 endpoints and inserted 3,580 buffers, and the detailed router went from 2,269 violations after its first iteration to 237, 123 and none. The unit routed every net, and its worst slacks are 1,055.3 ps setup at WC (from ``s3_tag_q[7]`` to the output ``rsp_o[85]``), 1,562.0 ps setup at BC, 105.3 ps hold at WC, 35.2 ps hold at BC (from ``sweep_busy_o`` to a bank macro), 1,210.3 ps recovery at WC, 1,693.6 ps recovery at BC, 236.2 ps removal at WC and 258.0 ps removal at BC. It has 17,637 cells and 6 macros. The run took 33 s for synthesis, 70 s for the floorplan, 677 s for placement, 302 s for CTS, 2,539 s for routing, 365 s for the finish and 45 s for the report on four cores, beside a CI run on two others for part of it, with a peak of 12.2 GB.

``make pnr-pwr`` on commit ``18392c5`` has no result. Its die is about 85 um on a side (17,096 cells after CTS, no macro). The hold repair in CTS found no violation, and the global route had no overflow. The detailed router left 4,942 violations after its first iteration and 779 after its second, and the run was stopped in the third, 35 minutes into routing and 42 minutes after the run started, to free the machine. It is the unit's first attempt.

The first run of ``make pnr-ras``, on commit ``16c5767``, passed placement and CTS. Detailed routing was in its first iteration (30 %, 4,284 violations) after about an hour of global and detailed routing when its figures were taken, and that run has no result. The second run, on commit ``f44665f``, passes. It routed every net with no router DRC violation, and its worst slacks are 526.1 ps setup at WC (from ``redirect_i[18]`` to ``redirect_top_o[28]``, port to port), 9.1 ps hold at BC, 2,168.0 ps recovery at WC and 246.5 ps removal at BC. It has 30,133 cells and no macro. The run took 28 s for synthesis, 78 s for the floorplan, 414 s for placement, 64 s for CTS, 1,632 s for routing and 131 s for the finish on four cores, with a peak of 11.5 GB. The second run of ``make pnr-pwr``, on commit ``5599281``, passes. It routed every net with no router DRC violation, and its worst slacks are 1,064.9 ps setup at WC, 35.5 ps hold at BC, 1,216.1 ps recovery at WC and 222.9 ps removal at BC. It has 17,096 cells and no macro. The run took 48 s for synthesis, 47 s for the floorplan, 145 s for placement, 40 s for CTS, 1,913 s for routing and 78 s for the finish on four cores, with a peak of 7.3 GB. ``make pnr-ubtb``, the first layout at a reduced size (256 hint windows, see `Unit by unit and at reduced size`_), passes on commit ``f980b86``. It routed every net with no router DRC violation, and its worst slacks are 205.9 ps setup at WC (from ``lookup_i[30]`` to ``rsp_o[55]``, the S1 loop from port to port, with 600 ps of each budget outside the unit), 45.7 ps hold at BC, 493.8 ps recovery at WC and 252.2 ps removal at BC. It has 32,232 cells against the estimate of about 23,100 in `Unit by unit and at reduced size`_. The run took 41 s for synthesis, 46 s for the floorplan, 204 s for placement, 77 s for CTS, 1,448 s for routing and 153 s for the finish on four cores, with a peak of 12.5 GB. The first run of ``make pnr-vpv``, at 16 entries on commit ``49ab6be``, routed every net with no router DRC violation and meets setup with 192.7 ps at WC (1,206.8 ps at BC), but it misses hold at BC by 3.3 ps on the output ``vflush_o[6]``, in the same way as the third run of ``sbp_ittage``. The unit's tree reaches that flop 100.2 ps after the clock pin at BC, against the 270 ps of ``clk_core``, and the detailed route took the 20 ps margin of the hold repair below zero. Its worst setup path ends at the flop ``vflush_pending_idx_o[3]``. Recovery has 2,007.7 ps at WC and removal 270.4 ps at BC. It has 19,362 cells and no macro. The run took 24 s for synthesis, 48 s for the floorplan, 182 s for placement, 42 s for CTS, 1,691 s for routing and 98 s for the finish on four cores, with a peak of 8.2 GB. After these two misses of a few picoseconds, the hold repair now aims 50 ps above the limit instead of 20 ps (``HOLD_SLACK_MARGIN`` in ``syn/pnr/config.mk``), and every later run uses that margin.

``make pnr-hist``, with seven tables over 512 history bits on commit ``49ab6be``, passes. It routed every net with no router DRC violation, and its worst slacks are 450.7 ps setup at WC (from ``redirect_i[38]`` to a flop of ``folds_o[66]``, the restore of a fold on a redirect), 2.0 ps hold at BC (the output ``folds_o[51]``), 1,268.5 ps recovery at WC and 263.9 ps removal at BC. It has 32,114 cells and no macro. The run took 45 s for synthesis, 43 s for the floorplan, 244 s for placement, 67 s for CTS, 1,400 s for routing and 116 s for the finish on four cores, with a peak of 10.8 GB.

``make pnr-ftq``, at a depth of 16 entries on commit ``c92fc6e`` (the RTL of ``98f00b6``) and the first run with the 50 ps hold margin, passes. It routed every net with no router DRC violation, and its worst slacks are 720.7 ps setup at WC (from ``vflush_pending_idx_i[2]`` to ``fetch_flush_valid_o``, port to port), 38.9 ps hold at BC (from ``head_o[5]`` to a metadata macro), 2,070.2 ps recovery at WC and 212.6 ps removal at BC. It has 36,924 cells and 5 macros. The detailed router went from 13,020 violations after its first iteration to 2,487 and 1,674 after the next two, and to none at the end. The run took 72 s for synthesis, 131 s for the floorplan, 457 s for placement, 117 s for CTS, 3,213 s for routing and 234 s for the finish on four cores, beside a CI run on two others for part of it, with a peak of 16.7 GB.

``make pnr-upd``, with a queue of 4 entries, 2 buffer rows per lane and 4 TAGE lanes on commit ``c6f3254`` (the RTL of ``98f00b6``), passes. It routed every net with no router DRC violation, and its worst slacks are 199.6 ps setup at WC (from ``record_i[403]`` to the queue's flop ``btb_ops_q[430]``, with 600 ps of the budget outside the unit), 36.3 ps hold at BC (from a buffered line of a TAGE lane to the output ``fwd_o[1305]``), 1,650.2 ps recovery at WC and 226.8 ps removal at BC. It has 59,185 cells and no macro. That is half again the 40,000 cells that the reduced sizes aim at, and the run peaked at 19.7 GB, above the 18 GB that a layout is kept to. The copy's size was chosen from its 35,930 generic cells, which were not scaled to ASAP7 cells before the run. The run took 56 s for synthesis, 76 s for the floorplan, 530 s for placement, 174 s for CTS, 2,940 s for routing and 284 s for the finish on four cores, with test builds on two others.

``make pnr-pwr_filter``, with two tagged tables on commit ``62db248`` (the RTL of ``98f00b6``), passes. It routed every net with no router DRC violation, and its worst slacks are 552.4 ps setup at WC (from ``lookup_i[36]`` to ``present_o[1]``, port to port), 47.1 ps hold at BC (a set flop of table 1 to itself), 741.4 ps recovery at WC and 216.3 ps removal at BC. It has 32,821 cells and no macro, against the estimate of about 29,000. The run took 59 s for synthesis, 64 s for the floorplan, 661 s for placement, 206 s for CTS, 1,743 s for routing and 278 s for the finish on four cores, with a CI run on two others, and its peak was 11.5 GB.

The second run of ``make pnr-vpv``, at 16 entries on commit ``754d87f`` (the RTL of ``98f00b6``) with the 50 ps hold margin, passes. It routed every net with no router DRC violation, and its worst slacks are 184.8 ps setup at WC (from ``load_wb_i[64]`` to the flop ``vflush_pending_idx_o[3]``, with 600 ps of the budget outside the unit), 23.6 ps hold at BC (from the flop ``vflush_o[35]`` to its output port), 2,003.3 ps recovery at WC and 269.9 ps removal at BC. The detailed route again took about 26 ps of hold slack from an output path. It has 19,600 cells and no macro. The run took 26 s for synthesis, 42 s for the floorplan, 159 s for placement, 40 s for CTS, 1,545 s for routing and 105 s for the finish on four cores, with a peak of 8.3 GB. The run of the same unit on ``2d45476`` was lost in routing when the machine's jobs were stopped, and it has no result.

The value predictor's training queue at 8 entries, pattern table at 128 entries and record at full size were laid out one at a time on commit ``0e8e18f`` (the RTL of ``98f00b6``) with ``make pnr-vp PNR_TOPS_vp=<top>``, on four cores pinned away from cores 0 and 1, and all three pass. Each routed every net with no router DRC violation. ``sbp_vp_trainq`` has 34,652 cells, 457.9 ps setup slack at WC and 24.7 ps hold slack at BC, and took 46 minutes with a peak of 12.4 GB. ``sbp_vp_pattern`` has 36,520 cells, 689.0 ps setup slack at WC and 48.6 ps hold slack at BC, and took 32 minutes with a peak of 12.6 GB. ``sbp_vp_record`` has 30,278 cells, 219.8 ps setup slack at WC and 25.3 ps hold slack at BC, and took 44 minutes with a peak of 12.1 GB. Their recovery and removal figures were not recorded from the reports, which the layout leaves outside the repository. The value store's copy (``Banks 2 WbbSlots 2``) was started after them and has no result, because its machine was shut down during the run.

The first complete attempt at the value store, ``make pnr-vp PNR_TOPS_vp=sbp_vp_store`` with ``Banks 2 WbbSlots 2`` on commit ``47c9c1d`` (the RTL with the stale bits, with the report script of ``a33f691``), fails in detailed routing. Synthesis took 68 s, the floorplan 90 s, placement 406 s and CTS 1,225 s, and the copy has 50,839 cells after CTS (43,710 before its repairs), against the 40,000 that a layout is kept to. The global route had no overflow (52,370 nets, 846,919 um, at most 26.5 % of a layer used). The detailed router reached its first iteration and was then killed by the kernel's out-of-memory handler at 23.6 GB, 12.8 minutes into the step, while a CI run and gate-level builds used the other cores. The run therefore has no slack, DRC or memory figure of a finished route. A second attempt needs a smaller copy of the store or the machine to itself, and it has not been made.

The value store and the units not named in this section have not been laid out, and ``make pnr`` as a whole has not been run.

Netlist
~~~~~~~

Both netlist targets were run on the Yosys netlist (``1_2_yosys.v``, 118 MB) of ``make synth`` on commit ``c53638f``. The netlist contains 51,940 ``DFFHQx4``, 37,403 ``DFFASRHQNx1`` and 41 ``ICGx1`` cells and 46 macros, all of which have models. ``make netlist-reset-x`` passed, with every one of the seven control outputs known at the end of reset and in all 1,000 cycles after it. Its Icarus Verilog compile took about 18 minutes and 9.9 GB, and the simulation about 8 minutes, on a machine shared with seven other jobs.

``make netlist-harness`` has no result. On the netlist of ``c53638f``, Verilator's front end had used 8.5 GB and run for 21 minutes, with 4.5 minutes of processor time, without writing any C++ when it was stopped to free memory for the Icarus Verilog run. On the netlist of ``a3a5d62`` (122.6 MB), with no other synthesis, layout or netlist job running, the front end reached 8.76 GB within five minutes, stayed there at full use of one core, and had written no C++ and no log line when it was stopped after 62 minutes (3,739 s). Verilator's memory therefore did not reach the 20 GB limit, and the front end did not finish in the time given to it. On the netlist of ``578edf2``, one change was tried to cut the front end's work: module inlining off (``make netlist-harness NETLIST_VFLAGS=-fno-inline``). Its memory rose the same way (8.74 GB after 6.5 minutes, when it was stopped). A second run added ``--dump-tree`` to see how far the front end gets. It wrote a stage dump (about 1.4 GB each, deleted as the next appeared) for every stage up to ``035_const``, the constant folding after V3Inst, in 16 minutes, and then made no progress in the following stage for the 13 minutes left of its 29-minute limit, with a peak of 9.2 GB. The netlist cannot be simulated by Verilator in the time tried, the cause is the time of that one stage rather than memory, and the dumps do not name the stage. No gate-level lockstep result exists, so ``make netlist-test`` as a whole has none either. The harness shell was checked only with ``verilator --lint-only`` on the RTL top renamed ``sbp_top_gates``. The reset testbench and ``ports.py`` were also checked on a stand-in top with the netlist's ports, where an unknown ``pslverr`` or rename hit fails the test.

Runs
----

Each row is one run, roughly in the order of the commits. Slacks are the worst setup slack in picoseconds as synthesized and, where the step ran, after the floorplan repair. Pass means that the target passed. Met as synthesized means that the slack was not negative and the floorplan step was not run or not recorded, and Met that the stage was not recorded. A commit written as "from X" is explained under `Units alone`_.

.. csv-table::
   :header-rows: 1
   :widths: 13 20 15 24 28

   Commit, Target, Result, Key figure, Note
   ``9239645``, "``make synth`` on a copy of the sources", Fail, "-25,956.1, then -3,385.9 (-1,429.9 without the reset)", "Reset used as data, ``tage_ops_q`` of 4,992 bits over the limit"
   Not recorded, ``make synth``, Not finished, "ABC stopped after 45 min", "Speed script, assertion in ``u_vp.u_record``"
   Not recorded, ``make synth``, Not finished, "5,400 s step limit", "Speed script, while mapping ``u_vpv``"
   ``8577746``, ``make synth-vp``, Met as synthesized, 264.7, "Speed script, floorplan not run"
   "before ``0537536``", ``make synth-ras``, Met as synthesized, "1,246.6", "Speed script, floorplan not run"
   ``0537536``, ``make synth-pwr_filter``, Met as synthesized, "1,066.1", "Speed script, floorplan not run"
   ``d35da27``, "``make synth``, ``SYNTH_TIME_LIMIT=14400``", "Fail, stopped in floorplan", "-218,124.4, then -11,039.7 (-1,230.5 without the reset)", "Yosys merged the reset synchronizer's copy"
   ``d35da27``, ``make synth-ubtb``, Pass, "738.6, then 738.6",
   ``d35da27``, ``make synth-btb``, Pass, "1,513.2, then 1,513.2",
   ``d35da27``, ``make synth-tage``, Pass, "1,214.2, then 1,214.2",
   ``d35da27``, ``make synth-ittage``, Pass, "1,494.7, then 1,494.7",
   ``d35da27``, ``make synth-pwr``, Pass, "1,568.1, then 1,568.1",
   ``d35da27``, ``make synth-upd``, Pass, "336.8, then 336.8",
   ``d35da27``, ``make synth-vpv``, Pass, "77.6, then 77.6", "Second lane's free-slot search"
   ``cd2f2be``, ``make synth-vp``, Fail, "-514.8, then -335.4", "14 endpoints, record's serial count on ``value_s3``"
   ``cd2f2be``, "``make synth-vp``, speed script", No result, None, "Work directory lost before the end"
   ``c53638f``, "``make synth``, ``SYNTH_TIME_LIMIT=9000``", "Fail, ``timing_floorplan`` not run", "-325.3, then -2.0", "Value store arbitration and counter add"
   ``c53638f``, ``make synth-pipe``, Pass, "950.4, then 950.4",
   ``c53638f``, ``make synth-hist``, Pass, "1,359.5, then 1,359.5",
   ``c53638f``, ``make synth-ftq``, Pass, "1,083.8, then 1,083.8",
   ``c53638f``, ``make netlist-reset-x``, Pass, "7 controls known for 1,000 cycles", "18 min and 9.9 GB to compile"
   ``c53638f``, ``make netlist-harness``, Not finished, "8.5 GB after 21 min", "Stopped in Verilator's front end"
   ``c53638f``, ``make pnr-pipe``, Pass, "505.9 setup at WC, 39.4 hold at BC", "Finish and report through ``do-`` targets"
   ``3d44577``, ``make pnr-ittage``, Fail in CTS, "-1.8 hold after 1,372 buffers", "``RSZ-0060`` buffer limit on input paths"
   "from ``5c18da1``", ``make synth-upd``, Pass, "667.9, then 667.9", "Update engine split, ``SYNTH_CORES=1``"
   ``274a632``, ``make synth-ftq``, Pass, "1,051.4, then 1,051.4", "Decisions registered a cycle early"
   "from ``4f35762``", ``make synth-vpv``, Met, 623.5, "Free slots found from flops alone"
   "from ``a0786f9``", ``make synth-vp``, Pass, "60.9, then 60.9", "Per-case bank arbitration"
   ``191c7ef``, ``make synth``, "Fail, stopped in floorplan", -708.1, "Seven-term counter add, store -351.1"
   "from ``a51ac09``", ``make synth-pwr``, Met as synthesized, "1,543.1", "Counter events added a cycle late"
   ``16c5767``, ``make pnr-ras``, Not finished, "33,009 instances", "Detailed routing at 30 %, 4,284 violations"
   "from ``97867ae``", ``make synth-upd``, Met as synthesized, 635.1, "Pairwise mask-port compare, ``SYNTH_CORES=2``"
   ``d59c67c``, ``make synth``, Pass, "76.0, then 76.0", "Drop-mark path and update read count at risk, both restructured after the run"
   ``0d736ec``, ``make pnr-ittage``, Fail, "1,281.7 setup at WC, 25.2 hold at BC, 2 DRC", "Ports against ``clk_core``, spacing at the ``clk_i`` pin"
   ``a3a5d62``, ``make synth``, Pass, "289.7, then 321.3", "Worst path through the S3 override to ``fetch_block_o``"
   ``a3a5d62``, ``make netlist-harness``, Not finished, "8.76 GB after 62 min", "Stopped in Verilator's front end, no C++ written"
   ``d319da2``, ``make synth``, Pass, "208.6, then 208.6", "Drop-mark path at risk again, restructured after the run"
   ``578edf2``, ``make synth``, Pass, "256.4, then 256.4", "Queue head through the landing decision to the queue level"
   ``578edf2``, "``make netlist-harness``, ``-fno-inline``", Not finished, "8.74 GB after 6.5 min", "Stopped to add ``--dump-tree``"
   ``578edf2``, "``make netlist-harness``, ``-fno-inline --dump-tree``", Not finished, "9.2 GB after 29 min", "Stages up to ``035_const`` in 16 min, then no progress"
   ``b4abde4``, ``make pnr-tage``, Fail in CTS, "-190.4 hold before the repair, 4,102 buffers", "``RSZ-0060`` buffer limit, core clock latency 118 ps"
   ``b4abde4``, ``make pnr-btb``, Fail in global routing, "28 overflowed edges", "Core clock latency 118 ps, 3,032 hold buffers"
   ``18392c5``, ``make pnr-tage``, Pass, "825.2 setup at WC, 18.3 hold at BC", "Core clock latency 270 ps"
   ``18392c5``, ``make pnr-btb``, Fail in global routing, "34 overflowed edges, then ``GRT-0232``", "Table macro 2 um from the pin edge"
   ``18392c5``, ``make pnr-pwr``, Not finished, "779 router violations after the second iteration", "Stopped in detailed routing"
   ``771aeb0``, ``make pnr-ittage``, Fail, "1,517.2 setup at WC, -5.3 hold at BC, 0 DRC", "Output ``meta_o[3]`` against ``clk_core``, tree 79.7 ps"
   ``8901bc8``, ``make synth-vp``, Pass, "290.8, then 290.8", "Queue head through the landing decision to the queue level"
   ``f44665f``, ``make pnr-ras``, Pass, "526.1 setup at WC, 9.1 hold at BC", "30,133 cells, 11.5 GB"
   ``5599281``, ``make pnr-pwr``, Pass, "1,064.9 setup at WC, 35.5 hold at BC", "17,096 cells, 7.3 GB"
   ``f980b86``, ``make pnr-ubtb``, Pass, "205.9 setup at WC, 45.7 hold at BC", "``HintWindows 256``, 32,232 cells, 12.5 GB"
   ``49ab6be``, ``make pnr-vpv``, Fail, "192.7 setup at WC, -3.3 hold at BC, 0 DRC", "``Depth 16``, output ``vflush_o[6]`` against ``clk_core``"
   ``49ab6be``, ``make pnr-hist``, Pass, "450.7 setup at WC, 2.0 hold at BC", "``Tables 7 GlobalBits 512``, 32,114 cells, 10.8 GB"
   ``98f00b6``, ``make synth``, Pass, "329.6, then 329.6", "Every class at least 300 ps, 898,158 cells"
   ``2ab6da4``, ``make synth``, Pass, "379.4, then 381.6", "Every class at least 300 ps, 913,525 cells, with the stale bits"
   ``c92fc6e``, ``make pnr-ftq``, Pass, "720.7 setup at WC, 38.9 hold at BC", "``Depth 16``, 36,924 cells, 16.7 GB, hold margin 50 ps"
   ``c6f3254``, ``make pnr-upd``, Pass, "199.6 setup at WC, 36.3 hold at BC", "``QueueDepth 4 BufferRows 2 TageLanes 4``, 59,185 cells, 19.7 GB"
   ``62db248``, ``make pnr-pwr_filter``, Pass, "552.4 setup at WC, 47.1 hold at BC", "``Tables 2``, 32,821 cells, 11.5 GB"
   ``754d87f``, ``make pnr-vpv``, Pass, "184.8 setup at WC, 23.6 hold at BC", "``Depth 16``, 19,600 cells, 8.3 GB, hold margin 50 ps"
   ``0e8e18f``, "``make pnr-vp PNR_TOPS_vp=sbp_vp_trainq``", Pass, "457.9 setup at WC, 24.7 hold at BC", "``Depth 8``, 34,652 cells, 12.4 GB"
   ``0e8e18f``, "``make pnr-vp PNR_TOPS_vp=sbp_vp_pattern``", Pass, "689.0 setup at WC, 48.6 hold at BC", "``Entries 128``, 36,520 cells, 12.6 GB"
   ``0e8e18f``, "``make pnr-vp PNR_TOPS_vp=sbp_vp_record``", Pass, "219.8 setup at WC, 25.3 hold at BC", "30,278 cells, 12.1 GB"
   ``8914c37``, ``make pnr-ittage``, Pass, "1,506.3 setup at WC, 20.1 hold at BC, 1,688.6 recovery at WC, 298.9 removal at BC", "6,483 cells, 4.2 GB, hold margin 50 ps"
   ``88a9634``, ``make pnr-btb``, Pass, "948.5 setup at WC, 41.3 hold at BC, 1,237.6 recovery at WC, 251.0 removal at BC", "Own floorplan, 17,363 cells, 12.2 GB"
   ``47c9c1d``, "``make pnr-vp PNR_TOPS_vp=sbp_vp_store``", Fail, "Detailed router killed out of memory at 23.6 GB in its first iteration", "``Banks 2 WbbSlots 2``, 50,839 cells after CTS"
   ``1fd6bc2``, ``make pnr-btb``, Pass, "1,055.3 and 1,562.0 setup, 105.3 and 35.2 hold, 1,210.3 and 1,693.6 recovery, 236.2 and 258.0 removal, at WC and BC", "Full rule, own floorplan, 17,637 cells, 12.2 GB"
   ``1fd6bc2``, ``make pnr-pipe``, Fail in CTS, "19.6 hold after 1,111 buffers, short of the 50 ps margin", "``RSZ-0060`` buffer limit on 409 output endpoints"
   ``1fd6bc2``, "``SYNTH_STOP_AFTER=yosys make synth-pipe``, ``make netlist-pipe``", Pass, "``top_random_1`` in lockstep", "4,578 cells"
   ``1fd6bc2``, "``SYNTH_STOP_AFTER=yosys make synth-btb``, ``make netlist-btb``", Pass, "``top_random_1`` in lockstep", "9,735 cells"
   ``bdc74e3``, "``SYNTH_STOP_AFTER=yosys make synth-tage``, ``make netlist-tage``", Pass, "``top_random_1`` in lockstep", "10,993 cells, the RTL of ``1fd6bc2``"
   ``1fd6bc2``, ``make synth``, Pass, "381.6, then 381.6", "Every class at least 300 ps, 912,885 cells, with the read flag"
   ``bdc74e3``, ``make pnr-ittage``, Pass, "1,506.3 and 1,674.6 setup, 103.2 and 20.1 hold, 1,688.6 and 1,933.4 recovery, 243.8 and 298.9 removal, at WC and BC", "Full rule, 6,483 cells, 4.4 GB"
   ``5dc6fb8``, ``make pnr-pipe``, Pass, "422.8 and 1,172.1 setup, 101.1 and 29.1 hold, 1,887.0 and 2,018.1 recovery, 255.2 and 308.7 removal, at WC and BC", "Full rule, 6,315 cells, 3.0 GB, hold buffers up to 40 %"
