// Prediction pipeline and micro-BTB testbench

module tb_sbp_pipe;
  import sbp_pkg::*;

  localparam int unsigned PhaseLookups = 4096;
  localparam int unsigned HintWindows = 1024;
  localparam int unsigned MacrosPerLookup = 18;
  localparam int unsigned LoopTable = 1;
  localparam int unsigned ExitTable = 4;
  localparam int unsigned OutageCycles = 40;
  localparam int unsigned SweepCycles = 256;
  localparam int unsigned WatchdogCycles = 400000;

  typedef enum logic [1:0] {
    DIR_NOT_TAKEN = 2'd0,
    DIR_TAKEN     = 2'd1,
    DIR_LOOP      = 2'd2
  } behavior_e;

  typedef struct packed {
    logic      valid;
    offset_t   offset;
    cfi_kind_e kind;
    logic      rvc;
    va_t       target;
    behavior_e behavior;
  } cfi_t;

  // hidden is a CFI the program executes but the BTB does not hold
  typedef struct packed {
    cfi_t [NumSlots-1:0] slot;
    cfi_t                hidden;
    logic                has_load;
  } window_desc_t;

  // What the pipeline holds in S2 and S3, rebuilt from its outputs
  typedef struct packed {
    logic        valid;
    va_t         pc;
    ftq_idx_t    idx;
    lookup_en_t  en;
    block_pred_t pred;
    logic        ubtb_hit;
    logic [31:0] seq;
  } stage_t;

  // A block in S4 or S5
  typedef struct packed {
    logic        valid;
    va_t         pc;
    ftq_idx_t    idx;
    logic [31:0] seq;
  } value_stage_t;

  typedef enum logic [1:0] {
    INJECT_S3    = 2'd0,
    INJECT_STAGE = 2'd1
  } inject_e;

  typedef struct packed {
    logic      taken;
    va_t       next;
    offset_t   offset;
    cfi_kind_e kind;
    logic      rvc;
    logic      exit;
  } outcome_t;

  //--------------------------------------------------------------------------
  // Design under test
  //--------------------------------------------------------------------------

  logic                           clk;
  logic                           rst_n;
  va_t                            boot_addr;
  cfg_t                           cfg;
  ubtb_rsp_t                      ubtb_rsp;
  btb_rsp_t                       btb_rsp;
  btb_meta_t                      btb_meta;
  tage_rsp_t                      tage_rsp;
  tage_meta_t                     tage_meta;
  itt_rsp_t                       itt_rsp;
  itt_meta_t                      itt_meta;
  logic                           ras_top_valid;
  va_t                            ras_top;
  ras_ckpt_t                      ras_ckpt;
  hist_ckpt_t                     hist_ckpt;
  logic                           redirect_valid;
  redirect_t                      redirect;
  logic                           ftq_alloc_ready;
  ftq_idx_t                       ftq_tail;
  lookup_req_t                    lookup;
  va_t                            s1_next_pc;
  pipe_ctrl_t                     ctrl;
  logic                           ftq_alloc_valid;
  ftq_alloc_t                     ftq_alloc;
  logic                           ftq_s3_valid;
  logic                           ftq_s3_override;
  ftq_s3_write_t                  ftq_s3_write;
  ubtb_train_t                    ubtb_train;
  logic                           hist_s1_push_valid;
  hist_push_t                     hist_s1_push;
  path_push_t                     hist_s1_target;
  logic                           hist_override;
  hist_push_t                     hist_override_push;
  path_push_t                     hist_override_target;
  logic                           ras_s3_push;
  logic                           ras_s3_pop;
  va_t                            ras_s3_push_addr;
  vp_stage_t                      vp_s3_block;
  logic                           stall;
  logic                           perf_lookup;
  logic                           perf_override;
  logic          [TageTables-1:0] tage_present;

  sbp_pipe u_pipe (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .boot_addr_i             (boot_addr),
      .ready_i                 (rst_n),
      .cfg_i                   (cfg),
      .ubtb_rsp_i              (ubtb_rsp),
      .tage_present_i          (tage_present),
      .btb_rsp_i               (btb_rsp),
      .btb_meta_i              (btb_meta),
      .tage_rsp_i              (tage_rsp),
      .tage_meta_i             (tage_meta),
      .itt_rsp_i               (itt_rsp),
      .itt_meta_i              (itt_meta),
      .ras_top_valid_i         (ras_top_valid),
      .ras_top_i               (ras_top),
      .ras_ckpt_i              (ras_ckpt),
      .hist_ckpt_i             (hist_ckpt),
      .redirect_valid_i        (redirect_valid),
      .redirect_i              (redirect),
      .ftq_alloc_ready_i       (ftq_alloc_ready),
      .ftq_tail_i              (ftq_tail),
      .lookup_o                (lookup),
      .s1_next_pc_o            (s1_next_pc),
      .ctrl_o                  (ctrl),
      .ftq_alloc_valid_o       (ftq_alloc_valid),
      .ftq_alloc_o             (ftq_alloc),
      .ftq_s3_valid_o          (ftq_s3_valid),
      .ftq_s3_override_o       (ftq_s3_override),
      .ftq_s3_write_o          (ftq_s3_write),
      .ubtb_train_o            (ubtb_train),
      .hist_s1_push_valid_o    (hist_s1_push_valid),
      .hist_s1_push_o          (hist_s1_push),
      .hist_s1_target_o        (hist_s1_target),
      .hist_override_o         (hist_override),
      .hist_override_push_o    (hist_override_push),
      .hist_override_target_o  (hist_override_target),
      .ras_s3_push_o           (ras_s3_push),
      .ras_s3_pop_o            (ras_s3_pop),
      .ras_s3_push_addr_o      (ras_s3_push_addr),
      .vp_s3_block_o           (vp_s3_block),
      .stall_o                 (stall),
      .perf_lookup_o           (perf_lookup),
      .perf_override_o         (perf_override)
  );

  sbp_ubtb u_ubtb (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cfg_i   (cfg),
      .lookup_i(lookup),
      .rsp_o   (ubtb_rsp),
      .train_i (ubtb_train)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  //--------------------------------------------------------------------------
  // Test state
  //--------------------------------------------------------------------------

  window_desc_t       program_q             [   window_t];
  int unsigned        exec_count            [   window_t];
  hints_t             hint_model            [HintWindows];
  logic         [3:0] hint_tag_model        [HintWindows];

  int unsigned        seed;
  int unsigned        errors;
  int unsigned        cycle;
  int unsigned        loop_period;
  int unsigned        ready_percent;
  int unsigned        inject_percent;
  int unsigned        false_present_percent;
  logic               btb_outage;
  logic               btb_outage_done;
  logic               btb_sweep;
  logic               swept_window          [   window_t];
  va_t                arch_pc;
  va_t                watch_pc;

  stage_t             s2_m;
  stage_t             s3_m;
  value_stage_t       s4_m;
  value_stage_t       s5_m;
  ftq_idx_t           tail_m;
  logic        [31:0] alloc_seq;
  logic        [31:0] seq_of_idx            [FtqDepth];
  va_t                pc_of_idx             [FtqDepth];
  logic               live                  [FtqDepth];
  inject_e            inject_mode;
  logic               redirect_next;
  redirect_t          redirect_pending;
  va_t                expect_s1_pc;
  logic               expect_s1_valid;
  int unsigned        override_cycle;
  logic               override_seen;
  va_t                override_target;
  va_t                last_pc;
  logic               last_held;
  va_t                next_pc;
  logic               next_pc_known;

  // Counters of the current test
  int unsigned        lookups;
  int unsigned        s3_blocks;
  int unsigned        overrides;
  int unsigned        override_checks;
  int unsigned        redirects;
  int unsigned        collisions;
  int unsigned        stalls;
  int unsigned        cond_mispredicts;
  int unsigned        exits;
  int unsigned        exits_unread;
  int unsigned        outage_lookups;
  int unsigned        outage_unread;
  int unsigned        swept_hits;
  int unsigned        swept_misses;
  int unsigned        swept_checks;
  int unsigned        size_checks;
  int unsigned        alias_lookups;
  int unsigned        alias_unread;
  int unsigned        size_errors;
  int unsigned        macro_reads;
  int unsigned        miss_lookups;
  int unsigned        miss_rule_errors;
  int unsigned        kind_lookups;
  int unsigned        watch_lookups;
  int unsigned        watch_extra_reads;
  logic               measuring;
  logic               drop_pending;
  va_t                drop_pc;
  int unsigned        drops_checked;
  int unsigned        drop_hits;
  int unsigned        shape_errors;
  int unsigned        value_kills;
  int unsigned        value_keeps;
  int unsigned        value_kill_errors;
  int unsigned        full_redirects;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("unit_pipe: ERROR cycle %0d: %s", cycle, text);
    end
  endtask

  //--------------------------------------------------------------------------
  // Program model
  //--------------------------------------------------------------------------

  function automatic cfi_t make_cfi(offset_t offset, cfi_kind_e kind, logic rvc, va_t target,
                                    behavior_e behavior);
    cfi_t cfi;
    cfi.valid = 1'b1;
    cfi.offset = offset;
    cfi.kind = kind;
    cfi.rvc = rvc;
    cfi.target = target;
    cfi.behavior = behavior;
    return cfi;
  endfunction

  function automatic window_desc_t window_desc(va_t pc);
    window_desc_t desc;
    desc = '0;
    if (program_q.exists(window_of(pc))) begin
      desc = program_q[window_of(pc)];
    end
    return desc;
  endfunction

  function automatic int unsigned count_of(va_t pc);
    return exec_count.exists(window_of(pc)) ? exec_count[window_of(pc)] : 0;
  endfunction

  function automatic logic btb_holds(window_desc_t desc);
    return desc.slot[0].valid || desc.slot[1].valid || desc.has_load;
  endfunction

  function automatic hints_t hints_of(window_desc_t desc);
    hints_t hints;
    hints = '0;
    hints.has_load = desc.has_load;
    for (int s = 0; s < NumSlots; s++) begin
      if (desc.slot[s].valid && desc.slot[s].kind == CFI_COND) hints.has_cond = 1'b1;
      if (desc.slot[s].valid && is_indirect(desc.slot[s].kind)) hints.has_ind = 1'b1;
    end
    return hints;
  endfunction

  function automatic logic loop_exit(int unsigned count);
    return loop_period != 0 && (count % loop_period) == loop_period - 1;
  endfunction

  // Resolved outcome of the block that starts at pc
  function automatic outcome_t resolve(va_t pc, int unsigned count);
    window_desc_t desc;
    outcome_t     result;
    logic         direction;
    cfi_t         cfi            [NumSlots+1];
    logic         not_taken_seen;
    desc = window_desc(pc);
    result = '0;
    result.next = next_window(pc);
    not_taken_seen = 1'b0;
    for (int s = 0; s < NumSlots; s++) cfi[s] = desc.slot[s];
    cfi[NumSlots] = desc.hidden;

    // Take the lowest taken CFI from the start offset on
    for (int c = 0; c <= NumSlots; c++) begin
      if (cfi[c].valid && cfi[c].offset >= offset_of(pc)) begin
        case (cfi[c].behavior)
          DIR_NOT_TAKEN: direction = 1'b0;
          DIR_TAKEN: direction = 1'b1;
          default: direction = !loop_exit(count);
        endcase
        if (cfi[c].kind != CFI_COND) direction = 1'b1;
        if (cfi[c].behavior == DIR_LOOP && loop_exit(count)) result.exit = 1'b1;
        if (direction && (!result.taken || cfi[c].offset < result.offset)) begin
          result.taken  = 1'b1;
          result.next   = cfi[c].target;
          result.offset = cfi[c].offset;
          result.kind   = cfi[c].kind;
          result.rvc    = cfi[c].rvc;
        end
      end
    end

    // Report the first conditional of a block that falls through
    for (int c = 0; c <= NumSlots; c++) begin
      if (!result.taken && cfi[c].valid && cfi[c].offset >= offset_of(
              pc
          ) && cfi[c].kind == CFI_COND && (!not_taken_seen || cfi[c].offset < result.offset)) begin
        not_taken_seen = 1'b1;
        result.offset  = cfi[c].offset;
        result.kind    = CFI_COND;
      end
    end
    return result;
  endfunction

  //--------------------------------------------------------------------------
  // Table answers in S3
  //--------------------------------------------------------------------------

  task automatic drive_s3();
    window_desc_t desc;
    int unsigned  count;
    btb_rsp   = '0;
    btb_meta  = '0;
    tage_rsp  = '0;
    tage_meta = '0;
    if (!s3_m.valid) return;
    desc  = window_desc(s3_m.pc);
    count = count_of(s3_m.pc);
    btb_rsp.read = s3_m.en.btb && !btb_sweep;
    if (btb_rsp.read && btb_holds(desc) && !btb_outage) begin
      btb_rsp.hit   = 1'b1;
      btb_rsp.hints = hints_of(desc);
      btb_meta.hit  = 1'b1;
      for (int s = 0; s < NumSlots; s++) begin
        btb_rsp.slot[s].valid = desc.slot[s].valid;
        btb_rsp.slot[s].offset = desc.slot[s].offset;
        btb_rsp.slot[s].kind = desc.slot[s].valid ? desc.slot[s].kind : CFI_NONE;
        btb_rsp.slot[s].rvc = desc.slot[s].rvc;
        btb_rsp.target[s] = desc.slot[s].target;
        btb_rsp.target_valid[s] = desc.slot[s].valid && desc.slot[s].kind != CFI_RET;
      end
    end

    // Tagged table 1 predicts a loop taken and table 4 knows its exit
    for (int s = 0; s < NumSlots; s++) begin
      logic loop_hit;
      logic exit_hit;
      if (desc.slot[s].valid && desc.slot[s].kind == CFI_COND) begin
        case (desc.slot[s].behavior)
          DIR_NOT_TAKEN: tage_rsp.taken[s] = 1'b0;
          DIR_TAKEN: tage_rsp.taken[s] = s3_m.en.bim;
          default: begin
            loop_hit = s3_m.en.tage[LoopTable];
            exit_hit = s3_m.en.tage[ExitTable] && loop_exit(count);
            tage_meta.hit[LoopTable] = tage_meta.hit[LoopTable] || loop_hit;
            tage_meta.hit[ExitTable] = tage_meta.hit[ExitTable] || exit_hit;
            tage_rsp.taken[s] = exit_hit ? 1'b0 : (loop_hit || s3_m.en.bim);
          end
        endcase
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Reference rules
  //--------------------------------------------------------------------------

  // Read enables by the gating table of the pipeline chapter
  function automatic lookup_en_t expected_en(cfg_t config_now, ubtb_rsp_t rsp,
                                             logic [TageTables-1:0] present);
    lookup_en_t en;
    logic       gate;
    logic       cond;
    gate = config_now.gate_en;
    cond = !gate || rsp.hints.has_cond;
    en.btb = config_now.en_btb;
    en.tgt = config_now.en_btb && (!gate || rsp.hints.has_far);
    en.bim = config_now.en_btb && cond;
    en.tage = {TageTables{config_now.en_btb && config_now.en_tage && cond}} & (gate ? present : '1);
    en.ittage = config_now.en_ittage && (!gate || rsp.hints.has_ind);
    en.vp = config_now.en_vp && (!gate || rsp.hints.has_load);
    return en;
  endfunction

  function automatic int unsigned reads_of(lookup_en_t en);
    return int'(en.btb) + 2 * int'(en.tgt) + int'(en.bim) + $countones(en.tage) +
        3 * int'(en.ittage) + 3 * int'(en.vp);
  endfunction

  function automatic hist_push_t normal_push(hist_push_t push);
    hist_push_t result;
    result = push;
    if (push.count == 2'd0) result.bits = 2'b00;
    if (push.count == 2'd1) result.bits[1] = 1'b0;
    return result;
  endfunction

  function automatic logic differs(block_pred_t final_pred, block_pred_t first);
    return final_pred.end_off != first.end_off || final_pred.straddle != first.straddle ||
        final_pred.taken != first.taken || final_pred.target != first.target ||
        normal_push(final_pred.push) != normal_push(first.push);
  endfunction

  //--------------------------------------------------------------------------
  // One clock cycle: drive after the edge, check before the next
  //--------------------------------------------------------------------------

  task automatic drive();
    ftq_alloc_ready = $urandom_range(0, 99) < ready_percent;
    ftq_tail = tail_m;
    redirect_valid = redirect_next;
    redirect = redirect_pending;
    drive_s3();
    drive_present();
  endtask

  // The loop and exit tables hold entries for a loop window, and the other
  // tables answer present at random as a short tag would
  task automatic drive_present();
    window_desc_t desc;
    desc = window_desc(lookup.pc);
    tage_present = '0;
    for (int t = 0; t < TageTables; t++) begin
      if ($urandom_range(0, 99) < false_present_percent) tage_present[t] = 1'b1;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (desc.slot[s].valid && desc.slot[s].behavior == DIR_LOOP) begin
        tage_present[LoopTable] = 1'b1;
        tage_present[ExitTable] = 1'b1;
      end
    end
  endtask

  // Size of the program's CFI at an offset of the block's window
  function automatic logic cfi_size_known(va_t pc, offset_t offset, output logic rvc);
    window_desc_t desc;
    desc = window_desc(pc);
    rvc  = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (desc.slot[s].valid && desc.slot[s].offset == offset) begin
        rvc = desc.slot[s].rvc;
        return 1'b1;
      end
    end
    if (desc.hidden.valid && desc.hidden.offset == offset) begin
      rvc = desc.hidden.rvc;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Squash every entry allocated after the one that cuts the queue
  task automatic cut_after(input ftq_idx_t idx);
    for (int e = 0; e < FtqDepth; e++) begin
      if (live[e] && seq_of_idx[e] > seq_of_idx[idx]) live[e] = 1'b0;
    end
  endtask

  task automatic check_cycle();
    logic         would_override;
    outcome_t     actual;
    lookup_en_t   en_rule;
    logic         redirect_now;
    logic         kill_s4_m;
    logic         kill_s5_m;
    stage_t       s3_next;
    stage_t       s2_next;
    value_stage_t s4_next;
    value_stage_t s5_next;

    redirect_now = redirect_valid;

    // Mirror of the stage valids
    if (ctrl.s3_valid != s3_m.valid) fail("S3 valid differs from the stage model");
    if (ctrl.s2_valid != s2_m.valid) fail("S2 valid differs from the stage model");

    // Allocation follows the lookup
    if (ftq_alloc_valid != lookup.valid) fail("allocation valid differs from lookup valid");
    if (lookup.valid && (ftq_alloc.start_pc != lookup.pc || lookup.ftq_idx != tail_m)) begin
      fail("allocation PC or index differs from the lookup");
    end

    // Stall: no lookup, PC holds
    if (!ftq_alloc_ready && lookup.valid) fail("lookup fired while the FTQ was not ready");
    if (!ftq_alloc_ready) stalls++;
    if (last_held && lookup.pc != last_pc) fail("held S1 changed its PC");

    // The next-PC output named this cycle's S1 PC in the cycle before
    if (next_pc_known && lookup.pc != next_pc) begin
      fail($sformatf("S1 PC %h, the cycle before named %h as the next", lookup.pc, next_pc));
    end

    // Redirect and override put their target in S1 one cycle later
    if (expect_s1_valid && lookup.pc != expect_s1_pc) begin
      fail($sformatf("S1 PC %h, expected %h after redirect or override", lookup.pc, expect_s1_pc));
    end

    // Override rule and its two bubbles
    would_override = s3_m.valid && differs(ftq_s3_write.pred, s3_m.pred);
    if (ftq_s3_override != (would_override && !redirect_now)) begin
      fail($sformatf("override %0b, expected %0b", ftq_s3_override, would_override && !redirect_now
           ));
    end
    if (would_override && redirect_now) collisions++;
    if ((redirect_now || ftq_s3_override) && lookup.valid) fail("S1 fired while it was killed");
    if (redirect_now && !(ctrl.kill_s1 && ctrl.kill_s2 && ctrl.kill_s3)) begin
      fail("redirect without kills of S1 to S3");
    end
    if (override_seen && (cycle == override_cycle + 1 || cycle == override_cycle + 2)) begin
      if (ctrl.s3_valid) fail("S3 valid inside the two override bubbles");
      override_checks += (cycle == override_cycle + 2) ? 1 : 0;
    end

    // Value stages and their kills against the allocation order
    if (redirect_now && !live[redirect.ftq_idx]) fail("testbench redirected a squashed entry");
    kill_s4_m = redirect_now && s4_m.valid && s4_m.seq > seq_of_idx[redirect.ftq_idx];
    kill_s5_m = redirect_now && s5_m.valid && s5_m.seq > seq_of_idx[redirect.ftq_idx];
    if (ctrl.s4_valid != s4_m.valid || (s4_m.valid && ctrl.s4_idx != s4_m.idx)) begin
      fail($sformatf("S4 valid %0b index %0d, model %0b index %0d", ctrl.s4_valid, ctrl.s4_idx,
                     s4_m.valid, s4_m.idx));
    end
    if (ctrl.s5_valid != s5_m.valid || (s5_m.valid && ctrl.s5_idx != s5_m.idx)) begin
      fail($sformatf("S5 valid %0b index %0d, model %0b index %0d", ctrl.s5_valid, ctrl.s5_idx,
                     s5_m.valid, s5_m.idx));
    end
    if (ctrl.kill_s4 != kill_s4_m || ctrl.kill_s5 != kill_s5_m) begin
      value_kill_errors++;
      fail($sformatf(
           "redirect to %0d (tail %0d) kills S4 %0b S5 %0b, blocks %0d and %0d need %0b %0b",
           redirect.ftq_idx,
           tail_m,
           ctrl.kill_s4,
           ctrl.kill_s5,
           s4_m.idx,
           s5_m.idx,
           kill_s4_m,
           kill_s5_m
           ));
    end
    if (redirect_now) begin
      full_redirects += int'(redirect.ftq_idx == tail_m);
      value_kills += int'(kill_s4_m) + int'(kill_s5_m);
      value_keeps += int'(s4_m.valid && !kill_s4_m && s4_m.idx != redirect.ftq_idx) +
          int'(s5_m.valid && !kill_s5_m && s5_m.idx != redirect.ftq_idx);
    end

    // A micro-BTB hit never predicts a CFI before the start offset
    if (lookup.valid && ubtb_rsp.hit && (ubtb_rsp.pred.end_off < offset_of(
            lookup.pc
        ) || (ubtb_rsp.pred.taken && ubtb_rsp.pred.cfi_off < offset_of(
            lookup.pc
        )))) begin
      shape_errors++;
      fail($sformatf(
           "micro-BTB answer for %h ends at %0d with CFI at %0d",
           lookup.pc,
           ubtb_rsp.pred.end_off,
           ubtb_rsp.pred.cfi_off
           ));
    end

    // A block that predecode corrected misses on its next lookup
    if (lookup.valid && drop_pending && lookup.pc == drop_pc) begin
      if (ubtb_rsp.hit) begin
        drop_hits++;
        fail($sformatf("micro-BTB still hits for %h after predecode", drop_pc));
      end
      drop_pending = 1'b0;
      drops_checked++;
    end

    // Read enables of every lookup
    if (lookup.valid) begin
      lookups++;
      en_rule = expected_en(cfg, ubtb_rsp, tage_present);
      if (lookup.en != en_rule) begin
        fail($sformatf("read enables %h, rule gives %h", lookup.en, en_rule));
      end
      macro_reads += reads_of(lookup.en);
      if (!ubtb_rsp.hit) begin
        hints_t expected_hints;
        window_desc_t desc;
        miss_lookups++;
        expected_hints = hint_tag_model[lookup.pc[WindowLsb+:10]] == lookup.pc[15+:4] ?
            hint_model[lookup.pc[WindowLsb+:10]] : '1;
        if (ubtb_rsp.hints != expected_hints) begin
          fail($sformatf("miss hints %b, expected %b", ubtb_rsp.hints, expected_hints));
        end
        if (!btb_sweep && swept_window.exists(window_of(lookup.pc))) swept_checks++;

        // A miss in a window that has reached S3 reads exactly what it holds,
        // and one whose BTB missed reads every table. Wrong-path windows never
        // seen in S3 keep all hints set.
        desc = window_desc(lookup.pc);
        if (measuring && cfg.gate_en && exec_count.exists(window_of(lookup.pc))) begin
          lookup_en_t kind_en;
          kind_lookups++;
          kind_en = '0;
          kind_en.btb = 1'b1;
          if (btb_holds(desc)) begin
            kind_en.bim  = hints_of(desc).has_cond;
            kind_en.tage = hints_of(desc).has_cond ? tage_present : '0;
            kind_en.vp   = desc.has_load;
          end else begin
            kind_en.tgt    = 1'b1;
            kind_en.bim    = 1'b1;
            kind_en.tage   = tage_present;
            kind_en.ittage = 1'b1;
            kind_en.vp     = 1'b1;
          end
          if (lookup.en != kind_en) miss_rule_errors++;
        end
      end
      if (measuring && window_of(lookup.pc) == window_of(watch_pc)) begin
        watch_lookups++;
        if ((lookup.en.tage & ~((TageTables'(1) << LoopTable) | (TageTables'(1) << ExitTable))) != '0)
          watch_extra_reads++;
      end
      if (measuring && btb_outage_done && ubtb_rsp.hit && window_of(
              lookup.pc
          ) == window_of(
              watch_pc
          )) begin
        outage_lookups++;
        if (!lookup.en.bim) outage_unread++;
      end

      // A window never reads with hints that another window wrote
      if (measuring && !ubtb_rsp.hit && window_of(
              lookup.pc
          ) == window_of(
              watch_pc
          ) && exec_count.exists(
              window_of(lookup.pc)
          )) begin
        alias_lookups++;
        if (!lookup.en.bim) alias_unread++;
      end

      // The S1 answer keeps the size of the CFI that ends the block
      if (ubtb_rsp.hit && ftq_alloc.pred.taken) begin
        logic rvc;
        if (cfi_size_known(lookup.pc, ftq_alloc.pred.cfi_off, rvc)) begin
          size_checks++;
          if (ftq_alloc.pred.cfi_rvc != rvc) begin
            size_errors++;
            fail($sformatf(
                 "S1 CFI at %0d of %h has size bit %0b, program has %0b",
                 ftq_alloc.pred.cfi_off,
                 lookup.pc,
                 ftq_alloc.pred.cfi_rvc,
                 rvc
                 ));
          end
        end
      end
    end

    // S3 block against the program
    redirect_next = 1'b0;
    if (ftq_s3_valid) begin
      s3_blocks++;
      if (s3_m.pc != arch_pc) fail($sformatf("S3 block %h off the path at %h", s3_m.pc, arch_pc));
      actual = resolve(s3_m.pc, count_of(s3_m.pc));
      if (actual.exit) begin
        exits++;
        if (measuring && !s3_m.en.tage[ExitTable]) exits_unread++;
      end
      if (ftq_s3_write.pred.taken != actual.taken || ftq_s3_write.pred.target != actual.next) begin
        redirect_next = 1'b1;
        redirect_pending = '0;
        redirect_pending.src = SRC_BACKEND;
        redirect_pending.ftq_idx = s3_m.idx;
        redirect_pending.start_pc = s3_m.pc;
        redirect_pending.offset = actual.offset;
        redirect_pending.kind = actual.kind;
        redirect_pending.rvc = actual.rvc;
        redirect_pending.taken = actual.taken;
        redirect_pending.target = actual.next;
        if (actual.kind == CFI_COND) begin
          cond_mispredicts++;
        end
      end
      if (ftq_s3_write.pred.taken) begin
        logic rvc;
        if (cfi_size_known(s3_m.pc, ftq_s3_write.pred.cfi_off, rvc)) begin
          size_checks++;
          if (ftq_s3_write.pred.cfi_rvc != rvc) begin
            size_errors++;
            fail($sformatf(
                 "S3 CFI at %0d of %h has size bit %0b, program has %0b",
                 ftq_s3_write.pred.cfi_off,
                 s3_m.pc,
                 ftq_s3_write.pred.cfi_rvc,
                 rvc
                 ));
          end
        end
      end
      exec_count[window_of(s3_m.pc)] = count_of(s3_m.pc) + 1;
      arch_pc = actual.next;
      if (btb_rsp.read) begin
        hint_model[s3_m.pc[WindowLsb+:10]] = btb_rsp.hit ? btb_rsp.hints : (s3_m.ubtb_hit ? '0 : '1);
        hint_tag_model[s3_m.pc[WindowLsb+:10]] = s3_m.pc[15+:4];
      end else if (btb_sweep && s3_m.en.btb) begin
        swept_window[window_of(s3_m.pc)] = 1'b1;
        if (s3_m.ubtb_hit) swept_hits++;
        else swept_misses++;
      end
    end

    // Track the live FTQ entries
    if (redirect_now) cut_after(redirect.ftq_idx);
    else if (ftq_s3_override) cut_after(ftq_s3_write.ftq_idx);
    if (lookup.valid) begin
      seq_of_idx[lookup.ftq_idx] = alloc_seq;
      pc_of_idx[lookup.ftq_idx] = lookup.pc;
      live[lookup.ftq_idx] = 1'b1;
      alloc_seq++;
    end

    // Inject a redirect from an older instruction of a live entry
    if (!redirect_next && inject_percent != 0 && $urandom_range(0, 99) < inject_percent) begin
      va_t      target;
      ftq_idx_t idx;
      target = {window_of(watch_pc) + 43'($urandom_range(0, 1)), 5'b00000};
      idx = s3_m.idx;
      if (inject_mode == INJECT_STAGE) begin
        case ($urandom_range(0, 5))
          0: idx = s2_m.idx;
          1: idx = s3_m.idx;
          2: idx = s4_m.idx;
          3: idx = s5_m.idx;
          4: idx = ftq_idx_t'((int'(tail_m) + FtqDepth - $urandom_range(6, 12)) % FtqDepth);
          default: idx = tail_m;
        endcase
      end
      if (live[idx]) begin
        redirect_next = 1'b1;
        redirect_pending = '0;
        redirect_pending.src = $urandom_range(0, 1) == 0 ? SRC_BACKEND : SRC_PREDECODE;
        redirect_pending.ftq_idx = idx;
        redirect_pending.start_pc = pc_of_idx[idx];
        redirect_pending.kind = CFI_JUMP;
        redirect_pending.taken = 1'b1;
        redirect_pending.target = target;
        if (redirect_pending.src == SRC_PREDECODE && $urandom_range(0, 1) == 1) begin
          redirect_pending.kind = CFI_RET;
        end
        arch_pc = target;
      end
    end
    if (redirect_now) redirects++;

    if (redirect_now && redirect.src == SRC_PREDECODE) begin
      drop_pending = 1'b1;
      drop_pc = redirect.start_pc;
    end

    // Expected S1 PC in the next cycle
    expect_s1_valid = 1'b0;
    if (redirect_now) begin
      expect_s1_valid = 1'b1;
      expect_s1_pc = redirect.target;
    end else if (ftq_s3_override) begin
      expect_s1_valid = 1'b1;
      expect_s1_pc = ftq_s3_write.pred.target;
      overrides++;
      override_seen  = 1'b1;
      override_cycle = cycle;
    end
    last_held = !lookup.valid && !redirect_now && !ftq_s3_override;
    last_pc = lookup.pc;
    next_pc = s1_next_pc;
    next_pc_known = 1'b1;

    // Advance the stage and FTQ models
    s5_next = s4_m;
    s5_next.valid = s4_m.valid && !kill_s4_m;
    s4_next = '{valid: s3_m.valid && !redirect_now, pc: s3_m.pc, idx: s3_m.idx, seq: s3_m.seq};
    s3_next = s2_m;
    s3_next.valid = s2_m.valid && !ctrl.kill_s2;
    s2_next = '{
        valid: lookup.valid,
        pc: lookup.pc,
        idx: lookup.ftq_idx,
        en: lookup.en,
        pred: ftq_alloc.pred,
        ubtb_hit: ubtb_rsp.hit,
        seq: seq_of_idx[lookup.ftq_idx]
    };
    s5_m = s5_next;
    s4_m = s4_next;
    s3_m = s3_next;
    s2_m = s2_next;
    if (redirect_now) tail_m = ftq_inc(redirect.ftq_idx);
    else if (ftq_s3_override) tail_m = ftq_inc(ftq_s3_write.ftq_idx);
    else if (lookup.valid) tail_m = ftq_inc(tail_m);
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    drive();
    @(negedge clk);
    if (rst_n) check_cycle();
    cycle++;
  endtask

  //--------------------------------------------------------------------------
  // Test setup
  //--------------------------------------------------------------------------

  task automatic start_test(input string name, input va_t entry, input logic gate_en);
    $display("unit_pipe: test %s, gating %s", name, gate_en ? "on" : "off");
    rst_n = 1'b0;
    boot_addr = entry;
    arch_pc = entry;
    watch_pc = entry;
    cfg = '{
        en_ubtb: 1'b1,
        en_btb: 1'b1,
        en_tage: 1'b1,
        en_ittage: 1'b1,
        en_ras: 1'b1,
        en_vp: 1'b1,
        gate_en: gate_en
    };
    exec_count.delete();
    for (int w = 0; w < HintWindows; w++) begin
      hint_model[w] = '1;
      hint_tag_model[w] = '0;
    end
    s2_m = '0;
    s3_m = '0;
    s4_m = '0;
    s5_m = '0;
    tail_m = '0;
    alloc_seq = 32'd1;
    for (int e = 0; e < FtqDepth; e++) begin
      seq_of_idx[e] = '0;
      pc_of_idx[e] = '0;
      live[e] = 1'b0;
    end
    inject_mode = INJECT_S3;
    value_kills = 0;
    value_keeps = 0;
    value_kill_errors = 0;
    full_redirects = 0;
    redirect_next = 1'b0;
    redirect_pending = '0;
    expect_s1_valid = 1'b0;
    override_seen = 1'b0;
    last_held = 1'b0;
    next_pc_known = 1'b0;
    loop_period = 8;
    ready_percent = 100;
    inject_percent = 0;
    false_present_percent = 12;
    btb_outage = 1'b0;
    btb_outage_done = 1'b0;
    btb_sweep = 1'b0;
    swept_window.delete();
    swept_hits = 0;
    swept_misses = 0;
    swept_checks = 0;
    outage_lookups = 0;
    outage_unread = 0;
    size_checks = 0;
    alias_lookups = 0;
    alias_unread = 0;
    size_errors = 0;
    measuring = 1'b0;
    drop_pending = 1'b0;
    drops_checked = 0;
    drop_hits = 0;
    shape_errors = 0;
    lookups = 0;
    s3_blocks = 0;
    overrides = 0;
    override_checks = 0;
    redirects = 0;
    collisions = 0;
    stalls = 0;
    cond_mispredicts = 0;
    exits = 0;
    exits_unread = 0;
    macro_reads = 0;
    miss_lookups = 0;
    miss_rule_errors = 0;
    kind_lookups = 0;
    watch_lookups = 0;
    watch_extra_reads = 0;
    drive();
    repeat (3) @(posedge clk);

    // Check the first cycle after reset as well
    #1;
    rst_n = 1'b1;
    drive();
    @(negedge clk);
    check_cycle();
    cycle++;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Run until the pipeline has fired a number of lookups
  task automatic run_lookups(input int unsigned target);
    while (lookups < target) step();
  endtask

  task automatic clear_counts();
    lookups = 0;
    s3_blocks = 0;
    overrides = 0;
    cond_mispredicts = 0;
    exits = 0;
    exits_unread = 0;
    macro_reads = 0;
    miss_lookups = 0;
    miss_rule_errors = 0;
    kind_lookups = 0;
    watch_lookups = 0;
    watch_extra_reads = 0;
  endtask

  // A loop block taken seven times of eight, and an exit block jumping back
  task automatic load_loop(input va_t loop_pc);
    window_desc_t desc;
    program_q.delete();
    desc = '0;
    desc.slot[0] = make_cfi(4'd6, CFI_COND, 1'b0, loop_pc, DIR_LOOP);
    program_q[window_of(loop_pc)] = desc;
    desc = '0;
    desc.slot[0] = make_cfi(4'd0, CFI_JUMP, 1'b0, loop_pc, DIR_TAKEN);
    program_q[window_of(loop_pc)+1] = desc;
  endtask

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  // A two-block loop held in the micro-BTB runs without bubbles
  task automatic test_zero_bubble();
    window_desc_t desc;
    int unsigned  steady_cycles;
    real          rate;
    program_q.delete();
    desc = '0;
    desc.slot[0] = make_cfi(4'd3, CFI_COND, 1'b1, va_t'(48'h2100), DIR_TAKEN);
    program_q[window_of(va_t'(48'h2000))] = desc;
    desc = '0;
    desc.slot[0] = make_cfi(4'd9, CFI_JUMP, 1'b0, va_t'(48'h2000), DIR_TAKEN);
    program_q[window_of(va_t'(48'h2100))] = desc;
    start_test("zero_bubble", va_t'(48'h2000), 1'b1);
    run(200);
    if (overrides == 0 || override_checks == 0) fail("warm-up raised no checked override");
    clear_counts();
    steady_cycles = 2000;
    run(steady_cycles);
    rate = real'(s3_blocks) / real'(steady_cycles);
    $display("unit_pipe:   %0d blocks in %0d cycles (%.3f a cycle, limit 0.95), %0d overrides",
             s3_blocks, steady_cycles, rate, overrides);
    if (rate < 0.95) fail("micro-BTB loop below 0.95 blocks a cycle");
    if (overrides != 0) fail("micro-BTB loop overrides in steady state");
  endtask

  // Random FTQ backpressure and injected redirects on the loop program
  task automatic test_stall_redirect();
    load_loop(va_t'(48'h3000));
    start_test("stall_redirect", va_t'(48'h3000), 1'b1);
    ready_percent  = 70;
    inject_percent = 4;
    run(20000);
    $display(
        "unit_pipe:   %0d lookups, %0d stalled cycles, %0d redirects, %0d overrides, %0d collisions",
        lookups, stalls, redirects, overrides, collisions);
    if (stalls == 0 || redirects < 100 || overrides == 0)
      fail("stall or redirect cases not reached");
    if (collisions == 0) fail("no redirect met an override");
    $display("unit_pipe:   %0d micro-BTB drops after predecode checked, %0d still hit",
             drops_checked, drop_hits);
    if (drops_checked < 20) fail("too few predecode drops checked");
  endtask

  // Redirects to entries on both sides of the blocks in S4 and S5
  task automatic test_value_kills();
    load_loop(va_t'(48'h8000));
    start_test("value_kills", va_t'(48'h8000), 1'b1);
    ready_percent  = 90;
    inject_percent = 10;
    inject_mode    = INJECT_STAGE;
    run(20000);
    $display(
        "unit_pipe:   %0d redirects (%0d to the tail entry), %0d value-stage blocks killed, %0d older ones kept, %0d wrong",
        redirects, full_redirects, value_kills, value_keeps, value_kill_errors);
    if (value_kills < 100 || value_keeps < 100) fail("too few value-stage kills or keeps");
    if (full_redirects == 0) fail("no redirect to the entry at the tail of a full queue");
  endtask

  // Two blocks whose start PCs share a micro-BTB tag except for the start offset
  task automatic test_alias();
    window_desc_t desc;
    real          rate;
    program_q.delete();
    desc = '0;
    desc.slot[0] = make_cfi(4'd6, CFI_JUMP, 1'b0, va_t'(48'h12018), DIR_TAKEN);
    program_q[window_of(va_t'(48'h2008))] = desc;
    desc = '0;
    desc.slot[0] = make_cfi(4'd14, CFI_JUMP, 1'b0, va_t'(48'h2008), DIR_TAKEN);
    program_q[window_of(va_t'(48'h12018))] = desc;
    start_test("alias", va_t'(48'h2008), 1'b1);
    run(200);
    clear_counts();
    run(2000);
    rate = real'(s3_blocks) / 2000.0;
    $display("unit_pipe:   %0d blocks in 2000 cycles (%.3f a cycle), %0d overrides, %0d bad shapes",
             s3_blocks, rate, overrides, shape_errors);
    if (rate < 0.95 || overrides != 0) fail("aliased blocks did not settle in the micro-BTB");
  endtask

  // Three CFIs in one window while the BTB holds two of them
  task automatic load_three(input va_t base, input logic btb_has_last);
    window_desc_t desc;
    cfi_t         first;
    cfi_t         jump;
    cfi_t         last;
    first = make_cfi(4'd6, CFI_COND, 1'b0, base + va_t'(48'h40), DIR_NOT_TAKEN);
    jump  = make_cfi(4'd9, CFI_JUMP, 1'b1, base + va_t'(48'h18), DIR_TAKEN);
    last  = make_cfi(4'd13, CFI_COND, 1'b0, base, DIR_TAKEN);
    desc  = '0;
    if (btb_has_last) begin
      desc.slot[0] = jump;
      desc.slot[1] = last;
      desc.hidden  = first;
    end else begin
      desc.slot[0] = first;
      desc.slot[1] = jump;
      desc.hidden  = last;
    end
    program_q[window_of(base)] = desc;
  endtask

  // The micro-BTB keeps the CFI the BTB dropped, so the loop runs without bubbles
  task automatic test_three_cfi();
    va_t base;
    real rate;
    base = va_t'(48'h7000);
    program_q.delete();
    load_three(base, 1'b1);
    start_test("three_cfi", base, 1'b1);
    run(300);
    load_three(base, 1'b0);
    run(200);
    clear_counts();
    run(2000);
    rate = real'(s3_blocks) / 2000.0;
    $display("unit_pipe:   %0d blocks in 2000 cycles (%.3f a cycle, limit 0.95), %0d overrides",
             s3_blocks, rate, overrides);
    if (rate < 0.95) fail("window with three CFIs below 0.95 blocks a cycle");
    if (overrides != 0) fail("S3 overrode a micro-BTB CFI that the BTB does not hold");
  endtask

  // A loop exit known only to table 4 stays predicted under gating
  task automatic test_loop_exit(input logic gate_en, output int unsigned mispredicts);
    load_loop(va_t'(48'h1000));
    start_test("loop_exit", va_t'(48'h1000), gate_en);
    run_lookups(PhaseLookups);
    clear_counts();
    measuring = 1'b1;
    run_lookups(4 * PhaseLookups);
    mispredicts = cond_mispredicts;
    $display("unit_pipe:   %0d exits, %0d without a table %0d read, %0d conditional mispredictions",
             exits, exits_unread, ExitTable, cond_mispredicts);
    $display(
        "unit_pipe:   %0d loop lookups, %0d read a table outside the loop and exit tables, %.2f macros a lookup",
        watch_lookups, watch_extra_reads, real'(macro_reads) / real'(lookups));
    if (exits == 0) fail("no loop exit measured");
    if (exits_unread != 0) fail("a loop exit did not read the table that predicts it");
  endtask

  // A block keeps its conditional hint while the BTB misses for it
  task automatic test_hint_keep();
    load_loop(va_t'(48'h5000));
    start_test("hint_keep", va_t'(48'h5000), 1'b1);
    run_lookups(PhaseLookups);
    clear_counts();
    measuring = 1'b1;
    btb_outage_done = 1'b1;
    btb_outage = 1'b1;
    run(OutageCycles);
    btb_outage = 1'b0;
    run_lookups(PhaseLookups);
    $display(
        "unit_pipe:   %0d micro-BTB hits of the loop during and after a BTB outage, %0d without a direction read",
        outage_lookups, outage_unread);
    if (outage_lookups == 0) fail("no micro-BTB hit of the loop around the outage");
    if (outage_unread != 0) fail("a micro-BTB hit lost its conditional hint to the outage");
  endtask

  // The S1 and S3 answers keep the size of compressed CFIs
  task automatic test_cfi_size();
    window_desc_t desc;
    program_q.delete();
    desc = '0;
    desc.slot[0] = make_cfi(4'd5, CFI_JUMP, 1'b1, va_t'(48'h9040), DIR_TAKEN);
    program_q[window_of(va_t'(48'h9000))] = desc;
    desc = '0;
    desc.slot[0] = make_cfi(4'd2, CFI_COND, 1'b0, va_t'(48'h9080), DIR_TAKEN);
    program_q[window_of(va_t'(48'h9040))] = desc;
    desc = '0;
    desc.hidden = make_cfi(4'd15, CFI_JUMP, 1'b1, va_t'(48'h9000), DIR_TAKEN);
    desc.slot[0] = make_cfi(4'd1, CFI_COND, 1'b1, va_t'(48'h9100), DIR_NOT_TAKEN);
    program_q[window_of(va_t'(48'h9080))] = desc;
    start_test("cfi_size", va_t'(48'h9000), 1'b1);
    run(3000);
    $display("unit_pipe:   %0d CFI sizes checked, %0d wrong, %0d overrides", size_checks,
             size_errors, overrides);
    if (size_checks < 1000) fail("too few CFI sizes checked");
  endtask

  // A loop window and a straight-line window 32 KiB apart share a hint entry
  task automatic test_hint_alias();
    window_desc_t desc;
    va_t          base;
    va_t          far_window;
    base = va_t'(48'h60000);
    far_window = base + va_t'(48'h8000);
    program_q.delete();
    desc = '0;
    desc.slot[0] = make_cfi(4'd3, CFI_COND, 1'b0, far_window, DIR_TAKEN);
    program_q[window_of(base)] = desc;
    desc = '0;
    desc.slot[0] = make_cfi(4'd0, CFI_JUMP, 1'b0, base + va_t'(48'h20), DIR_TAKEN);
    program_q[window_of(far_window)+1] = desc;
    for (int k = 1; k < 200; k++) begin
      desc = '0;
      if (k == 199) desc.slot[0] = make_cfi(4'd0, CFI_JUMP, 1'b0, base, DIR_TAKEN);
      else desc.has_load = 1'b1;
      program_q[window_of(base)+43'(k)] = desc;
    end
    start_test("hint_alias", base, 1'b1);
    run_lookups(1000);
    clear_counts();
    measuring = 1'b1;
    run_lookups(4000);
    $display("unit_pipe:   %0d micro-BTB misses of the loop window, %0d without a direction read",
             alias_lookups, alias_unread);
    if (alias_lookups < 10) fail("too few misses of the aliased window");
    if (alias_unread != 0) fail("the loop window read with the hints of the window 32 KiB away");
  endtask

  // 256 windows of conditionals, loads and empty ones, and a jump back
  task automatic load_many_windows(input va_t base);
    window_desc_t desc;
    program_q.delete();
    for (int k = 0; k < 256; k++) begin
      desc = '0;
      if (k == 255) desc.slot[0] = make_cfi(4'd0, CFI_JUMP, 1'b0, base, DIR_TAKEN);
      else if (k % 2 == 0) desc.slot[0] = make_cfi(4'd3, CFI_COND, 1'b1, base, DIR_NOT_TAKEN);
      else if (k % 4 == 1) desc.has_load = 1'b1;
      program_q[window_of(base)+43'(k)] = desc;
    end
  endtask

  // Code larger than the micro-BTB reads by window hints
  task automatic test_many_windows();
    va_t base;
    real ratio;
    base = va_t'(48'h40000);
    load_many_windows(base);
    start_test("many_windows", base, 1'b1);
    watch_pc = base;
    run_lookups(600);
    clear_counts();
    measuring = 1'b1;
    run_lookups(5000);
    ratio = real'(macro_reads) / real'(MacrosPerLookup * lookups);
    $display(
        "unit_pipe:   %0d lookups, %0d micro-BTB misses, %0d in known windows, %0d against their kinds",
        lookups, miss_lookups, kind_lookups, miss_rule_errors);
    $display("unit_pipe:   %.2f macros a lookup, %.3f of the ungated reads",
             real'(macro_reads) / real'(lookups), ratio);
    if (miss_lookups < lookups / 2 || kind_lookups < lookups / 2) begin
      fail("program did not overflow the micro-BTB");
    end
    if (miss_rule_errors != 0) fail("micro-BTB misses read tables their window does not need");
  endtask

  // Blocks answered during a BTB sweep leave the window hints as they were
  task automatic test_sweep_hints();
    va_t base;
    base = va_t'(48'h70000);
    load_many_windows(base);
    start_test("sweep_hints", base, 1'b1);
    run_lookups(600);
    clear_counts();
    measuring = 1'b1;

    // Sweep four times, each followed by lookups that read the kept hints
    for (int sweep = 0; sweep < 4; sweep++) begin
      btb_sweep = 1'b1;
      run(SweepCycles);
      btb_sweep = 1'b0;
      run_lookups(1000);
    end
    $display("unit_pipe:   %0d swept blocks with a micro-BTB hit, %0d with a miss, %0d later misses checked",
             swept_hits, swept_misses, swept_checks);
    if (swept_hits == 0 || swept_misses == 0) fail("a sweep saw no block of one kind");
    if (swept_checks < 100) fail("too few micro-BTB misses of swept windows after a sweep");
    if (miss_rule_errors != 0) fail("micro-BTB misses read tables their window does not need");
  endtask

  //--------------------------------------------------------------------------
  // Main
  //--------------------------------------------------------------------------

  initial begin
    int unsigned gated_mispredicts;
    int unsigned ungated_mispredicts;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("unit_pipe: seed %0d", seed);
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;

    test_zero_bubble();
    test_alias();
    test_three_cfi();
    test_stall_redirect();
    test_value_kills();
    test_loop_exit(1'b0, ungated_mispredicts);
    test_loop_exit(1'b1, gated_mispredicts);
    if (real'(gated_mispredicts) > 1.01 * real'(ungated_mispredicts)) begin
      fail($sformatf(
           "gated loop mispredicts %0d times, ungated %0d", gated_mispredicts, ungated_mispredicts
           ));
    end
    test_hint_keep();
    test_cfi_size();
    test_hint_alias();
    test_many_windows();
    test_sweep_hints();

    if (errors != 0) begin
      $display("unit_pipe: FAIL with %0d errors", errors);
      $fatal(1);
    end
    $display("unit_pipe: PASS");
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles);
    $display("unit_pipe: FAIL, cycle watchdog expired");
    $fatal(1);
  end

endmodule
