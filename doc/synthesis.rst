Synthesis and timing
====================

The design is synthesized for the ASAP7 PDK with the stock OpenROAD flow and timed at 333 MHz (3,000 ps) at the slow corner. Every table over 4 Kbit is an ASAP7 fakeram or fakeregfile macro, which the RAM wrappers in ``rtl/prim`` select when ``SBP_ASAP7_MACROS`` is defined. Everything else is standard cells of the RVT library. ``make synth`` stops after the floorplan step, so its figures include no placement or wire delay. The units are placed and routed one at a time by ``make pnr`` (see `Layout`_), and the synthesized netlist is simulated by ``make netlist-test`` (see `Gate-level simulation`_).

Running the flow
----------------

You need the OpenROAD flow scripts with ``FLOW_HOME`` pointing at their ``flow`` directory, Yosys with the ``read_slang`` frontend, and OpenROAD. Then run one of these targets from the repository root.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Target
     - Top
     - Work
   * - ``make synth``
     - ``sbp_top``
     - The whole design, with one module kept per unit
   * - ``make synth-<unit>``
     - ``sbp_<unit>``
     - One unit as its own top, from the same configuration and constraints (``pipe``, ``ubtb``, ``hist``, ``ras``, ``ftq``, ``btb``, ``tage``, ``ittage``, ``upd``, ``vp``, ``vpv``, ``pwr``, ``pwr_filter``)

The script reads the sources from ``rtl/sbp.f`` each time it runs and starts from an empty work directory. You can change its inputs with make variables.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Variable
     - Default
     - Meaning
   * - ``SYNTH_FILELIST``
     - ``rtl/sbp.f``
     - File list to synthesize, for example a copy of a tagged release
   * - ``SYNTH_TIME_LIMIT``
     - 5400
     - Limit of each step in seconds. A step that reaches it fails the target.
   * - ``SYNTH_WORK``
     - ``build/synth``
     - Work directory. Each top gets its own subdirectory.
   * - ``SYNTH_CORES``
     - ``nproc``
     - Cores the flow may use, at most 4. Set it lower when other jobs share the machine.

The script prints each step as it starts and ends and keeps its log as ``build/synth/<top>/<step>.log``. It sets ``TMPDIR`` to ``/tmp``, and ``TERM`` to ``xterm`` when it is unset or ``dumb``, because ABC can hang under a dumb terminal with a long temporary path.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Work
   * - ``yosys``
     - The flow's synthesis (``make synth`` of the flow), which also stops on any memory over 4,096 bits
   * - ``flop_arrays``
     - Lists every register and inferred memory of the elaborated design with its size in ``flop_arrays.txt``
   * - ``timing_synth``
     - Times the netlist as Yosys wrote it
   * - ``floorplan``
     - The flow's ``2_1_floorplan`` step, which repairs setup by resizing cells, swapping pins and removing buffers
   * - ``timing_floorplan``
     - Times the repaired netlist

Each timing step writes ``sbp_timing_<stage>.rpt`` in the flow's report directory and ``summary_<stage>.txt`` in the work directory. The report gives the worst setup and hold slack, the 40 worst setup endpoints, and the worst path of each path class (see `Path classes`_). The target fails when a step fails or times out, when a report or a path class is missing, when a flop array is over 4,096 bits, or when the worst setup slack after the floorplan step is negative.

Flow settings
-------------

``syn/orfs/config.mk`` holds the flow settings and ``syn/orfs/constraint.sdc`` the constraints. Both are used for the whole design and for every unit.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
   * - ``SYNTH_ARGS``
     - ``-noabc`` (the flow maps with ABC once, after its own generic synthesis)
   * - ``ABC_AREA``
     - 1, so ABC maps with the flow's area script (see `Mapping script`_)
   * - ``SYNTH_HIERARCHICAL``
     - 1, so every unit above the platform's size threshold stays a module and is reported on its own
   * - ``VERILOG_DEFINES``
     - ``-D SBP_ASAP7_MACROS``
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - The seven macros the wrappers map to: ``fakeram7_256x256``, ``fakeram_256x128``, ``fakeram_256x64``, ``fakeram7_256x32``, ``fakeram7_128x64``, ``fakeregfile_64x64``, ``fakeregfile_128x64``
   * - ``ADDER_MAP_FILE``
     - Empty
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
   * - ``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``
     - 30 %, 1, 2 um
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
   * - ``NUM_CORES``
     - ``SYNTH_CORES``, at most 4

The fakeram macros have no write mask and the fakeregfile macros have separate read and write clocks. The wrappers tie the register-file mask to all ones and both of its clocks to ``clk_i``.

Mapping script
~~~~~~~~~~~~~~

ABC maps the kept modules one after another on one core, so the Yosys step takes the sum of their times. The flow's speed script repeats its structural synthesis and mapping five times on every module, and on this design it fails in two ways. ABC stops on an internal assertion (``Gia_ManAppendAnd``) in the SOP balancing (``&if -g``) of the value record's netlist from the first whole-design run, and on the value store it had finished only two of its five rounds after 1,742 s. The area script computes choices once, maps once and then sizes the gates. The table gives the ABC time of each script on the ABC input that Yosys wrote for each module (its node count in brackets), run again with ``yosys-abc`` on a machine that was busy with other jobs. The record's and the tracker's inputs are from the two whole-design runs that did not finish (the record before it was rewritten), and the store's input is from ``make synth-vp`` on commit ``d35da27``.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Module
     - Speed script
     - Area script
   * - ``u_vp.u_record`` (38,160 nodes)
     - Stops on the assertion after 134 s, in its second round
     - 176 s
   * - ``u_vp.u_store`` (59,551 nodes)
     - 1,742 s for the first two of five rounds (``&synch2`` 627 s and 461 s), not run to the end
     - 1,484 s
   * - ``u_vpv`` (65,871 nodes)
     - Not run
     - 530 s

Constraints
-----------

All figures are in picoseconds, the unit of the ASAP7 libraries.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock period
     - 3000
     - ``clk_i``
   * - Input delay, maximum
     - 600
     - Every input except ``clk_i``
   * - Input delay, minimum
     - 100
     - Every input except ``clk_i``
   * - Output delay, maximum
     - 600
     - Every output
   * - Output delay, minimum
     - 100
     - Every output
   * - Driving cell
     - ``BUFx2_ASAP7_75t_R``
     - Every input except ``clk_i``
   * - Load
     - 2 fF
     - Every output

The maximum delays give the surrounding core 20 % of the cycle on each side of a port. The only exception is a false path to every asynchronous set and clear pin. Before placement the reset nets are unbuffered, so their recovery and removal checks would only measure the missing reset tree. The exception must be removed once the reset tree is built by placement and clock tree synthesis.

Clocks are ideal and nets have no wire parasitics before placement. The hold figures at the fast corner are therefore only a check of the library hold times against the shortest logic, and the setup figures leave out wire delay.

Path classes
------------

Besides the worst endpoints, the timing report gives the worst path of each class below. A class without a start pattern starts at every input and every register or macro output except the reset synchronizer (``u_reset_sync``), so that a reset used as data does not hide the other paths of the class. Paths from the reset synchronizer have their own class.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Class
     - From
     - To
   * - ``without_reset_sync``
     - Every start except the reset synchronizer
     - Every endpoint
   * - ``reset_as_data``
     - ``u_reset_sync``
     - Every endpoint
   * - ``s1_loop_pc``, ``s1_loop_ubtb``
     - S1 PC (``u_pipe/s1_pc_q``), micro-BTB entries
     - S1 PC
   * - ``s1_fold_advance``
     - Every start
     - Folded history registers (``u_hist/folds_*``)
   * - ``s1_index_hash``, ``s1_index_hash_folds``
     - S1 PC, folded history registers
     - Macro inputs
   * - ``redirect_to_folds``, ``redirect_to_pc``
     - FTQ registers (redirect and checkpoint read)
     - Folded history registers, S1 PC
   * - ``s3_override_pc``, ``s3_tables_to_pc``, ``s3_to_ftq``
     - S3 registers of the pipeline and of the tables
     - S1 PC, FTQ registers
   * - ``value_s3``, ``value_s4``, ``value_s5``
     - Every start, value S4 registers, value S5 registers
     - Value S4 registers, value S5 registers, every endpoint
   * - ``unit_<instance>``
     - Every start
     - Registers and macro inputs of one unit

Memories and flop arrays
------------------------

The design contains 46 macros. No table over 4 Kbit is left in flops.

.. list-table::
   :header-rows: 1
   :widths: 20 30 10 40

   * - Unit
     - Macro
     - Count
     - Use
   * - ``sbp_btb``
     - ``fakeram7_256x256``
     - 4
     - BTB banks
   * - ``sbp_btb``
     - ``fakeram7_128x64``
     - 2
     - Far-target table banks
   * - ``sbp_tage``
     - ``fakeram7_256x32``
     - 4
     - Bimodal banks
   * - ``sbp_tage``
     - ``fakeram_256x64``
     - 16
     - Tagged tables, two banks each
   * - ``sbp_ittage``
     - ``fakeram7_128x64``, ``fakeram_256x64``
     - 2, 1
     - Tagged tables
   * - ``sbp_ftq``
     - ``fakeregfile_64x64``
     - 5
     - Retire-time metadata
   * - ``sbp_vp``
     - ``fakeram7_256x256``, ``fakeram_256x128``
     - 8, 4
     - Value store banks

Every register variable and every memory that Yosys infers must hold at most 4,096 bits. The ``flop_arrays`` step counts the bits of each one in the elaborated design, folding the elements of an unpacked array into the array. The table lists every array of 2,048 bits or more, as measured by ``make synth``. An array whose flops Yosys named after an output port is listed under the port.

.. list-table::
   :header-rows: 1
   :widths: 15 30 25 10 20

   * - Bits
     - Instance
     - Array
     - Kind
     - Limit
   * - 4,992
     - ``u_upd``
     - ``tage_ops_q``
     - flops
     - over
   * - 4,096
     - ``u_ubtb/u_hints``
     - ``hints_q``
     - flops
     - met
   * - 4,096
     - ``u_vpv``
     - ``value_q``
     - flops
     - met
   * - 4,032
     - ``u_ubtb``
     - ``entry_q``
     - flops
     - met
   * - 3,120
     - ``u_upd``
     - ``btb_ops_q``, ``itt_ops_q``
     - flops
     - met
   * - 2,688
     - ``u_vp/u_store``
     - ``wbb_narrow_q``
     - flops
     - met
   * - 2,592
     - ``u_ras``
     - ``spec_q``
     - memory
     - met
   * - 2,432
     - ``u_vp/u_store``
     - ``wbb_wide_q``
     - flops
     - met
   * - 2,256
     - ``u_ftq``
     - ``start_q``, ``target_q``, ``first_target_q``, ``second_target_q``
     - memory
     - met
   * - 2,112
     - ``u_ftq``
     - ``s3_q``
     - memory
     - met

Runs of the current design
--------------------------

Run of commit c53638f
~~~~~~~~~~~~~~~~~~~~~

``make synth`` was run on commit ``c53638f`` with ``SYNTH_TIME_LIMIT=9000`` and four cores, on a machine shared with simulations and unit runs. It is the first whole-design run after the reset synchronizer's copy was made self-holding and the record's in-flight count became a tree. It predates the FTQ's registered allocation decision, the update engine split with its read counters, the value predictor's wide-way and hold rules, the value store's per-case arbitration and the tracker's restructured free-slot search, none of which it includes. The Yosys step took 3,803 s. The design has 89,389 registers and 46 macros, and no flop array is over 4,096 bits (344 arrays and memories, the largest 4,096 bits).

As synthesized (step ``timing_synth``, slow corner), the worst setup slack is -325.3 ps, the total negative slack -684,955.5 ps, and 3,071 endpoints fail. The worst hold slack at the fast corner, with ideal clocks, is 8.4 ps. The reset synchronizer no longer limits any path (class ``reset_as_data`` 1,078.2 ps).

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 29 29

   * - Class
     - Slack (ps)
     - Cells
     - Start
     - End
   * - ``without_reset_sync``, ``unit_u_vp``
     - -325.3
     - 87
     - ``u_btb/sweep_busy_o``
     - ``u_vp/u_store/g_bank[2].g_macro[0]`` (``we_in``)
   * - ``unit_u_pwr``
     - -252.4
     - 78
     - ``u_upd/lane_valid_q[8]``
     - ``u_pwr/g_counter[13].value_q[62]``
   * - ``unit_u_vpv``
     - 107.9
     - 69
     - ``u_ftq/head_o[1]``
     - ``u_vpv/value_q[3962]``
   * - ``unit_u_pwr_filter``
     - 269.3
     - 65
     - ``u_upd/lane_valid_q[8]``
     - ``u_pwr_filter/g_table[4].set_q[412]``
   * - ``s1_index_hash``
     - 303.9
     - 63
     - ``u_pipe/s1_pc_q[5]``
     - ``u_vp/u_store/g_bank[2].g_macro[0]``
   * - ``unit_u_upd``
     - 327.0
     - 67
     - ``u_upd/lane_valid_q[8]``
     - ``u_upd/g_tage[6].u_tage_wbb/state_q[1]``
   * - ``unit_u_hist``
     - 453.3
     - 66
     - ``u_btb/sweep_busy_o``
     - ``u_hist/ghist_q[805]``
   * - ``unit_u_tage``
     - 492.4
     - 58
     - ``u_upd/lane_valid_q[8]``
     - ``u_tage/g_table[1].g_bank[0]`` macro
   * - ``value_s3``
     - 586.5
     - 63
     - ``u_btb/sweep_busy_o``
     - ``u_vp/s4_lane_q[310]``
   * - ``unit_u_ubtb``
     - 632.2
     - 47
     - ``u_ftq/head_o[0]``
     - ``u_ubtb/entry_q[177]``
   * - ``s1_fold_advance``
     - 688.1
     - 60
     - ``u_btb/sweep_busy_o``
     - ``u_hist/folds_o[32]``
   * - ``unit_u_ftq``
     - 748.5
     - 58
     - ``u_btb/sweep_busy_o``
     - ``u_ftq/s3_done_q[17]``
   * - ``unit_u_ittage``
     - 803.1
     - 56
     - ``u_btb/sweep_busy_o``
     - ``u_ittage/g_table[1]`` macro
   * - ``unit_u_btb``
     - 842.0
     - 56
     - ``u_btb/sweep_busy_o``
     - ``u_btb/g_btb_bank[1]`` macro
   * - ``value_s5``
     - 878.6
     - 57
     - ``u_vp/s5_idx_q[0]``
     - ``u_vpv/value_q[3962]``
   * - ``redirect_to_pc``, ``unit_u_pipe``
     - 920.5
     - 45
     - ``u_ftq/head_o[0]``
     - ``u_pipe/s1_pc_q[19]``
   * - ``unit_u_ras``
     - 960.9
     - 41
     - ``u_ftq/head_o[0]``
     - ``u_ras/ckpt_o[17]``
   * - ``redirect_to_folds``
     - 976.4
     - 50
     - ``u_ftq/redirect_idx[2]``
     - ``u_hist/folds_o[160]``
   * - ``s3_tables_to_pc``
     - 1,543.5
     - 47
     - ``u_tage/meta_o[23]``
     - ``u_pipe/s1_pc_q[44]``
   * - ``s1_loop_pc``
     - 1,559.1
     - 33
     - ``u_pipe/s1_pc_q[5]``
     - ``u_pipe/s1_pc_q[39]``
   * - ``value_s4``
     - 1,577.2
     - 32
     - ``u_vp/s4_lane_q[282]``
     - ``u_vp/s5_lane_q[110]``
   * - ``s3_to_ftq``
     - 1,583.7
     - 34
     - ``u_pipe/s3_q[77]``
     - ``u_ftq/s3_done_q[17]``
   * - ``s1_index_hash_folds``
     - 1,848.5
     - 29
     - ``u_hist/folds_o[123]``
     - ``u_tage/g_table[3].g_bank[0]`` macro
   * - ``s1_loop_ubtb``
     - 1,976.6
     - 26
     - ``u_ubtb/valid_q[63]``
     - ``u_pipe/s1_pc_q[39]``
   * - ``s3_override_pc``
     - 2,034.7
     - 29
     - ``u_pipe/s3_q[78]``
     - ``u_pipe/s1_pc_q[44]``

The two failing classes and the weakest at-risk ones were restructured in the RTL after this run, without a change at the ports:

* The worst path runs through the BTB's and TAGE's S3 answer into the pipeline's override, which squashes the S1 lookup in the same cycle, and then through about 900 ps of the value store's bank arbitration to the macro pins. The store now computes its fetch and write-back choices and every macro input for each case of the S1 lookup (none, served by the buffer, or a read of one of the four banks) from registered state and the early S1 set, and the late lookup valid only selects among them. ``make synth-vp`` on the changed store passes, with a worst slack of 60.9 ps in the training queue's drop-mark assignment (from ``u_store/sweep_busy_o`` to ``u_trainq/marks_q``), which is flop to flop and at risk.
* ``unit_u_pwr`` ends in the 64-bit add of ``SRAM_RD_TOTAL``, behind the TAGE chip enables that the presence filter decides late. See the power unit's figures below for the change.
* The tracker's free-slot search now finds both free slots from flops alone, and the redirect only selects between them. ``make synth-vpv`` went from 77.6 ps to 623.5 ps of slack.
* The classes that started at ``u_ftq/count_q`` in the run of ``d35da27`` now start elsewhere, and the FTQ's allocation, retire and redirect-survival decisions have also been registered a cycle early since.

The floorplan step's repair resized 723 cells in 6,431 s and ended with a worst setup slack of -2.0 ps and 10 failing endpoints, all at the inputs of the value store's macros on the path above, which has been restructured since. The step was still writing its final metrics when these figures were taken, so ``timing_floorplan`` had not run, no class figure after the floorplan is given, and the target did not pass on this commit.

The whole design has not been synthesized on the final commit. A run of commit ``191c7ef`` includes the FTQ's registered decisions, the update engine split with the two new read counters and the value predictor's wide-way and hold rules, but not the value store's per-case arbitration, the counters' late add or the tracker's new free-slot search. Its Yosys step took 5,123 s, and the design has 93,349 registers, 46 macros and no flop array over 4,096 bits (351 arrays and memories). As synthesized, the worst setup slack is -708.1 ps, the total negative slack -813,805.0 ps, and 3,146 endpoints fail. The worst path ends at ``u_pwr/g_counter[13].value_q[43]`` (``SRAM_RD_TOTAL``, whose sum grew from five to seven terms with the new counters), and the value store's macro inputs fail by 351.1 ps, which are the two paths changed afterwards. ``unit_u_vpv`` has 147.5 ps, ``s1_index_hash`` 269.4 ps, ``unit_u_pwr_filter`` 415.9 ps, ``unit_u_upd`` 470.9 ps, ``unit_u_hist`` 490.9 ps, ``value_s3`` 591.7 ps and ``unit_u_ftq`` 701.4 ps of slack. The run was stopped in the floorplan step, because it no longer matched the design.

Earlier runs
~~~~~~~~~~~~

Before the change to the area script, two runs of ``make synth`` on the design with the context component, the presence filter and the clock groups did not finish. In the first, ABC stopped on an internal assertion (``Gia_ManAppendAnd``) while it mapped ``u_vp.u_record``, after 45 minutes. The ABC input saved from that run stops in the same way when it is mapped again (see `Mapping script`_). In the second, the Yosys step reached the 5,400 s step limit of ``syn/orfs/run.sh`` after ABC had mapped ``u_vp.u_store`` and ``u_vp.u_trainq``, while it mapped ``u_vpv``, on a machine that was running simulations at the same time.

``make synth`` was then run on commit ``d35da27`` with the area script (see `Mapping script`_), with ``SYNTH_TIME_LIMIT=14400`` because the Yosys step had not fitted before, on a machine shared with other jobs. The Yosys step took 3,278 s, inside the default limit of 5,400 s. The floorplan step's repair resized 18 cells in 1,514 s and ended with a worst setup slack of -11,039.7 ps and 30,625 failing endpoints, still led by the reset net described below. The run was stopped while the floorplan step wrote its final metrics, after 58 minutes in that step, so ``timing_floorplan`` did not run, the target did not pass, and no class figure after the floorplan is given. The design has 89,388 registers and 46 macros, and no flop array is over 4,096 bits (``u_ubtb/u_hints`` ``hints_q`` and ``tag_q`` and ``u_vpv`` ``value_q`` hold exactly 4,096).

The timing of the netlist as synthesized (step ``timing_synth``, slow corner) is given below. The worst setup slack is -218,124.4 ps, the total negative slack -6,503,684,006.5 ps, and 30,776 endpoints fail. The worst hold slack at the fast corner, with ideal clocks, is 8.4 ps. In the run, the report script left the reset synchronizer out by a ``-from`` false path on its register outputs, which OpenSTA does not accept as start points, so the classes without it still showed the reset path. The script now uses ``-through`` those outputs, and the class figures below come from it, run again on the same netlist.

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 29 29

   * - Class
     - Slack (ps)
     - Cells
     - Start
     - End
   * - ``reset_as_data``
     - -218,124.4
     - 10
     - ``u_reset_sync.ready_o``
     - ``u_pwr/g_counter[21].value_q[48]``
   * - ``without_reset_sync``
     - -1,230.5
     - 54
     - ``u_ftq/count_q[0]``
     - ``u_vp/u_store/g_bank[1].g_macro[0].u_macro``
   * - ``s1_loop_pc``
     - 1,609.7
     - 31
     - ``u_pipe/s1_pc_q[13]``
     - ``u_pipe/s1_pc_q[37]``
   * - ``s1_loop_ubtb``
     - 1,964.7
     - 25
     - ``u_ubtb/valid_q[49]``
     - ``u_pipe/s1_pc_q[37]``
   * - ``s1_fold_advance``
     - 61.4
     - 21
     - ``u_ftq/count_q[0]``
     - ``u_hist/folds_o[18]``
   * - ``s1_index_hash``
     - 179.2
     - 69
     - ``u_pipe/s1_pc_q[13]``
     - ``u_vp/u_store/g_bank[1].g_macro[0].u_macro``
   * - ``s1_index_hash_folds``
     - 1,834.2
     - 29
     - ``u_hist/folds_o[96]``
     - ``u_tage/g_table[0].g_bank[0].u_port.u_sram``
   * - ``redirect_to_folds``
     - 61.4
     - 21
     - ``u_ftq/count_q[0]``
     - ``u_hist/folds_o[18]``
   * - ``redirect_to_pc``
     - 481.2
     - 11
     - ``u_ftq/count_q[0]``
     - ``u_pipe/s1_pc_q[31]``
   * - ``s3_override_pc``
     - 1,817.5
     - 25
     - ``u_pipe/s3_q[79]``
     - ``u_pipe/s1_pc_q[31]``
   * - ``s3_tables_to_pc``
     - 1,323.6
     - 38
     - ``u_tage/s3_row_q[141]``
     - ``u_pipe/s1_pc_q[31]``
   * - ``s3_to_ftq``
     - 1,355.3
     - 36
     - ``u_pipe/s3_q[79]``
     - ``u_ftq/issued_q[36]``
   * - ``value_s3``
     - -658.6
     - 86
     - ``u_vp/u_store/s3_slot_q[0]``
     - ``u_vp/s4_lane_q[664]``
   * - ``value_s4``
     - 1,586.8
     - 34
     - ``u_vp/s4_lane_q[662]``
     - ``u_vp/s5_lane_q[263]``
   * - ``value_s5``
     - 842.3
     - 56
     - ``u_vp/s5_idx_q[0]``
     - ``u_vpv/tag_q[1221]``
   * - ``unit_u_btb``
     - 98.8
     - 18
     - ``u_ftq/count_q[0]``
     - ``u_btb/g_btb_bank[1].u_port.u_sram``
   * - ``unit_u_ftq``
     - 19.0
     - 22
     - ``u_ftq/count_q[0]``
     - ``u_ftq/issued_q[36]``
   * - ``unit_u_hist``
     - -74.5
     - 24
     - ``u_ftq/count_q[0]``
     - ``u_hist/ghist_q[708]``
   * - ``unit_u_ittage``
     - 57.5
     - 18
     - ``u_ftq/count_q[0]``
     - ``u_ittage/g_table[1].u_port.u_sram``
   * - ``unit_u_pipe``
     - 457.0
     - 12
     - ``u_ftq/count_q[0]``
     - ``u_pipe/s2_q[121]``
   * - ``unit_u_pwr``
     - -742.8
     - 40
     - ``u_ftq/count_q[0]``
     - ``u_pwr/g_counter[13].value_q[48]``
   * - ``unit_u_pwr_filter``
     - -227.0
     - 26
     - ``u_ftq/count_q[0]``
     - ``u_pwr_filter/g_table[7].set_q[400]``
   * - ``unit_u_ras``
     - 1,039.3
     - 48
     - ``u_ftq/head_o[0]``
     - ``u_ras/ckpt_o[23]``
   * - ``unit_u_tage``
     - -47.0
     - 21
     - ``u_ftq/count_q[0]``
     - ``u_tage/g_table[7].g_bank[0].u_port.u_sram``
   * - ``unit_u_ubtb``
     - 168.5
     - 19
     - ``u_ftq/count_q[0]``
     - ``u_ubtb/plru_q[40]``
   * - ``unit_u_upd``
     - -168.9
     - 26
     - ``u_ftq/count_q[0]``
     - ``u_upd/g_tage[6].u_tage_wbb/state_q[1]``
   * - ``unit_u_vp``
     - -1,230.5
     - 54
     - ``u_ftq/count_q[0]``
     - ``u_vp/u_store/g_bank[1].g_macro[0].u_macro``
   * - ``unit_u_vpv``
     - 188.7
     - 65
     - ``u_ftq/head_o[1]``
     - ``u_vpv/pending_off_q[0]``

Three findings account for the failing paths.

- The synchronized reset is used as data again. The reset synchronizer keeps a copy of its last stage for ``ready_o``, but the copy has the same input, clock and reset as the last stage, and Yosys merges the two flops. The remaining flop drives the reset net (37,403 loads through one inverter, 176,598 ps before placement) and the pipeline's S1 qualification (``ready_i``), so the ``reset_as_data`` class fails by 218,124.4 ps. A ``(* keep *)`` attribute does not stop the merge in this Yosys. Giving the copy its own next state (``ready_q <= ready_q | sync_q[Stages-2]``, the same value in every cycle) keeps it separate.
- The same net also slows paths that do not start at the synchronizer. ``ready_i`` and the FTQ's allocation ready meet in one gate of the S1 advance logic in ``u_pipe``, and the reset net's slew makes the next gate 1,829.8 ps. The worst path without the synchronizer (from the FTQ's count register to the write enable of a value-store macro, -1,230.5 ps) and the failing unit classes (``u_pwr``, ``u_pwr_filter``, ``u_upd``, ``u_hist``, ``u_tage``) cross that gate, so these figures are not yet a measure of the logic.
- The value predictor's S3 path (``value_s3``) fails by 658.6 ps over 86 cells, with no slow gate on it. It runs from the value store's S3 buffer slot register (``u_vp/u_store/s3_slot_q``) to the S4 lane registers. ``make synth-vp`` on commit ``cd2f2be`` shows the same path at -514.8 ps (see below).

Two changes were made after these runs and have not been synthesized. The reset synchronizer's copy now holds itself set as described above, and a small Yosys run of ``sbp_reset_sync`` alone keeps its three flops. The value record now adds the in-flight counts of each way in a tree of pairs, six adder levels deep, where the path of ``value_s3`` went through 48 additions in series.

The record's commit lanes, redirect, retire and S3 write were written as variable-index writes into the whole 1,680-bit record array. Yosys builds each one as a mux over the whole array, so the record held 32 muxes and 21 masked muxes of 1,680 bits in series. A rewrite that updates each entry from its own conditions leaves no mux wider than one entry. It was checked sequentially equivalent to the old record with ``yosys-abc dsec`` from the reset state, and it is part of commit ``6000926`` (not of ``d35da27``). In ``make synth-vp`` on commit ``cd2f2be``, ABC mapped the rewritten record in under a minute with the area script.

The units below were synthesized alone with ``make synth-<unit>`` from the same configuration and constraints, with the 600 ps input and output delays on every port. The reset synchronizer class does not apply to a unit. The first slack is the netlist as synthesized (step ``timing_synth``) and the second is after the floorplan repair (step ``timing_floorplan``), both at the slow corner. In a unit alone, the worst path is often a path from an input port straight to an output port, which spends both port delays (1,200 ps) and runs between units in the whole design.

.. list-table::
   :header-rows: 1
   :widths: 13 11 8 14 10 10 34

   * - Unit
     - Commit
     - ABC script
     - Setup worst slack (ps), synthesis and floorplan
     - Registers
     - Largest flop array (bits)
     - Worst path
   * - ``sbp_pipe``
     - ``c53638f``
     - area
     - 950.4 and 950.4
     - 321
     - 140
     - BTB response to the pipeline control output, through the S3 override (port to port): ``btb_rsp_i[140]`` to ``ctrl_o[41]``, 28 cells
   * - ``sbp_ubtb``
     - ``d35da27``
     - area
     - 738.6 and 738.6
     - 11,327
     - 4,096
     - Lookup PC to the micro-BTB response (port to port, the S1 loop): ``lookup_i[52]`` to ``rsp_o[55]``, 24 cells
   * - ``sbp_btb``
     - ``d35da27``
     - area
     - 1,513.2 and 1,513.2
     - 591
     - 256
     - Lookup request to the bank grant of the update port (port to port): ``lookup_i[67]`` to ``bank_gnt_o[3]``, 7 cells
   * - ``sbp_tage``
     - ``d35da27``
     - area
     - 1,214.2 and 1,214.2
     - 853
     - 512
     - Lookup request to the SRAM read count (port to port): ``lookup_i[67]`` to ``perf_sram_rd_tage_o[2]``, 15 cells
   * - ``sbp_ittage``
     - ``d35da27``
     - area
     - 1,494.7 and 1,494.7
     - 315
     - 192
     - Lookup request to the bank grant of the update port (port to port): ``lookup_i[67]`` to ``bank_gnt_o[0]``, 7 cells
   * - ``sbp_pwr``
     - ``d35da27``
     - area
     - 1,568.1 and 1,568.1
     - 1,878
     - 64
     - Work inputs to the clock enables (port to port): ``work_i[11]`` to ``clock_en_o[4]``, 7 cells
   * - ``sbp_upd``
     - ``d35da27``
     - area
     - 336.8 and 336.8
     - 16,063
     - 3,120
     - Sweep busy input through a TAGE write-back buffer to the ageing set register (input to register): ``sweep_busy_i[2]`` to ``age_set_q[10]``, 51 cells
   * - ``sbp_vpv``
     - ``d35da27``
     - area
     - 77.6 and 77.6
     - 5,958
     - 4,096
     - Redirect input through lane 0's release squash, lane 1's first-free-slot search over 64 entries and the slot decode to a tracker tag register (input to register): ``redirect_i[152]`` to ``tag_q[1660]``, 61 cells
   * - ``sbp_vp``
     - ``cd2f2be``
     - area
     - -514.8 and -335.4 (14 failing endpoints)
     - 14,935
     - 3,168
     - Value store's S3 buffer slot register through the S3 row select (11 cells) and the record's query count (79 cells) to the S4 lane registers: ``u_store/s3_slot_q[0]`` to ``s4_lane_q[287]``, 98 cells after the floorplan repair
   * - ``sbp_vp``
     - ``8577746``
     - speed
     - 264.7, floorplan not run
     - 14,935
     - 3,168
     - Training queue head register through the buffer set match, the pattern-table read and the training into a narrow buffer row. The commit port ends in registers and meets 3,000 ps with the input delay (1,279.0 ps into the record).
   * - ``sbp_pwr_filter``
     - ``0537536``
     - speed
     - 1,066.1, floorplan not run
     - 16,384
     - 2,048
     - Lookup PC through the index hash, the set read and the tag compare to ``present_o``, which feeds the S1 chip enables (16 cells)
   * - ``sbp_ftq``
     - ``c53638f``
     - area
     - 1,083.8 and 1,083.8
     - 14,747
     - 2,256
     - S3 write to the redirect output (port to port): ``s3_write_i[401]`` to ``redirect_o[25]``, 15 cells
   * - ``sbp_ftq``
     - ``274a632``
     - area
     - 1,051.4 and 1,051.4
     - 14,749
     - 2,256
     - Value flush hold through the retire, the apply check of the redirect and the corrected range of the waiting block to the fetch port (port to port): ``vflush_pending_idx_i[3]`` to ``fetch_block_o[34]``, 18 cells
   * - ``sbp_hist``
     - ``c53638f``
     - area
     - 1,359.5 and 1,359.5
     - 1,870
     - 1,024
     - Redirect to the folded registers (input to register): ``redirect_i[36]`` to ``folds_o[152]``, 27 cells
   * - ``sbp_ras``
     - before ``0537536``
     - speed
     - 1,246.6, floorplan not run
     - 4,144
     - 2,592
     - Redirect to the restored top

``sbp_vp`` on commit ``cd2f2be`` fails, and the failing path is the ``value_s3`` class of the whole design. Its depth is mostly the record's count of older instances of each way, which adds 48 entries one after another. A run of make synth-vp with the speed script on the same commit, to measure how much of the failure comes from the area script, lost its work directory before it ended and gave no figure. Every other unit above meets 3,000 ps, and no unit has a flop array over 4,096 bits. ``sbp_vpv`` meets by 77.6 ps, through the second lane's search for a free slot, which waits for the first lane's redirect check.

The runs marked "speed" used the flow's speed script, before the change to the area script, and were not repeated. ``sbp_ras`` was run on the RTL before the FTQ's return-target and unread-field changes, which touch no timing path named here. The two ``sbp_ftq`` rows are the unit before and after its allocation, retire and redirect-survival decisions were registered a cycle early. In the unit alone the worst paths run between ports, so they do not show the S1 path of the whole design. Whether the change recovers the ``without_reset_sync``, ``s1_fold_advance``, ``redirect_to_folds``, ``unit_u_hist``, ``unit_u_ftq`` and ``unit_u_btb`` classes of the whole design, which all started at ``u_ftq/count_q[0]``, can only be measured by ``make synth``, which has not been run on it. ``sbp_pipe`` and ``sbp_hist`` were not changed after ``c53638f``. Of the units that changed between ``d35da27`` and ``cd2f2be`` (``sbp_pipe``, ``sbp_ftq``, ``sbp_pwr``, ``sbp_pwr_filter``, ``sbp_upd`` and ``sbp_vp``), only ``sbp_vp`` was synthesized again on ``cd2f2be``.

Results of commit 9239645
-------------------------

The figures below were measured by ``make synth`` with ``SYNTH_FILELIST`` pointing at a copy of the sources of commit ``9239645``, before the changes listed above, and are kept as the last complete run of the whole design. The ``timing_synth`` step was run again on the same netlist after the report script changed. The Yosys step took 3,625 s. The flow maps every unit with ABC one after the other, so you should allow more than an hour for the whole design.

.. list-table::
   :header-rows: 1
   :widths: 20 20 15 25 20

   * - Unit
     - Standard cells
     - Macros
     - Area with macros (um2)
     - Sequential area (um2)
   * - ``u_btb``
     - 8,592
     - 6
     - 12,668.9
     - 217.2
   * - ``u_ftq``
     - 125,444
     - 5
     - 16,472.0
     - 5,377.0
   * - ``u_hist``
     - 50,730
     - 0
     - 5,609.0
     - 703.0
   * - ``u_ittage``
     - 3,446
     - 3
     - 1,802.3
     - 109.6
   * - ``u_pipe``
     - 4,083
     - 0
     - 470.8
     - 121.7
   * - ``u_pwr``
     - 13,971
     - 0
     - 1,864.8
     - 588.3
   * - ``u_ras``
     - 31,797
     - 0
     - 3,942.8
     - 1,511.2
   * - ``u_tage``
     - 9,702
     - 20
     - 13,520.5
     - 283.9
   * - ``u_ubtb``
     - 44,921
     - 0
     - 6,605.4
     - 3,075.1
   * - ``u_upd``
     - 153,786
     - 0
     - 18,785.0
     - 5,865.2
   * - ``u_vp``
     - 122,673
     - 12
     - 42,203.0
     - 3,513.9
   * - ``u_vpv``
     - 80,011
     - 0
     - 9,219.8
     - 2,069.1
   * - ``sbp_top``
     - 649,161
     - 46
     - 133,165.2
     - 23,436.0

The design has 63,834 registers. The timing of the netlist as synthesized (step ``timing_synth``) is given below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Worst setup slack, slow corner
     - -25,956.1 ps
   * - Total negative setup slack, slow corner
     - -373,599,848.6 ps
   * - Failing setup endpoints
     - 20,177
   * - Worst setup slack without the reset synchronizer as a start
     - -1,429.9 ps
   * - Worst hold slack, fast corner, ideal clocks
     - 8.4 ps

.. list-table::
   :header-rows: 1
   :widths: 22 12 8 29 29

   * - Class
     - Slack (ps)
     - Cells
     - Start
     - End
   * - ``reset_as_data``
     - -25,956.1
     - 13
     - ``u_reset_sync.sync_q[1]``
     - ``u_pwr/g_counter[21].value_q[62]``
   * - ``without_reset_sync``
     - -1,429.9
     - 76
     - ``commit_i[385]``
     - ``u_pwr/g_counter[13].value_q[27]``
   * - ``s1_loop_pc``
     - 1,745.2
     - 23
     - ``u_pipe/s1_pc_q[13]``
     - ``u_pipe/s1_pc_q[45]``
   * - ``s1_loop_ubtb``
     - 2,132.7
     - 18
     - ``u_ubtb/entry_q[1438]``
     - ``u_pipe/s1_pc_q[45]``
   * - ``s1_fold_advance``
     - 683.7
     - 48
     - ``u_ftq/redirect_idx[2]``
     - ``u_hist/folds_o[159]``
   * - ``s1_index_hash``
     - 552.5
     - 50
     - ``u_pipe/s1_pc_q[13]``
     - ``u_vp/u_store`` value macro, bank 0
   * - ``s1_index_hash_folds``
     - 2,462.6
     - 11
     - ``u_hist/folds_o[105]``
     - ``u_tage`` table 1 macro, bank 0
   * - ``redirect_to_folds``
     - 683.7
     - 48
     - ``u_ftq/redirect_idx[2]``
     - ``u_hist/folds_o[159]``
   * - ``redirect_to_pc``
     - 830.6
     - 52
     - ``u_ftq/redirect_idx[2]``
     - ``u_pipe/s1_pc_q[10]``
   * - ``s3_override_pc``
     - 2,302.5
     - 14
     - ``u_pipe/s3_q[41]``
     - ``u_pipe/s1_pc_q[13]``
   * - ``s3_tables_to_pc``
     - 1,589.8
     - 28
     - ``u_tage/meta_o[51]``
     - ``u_pipe/s1_pc_q[34]``
   * - ``s3_to_ftq``
     - 1,785.7
     - 23
     - ``u_pipe/s3_q[41]``
     - ``u_ftq/valid_q[1]``
   * - ``value_s3``
     - 598.9
     - 48
     - ``u_vp/u_store/s3_slot_q[0]``
     - ``u_vp/s4_lane_q[101]``
   * - ``value_s4``
     - 2,688.3
     - 5
     - ``u_vp/s4_idx_q[3]``
     - ``u_vp/s5_lane_q[70]``
   * - ``value_s5``
     - 1,497.6
     - 30
     - ``u_vp/s5_idx_q[1]``
     - ``u_vpv/tag_q[415]``

The worst path into each unit, from every start except the reset synchronizer, is given below.

.. list-table::
   :header-rows: 1
   :widths: 14 12 8 33 33

   * - Unit
     - Slack (ps)
     - Cells
     - Start
     - End
   * - ``u_btb``
     - 879.1
     - 44
     - ``u_btb/s3_tag_q[3]``
     - ``u_btb`` BTB macro, bank 0
   * - ``u_ftq``
     - 681.4
     - 54
     - ``u_ftq/redirect_idx[2]``
     - ``u_ftq/target_q[1][4]``
   * - ``u_hist``
     - 459.5
     - 57
     - ``u_ftq/redirect_idx[2]``
     - ``u_hist/phist_q[173]``
   * - ``u_ittage``
     - 954.1
     - 42
     - ``u_btb/s3_tag_q[3]``
     - ``u_ittage`` table 0 macro
   * - ``u_pipe``
     - 830.6
     - 52
     - ``u_ftq/redirect_idx[2]``
     - ``u_pipe/s1_pc_q[10]``
   * - ``u_pwr``
     - -1,429.9
     - 76
     - ``commit_i[385]``
     - ``u_pwr/g_counter[13].value_q[27]``
   * - ``u_ras``
     - 1,017.9
     - 44
     - ``u_ftq/redirect_idx[2]``
     - ``u_ras/spec_q[0][0]``
   * - ``u_tage``
     - 755.4
     - 47
     - ``u_btb/s3_tag_q[3]``
     - ``u_tage`` table 3 macro, bank 0
   * - ``u_ubtb``
     - 588.3
     - 51
     - ``u_btb/s3_tag_q[3]``
     - ``u_ubtb/entry_q[2154]``
   * - ``u_upd``
     - 369.4
     - 57
     - ``u_upd/age_active_q[7]``
     - ``u_upd/age_set_q[55]``
   * - ``u_vp``
     - -1,143.5
     - 74
     - ``commit_i[385]``
     - ``u_vp/u_trainq/live_q[7]``
   * - ``u_vpv``
     - 574.7
     - 47
     - ``u_ftq/head_o[0]``
     - ``u_vpv/pending_off_q[0]``

The cell count of a path includes the register or macro that launches it, if any. The S1 loop, the redirect cycle, the S3 override and the three value stages all meet 3,000 ps in this netlist.

Failing checks
--------------

``make synth`` fails on this commit because of the findings below. Each must be fixed in the RTL of its unit. Later commits take the S1 qualification from a copy of the reset synchronizer, register the value store's read count and give each table's queued update operations an array of its own, but they have not been synthesized yet.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Finding
   * - ``sbp_pipe``
     - The synchronized reset is used as data (``s1_valid`` is assigned from ``rst_ni``). The path runs from ``u_reset_sync.sync_q[1]`` through the unbuffered reset net (12,708 loads, 21.9 ns) and the S1 stall logic into registers and macro inputs of every unit. The worst such path ends at ``u_pwr/g_counter[21].value_q[62]`` with -25,956.1 ps. The reset must reach only asynchronous pins, so S1 validity should come from a register that is set after reset.
   * - ``sbp_vp``, ``sbp_pwr``
     - The SRAM read count of the value store reaches ``u_pwr`` combinationally from the commit port. The path starts at ``commit_i[385]`` (600 ps input delay) and runs through ``u_vp/u_record`` (13 cells), ``u_vp/u_trainq`` (40 cells) and ``u_vp/u_store`` (6 cells) into the sum of the five read counts and the 64-bit increment of ``u_pwr/g_counter[13]`` (``CNT_SRAM_RD_TOTAL``). Its slack is -1,429.9 ps. Registering the event inputs of the counters, or the read count in ``sbp_vp``, removes it.
   * - ``sbp_vp``
     - The commit port reaches the training queue in one cycle through 74 cells. The path starts at ``commit_i[385]`` (600 ps input delay), runs through ``u_vp/u_record``, ``u_vp/u_trainq`` and ``u_vp/u_store`` and ends at ``u_vp/u_trainq/live_q[7]`` with -1,143.5 ps. It fails by about 540 ps even without the input delay, so the commit inputs should be registered before the record lookup, or the queue insert split over two cycles.
   * - ``sbp_upd``
     - ``tage_ops_q`` holds 4,992 bits of flops in one array (16 queue entries by eight tables), over the 4,096-bit limit. Splitting it by table keeps every part at 624 bits.

After the floorplan step (``timing_floorplan``), the worst setup slack is -3,385.9 ps and the total negative slack -43,247,255.4 ps at the slow corner, with 20,026 endpoints failing. The repair resized 515 cells. Its worst path still starts at the reset synchronizer and ends at ``u_pwr/g_counter[13].value_q[55]``. The classes change as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Class
     - Slack after synthesis (ps)
     - Slack after floorplan (ps)
   * - ``reset_as_data``
     - -25,956.1
     - -3,385.9
   * - ``without_reset_sync``
     - -1,429.9
     - -1,387.3
   * - ``s1_loop_pc``
     - 1,745.2
     - 1,752.0
   * - ``s1_loop_ubtb``
     - 2,132.7
     - 2,139.5
   * - ``s1_fold_advance``, ``redirect_to_folds``
     - 683.7
     - 683.7
   * - ``s1_index_hash``
     - 552.5
     - 678.0
   * - ``s1_index_hash_folds``
     - 2,462.6
     - 2,462.6
   * - ``redirect_to_pc``
     - 830.6
     - 833.1
   * - ``s3_override_pc``
     - 2,302.5
     - 2,301.9
   * - ``s3_tables_to_pc``
     - 1,589.8
     - 1,600.9
   * - ``s3_to_ftq``
     - 1,785.7
     - 1,797.2
   * - ``value_s3``
     - 598.9
     - 599.1
   * - ``value_s4``
     - 2,688.3
     - 2,688.3
   * - ``value_s5``
     - 1,497.6
     - 1,497.6

Layout
------

``make pnr-<unit>`` lays out one unit with the stock flow, from synthesis through floorplan, placement, clock tree synthesis and routing to the final report at both corners. ``make pnr`` lays out every unit, one after another, and then lists all the runs. Neither target is part of CI. A unit of 30,000 cells takes about an hour to route and a unit of 60,000 cells needs about 18 GB, so you should run one layout at a time.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Work
   * - ``make pnr``
     - Every unit below, then one line per run
   * - ``make pnr-<unit>``
     - One unit (``pipe``, ``ubtb``, ``hist``, ``ras``, ``ftq``, ``btb``, ``tage``, ``ittage``, ``upd``, ``vp``, ``vpv``, ``pwr``)
   * - ``make pnr-summary``
     - One line for every run in the work directory, without running the flow

The script ``syn/pnr/run.sh`` starts from an empty work directory, records the commit in ``commit.txt`` and keeps the log of each step as ``build/pnr/<top>/<step>.log``. The steps are ``synth``, ``floorplan``, ``place``, ``cts``, ``route`` and ``finish`` of the flow, and ``report``, which loads the routed design with the parasitics that the flow extracted and writes ``sbp_layout.rpt`` and ``sbp_layout_paths.rpt`` in the flow's report directory. A failed or timed-out step ends the run, and the run is still listed.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Variable
     - Default
     - Meaning
   * - ``PNR_FILELIST``
     - ``rtl/sbp.f``
     - File list to lay out
   * - ``PNR_TIME_LIMIT``
     - 7200
     - Limit of each step in seconds
   * - ``PNR_WORK``
     - ``build/pnr``
     - Work directory, with one subdirectory per top
   * - ``PNR_CORES``
     - 4
     - Cores the flow may use, at most 4
   * - ``PNR_PARAMS``
     - Empty
     - Parameters of the top as names and values (``Depth 16``), for a layout at reduced size. The script writes them in ``params.txt`` and the summary shows them after the unit.

Layout settings
~~~~~~~~~~~~~~~

``syn/pnr/config.mk`` includes the synthesis settings of ``syn/orfs/config.mk``, so the layout uses the same macros, corners, mapping script and floorplan size (see `Flow settings`_). It changes the following.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - ``SDC_FILE``
     - ``syn/pnr/constraint.sdc``
   * - ``PRE_CTS_TCL``
     - ``syn/pnr/reset_timing.tcl``, which removes the reset false path
   * - ``POST_CTS_TCL``
     - ``syn/pnr/clock_timing.tcl``, which propagates the clocks
   * - ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 20 ps each, so the repairs on estimated wires aim a little above zero slack
   * - ``PLACE_DENSITY_LB_ADDON``
     - 0.10, to leave room for the repair buffers
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``

A unit alone has many more ports per cell than the whole design. At the flow's default spacing of two tracks, the 1,888 pins of ``sbp_pipe`` did not fit around its die, so the pins are placed one track apart.

Layout constraints
~~~~~~~~~~~~~~~~~~

``syn/pnr/constraint.sdc`` has the clock, port delays, driving cell and load of the synthesis constraints (see `Constraints`_). Every input except ``clk_i`` has a maximum delay of 600 ps and a minimum delay of 100 ps, and so does every output. Placement buffers the reset nets, so the reset false path is needed only up to placement. The flow writes the constraints out again after every step and reads that copy in the next step, so a condition inside the SDC would be read only once. The exception is therefore removed by the hook that runs before clock tree synthesis, and the hook that runs after it propagates the clocks. Both changes are part of the constraints that the flow writes after CTS, and every later step, the final report included, checks recovery and removal through the reset tree with propagated clocks.

Pass criteria
~~~~~~~~~~~~~

A run passes when every one of these holds on the routed design.

- Every signal net with two or more pins has a wire.
- The detailed router reports no DRC violation (``5_route_drc.rpt``).
- The worst setup slack at the WC corner is not negative, recovery included.
- The worst hold slack at the BC corner is not negative, removal included.

``syn/pnr/summary.py`` reads the reports of each run and prints one line with the unit, the cell count (without fill, tap and end cells), the worst setup slack at WC, the worst hold slack at BC, the DRC count, the unrouted nets and the result. A missing report, a missing figure or a line it cannot parse fails the run. The timing fixes for a failing unit belong in its RTL. The clock, the port delays and the macro timing are never changed to make a unit pass.

Units laid out
~~~~~~~~~~~~~~

A unit is laid out as its own top. The table gives the standard cells of each unit in the last whole-design synthesis (commit ``9239645``). Six units are past about 40,000 cells. Only ``sbp_ftq`` takes its size as a parameter (``Depth``), which the flow sets through ``VERILOG_TOP_PARAMS``. The sizes of the other units are constants of the packages, so a smaller copy of them cannot be laid out without a change to the RTL.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Unit
     - Cells
     - Laid out as
   * - ``sbp_pipe``, ``sbp_btb``, ``sbp_tage``, ``sbp_ittage``, ``sbp_pwr``, ``sbp_ras``
     - 3,446 to 31,797
     - The whole unit
   * - ``sbp_vp``
     - 122,673
     - Its four submodules, ``sbp_vp_pattern``, ``sbp_vp_store``, ``sbp_vp_record`` and ``sbp_vp_trainq``. The glue logic of ``sbp_vp`` itself is not laid out.
   * - ``sbp_ftq``
     - 125,444
     - The whole unit at a depth of 16 entries instead of 48 (``PNR_PARAMS_ftq`` in ``syn/synth.mk``). The entries hold most of its cells, so this copy should be near 42,000 cells.
   * - ``sbp_ubtb``, ``sbp_hist``
     - 44,921 and 50,730
     - The whole unit, a little past the limit
   * - ``sbp_vpv``, ``sbp_upd``
     - 80,011 and 153,786
     - The whole unit. Neither has a submodule that holds most of its cells, and at this size a layout needs more memory than a machine of 24 GB has.

Layout runs
~~~~~~~~~~~

Each row is one run of ``make pnr-<unit>``, read by ``syn/pnr/summary.py``. The commit is the one the sources were taken from. Slacks are in picoseconds on the routed design with extracted parasitics, setup at WC and hold at BC, both with recovery and removal.

.. list-table::
   :header-rows: 1
   :widths: 14 10 9 11 11 8 9 28

   * - Unit
     - Commit
     - Cells
     - Setup WNS, WC
     - Hold WNS, BC
     - DRC
     - Unrouted
     - Result
   * - ``sbp_pipe``
     - ``c53638f``
     - 5,294
     - 505.9
     - 39.4
     - 0
     - 0
     - Pass
   * - ``sbp_ittage``
     - ``3d44577``
     - Not reached
     - Not reached
     - Not reached
     - Not reached
     - Not reached
     - Fail, CTS stopped on the hold buffer limit
   * - ``sbp_ras``
     - ``16c5767``
     - 33,009 instances after placement
     - Not reached
     - Not reached
     - Not reached
     - Not reached
     - Not finished. Placement and CTS passed, and detailed routing was in its first iteration (30%, 4,284 violations) after about an hour of global and detailed routing when these figures were written

``sbp_pipe`` took 46 s for synthesis, 154 s for the floorplan, 522 s for placement, 84 s for CTS and 2,320 s for routing, on a machine shared with other jobs. Its worst setup path runs from ``btb_rsp_i[140]`` to ``ctrl_o[4]``, port to port. Its worst hold path runs from ``s2_q[24]`` to ``s3_q[24]``. Its worst recovery slack is 2,210.9 ps at WC (``rst_ni`` to ``boot_q``) and its worst removal slack 57.5 ps at BC (``rst_ni`` to ``s1_pc_q[23]``). The finish and report steps of this run were run from its routed database with the flow's ``do-`` targets, because its first finish step found newer sources after a merge and started the flow again from synthesis. Since then ``run.sh`` lays out a copy of the sources in ``build/pnr/<top>/src``.

``sbp_ittage`` (commit ``3d44577``) failed in CTS. The hold repair found 464 endpoints with hold violations, inserted 1,372 hold buffers and stopped on the flow's buffer limit (``RSZ-0060``) with -1.8 ps left at ``s3_entry_q[56]``. The violations come from paths that leave an input port at its 100 ps minimum delay and end at a sink whose propagated clock arrives later. A rerun of CTS on the placed design, stopped before repair, gives these worst hold paths at BC.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Start
     - End
     - Slack (ps)
   * - ``bank_req_i[76]``
     - ``g_table[1]`` macro, ``wd_in[2]`` (50 ps hold time, 118 ps clock latency)
     - -29.9
   * - ``rst_ni``
     - ``s3_entry_q[162]`` removal
     - -22.6

The other units have not been laid out. ``sbp_btb``, ``sbp_tage``, ``sbp_pwr``, ``sbp_ras``, ``sbp_ubtb``, ``sbp_hist``, ``sbp_ftq``, ``sbp_upd``, the four submodules of ``sbp_vp`` and ``sbp_vpv`` were not started, and ``make pnr`` as a whole has not been run.

Gate-level simulation
---------------------

``make netlist-test`` simulates the whole-design netlist that ``make synth`` wrote, in two parts. It takes ``NETLIST``, by default ``1_synth.v`` or, where the flow writes none, ``1_2_yosys.v`` in ``build/synth/sbp_top/results/asap7/sbp_top/base``, and fails when that file does not exist. The netlist's top is renamed ``sbp_top_gates`` in ``build/netlist``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Work
   * - ``netlist-harness``
     - Builds the netlist into the Verilator harness of the top-level tests and runs ``NETLIST_TEST`` (``top_zero_bubble``) in lockstep with the reference model, with at most ``NETLIST_INSTS`` (30,000) instructions of each program
   * - ``netlist-reset-x``
     - Simulates the netlist in Icarus Verilog from an unknown state through reset and checks that the control outputs are known in each of the 1,000 cycles after reset
   * - ``netlist-test``
     - Both

The harness is built from the same C++ sources and options as for the RTL. ``dv/netlist/sbp_top_shell.sv`` is a top named ``sbp_top`` with the RTL's ports, which instantiates the netlist and shows the update record under its RTL name (``upd_valid``, ``upd_record``), taken from the input ports of the netlist's ``u_upd`` module. The harness runs the test with all of its checks, so the 30,000 instructions are chosen to leave the throughput check of ``top_zero_bubble`` enough cycles after its measurement start (cycle 4,000). With 20,000 instructions the RTL measures 0.908 and fails it, and with 30,000 it measures 0.972 and 0.975 in 16,950 cycles.

The Icarus testbench (``dv/netlist/sbp_reset_x_tb.sv``) holds ``rst_ni`` low for 16 cycles, with every other input at zero except ``fetch_ready_i`` (one) and ``boot_addr_i``, and then releases it. Every flop and memory starts unknown. In the middle of each cycle after reset it checks ``fetch_valid_o``, ``fetch_flush_valid_o``, ``vflush_valid_o``, the hit bit of each rename lane, and ``pready`` and ``pslverr`` of the APB response. ``dv/netlist/ports.py`` writes the port declarations of the testbench from the netlist.

Cell and macro models
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Cells
     - Verilator
     - Icarus Verilog
   * - Combinational standard cells
     - The platform's models (``AO``, ``INVBUF``, ``OA``, ``SIMPLE``)
     - The platform's models
   * - Flops, latches and clock gates
     - ``dv/netlist/models/asap7_seq_cells.v``
     - The platform's models (``SEQ``)
   * - fakeram and fakeregfile macros
     - ``dv/netlist/models``
     - ``dv/netlist/models``

The platform's sequential cells are built from sequential UDP tables and from the delayed signals of their timing checks. Verilator simulates neither, so the harness uses models with the same ports and function, in which set wins over clear as in the platform's flop. Icarus Verilog reads the platform's sequential cells without its ``-gspecify`` option and makes the delayed signals copies of the originals.

The macro models behave as the RAM wrappers' behavioural models in ``rtl/prim``, against which the design was verified. A fakeram reads a row when it is enabled and not writing, writes the whole row when it is enabled and writing, and holds its read data otherwise. A fakeregfile writes the masked bits and reads on its read enable. The platform's own models are not used. Its ``fakeram7_128x64`` is an empty black box, and its fakeregfile models have the ports of a single-port RAM rather than the separate read and write ports of the macros' libraries. Its other fakeram models make the read data unknown in every cycle the macro is disabled, read during a write, and store the OR of the new and the old row on a write.

Results
~~~~~~~

Both parts were run on the Yosys netlist (``1_2_yosys.v``, 118 MB) of a ``make synth`` run of commit ``c53638f``, whose harness and reference model sources match those of this branch apart from ``+max_insts``. The netlist contains 51,940 ``DFFHQx4``, 37,403 ``DFFASRHQNx1`` and 41 ``ICGx1`` cells and 46 macros, all of which have models.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Result
   * - ``netlist-reset-x``
     - Passed. Every one of the seven control outputs was known at the end of reset and in all 1,000 cycles after it. The Icarus Verilog compile took about 18 minutes and 9.9 GB, and the simulation about 8 minutes, on a machine shared with seven other jobs.
   * - ``netlist-harness``
     - Not run. The Verilator front end had used 8.5 GB and run for 21 minutes, with 4.5 minutes of processor time, without writing any C++ when it was stopped to free memory for the Icarus Verilog run. No gate-level lockstep result exists yet.

``make netlist-test`` as a whole therefore has no result. The harness shell was checked only with ``verilator --lint-only`` on the RTL top renamed ``sbp_top_gates``. The testbench and ``ports.py`` were also checked on a stand-in top with the netlist's ports, where an unknown ``pslverr`` or rename hit fails the test.

What was not run
----------------

Placement, clock tree synthesis and routing are not part of ``make synth``. The units laid out by ``make pnr`` are listed in `Layout runs`_, and the state of the gate-level simulation is given in `Gate-level simulation`_. The units that were synthesized alone are listed in `Runs of the current design`_, each with its commit.
