Mutation testing
================

The mutants are deliberate test bugs. Each one changes exactly one line of the RTL in a copy of the project and runs one test, or one equivalence proof, on that copy. The design in ``rtl/`` is never changed, and no mutant can be switched on in the product. A mutant is *killed* when its test fails by its own check, by a design assertion that the test enables, or by the testbench's cycle watchdog.

Running the mutants
-------------------

You run every mutant with::

   make mutants

CI runs this target last, after the tests, the coverage check and the proofs, and ``make test`` does not run any mutant. The target hands the ``mutant_<id>`` names to ``dv/run_tests.py``, which runs ``make test-mutant_<id>`` for each row of ``dv/mutants/mutants.tsv`` and ends with ``N passed, N failed``. A mutant passes when it is killed or proved equivalent. Survivors that are listed with a reason in ``dv/mutants/known_failures.txt`` are reported as known failures and do not fail the target. Only ``make mutants`` reads that list.

``make test-mutant_<id>`` runs one mutant through ``dv/mutants/run.py``. The script copies the files that git tracks or does not ignore into ``build/infra/mutants/<id>/`` (under ``BUILD_DIR``), replaces the line that matches the row's old text, and runs ``make test-<test>`` inside the copy, so the test builds from the copy's ``rtl/``. It stops with an error when the old text is found other than once in its file.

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

``dv/mutants/draw.py --seed <text> --control <n> --data <n>`` reads the unit files of ``rtl/core`` that its own table maps to a unit test (every ``sbp_*.sv`` there except ``sbp_top.sv``, ``sbp_top_sva.sv``, ``sbp_ftq_pkg.sv``, ``sbp_pwr_filter.sv`` and ``sbp_vp_pattern.sv``, which therefore never receive a mutant) from the working tree and appends rows to ``dv/mutants/mutants.tsv``, under a comment that names the seed and the ``git describe --dirty`` state of the tree. A line is a candidate when it is an ``if`` condition or a one-line assignment that one of the operators below can change. Port lists, declarations, assertion macros, code under ```ifdef``, lines with a trailing comment and lines that occur twice in their file are skipped. So are the data flops of an ``if (!rst_ni)`` branch, because no logic may rely on a data flop's reset value, and lines already in the table.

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

Rows 01 to 32 were drawn by an earlier version of the script, which also checked ``return`` statements and continuation lines, marked a line inside a port list or typedef by its braces, and gave every unit one line before filling the classes. The current script finds every one of those rows again with the same class and new text, except row 24, whose line is the continuation of an ``if`` condition.

Results
-------

The table holds every row of ``dv/mutants/mutants.tsv`` with its result from one run of ``make mutants`` within the CI run on commit ``fcb22b5``, which ended with ``29 passed, 0 failed`` and reported mutant 30 as a known failure. The run of ``make mutants`` within the CI run of commit ``578edf2``, which the verification chapter describes, ended the same way, but the kind of each kill in that run is not recorded here, so the Result column is that of the run on ``fcb22b5``. Mutants 09, 10 and 15 ran their added test and mutant 37 its proof. Old and new text are shown without their indentation.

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
   * - 22
     - vp
     - ``sbp_vp.sv:173``
     - control
     - swap_and_or
     - ``if (s3_candidate[v] && s3_way_off[v] < s3_way_off[w]) begin``
     - ``if (s3_candidate[v] || s3_way_off[v] < s3_way_off[w]) begin``
     - unit_vp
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


Survivors
---------

Mutants 09 and 10 showed that the ITTAGE testbench compares ``rsp_o.target`` and the provider fields only when a table hits, although the ITTAGE chapter gives them as zero with no provider. The test ``unit_ittage_ports`` binds ``dv/mutants/sbp_ittage_ports.sv`` into that testbench. It asserts the zero answer in every cycle without a provider, and it fails when no such cycle was checked. It kills both mutants.

Mutant 15 showed that the TAGE testbench then kept ``fwd_i`` idle. The test ``unit_tage_fwd`` (``dv/mutants/tb_sbp_tage_fwd.sv``) waits for the sweep, then looks up 400 random blocks on each of seeds 1 and 2. While each block is in S2 it offers the block's row from the buffer, valid or not, with both ways matching and counting strongly taken. A valid row must give ``taken`` and ``from_tagged`` in both slots, and an invalid row must leave the swept answer (not taken, no tagged hit). It kills the mutant.

Mutant 20 sets ``mask_owner_valid`` in every cycle. It was proved equivalent while the mask port's owner was found by a priority search, because the signal then only gated ``tage_ready`` when no buffer hit. Since the lane PCs are compared pairwise and a one-hot owner selects the result, the mutant stops every allocation that hits, and ``unit_upd`` kills it through the drain assertion ``UpdDrained_A``, so it was taken off ``dv/mutants/equivalent.tsv``.

Mutant 37 sets the default of ``known_slot`` in the update engine's decode to all ones. Every read of ``known_slot[i]`` is qualified by ``known[i]``, and ``known[i]`` is set only together with a new ``known_slot[i]``, so the default is never seen. ``unit_upd`` passed on it, and the Yosys equivalence passes prove every output of ``sbp_upd_decode`` equal with ``known_slot`` left unmatched (35 s).

Mutant 24 reads ``s4_lane_d`` instead of ``s4_lane_q`` when S4 drops a lane past a redirect offset, and mutant 32 clears the S1 size of the predicted CFI in the micro-BTB answer. Both survived earlier runs. In this run ``unit_vp`` killed mutant 24 and ``unit_pipe`` killed mutant 32, so they are no longer listed as known failures.

Mutant 33 takes the age of a value-stage block as zero when a redirect kills blocks in ``sbp_pipe``. It survived while the pipe testbench did not check the S4 and S5 kills. The testbench now models both stages and checks their kills in every cycle, and its ``value_kills`` test redirects to the entries in S2 to S5, to older entries and to the tail of a full queue. It kills the mutant.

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

Known limitations
-----------------

* Every result above comes from one run of each mutant. The run on ``fcb22b5`` took 752 s within CI on a shared machine, and the one on ``578edf2`` 742 s. Most of each run is the Verilator build of the unit testbench.
* A kill is judged from the mutant's own run. The run does not first repeat the test on the unchanged design, which ``make test`` does before ``make mutants`` in CI.
* The class of a line comes from its keyword and the name it assigns, so a few rows are classed by name rather than by role. Mutant 30 is control by its name but holds a data value.
* 6 kills come from design assertions that the tests enable (06, 12, 20, 26, 28, 31), 2 from the port checker that ``unit_ittage_ports`` binds into its testbench (09, 10), and 1 from the coverage floor of ``unit_vp`` (22).
