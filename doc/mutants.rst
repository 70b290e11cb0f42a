Mutation testing
================

The mutants are deliberate test bugs. Each one changes exactly one line of the RTL in a copy of the project and runs one test, or one equivalence proof, on that copy. The design in ``rtl/`` is never changed, and no mutant can be switched on in the product. A mutant is *killed* when its test fails by its own check, by a design assertion that the test enables, or by the testbench's cycle watchdog.

Running the mutants
-------------------

You run every mutant with::

   make mutants

CI runs this target last, after the tests, the coverage check and the proofs, and ``make test`` does not run any mutant. The target hands the ``mutant_<id>`` names to ``dv/run_tests.py``, which runs ``make test-mutant_<id>`` for each row of ``dv/mutants/mutants.tsv`` and ``dv/mutants/reported.tsv`` (see `Reported faults`_) and ends with ``N passed, N failed``. A mutant passes when it is killed or proved equivalent. Survivors that are listed with a reason in ``dv/mutants/known_failures.txt`` are reported as known failures and do not fail the target. The reason starts with the result that the list expects (``survived``), and a listed mutant whose log ends in any other result, such as a build error or a time-out, fails the target. Only ``make mutants`` reads that list.

``make test-mutant_<id>`` runs one mutant through ``dv/mutants/run.py``. The script copies the files that git tracks or does not ignore into ``build/infra/mutants/<id>/`` (under ``BUILD_DIR``), replaces the line that matches the row's old text, and runs ``make test-<test> COVERAGE=1`` inside the copy, so the test builds from the copy's ``rtl/``. It stops with an error when the old text is found other than once in its file.

The copy is built with the coverage flags and in the default folders of the coverage builds of ``make test COVERAGE=1``, so that its compile commands match theirs. Verilator compiles each generated C++ file by itself, and a changed line changes only the files that hold its logic, so ccache serves the other files of the copy from the objects of the test step. A mutant that removes a signal or changes a package function changes the shared header or most of the files and is compiled in full. The coverage data of a mutant's run stays in its copy and is never merged.

A mutant whose test is a top-level test (``top_*``) needs the harness and the workload traces. The script links ``build/traces`` of the project into the copy, builds the harness in the copy with ``make harness-sim COVERAGE=1``, and then runs the test. ``make mutants`` builds the coverage harness in the project first, when the test step has not, so that the four top-level mutants find its objects in the cache. The build and the test share the test limit. A harness that does not build is an error, never a kill. A unit testbench whose Verilator build fails prints ``build failed: <directory>``, and the script counts that as an error too, before it looks for a check message, because the compiler's ``%Error`` lines would otherwise read as one.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Run
     - Limit
     - Make variable
   * - Test of one mutant
     - 600 s
     - ``MUTANT_TEST_LIMIT``
   * - Equivalence proof of one mutant
     - 1,200 s
     - ``MUTANT_PROOF_LIMIT``
   * - Runner limit per mutant
     - 1,300 s
     - ``MUTANT_RUN_LIMIT``

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - The test failed by its own check, a design assertion or its cycle watchdog.
   * - equivalent
     - The Yosys equivalence passes proved the mutant equal to the design within the proof limit.
   * - survived
     - The test passed. The mutant fails ``make mutants`` unless it is listed as a known failure.
   * - error
     - The copy did not build, the simulator broke, the test failed without a check message, the old text was not found once, or a limit ran out. An error is never a kill, and a proof that does not finish within its limit is a failure.

When a test was added for a survivor, ``dv/mutants/added_tests.tsv`` names it and the mutant runs that test instead (``run.py --drawn <id>`` runs the drawn test). A mutant listed in ``dv/mutants/equivalent.tsv`` is proved instead of simulated. The proof reads the design and the copy with ``read_slang``, flattens both, and runs ``equiv_make`` with the listed signals left unmatched, then ``equiv_struct``, ``equiv_simple -short``, ``equiv_induct`` and ``equiv_status -assert``.

Drawing the lines
-----------------

``dv/mutants/draw.py --seed <text> --control <n> --data <n>`` reads every file of ``rtl/sbp.f`` and appends rows to ``dv/mutants/mutants.tsv``, under a comment that names the seed and the tree the lines came from. By default the files are read from the working tree, and the comment gives its ``git describe --dirty`` state. With ``--commit <rev>`` the files of that commit are read instead, so the rows point at committed lines while the working tree is being edited.

Each file is mapped to the unit and the test that must catch its mutants (see the file map below). The draw stops with an error when a file of the list has no entry, so a new RTL file cannot be passed over. The files of ``rtl/sva/`` and ``sbp_top_sva.sv`` are never drawn from. Each of them is compiled only under ``SBP_ASSERT_ON`` or ``SBP_PROPS_ON`` and contains properties and the counters that feed them, so a fault there changes no logic of the design and could only make a check fire falsely or never.

A line is a candidate when it is an ``if`` condition or a one-line assignment that one of the operators below can change. Port lists, declarations, assertion macros, code under ```ifdef`` (with its ```else`` branch), lines with a trailing comment and lines that occur twice in their file are skipped. So are the data flops of an ``if (!rst_ni)`` branch, because no logic may rely on a data flop's reset value, and lines already in the table.

A line is *control* when it is an ``if`` condition or when the name it assigns contains a control word (``valid``, ``ready``, ``fire``, ``kill``, ``full``, ``en``, ``ptr``, ``head``, ``tail``, ``count``, ``state``, ``pending``, ``hit`` and similar). Every other line is *data*.

The control and data candidates are each ordered with GNU ``shuf --random-source``, where the source is 1 MiB made by SHA-256 from the seed text, so a draw repeats exactly for the same tree and seed. Lines are taken in that order until each class has its count. Each line gets its fault from this fixed list:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Operator
     - Change
   * - ``negate_condition``
     - ``if (c)`` becomes ``if (!(c))``.
   * - ``swap_and_or``
     - The first ``&&`` becomes ``||``, or the first ``||`` becomes ``&&``.
   * - ``swap_eq_ne``
     - The first ``==`` becomes ``!=``, or the reverse.
   * - ``shift_bound``
     - The first ``<``, ``<=``, ``>`` or ``>=`` comparison takes or drops its equality.
   * - ``increment_to_decrement``
     - ``+ 1`` becomes ``- 1``.
   * - ``drop_increment``
     - ``+ 1`` is removed.
   * - ``flip_constant_bit``
     - The lowest bit of the first sized constant is inverted, or ``'0`` and ``'1`` are swapped.
   * - ``reset_value``
     - The right-hand side of the assignment becomes ``'0``.
   * - ``drop_term``
     - The last operand of an ``&&`` or ``||`` at the end of the statement is removed.
   * - ``swap_d_q``
     - The first ``x_q`` read becomes ``x_d``, or the reverse, when the other name exists and is not the one being assigned.

The operators that apply to a line are rotated by a SHA-256 hash of the file name and line text, and the first one whose mutant elaborates in slang is taken. The table is committed before any mutant runs. A row leaves the table only when its mutant does not build or its line is gone, and a later draw only appends rows.

With ``--new-files`` the draw is weighted to the files that have no row in the table. The files that have candidates and no row are ordered with ``shuf`` and the same source, and the candidates of each file in turn are ordered the same way. The first line of the file whose class still needs rows and whose mutant elaborates is taken, and the draw moves on to the next file. Each file therefore receives at most one row, and the classes are filled as before. A file whose rows all left the table counts as a file with no row.

File map
~~~~~~~~

A file is mapped to its own unit testbench where one exists. The packages ``sbp_pkg`` and ``sbp_hash_pkg`` are mapped to ``top_random_1`` instead, because several unit testbenches call the same functions in their models (the FTQ, pipeline, RAS and update engine testbenches use the helpers of ``sbp_pkg``, and the update engine and filter testbenches the table hashes), so a fault in a function would change the design and the model alike. The lockstep comparison against the C++ reference model of the harness does not share that code. ``top_random_1`` runs the ``random`` program with stalls, redirects, replays, two resets and APB traffic, and compares every fetch block, rename answer, value flush, APB answer and update record with the model. The reset synchronizer is instantiated only by ``sbp_top`` and goes to ``top_reset``, which resets three times in mid-traffic.

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Files
     - Unit
     - Test
   * - ``pkg/sbp_pkg.sv``, ``pkg/sbp_hash_pkg.sv``
     - pkg
     - ``top_random_1``
   * - ``core/sbp_top.sv``
     - top
     - ``top_random_1``
   * - ``prim/sbp_reset_sync.sv``
     - top
     - ``top_reset``
   * - ``core/sbp_pipe.sv``
     - pipe
     - ``unit_pipe``
   * - ``core/sbp_ubtb.sv``, ``core/sbp_ubtb_hints.sv``
     - ubtb
     - ``unit_ubtb``
   * - ``core/sbp_hist.sv``
     - hist
     - ``unit_hist``
   * - ``core/sbp_ras.sv``
     - ras
     - ``unit_ras``
   * - ``core/sbp_ftq.sv``, ``core/sbp_ftq_pkg.sv``, ``core/sbp_ftq_retire.sv``, ``core/sbp_ftq_redirect.sv``, ``prim/sbp_rf_1r1w.sv``
     - ftq
     - ``unit_ftq``
   * - ``core/sbp_btb.sv``, ``core/sbp_bank_port.sv``, ``prim/sbp_sram_sp.sv``
     - btb
     - ``unit_btb``
   * - ``core/sbp_tage.sv``
     - tage
     - ``unit_tage``
   * - ``core/sbp_ittage.sv``
     - ittage
     - ``unit_ittage``
   * - ``core/sbp_upd.sv``, ``core/sbp_upd_pkg.sv``, ``core/sbp_upd_wbb.sv``, ``core/sbp_upd_decode.sv``, ``core/sbp_upd_queue.sv``
     - upd
     - ``unit_upd``
   * - ``pkg/sbp_vp_pkg.sv``, ``core/sbp_vp.sv``, ``core/sbp_vp_pattern.sv``, ``core/sbp_vp_record.sv``, ``core/sbp_vp_store.sv``, ``core/sbp_vp_trainq.sv``
     - vp
     - ``unit_vp``
   * - ``core/sbp_vpv.sv``
     - vpv
     - ``unit_vp``
   * - ``core/sbp_pwr.sv``, ``core/sbp_pwr_pkg.sv``, ``core/sbp_pwr_filter.sv``, ``prim/sbp_clock_gate.sv``
     - pwr
     - ``unit_pwr``

Four mapped files have no candidate line, so they cannot receive a mutant under the rules above. ``sbp_ftq_pkg.sv`` contains only types. The simulation models of ``sbp_sram_sp.sv``, ``sbp_rf_1r1w.sv`` and ``sbp_clock_gate.sv`` sit in the ```else`` branch of ``SBP_ASAP7_MACROS``, which the ASAP7 flow defines to place the macros and the clock-gating cell instead.

Rows 01 to 32 were drawn by an earlier version of the script, which also checked ``return`` statements and continuation lines, marked a line inside a port list or typedef by its braces, and gave every unit one line before filling the classes. The current script finds every one of those rows again with the same class and new text, except row 24, whose line is the continuation of an ``if`` condition.

Results
-------

The first table holds rows 01 to 37 with their result from one run of ``make mutants`` within the CI run on commit ``fcb22b5``, which ended with ``29 passed, 0 failed`` and reported mutant 30 as a known failure. Mutant 22 was among them and has since left the table (see Removed rows). The run of ``make mutants`` within the CI run of commit ``578edf2``, which the verification chapter describes, ended the same way, but the kind of each kill in that run is not recorded here, so the Result column is that of the run on ``fcb22b5``. Mutants 09, 10 and 15 ran their added test and mutant 37 its proof. Old and new text are shown without their indentation.

.. list-table::
   :header-rows: 1
   :widths: 4 6 14 7 12 20 20 8 9

   * - Id
     - Unit
     - Line at draw
     - Class
     - Operator
     - Old text
     - New text
     - Test
     - Result
   * - 01
     - btb
     - ``sbp_btb.sv:253``
     - control
     - negate_condition
     - ``if (s2_read_q) begin``
     - ``if (!(s2_read_q)) begin``
     - unit_btb
     - killed
   * - 02
     - btb
     - ``sbp_btb.sv:265``
     - data
     - reset_value
     - ``s3_upper_dec_q <= s2_upper_dec;``
     - ``s3_upper_dec_q <= '0;``
     - unit_btb
     - killed
   * - 03
     - ftq
     - ``sbp_ftq.sv:154``
     - control
     - reset_value
     - ``assign tail_o = tail_q;``
     - ``assign tail_o = '0;``
     - unit_ftq
     - killed
   * - 04
     - ftq
     - ``sbp_ftq.sv:527``
     - data
     - reset_value
     - ``hist_q[tail_q]  <= alloc_i.hist;``
     - ``hist_q[tail_q]  <= '0;``
     - unit_ftq
     - killed
   * - 05
     - ftq
     - ``sbp_ftq_retire.sv:37``
     - data
     - reset_value
     - ``assign meta_wdata = {{(MetaMacros * MetaWordBits - MetaBits) {1'b0}}, meta_wdata_i};``
     - ``assign meta_wdata = '0;``
     - unit_ftq
     - killed
   * - 06
     - hist
     - ``sbp_hist.sv:128``
     - data
     - reset_value
     - ``rotated = ghist_rotate(reversed, -ptr);``
     - ``rotated = '0;``
     - unit_hist
     - killed (assertion)
   * - 07
     - hist
     - ``sbp_hist.sv:258``
     - control
     - reset_value
     - ``path_en    = override_target_i.taken;``
     - ``path_en    = '0;``
     - unit_hist
     - killed
   * - 08
     - ittage
     - ``sbp_ittage.sv:85``
     - control
     - reset_value
     - ``assign sweep_row_live = sweep_busy_q && (sweep_row_q < SweepRowWidth'(IttRows[t]));``
     - ``assign sweep_row_live = '0;``
     - unit_ittage
     - killed
   * - 09
     - ittage
     - ``sbp_ittage.sv:211``
     - data
     - flip_constant_bit
     - ``provider_useful = 1'b0;``
     - ``provider_useful = 1'b1;``
     - unit_ittage_ports
     - killed (assertion)
   * - 10
     - ittage
     - ``sbp_ittage.sv:212``
     - data
     - flip_constant_bit
     - ``provider_target = '0;``
     - ``provider_target = '1;``
     - unit_ittage_ports
     - killed (assertion)
   * - 11
     - pipe
     - ``sbp_pipe.sv:297``
     - control
     - negate_condition
     - ``if (is_indirect(kind) && itt_rsp_i.hit) begin``
     - ``if (!(is_indirect(kind) && itt_rsp_i.hit)) begin``
     - unit_pipe
     - killed
   * - 12
     - pipe
     - ``sbp_pipe.sv:387``
     - data
     - reset_value
     - ``s3_pred.end_off  = btb_rsp_i.slot[s].offset;``
     - ``s3_pred.end_off  = '0;``
     - unit_pipe
     - killed (assertion)
   * - 14
     - ras
     - ``sbp_ras.sv:149``
     - control
     - swap_eq_ne
     - ``if (commit_depth_q != MaxDepth) begin``
     - ``if (commit_depth_q == MaxDepth) begin``
     - unit_ras
     - killed
   * - 15
     - tage
     - ``sbp_tage.sv:238``
     - control
     - swap_and_or
     - ``if (fwd_i.tage[t][e].valid && fwd_i.tage[t][e].idx == s2_idx_q[t]) begin``
     - ``if (fwd_i.tage[t][e].valid || fwd_i.tage[t][e].idx == s2_idx_q[t]) begin``
     - unit_tage_fwd
     - killed
   * - 16
     - tage
     - ``sbp_tage.sv:347``
     - data
     - reset_value
     - ``provider_ctrs   = table_ctr[t];``
     - ``provider_ctrs   = '0;``
     - unit_tage
     - killed
   * - 18
     - upd
     - ``sbp_upd.sv:338``
     - data
     - drop_term
     - ``lane_need[LaneBim] = bim_need && bim_on;``
     - ``lane_need[LaneBim] = bim_need;``
     - unit_upd
     - killed
   * - 20
     - upd
     - ``sbp_upd.sv:780``
     - control
     - flip_constant_bit
     - ``mask_owner_valid = 1'b0;``
     - ``mask_owner_valid = 1'b1;``
     - unit_upd
     - killed (assertion)
   * - 21
     - upd
     - ``sbp_upd_pkg.sv:253``
     - control
     - flip_constant_bit
     - ``cand[NumSlots+i].valid = 1'b0;``
     - ``cand[NumSlots+i].valid = 1'b1;``
     - unit_upd
     - killed
   * - 24
     - vp
     - ``sbp_vp.sv:337``
     - data
     - swap_d_q
     - ``s4_lane_q[l].offset > redirect_i.offset);``
     - ``s4_lane_d[l].offset > redirect_i.offset);``
     - unit_vp
     - killed
   * - 26
     - vp
     - ``sbp_vp_store.sv:209``
     - control
     - swap_and_or
     - ``head_needs = head_valid_i && !head_hit && !head_fetching;``
     - ``head_needs = head_valid_i || !head_hit && !head_fetching;``
     - unit_vp
     - killed (assertion)
   * - 28
     - vp
     - ``sbp_vp_trainq.sv:172``
     - control
     - flip_constant_bit
     - ``tail_q  <= '0;``
     - ``tail_q  <= '1;``
     - unit_vp
     - killed (assertion)
   * - 30
     - vpv
     - ``sbp_vpv.sv:236``
     - control
     - flip_constant_bit
     - ``pending_off_q <= '0;``
     - ``pending_off_q <= '1;``
     - unit_vp
     - survived
   * - 31
     - ubtb
     - ``sbp_ubtb.sv:171``
     - control
     - flip_constant_bit
     - ``hit_entry = hit_entry | (lookup_match[i] ? entry_q[i] : '0);``
     - ``hit_entry = hit_entry | (lookup_match[i] ? entry_q[i] : '1);``
     - unit_pipe
     - killed (assertion)
   * - 32
     - ubtb
     - ``sbp_ubtb.sv:207``
     - data
     - reset_value
     - ``rsp_o.pred.cfi_rvc  = hit_entry.cfi_rvc;``
     - ``rsp_o.pred.cfi_rvc  = '0;``
     - unit_pipe
     - killed
   * - 33
     - pipe
     - ``sbp_pipe.sv:153``
     - data
     - reset_value
     - ``to_idx  = ftq_age(idx, redirect_idx);``
     - ``to_idx  = '0;``
     - unit_pipe
     - killed
   * - 34
     - vp
     - ``sbp_vp.sv:526``
     - control
     - reset_value
     - ``assign sweep_busy_o = sweep_busy;``
     - ``assign sweep_busy_o = '0;``
     - unit_vp
     - killed
   * - 35
     - pipe
     - ``sbp_pipe.sv:187``
     - data
     - reset_value
     - ``assign lookup_o = '{valid: s1_fire, pc: s1_pc, ftq_idx: ftq_tail_i, en: s1_en};``
     - ``assign lookup_o = '0;``
     - unit_pipe
     - killed
   * - 36
     - vp
     - ``sbp_vp.sv:425``
     - data
     - reset_value
     - ``s4_lane_d[l].use_context = way.meta.chooser[VpChooserWidth-1];``
     - ``s4_lane_d[l].use_context = '0;``
     - unit_vp
     - killed
   * - 37
     - upd
     - ``sbp_upd_decode.sv:54``
     - data
     - flip_constant_bit
     - ``known_slot[i] = '0;``
     - ``known_slot[i] = '1;``
     - proof
     - equivalent


Rows 38 to 48 were drawn with ``--new-files`` and seed ``starboard-mutants-9`` from the files of commit ``f44665f``, six control lines and five data lines, so that the table holds 20 rows of each class after mutant 22 left it. The 15 files with candidates and no row were ordered by ``shuf``, and the first eleven that gave a line of an open class received one row each. ``sbp_reset_sync.sv``, ``sbp_ftq_redirect.sv``, ``sbp_upd_wbb.sv`` and ``sbp_top.sv`` received no row in that draw. In ``sbp_vp_pkg.sv`` the only operator of line 508 (``reset_value``) did not elaborate, and line 548 was taken. A trial of the same seed with five control lines on commit ``e22b549``, made before the draw, gave the same first ten rows.

Each of these mutants was run alone with ``make BUILD_DIR=build/mutants-work test-mutant_<id>`` in a checkout of ``f44665f`` that held the present ``dv/mutants`` files, at most four at a time on six cores. Mutant 39 ran with the micro-BTB testbench of commit ``5599281``, whose RTL is that of ``f44665f``, and ``unit_ubtb`` passed there without the mutant. On the same checkout ``unit_btb``, ``unit_pwr``, ``unit_upd``, ``unit_vp`` and ``unit_vp_record`` passed without a mutant, but ``top_random_1`` failed (the rename answer of lane 1 in cycle 4,537), because the reference model of the new pick came only with commit ``b407caf``. Mutants 38, 41, 42, 46 and 48 were therefore run again on ``b407caf``, where ``top_random_1`` passed without a mutant and every row's old text occurs once, and the table gives those runs. The Time column gives the seconds that ``run.py`` reported for the run behind the result. The unit builds found most of their objects in the compiler cache, because the same testbenches had been built just before, and the ``top_random_1`` run of mutant 38 includes a build of the whole harness (168 s).

.. list-table::
   :header-rows: 1
   :widths: 4 6 14 7 12 18 18 8 8 5

   * - Id
     - Unit
     - Line at draw
     - Class
     - Operator
     - Old text
     - New text
     - Test
     - Result
     - Time (s)
   * - 38
     - pkg
     - ``sbp_hash_pkg.sv:145``
     - data
     - reset_value
     - ``high   = tage_idx_t'({high, high} >> (table_id % TageIdxWidth));``
     - ``high   = '0;``
     - top_random_1
     - killed
     - 168
   * - 39
     - ubtb
     - ``sbp_ubtb_hints.sv:38``
     - control
     - reset_value
     - ``assign read_hints_o = tag_q[read_index] == read_pc_i[TagLsb+:TagWidth] ? hints_q[read_index] : '1;``
     - ``assign read_hints_o = '0;``
     - unit_ubtb
     - killed
     - 46
   * - 40
     - btb
     - ``sbp_bank_port.sv:44``
     - data
     - reset_value
     - ``addr = lookup_row_i;``
     - ``addr = '0;``
     - unit_btb
     - killed
     - 49
   * - 41
     - vp
     - ``sbp_vp_record.sv:155``
     - control
     - flip_constant_bit
     - ``rec_d[e].slot_valid[s] = 1'b0;``
     - ``rec_d[e].slot_valid[s] = 1'b1;``
     - unit_vp_record
     - killed
     - 9
   * - 42
     - pkg
     - ``sbp_pkg.sv:730``
     - data
     - drop_increment
     - ``diff = diff + (FtqIdxWidth + 1)'(FtqDepth);``
     - ``diff = diff + (FtqIdxWidth)'(FtqDepth);``
     - proof
     - equivalent
     - 0
   * - 43
     - pwr
     - ``sbp_pwr_pkg.sv:134``
     - data
     - reset_value
     - ``result = old_value;``
     - ``result = '0;``
     - unit_pwr
     - killed
     - 18
   * - 44
     - pwr
     - ``sbp_pwr.sv:249``
     - control
     - reset_value
     - ``assign clear_all  = write_done && is_cmd && cmd_word[CmdClearBit];``
     - ``assign clear_all  = '0;``
     - unit_pwr
     - killed
     - 18
   * - 45
     - upd
     - ``sbp_upd_queue.sv:116``
     - control
     - swap_d_q
     - ``assign valid_o      = lane_valid_q;``
     - ``assign valid_o      = lane_valid_d;``
     - unit_upd
     - killed (assertion)
     - 66
   * - 46
     - vp
     - ``sbp_vp_pkg.sv:548``
     - data
     - reset_value
     - ``victim = VpWayWidth'(i);``
     - ``victim = '0;``
     - unit_vp
     - killed
     - 16
   * - 47
     - pwr
     - ``sbp_pwr_filter.sv:110``
     - control
     - flip_constant_bit
     - ``buffer_may_hit[t] = 1'b0;``
     - ``buffer_may_hit[t] = 1'b1;``
     - unit_pwr
     - killed
     - 9
   * - 48
     - vp
     - ``sbp_vp_pattern.sv:50``
     - control
     - negate_condition
     - ``if (clear_i) begin``
     - ``if (!(clear_i)) begin``
     - unit_vp
     - killed
     - 13

Rows 49 to 52 were drawn with ``--new-files`` and seed ``starboard-mutants-10`` from the files of commit ``49ab6be``, two control lines and two data lines. They give one row to each of the four files that had none, and the table then holds 22 rows of each class. Every one of the four files has candidate lines of both classes, so the order of ``shuf`` decides which class each file receives.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Control lines
     - Data lines
   * - ``sbp_top.sv``
     - 13
     - 10
   * - ``sbp_ftq_redirect.sv``
     - 23
     - 51
   * - ``sbp_reset_sync.sv``
     - 3
     - 2
   * - ``sbp_upd_wbb.sv``
     - 51
     - 42

Before the draw, the script was run with the same seed and commit on a copy of the table for every split of four lines. Each split gave all four files a row, so no appended row had to be taken out, and the split of two and two was taken because it keeps the classes equal. The lines that each trial took are given below with their class.

.. list-table::
   :header-rows: 1
   :widths: 10 10 20 20 20 20

   * - Control
     - Data
     - ``sbp_top.sv``
     - ``sbp_ftq_redirect.sv``
     - ``sbp_reset_sync.sv``
     - ``sbp_upd_wbb.sv``
   * - 0
     - 4
     - 178 (data)
     - 183 (data)
     - 22 (data)
     - 284 (data)
   * - 1
     - 3
     - 465 (control)
     - 183 (data)
     - 22 (data)
     - 284 (data)
   * - 2
     - 2
     - 465 (control)
     - 193 (control)
     - 22 (data)
     - 284 (data)
   * - 3
     - 1
     - 465 (control)
     - 193 (control)
     - 22 (data)
     - 193 (control)
   * - 4
     - 0
     - 465 (control)
     - 193 (control)
     - 33 (control)
     - 193 (control)

Each of these mutants was run alone with ``make BUILD_DIR=build/mutants/infra test-mutant_<id>`` on two cores in a checkout of ``346c2ae`` that held the present ``dv/mutants`` files. The RTL of ``346c2ae`` differs from that of ``49ab6be`` only in comments, and the old text of every row of the table occurs once in it. On the same checkout ``unit_ftq``, ``unit_upd``, ``top_reset`` and ``top_random_1`` passed without a mutant. No mutant survived. The Time column gives the seconds that ``run.py`` reported. The compiler cache held the objects of an earlier run of the same four mutants, so the unit builds of mutants 50 and 52 found most of theirs there. The two cores were shared with other simulator builds, and each top-level run is almost wholly the build of the harness in the copy (484 s for mutant 49 and 416 s for mutant 51), far longer than the 168 s of mutant 38 on ``b407caf``.

.. list-table::
   :header-rows: 1
   :widths: 4 6 14 7 12 18 18 8 8 5

   * - Id
     - Unit
     - Line at draw
     - Class
     - Operator
     - Old text
     - New text
     - Test
     - Result
     - Time (s)
   * - 49
     - top
     - ``sbp_top.sv:465``
     - control
     - flip_constant_bit
     - ``assign sram_rd_ftq = retire_valid ? rd_count_t'(FtqMetaMacros) : '0;``
     - ``assign sram_rd_ftq = retire_valid ? rd_count_t'(FtqMetaMacros) : '1;``
     - top_random_1
     - killed
     - 485
   * - 50
     - ftq
     - ``sbp_ftq_redirect.sv:193``
     - control
     - negate_condition
     - ``if (req_q.at_offset) begin``
     - ``if (!(req_q.at_offset)) begin``
     - unit_ftq
     - killed
     - 7
   * - 51
     - top
     - ``sbp_reset_sync.sv:22``
     - data
     - flip_constant_bit
     - ``sync_q <= {sync_q[Stages-2:0], 1'b1};``
     - ``sync_q <= {sync_q[Stages-2:0], 1'b0};``
     - top_reset
     - killed
     - 418
   * - 52
     - upd
     - ``sbp_upd_wbb.sv:284``
     - data
     - flip_constant_bit
     - ``evict_d[victim] = 1'b1;``
     - ``evict_d[victim] = 1'b0;``
     - unit_upd
     - killed (assertion)
     - 30

Row 20 left the table when the update engine's micro-BTB mask port became the install pulse (see `Survivors`_), and row 53 was drawn with seed ``starboard-mutants-11`` from commit ``c01ffce`` as one control line, so that the table again holds 22 rows of each class.

.. list-table::
   :header-rows: 1
   :widths: 4 6 14 7 12 18 18 8 8 5

   * - Id
     - Unit
     - Line at draw
     - Class
     - Operator
     - Old text
     - New text
     - Test
     - Result
     - Time (s)
   * - 53
     - vp
     - ``sbp_vp.sv:638``
     - control
     - reset_value
     - ``assign perf_train_drop_o = drop_backlog_q != '0 || drop_count != '0 || discarded != '0;``
     - ``assign perf_train_drop_o = '0;``
     - unit_vp
     - killed
     - 39

Mutant 49 adds all ones to the FTQ read count (``SRAM_RD_FTQ``) in every cycle without a retire. ``top_random_1`` reads that counter over APB and fails on the answer in cycle 6,358. Mutant 50 sets the corrected end of a block to the end of its window when the redirect names an offset, instead of the redirected instruction's last halfword. ``unit_ftq`` fails on the update record of entry 43 in cycle 291. Mutant 51 keeps the synchronized reset asserted, so ``top_reset`` finds no block on the fetch port in the first cycle after reset (cycle 6). Mutant 52 never marks a dirty victim for write-back, so a fill that needs one never starts, and the drain property ``LaneWait_A`` fires in ``unit_upd``.

Survivors
---------

Mutants 09 and 10 showed that the ITTAGE testbench compares ``rsp_o.target`` and the provider fields only when a table hits, although the ITTAGE chapter gives them as zero with no provider. The test ``unit_ittage_ports`` binds ``dv/mutants/sbp_ittage_ports.sv`` into that testbench. It asserts the zero answer in every cycle without a provider, and it fails when no such cycle was checked. It kills both mutants.

Mutant 15 showed that the TAGE testbench then kept ``fwd_i`` idle. The test ``unit_tage_fwd`` (``dv/mutants/tb_sbp_tage_fwd.sv``) waits for the sweep, then looks up 400 random blocks on each of seeds 1 and 2. While each block is in S2 it offers the block's row from the buffer, valid or not, with both ways matching and counting strongly taken. A valid row must give ``taken`` and ``from_tagged`` in both slots, and an invalid row must leave the swept answer (not taken, no tagged hit). It kills the mutant.

Mutant 53 never reports a lost training, so ``TRAIN_DROP`` stays at zero. ``unit_vp`` passed on it (57 s), because it only failed a scenario that must not drop and never checked the report where drops are allowed. The testbench now counts the trainings that the training queue drops and that the commit stage discards in every cycle, and at the end of each scenario, after the drain, the cycles that reported a lost training must equal that count unless the report's backlog saturated. The ``overflow`` scenario loses 465 trainings on seed 1, and the mutant fails it (39 s). The check reads the two counts inside ``sbp_vp``, so it tests the serialized report against the unit's own drop decisions, not the decisions themselves.

Mutant 20 sets ``mask_owner_valid`` in every cycle. It was proved equivalent while the mask port's owner was found by a priority search, because the signal then only gated ``tage_ready`` when no buffer hit. Since the lane PCs are compared pairwise and a one-hot owner selects the result, the mutant stops every allocation that hits, and ``unit_upd`` kills it through the drain assertion ``UpdDrained_A``, so it was taken off ``dv/mutants/equivalent.tsv``. Its line is gone since the mask port became the install pulse to the presence filter, with no start PC and no owner, so the row was removed.

Mutant 37 sets the default of ``known_slot`` in the update engine's decode to all ones. Every read of ``known_slot[i]`` is qualified by ``known[i]``, and ``known[i]`` is set only together with a new ``known_slot[i]``, so the default is never seen. ``unit_upd`` passed on it, and the Yosys equivalence passes prove every output of ``sbp_upd_decode`` equal with ``known_slot`` left unmatched (35 s).

Mutant 24 reads ``s4_lane_d`` instead of ``s4_lane_q`` when S4 drops a lane past a redirect offset, and mutant 32 clears the S1 size of the predicted CFI in the micro-BTB answer. Both survived earlier runs. In this run ``unit_vp`` killed mutant 24 and ``unit_pipe`` killed mutant 32, so they are no longer listed as known failures.

Mutant 33 takes the age of a value-stage block as zero when a redirect kills blocks in ``sbp_pipe``. It survived while the pipe testbench did not check the S4 and S5 kills. The testbench now models both stages and checks their kills in every cycle, and its ``value_kills`` test redirects to the entries in S2 to S5, to older entries and to the tail of a full queue. It kills the mutant.

Mutant 41 sets a record slot valid, instead of clearing it, when a load at its offset commits. The committed instance then stays in the in-flight count of its record until the block's last instruction commits, on top of its commit stage lane or queue training, and a slot that was never picked becomes valid. ``unit_vp`` passed on it (84 s). The lockstep comparison of ``top_value_stride``, ``top_value_inflight``, ``top_value_dr7``, ``top_value_cycle3``, ``top_value_ring`` and ``top_value_stride_cycle`` fails on it within cycles 400 to 7,635 on a rename answer, and each of them passes without it, but a top-level mutant needs a harness build of about three minutes, so a unit test was added. The test ``unit_vp_record`` (``dv/mutants/tb_sbp_vp_record.sv``) drives ``sbp_vp_record`` alone for 20,000 cycles on each of seeds 1 and 2 with random writes, commits in program order, redirects at an offset above every committed one and retires, kept within the record's assertions, and compares ``query_count_o``, ``query_uncounted_o``, ``train_valid_o``, ``train_o`` and ``busy_o`` in every cycle with a model of the update order in the Value Predictor chapter (section In-flight count). It fails when no query met a slot that a commit had cleared, or when no training was owned, or every one was. It kills the mutant in cycle 4.

A redirect that names a record's own entry sets the record's end to the redirect offset, also when that moves the end up (Value Predictor chapter, section In-flight count). The testbench used to aim its redirects only between the last committed offset and the end, where moving the end up or only down gives the same record. It now aims half of the redirects to an open record whose end lies below offset 15 past that end, and the commits that follow run on to the new end. The model sets the end to the redirect offset and also keeps the end that a redirect can only lower, and it counts the queries whose uncounted flag comes only from the part of a range above that lower end. The test fails when no redirect went past an end or no such query was made. Seeds 1 and 2 make 251 and 227 redirects past an end (of 650 and 559 redirects) and 218 and 193 such queries. On a copy of the project whose ``sbp_vp_record.sv`` only moves the end down (the file as it was before commit ``b407caf``) the test fails in cycle 136 of seed 1, with 218 errors on ``query_uncounted_o``, and the earlier testbench passes on the same copy. The extended test kills mutant 41 in cycle 4 as before (7 s, with its objects in the compiler cache). Built without the compiler cache on two shared cores, alternately with the earlier testbench, it took 22 s and 16 s against 18 s and 15 s, and each seed simulates in under 0.7 s with either, so its time is still that of the build.

Mutant 42 casts ``FtqDepth`` to ``FtqIdxWidth`` bits instead of ``FtqIdxWidth + 1`` in ``ftq_age``. The depth is 48 and fits in 6 bits, and the sum is zero-extended to 7 bits as before, so every caller sees the same function. The proof runs on ``sbp_ftq_age_probe`` (``dv/mutants/sbp_ftq_age_probe.sv``), which only returns ``ftq_age`` of its two inputs, and proves the output equal with no signal left unmatched (1 s). The same proof fails with 6 unproven cells when the constant is changed to ``FtqDepth - 1``. Its drawn test ``top_random_1`` passed on it (167 s).

Mutant 57 is waived. It gives every training of the commit stage ``fresh`` set, but the training queue sets ``fresh`` of every operation that it accepts from whether a training is dropped in that cycle, so the commit stage's value of the field is never read. A proof would have to leave that output bit unmatched, which is the claim itself, so none was made. This is the second of the two waivers that the table allows.

Mutant 30 is waived. It resets ``pending_off_q`` to all ones. The flop is read only while ``pending_q`` is set, and ``pending_q`` is set only in the cycle that loads a new ``pending_off_d``, so the reset value is never seen. ``equiv_induct`` cannot prove this because the two copies of the flop are unmatched state.

Mutant 30 is listed in ``dv/mutants/known_failures.txt`` with its reason.

Removed rows
------------

Mutant 17 (``sbp_ubtb.sv:226``, ``swap_d_q``, ``train_match[i] = valid_d[i] && ...``) did not build. Verilator finds a combinational loop through ``valid_d`` and ``train_match`` (``UNOPTFLAT``), and ``unit_pipe`` treats warnings as errors. The slang check of the draw does not see loops. The row was removed, and mutant 31 was drawn with seed ``starboard-mutants-2`` as one control line.

Mutant 29 (``sbp_vpv.sv:149``, ``!(redirect_valid_i &&``) was killed by ``unit_vp`` in the first run. Its line is gone since the replay hold was changed to treat the redirect of the request's own cycle apart, so the row was removed, and mutant 32 was drawn with seed ``starboard-mutants-3`` as one data line.

Mutant 23 (``sbp_vp.sv``, ``drop_term``, ``commit_load[l] = commit_i[l].valid && commit_i[l].is_load && commit_known[l];``) had survived and was waived, because the dropped term is low only for a load that commits without a valid record, which the interface does not allow. Its line is no longer in ``sbp_vp.sv``, so the row was removed, and a row 33 was drawn with seed ``starboard-mutants-4``. That row left the table when the FTQ entry stopped storing the unread push and size fields, and the present mutant 33 was drawn with seed ``starboard-mutants-5``.

Mutant 25 (``sbp_vp_record.sv``, ``flip_constant_bit``, ``query_count_o[w] = '0;``) was killed by ``unit_vp``. Its line is gone since the record adds its in-flight counts in a tree of pairs, so the row was removed, and mutant 34 was drawn with seed ``starboard-mutants-6`` as one control line.

Mutant 19 (``sbp_upd.sv``, ``reset_value``, ``lane_take_next[l] = lane_valid_q[l] && lane_done[l] && lane_next_valid[l];``) was killed by ``unit_upd``. Its line is gone since the lane pointers moved to ``sbp_upd_queue`` when the update engine was split, so the row was removed, and mutant 35 was drawn with seed ``starboard-mutants-7`` as one data line.

Mutant 13 (``sbp_pwr.sv``, ``reset_value``, ``increment[CNT_MISPREDICT_RET] = increment_t'(perf_i.mispredict_ret);``) was killed by ``unit_pwr``. Its line is gone since the counters add their registered events one cycle late, so the row was removed. Mutant 27 (``sbp_vp_store.sv``, ``reset_value``, ``fetch_want = head_can || second_can;``) was killed by ``unit_vp``. Its line is gone since the store computes its fetch choice for every case of the S1 lookup. Mutants 36 and 37 were drawn with seed ``starboard-mutants-8`` as two data lines.

The bank-port selection of the BTB, TAGE and ITTAGE units now sits in ``sbp_bank_port``, and the bank-port mapping of the update engine's lanes in ``sbp_upd_wbb``. No row was on a line that moved, and every row of those units still applies to its file. The split of the update engine moved the lines of rows 18 and 20 within ``sbp_upd.sv`` (now lines 112 and 457). Both are found by their text, as before.

Mutant 22 (``sbp_vp.sv:173``, ``swap_and_or``, ``if (s3_candidate[v] && s3_way_off[v] < s3_way_off[w]) begin``) was killed by the coverage floor of ``unit_vp``. Its line is gone since the S3 pick takes the confident loads first, so the row was removed. On commit ``f44665f`` the old text of every other row occurs exactly once in its file. Most of them are no longer at their drawn line and are found by their text.

The stale bits that replaced the drop marks and holds of the value predictor moved the lines of rows 24, 26, 28, 34, 36, 41, 46 and 53 within their files. The old text of each still occurs exactly once, so each is found by its text, as ``run.py`` does for every row, and no row left the table. Before the change was merged, ``make test-mutant_<id>`` was run for rows 24, 26, 28, 34, 36, 41, 46, 48 and 53 on its RTL, and every one of them was killed by ``unit_vp`` (row 41 by ``unit_vp_record``). Row 28, which a design assertion killed in the run on ``fcb22b5``, is now killed first by the testbench's comparison of the head's ``fresh`` bit in cycle 14.

Rows 54 to 59 were drawn with seed ``starboard-mutants-12`` and ``--changed-by 7c38fce``, three control lines and three data lines, so that every row of this draw lies on a line of the RTL that the commit of the stale bits added or changed (59 candidate lines in 35 files). Each was run alone with ``make BUILD_DIR=build/lead test-mutant_<id>`` on commit ``47c9c1d``, and the table gives those runs. A trial of the same draw, made outside the project on a copy of the table before it was committed, gave the same six rows.

.. list-table::
   :header-rows: 1
   :widths: 4 6 14 7 12 18 18 8 8 5

   * - Id
     - Unit
     - Line at draw
     - Class
     - Operator
     - Old text
     - New text
     - Test
     - Result
     - Time (s)
   * - 54
     - vp
     - ``sbp_vp.sv:495``
     - control
     - swap_and_or
     - ``land_write_q.valid <= land_stale_write && !sweep_start;``
     - ``land_write_q.valid <= land_stale_write || !sweep_start;``
     - unit_vp
     - killed
     - 86
   * - 55
     - vp
     - ``sbp_vp.sv:439``
     - control
     - flip_constant_bit
     - ``drop_sets = '0;``
     - ``drop_sets = '1;``
     - unit_vp
     - killed (assertion)
     - 11
   * - 56
     - vp
     - ``sbp_vp.sv:444``
     - control
     - negate_condition
     - ``if (drop_write_q[l].valid) begin``
     - ``if (!(drop_write_q[l].valid)) begin``
     - unit_vp
     - killed (assertion)
     - 11
   * - 57
     - vp
     - ``sbp_vp_record.sv:88``
     - data
     - flip_constant_bit
     - ``train_o[l].fresh = 1'b0;``
     - ``train_o[l].fresh = 1'b1;``
     - unit_vp
     - survived, waived
     - 79
   * - 58
     - vp
     - ``sbp_vp.sv:507``
     - data
     - reset_value
     - ``s2_stale = stale_view(s2_set_q, s2_stale_read, land_write_q, drop_write_q);``
     - ``s2_stale = '0;``
     - unit_vp
     - killed (assertion)
     - 86
   * - 59
     - vp
     - ``sbp_vp.sv:457``
     - data
     - reset_value
     - ``bits_d[i] = drop_sets[i] || (land_sets[i] ? land_write_q.bits[w] : bits_q[i]);``
     - ``bits_d[i] = '0;``
     - unit_vp
     - killed (assertion)
     - 96

Mutant 54 writes the registered landing into the stale arrays in every cycle without a sweep, so the bits of a set whose landing was not recorded are overwritten. The testbench's stale model finds set 397 with a wrong bit in cycle 24. Mutants 55, 56, 58 and 59 mark every set stale, drop the registered drops, read no stale bit in S2 and clear every bit, and the assertions ``S3StaleRead_A`` and ``DropSetsWay_A`` of ``sbp_vp`` stop each run before a testbench check does.

Mutant 57 survives and is waived (see `Survivors`_).

Row 60 was drawn with seed ``starboard-mutants-13`` and ``--changed-by 11b4f20`` as one control line. That commit gave the BTB answer its read flag and the pipeline its window hint write from that flag, and the draw found one candidate line in it. The line of the pipeline sits in a structure literal, which the script does not take. The mutant was run once with ``make test-mutant_60`` before its row was committed and once after, on commit ``946fb88``, and the table gives the second run, whose unit build came from the compiler cache.

.. list-table::
   :header-rows: 1
   :widths: 4 6 14 7 12 18 18 8 8 5

   * - Id
     - Unit
     - Line at draw
     - Class
     - Operator
     - Old text
     - New text
     - Test
     - Result
     - Time (s)
   * - 60
     - btb
     - ``sbp_btb.sv:348``
     - control
     - reset_value
     - ``rsp_o.read = s3_read_q && !sweep_busy_q;``
     - ``rsp_o.read = '0;``
     - unit_btb
     - killed
     - 19

Mutant 60 never reports a read, and the testbench's check of the read flag fails in cycle 260.

Reported faults
---------------

``dv/mutants/reported.tsv`` holds one-line faults that were reported against the design because they passed every test, each with the test that was added to find it. Its rows are entered by hand in the columns of ``mutants.tsv``, with the fault's old and new text as reported, and take their ids after the drawn rows. ``draw.py`` reads both tables for the next id and for the lines already taken, and ``make mutants`` and ``run.py`` run the rows of both alike. The operator column gives the draw's name for the change. Where the changed operator is not the first of its kind on the line, as in row 61, the old and new text show which one changed.

Row 61 was reported against commit ``7437311``. The fault turns the third ``||`` of the value predictor's ``busy_o`` into ``&&``, so that ``(stale_q && cfg_i.en_vp)`` counts only while a confidence reset is registered. With the block idle after trainings were discarded while ``VP_EN`` was clear, the write that sets ``VP_EN`` then asks for no clock, and the sweep that must follow it waits for the next lookup or commit. No earlier test set ``VP_EN`` while every clock group was stopped. ``top_value_idle_resweep`` was added for it.

.. list-table::
   :header-rows: 1
   :widths: 4 6 14 7 12 18 18 8 8 5

   * - Id
     - Unit
     - Line at report
     - Class
     - Operator
     - Old text
     - New text
     - Test
     - Result
     - Time (s)
   * - 61
     - vp
     - ``sbp_vp.sv:709``
     - control
     - swap_and_or
     - ``s4_valid_q || s5_valid_q || reset_valid_q != '0 || (stale_q && cfg_i.en_vp) ||``
     - ``s4_valid_q || s5_valid_q || reset_valid_q != '0 && (stale_q && cfg_i.en_vp) ||``
     - top_value_idle_resweep
     - killed
     - 289

``make test-mutant_61`` was run once on the working tree of this change, before it was committed. In the first round the first read of ``STATUS`` after the write that sets ``VP_EN`` returns ``0x100`` where the reference model returns ``0x80100`` (``CLK_VP`` set), and the lockstep comparison stops the run in cycle 2,071. The harness build in the copy took most of the 289 s. A second copy with the fault, built by hand and run with ``+no_ref``, fails the test's own check in all three rounds: ``VP_SWEEP`` reads clear in the capture 3 cycles after the write that sets ``VP_EN`` completes.

Known limitations
-----------------

* Every result above comes from one run of each mutant. The run on ``fcb22b5`` took 752 s within CI on a shared machine, and the one on ``578edf2`` 742 s. Most of each run is the Verilator build of the unit testbench. Rows 38 to 48 first ran within the CI run of ``f980b86``. Every row of the table, 49 to 53 included, ran within the CI run of ``98f00b6``, where ``make mutants`` took 1,432 s and ended with ``43 passed, 0 failed`` and mutant 30 reported as known. There the top-level mutants 38, 49 and 51 took 330 s, 334 s and 216 s. In the CI run of ``754d87f`` that the verification chapter describes, with the stronger ``unit_vp``, ``make mutants`` ended the same way in 1,354 s, and mutants 38, 49 and 51 took 266 s, 267 s and 211 s. A mutant of a top-level test builds the whole harness in its copy. On ``b407caf`` the build took 168 s of the 168 s run of mutant 38 and 161 s of the 167 s run of the drawn test of mutant 42, with a third harness build beside them. On two cores shared with other builds, the harness builds of mutants 49 and 51 took 484 s and 416 s of the 600 s test limit, and a build that runs out the limit is an error, never a kill.
* A kill is judged from the mutant's own run. The run does not first repeat the test on the unchanged design, which ``make test`` does before ``make mutants`` in CI.
* The class of a line comes from its keyword and the name it assigns, so a few rows are classed by name rather than by role. Mutant 30 is control by its name but holds a data value.
* 8 kills come from design assertions that the tests enable (06, 12, 20, 26, 28, 31, 45, 52), 2 from the port checker that ``unit_ittage_ports`` binds into its testbench (09, 10), and 2 from the coverage floor and a cover check of ``unit_vp`` (46, 48).
* Mutant 38 is killed in cycle 89 of ``top_random_1``, on the TAGE indexes of the update record. On ``f44665f`` the same mutant also failed ``top_tage_useful``, ``top_history`` and ``top_override`` (cycles 74, 31 and 33 on the same field), which passed without it, so the kill does not rest on one test.
