// Prediction pipeline and next-PC select

`include "sbp_assert.svh"

module sbp_pipe
  import sbp_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  va_t                            boot_addr_i,
    input  logic                           ready_i,
    // The micro-BTB and return stack apply their own enables
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                           cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ubtb_rsp_t                      ubtb_rsp_i,
    input  logic          [TageTables-1:0] tage_present_i,
    // The BTB way reaches the FTQ through the metadata
    /* verilator lint_off UNUSEDSIGNAL */
    input  btb_rsp_t                       btb_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  btb_meta_t                      btb_meta_i,
    // Whether a direction came from a tagged table does not change the block
    /* verilator lint_off UNUSEDSIGNAL */
    input  tage_rsp_t                      tage_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tage_meta_t                     tage_meta_i,
    input  itt_rsp_t                       itt_rsp_i,
    input  itt_meta_t                      itt_meta_i,
    input  logic                           ras_top_valid_i,
    input  va_t                            ras_top_i,
    input  ras_ckpt_t                      ras_ckpt_i,
    input  hist_ckpt_t                     hist_ckpt_i,
    input  logic                           redirect_valid_i,
    // The pipeline takes the index, start PC, source and target, and lets
    // each unit restore its own checkpoint
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_t                      redirect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           ftq_alloc_ready_i,
    input  ftq_idx_t                       ftq_tail_i,
    output lookup_req_t                    lookup_o,
    output va_t                            s1_next_pc_o,
    output pipe_ctrl_t                     ctrl_o,
    output logic                           ftq_alloc_valid_o,
    output ftq_alloc_t                     ftq_alloc_o,
    output logic                           ftq_s3_valid_o,
    output logic                           ftq_s3_override_o,
    output ftq_s3_write_t                  ftq_s3_write_o,
    output ubtb_train_t                    ubtb_train_o,
    output logic                           hist_s1_push_valid_o,
    output hist_push_t                     hist_s1_push_o,
    output path_push_t                     hist_s1_target_o,
    output logic                           hist_override_o,
    output hist_push_t                     hist_override_push_o,
    output path_push_t                     hist_override_target_o,
    output logic                           ras_s3_push_o,
    output logic                           ras_s3_pop_o,
    output va_t                            ras_s3_push_addr_o,
    output vp_stage_t                      vp_s3_block_o,
    output logic                           stall_o,
    output logic                           perf_lookup_o,
    output logic                           perf_override_o
);

  localparam offset_t LastOffset = offset_t'(HalfwordsPerWindow - 1);

  // Block state carried from S1 through S3
  typedef struct packed {
    ftq_idx_t                ftq_idx;
    va_t                     start_pc;
    block_pred_t             pred;
    logic                    ubtb_hit;
    logic [UbtbIdxWidth-1:0] ubtb_entry;
  } stage_t;

  // S1
  logic                       boot_q;
  va_t                        s1_pc_q;
  va_t                        s1_pc_d;
  va_t                        s1_pc;
  logic                       s1_load;
  logic                       s1_valid;
  logic                       s1_fire;
  block_pred_t                s1_pred;
  logic                       gate;
  logic                       s1_cond;
  lookup_en_t                 s1_en;
  stage_t                     s1_stage;

  // S2 and S3
  logic                       s2_valid_q;
  stage_t                     s2_q;
  logic                       s3_valid_q;
  stage_t                     s3_q;
  logic                       s3_go;

  // S4 and S5
  logic                       s4_valid_q;
  ftq_idx_t                   s4_idx_q;
  logic                       s5_valid_q;
  ftq_idx_t                   s5_idx_q;

  // Kills
  logic                       override;
  logic                       kill_s1;
  logic                       kill_s2;
  logic                       kill_s3;
  logic                       kill_s4;
  logic                       kill_s5;

  // S3 resolution
  offset_t                    s3_start_off;
  logic        [NumSlots-1:0] slot_in_block;
  logic        [NumSlots-1:0] slot_cond;
  logic        [NumSlots-1:0] slot_taken;
  logic        [NumSlots-1:0] slot_target_known;
  va_t         [NumSlots-1:0] slot_target;
  logic        [NumSlots-1:0] slot_ends;
  logic        [NumSlots-1:0] slot_pushes;
  logic        [NumSlots-1:0] slot_straddles;
  logic        [NumSlots-1:0] slot_after_extra;
  logic                       extra_valid;
  logic                       extra_ends;
  va_t                        extra_target;
  logic                       extra_straddles;
  slot_pred_t  [NumSlots-1:0] s3_slots;
  block_pred_t                s3_pred;
  window_t                    s3_next_window;
  va_t                        s3_fall_through;
  hist_push_t                 s3_push_final;
  hist_push_t                 s3_push_carried;
  logic                       s3_differs;
  logic        [ WindowLsb:0] s3_return_low;
  logic                       ubtb_drop;

  // Push with the bits past its count cleared, for comparison
  function automatic hist_push_t push_normal(hist_push_t push);
    hist_push_t result;
    result = push;
    if (push.count == 2'd0) begin
      result.bits = 2'b00;
    end else if (push.count == 2'd1) begin
      result.bits[1] = 1'b0;
    end
    return result;
  endfunction

  // Younger than the redirected entry, measured towards the FTQ tail
  function automatic logic younger(ftq_idx_t idx, ftq_idx_t redirect_idx, ftq_idx_t tail);
    ftq_idx_t to_idx;
    ftq_idx_t to_tail;
    to_idx  = ftq_age(idx, redirect_idx);
    to_tail = ftq_age(tail, redirect_idx);
    return idx != redirect_idx && (to_tail == '0 || to_idx < to_tail);
  endfunction

  //--------------------------------------------------------------------------
  // S1
  //--------------------------------------------------------------------------

  // Hold the boot address until the first PC is loaded
  assign s1_pc = boot_q ? boot_addr_i : s1_pc_q;

  // S1 holds a block in every cycle out of reset. The reset synchronizer's
  // ready copy qualifies the valid, because the reset net itself must only
  // reach asynchronous pins.
  assign s1_valid = ready_i;
  assign s1_pred = ubtb_rsp_i.pred;
  assign s1_fire = s1_valid && ftq_alloc_ready_i && !kill_s1;

  // Gate table reads by the kind hints and the presence filter. On a
  // micro-BTB miss the hints come from the window hint array.
  assign gate = cfg_i.gate_en;
  assign s1_cond = !gate || ubtb_rsp_i.hints.has_cond;

  always_comb begin
    s1_en.btb = cfg_i.en_btb;
    s1_en.tgt = cfg_i.en_btb && (!gate || ubtb_rsp_i.hints.has_far);
    s1_en.bim = cfg_i.en_btb && s1_cond;
    s1_en.tage   = {TageTables{cfg_i.en_btb && cfg_i.en_tage && s1_cond}} &
        (gate ? tage_present_i : '1);
    s1_en.ittage = cfg_i.en_ittage && (!gate || ubtb_rsp_i.hints.has_ind);
    s1_en.vp = cfg_i.en_vp && (!gate || ubtb_rsp_i.hints.has_load);
  end

  assign lookup_o = '{valid: s1_fire, pc: s1_pc, ftq_idx: ftq_tail_i, en: s1_en};

  assign ftq_alloc_valid_o = s1_fire;
  assign ftq_alloc_o = '{start_pc: s1_pc, pred: s1_pred, hist: hist_ckpt_i};

  assign hist_s1_push_valid_o = s1_fire;
  assign hist_s1_push_o = s1_pred.push;
  assign hist_s1_target_o = '{taken: s1_pred.taken, target: s1_pred.target};

  assign s1_stage = '{
          ftq_idx: ftq_tail_i,
          start_pc: s1_pc,
          pred: s1_pred,
          ubtb_hit: ubtb_rsp_i.hit,
          ubtb_entry: ubtb_rsp_i.entry
      };

  // Select the next S1 PC
  always_comb begin
    s1_pc_d = s1_pc;
    if (redirect_valid_i) begin
      s1_pc_d = redirect_i.target;
    end else if (override) begin
      s1_pc_d = s3_pred.target;
    end else if (s1_fire) begin
      s1_pc_d = s1_pred.target;
    end
  end

  // The next S1 PC, for units that decode a lookup address into registers a cycle early. A PC
  // that does not load equals the select's default, so the output is the next cycle's S1 PC.
  assign s1_next_pc_o = s1_pc_d;

  // The PC register is an enable flop, so a held S1 does not toggle it
  assign s1_load = boot_q || redirect_valid_i || override || s1_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q  <= 1'b1;
      s1_pc_q <= '0;
    end else begin
      boot_q <= 1'b0;
      if (s1_load) begin
        s1_pc_q <= s1_pc_d;
      end
    end
  end

  assign stall_o = s1_valid && !ftq_alloc_ready_i && !kill_s1;
  assign perf_lookup_o = s1_fire;

  //--------------------------------------------------------------------------
  // S2 and S3 registers
  //--------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_fire;
      s3_valid_q <= s2_valid_q && !kill_s2;
      s4_valid_q <= s3_go;
      s5_valid_q <= s4_valid_q && !kill_s4;
    end
  end

  // Stage payloads load only behind a valid block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q     <= '0;
      s3_q     <= '0;
      s4_idx_q <= '0;
      s5_idx_q <= '0;
    end else begin
      if (s1_fire) begin
        s2_q <= s1_stage;
      end
      if (s2_valid_q) begin
        s3_q <= s2_q;
      end
      if (s3_go) begin
        s4_idx_q <= s3_q.ftq_idx;
      end
      if (s4_valid_q) begin
        s5_idx_q <= s4_idx_q;
      end
    end
  end

  //--------------------------------------------------------------------------
  // S3 resolution
  //--------------------------------------------------------------------------

  assign s3_start_off = offset_of(s3_q.start_pc);

  // Direction and target of each BTB slot
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      cfi_kind_e kind;
      logic      direction;
      kind = btb_rsp_i.slot[s].kind;
      slot_in_block[s] = btb_rsp_i.hit && btb_rsp_i.slot[s].valid &&
          btb_rsp_i.slot[s].offset >= s3_start_off;
      slot_cond[s] = kind == CFI_COND;
      direction = slot_cond[s] ? tage_rsp_i.taken[s] : kind != CFI_NONE;

      slot_target[s] = btb_rsp_i.target[s];
      slot_target_known[s] = btb_rsp_i.target_valid[s];
      if (is_indirect(kind) && itt_rsp_i.hit) begin
        slot_target[s] = itt_rsp_i.target;
        slot_target_known[s] = 1'b1;
      end else if (kind == CFI_RET && ras_top_valid_i) begin
        slot_target[s] = ras_top_i;
        slot_target_known[s] = 1'b1;
      end

      // A CFI without a known target is predicted to fall through
      slot_taken[s] = slot_in_block[s] && direction && slot_target_known[s];
      slot_straddles[s] = slot_in_block[s] && btb_rsp_i.slot[s].offset == LastOffset &&
          !btb_rsp_i.slot[s].rvc;
    end
  end

  // Keep a taken micro-BTB CFI that no BTB slot holds as a third candidate.
  // A window can hold more CFIs than the BTB has slots, and dropping the one
  // the micro-BTB learned would override a correct prediction.
  always_comb begin
    logic      [NumSlots-1:0] slot_at_extra;
    logic      [NumSlots-1:0] cond_before_extra;
    cfi_kind_e                kind;
    kind = s3_q.pred.cfi_kind;
    for (int s = 0; s < NumSlots; s++) begin
      slot_at_extra[s] = btb_rsp_i.hit && btb_rsp_i.slot[s].valid &&
          btb_rsp_i.slot[s].offset == s3_q.pred.cfi_off;
      slot_after_extra[s] = btb_rsp_i.slot[s].offset > s3_q.pred.cfi_off;
      cond_before_extra[s] = slot_in_block[s] && slot_cond[s] && !slot_after_extra[s];
    end

    // A conditional behind two conditional slots would push a third bit
    extra_valid = s3_q.ubtb_hit && s3_q.pred.taken && s3_q.pred.cfi_off >= s3_start_off &&
        !(|slot_at_extra) && !(kind == CFI_COND && &cond_before_extra);

    extra_target = s3_q.pred.target;
    if (is_indirect(kind) && itt_rsp_i.hit) begin
      extra_target = itt_rsp_i.target;
    end else if (kind == CFI_RET && ras_top_valid_i) begin
      extra_target = ras_top_i;
    end
    extra_straddles = s3_q.pred.cfi_off == LastOffset && !s3_q.pred.cfi_rvc;
  end

  // The first taken candidate in offset order ends the block
  always_comb begin
    logic extra_blocked;
    slot_ends     = '0;
    slot_pushes   = '0;
    extra_blocked = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      logic earlier_taken;
      earlier_taken = extra_valid && slot_after_extra[s];
      for (int e = 0; e < s; e++) begin
        earlier_taken = earlier_taken || slot_taken[e];
      end
      slot_ends[s]   = slot_taken[s] && !earlier_taken;
      slot_pushes[s] = slot_in_block[s] && slot_cond[s] && !earlier_taken;
      extra_blocked  = extra_blocked || (slot_taken[s] && !slot_after_extra[s]);
    end
    extra_ends = extra_valid && !extra_blocked;
  end

  assign s3_next_window  = window_of(s3_q.start_pc) + 1'b1;
  assign s3_fall_through = {s3_next_window, {(WindowLsb - 2) {1'b0}}, |slot_straddles, 1'b0};

  // Form the final prediction
  always_comb begin
    s3_pred = '0;
    s3_pred.end_off = LastOffset;
    s3_pred.straddle = |slot_straddles;
    s3_pred.cfi_kind = CFI_NONE;
    s3_pred.target = s3_fall_through;
    if (extra_ends) begin
      s3_pred.taken    = 1'b1;
      s3_pred.cfi_off  = s3_q.pred.cfi_off;
      s3_pred.cfi_kind = s3_q.pred.cfi_kind;
      s3_pred.cfi_rvc  = s3_q.pred.cfi_rvc;
      s3_pred.target   = extra_target;
      s3_pred.straddle = extra_straddles;
      s3_pred.end_off  = s3_q.pred.end_off;
    end
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slot_ends[s]) begin
        s3_pred.taken    = 1'b1;
        s3_pred.cfi_off  = btb_rsp_i.slot[s].offset;
        s3_pred.cfi_kind = btb_rsp_i.slot[s].kind;
        s3_pred.cfi_rvc  = btb_rsp_i.slot[s].rvc;
        s3_pred.target   = slot_target[s];
        s3_pred.straddle = slot_straddles[s];
        s3_pred.end_off  = btb_rsp_i.slot[s].offset;
        if (!btb_rsp_i.slot[s].rvc && btb_rsp_i.slot[s].offset != LastOffset) begin
          s3_pred.end_off = btb_rsp_i.slot[s].offset + 1'b1;
        end
      end
    end

    // Push one bit per conditional slot up to the end, in slot order
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_pushes[s]) begin
        s3_pred.push.bits[s3_pred.push.count[0]] = slot_taken[s];
        s3_pred.push.count = s3_pred.push.count + 1'b1;
      end
    end
    if (extra_ends && s3_q.pred.cfi_kind == CFI_COND) begin
      s3_pred.push.bits[s3_pred.push.count[0]] = 1'b1;
      s3_pred.push.count = s3_pred.push.count + 1'b1;
    end
  end

  // Slot predictions for the FTQ, up to and including the ending slot
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic earlier_ends;
      earlier_ends = 1'b0;
      for (int e = 0; e < s; e++) begin
        earlier_ends = earlier_ends || slot_ends[e];
      end
      earlier_ends = earlier_ends || (extra_ends && slot_after_extra[s]);
      s3_slots[s] = '{
          valid: slot_in_block[s] && !earlier_ends,
          offset: btb_rsp_i.slot[s].offset,
          kind: btb_rsp_i.slot[s].kind,
          rvc: btb_rsp_i.slot[s].rvc,
          taken: slot_ends[s]
      };
    end
  end

  // Compare with the S1 prediction the block carried
  assign s3_push_final = push_normal(s3_pred.push);
  assign s3_push_carried = push_normal(s3_q.pred.push);
  assign s3_differs = s3_pred.end_off != s3_q.pred.end_off ||
      s3_pred.straddle != s3_q.pred.straddle || s3_pred.taken != s3_q.pred.taken ||
      s3_pred.target != s3_q.pred.target || s3_push_final != s3_push_carried;

  // A redirect in the same cycle wins over the override
  assign override = s3_valid_q && !redirect_valid_i && s3_differs;
  assign s3_go = s3_valid_q && !kill_s3;

  // FTQ write
  assign ftq_s3_valid_o = s3_go;
  assign ftq_s3_override_o = override;
  assign ftq_s3_write_o = '{
          ftq_idx: s3_q.ftq_idx,
          pred: s3_pred,
          slot: s3_slots,
          hints: btb_rsp_i.hit ? btb_rsp_i.hints : '0,
          btb_hit: btb_rsp_i.hit,
          ras: ras_ckpt_i,
          meta: '{btb: btb_meta_i, tage: tage_meta_i, itt: itt_meta_i}
      };

  // Return stack
  assign ras_s3_push_o = s3_go && s3_pred.taken && is_call(s3_pred.cfi_kind);
  assign ras_s3_pop_o = s3_go && s3_pred.taken && s3_pred.cfi_kind == CFI_RET;

  // Add the call size inside the window and pick the window by the carry, so
  // that no full-width adder follows the candidate select
  assign s3_return_low = {1'b0, s3_pred.cfi_off, 1'b0} +
      (s3_pred.cfi_rvc ? (WindowLsb + 1)'(2) : (WindowLsb + 1)'(4));
  assign ras_s3_push_addr_o = {
    s3_return_low[WindowLsb] ? s3_next_window : window_of(s3_q.start_pc),
    s3_return_low[WindowLsb-1:0]
  };

  // Drop the micro-BTB entry of a block that predecode corrected. S3 keeps a
  // micro-BTB CFI that the BTB does not hold, so only this drop removes a
  // stale or aliased one.
  assign ubtb_drop = redirect_valid_i && redirect_i.src == SRC_PREDECODE;

  // Train the micro-BTB. A window whose BTB was read and missed on a
  // micro-BTB miss gets every hint set, so its next lookup reads every table
  // until a BTB entry exists. Empty hints would skip the direction tables of a
  // newly allocated branch. A micro-BTB hit trains its own entry, and a BTB
  // miss adds no hint to it. A miss that a sweep forced is no read, so the
  // window keeps the hints it had.
  assign ubtb_train_o = '{
          valid: s3_go && (btb_rsp_i.hit || s3_q.ubtb_hit),
          start_pc: redirect_valid_i ? redirect_i.start_pc : s3_q.start_pc,
          hit: s3_q.ubtb_hit,
          entry: s3_q.ubtb_entry,
          pred: s3_pred,
          hints: btb_rsp_i.hit ? btb_rsp_i.hints : (s3_q.ubtb_hit ? '0 : '1),
          hint_valid: s3_go && btb_rsp_i.read,
          drop: ubtb_drop
      };

  // History rebuild
  assign hist_override_o = override;
  assign hist_override_push_o = s3_pred.push;
  assign hist_override_target_o = '{taken: s3_pred.taken, target: s3_pred.target};

  // Value stages
  assign vp_s3_block_o = '{
          valid: s3_go,
          ftq_idx: s3_q.ftq_idx,
          start_pc: s3_q.start_pc,
          end_off: s3_pred.end_off,
          taken: s3_pred.taken
      };

  assign perf_override_o = override;

  //--------------------------------------------------------------------------
  // Stage control
  //--------------------------------------------------------------------------

  // A redirect squashes S1 to S3 and only value-stage blocks younger than it
  assign kill_s1 = redirect_valid_i || override;
  assign kill_s2 = redirect_valid_i || override;
  assign kill_s3 = redirect_valid_i;
  assign kill_s4 = redirect_valid_i && s4_valid_q && younger(
      s4_idx_q, redirect_i.ftq_idx, ftq_tail_i
  );
  assign kill_s5 = redirect_valid_i && s5_valid_q && younger(
      s5_idx_q, redirect_i.ftq_idx, ftq_tail_i
  );

  assign ctrl_o = '{
          s1_valid: s1_valid,
          s1_fire: s1_fire,
          s1_idx: ftq_tail_i,
          s2_valid: s2_valid_q,
          s2_fire: s2_valid_q,
          s2_idx: s2_q.ftq_idx,
          s3_valid: s3_valid_q,
          s3_fire: s3_valid_q,
          s3_idx: s3_q.ftq_idx,
          s4_valid: s4_valid_q,
          s4_idx: s4_idx_q,
          s5_valid: s5_valid_q,
          s5_idx: s5_idx_q,
          kill_s1: kill_s1,
          kill_s2: kill_s2,
          kill_s3: kill_s3,
          kill_s4: kill_s4,
          kill_s5: kill_s5
      };

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

  `SBP_ASSERT(AllocOnlyWhenReady_A, ftq_alloc_valid_o |-> ftq_alloc_ready_i)
  `SBP_ASSERT(OverrideNeedsS3_A, override |-> s3_valid_q)
  `SBP_ASSERT(OverrideTwoBubbles_A, override |=> !s3_valid_q ##1 !s3_valid_q)
  `SBP_ASSERT(RedirectLoadsS1_A, redirect_valid_i |=> s1_pc == $past(redirect_i.target))
  `SBP_ASSERT(HoldKeepsPc_A, stall_o |=> s1_pc == $past(s1_pc))
  `SBP_ASSERT(NextPcLoaded_A, 1'b1 |=> s1_pc == $past(s1_next_pc_o))
  `SBP_ASSERT_NEVER(PushCount_A, s3_valid_q && s3_pred.push.count == 2'd3)
  `SBP_ASSERT_NEVER(S1PushCount_A, s1_fire && s1_pred.push.count == 2'd3)
  `SBP_ASSERT_KNOWN(LookupValidKnown_A, lookup_o.valid)
  `SBP_ASSERT_KNOWN(CtrlKnown_A, ctrl_o)
  `SBP_ASSERT(S1PcKnown_A, s1_fire |-> !$isunknown(s1_pc))
  `SBP_ASSERT(S1BlockShape_A, s1_fire |-> s1_pred.end_off >= offset_of(s1_pc
                              ) && (!s1_pred.taken || (s1_pred.cfi_off >= offset_of(s1_pc
                              ) && s1_pred.cfi_off <= s1_pred.end_off)))
  `SBP_ASSERT(
      S3BlockShape_A,
      s3_valid_q |-> s3_pred.end_off >= s3_start_off && (!s3_pred.taken || (s3_pred.cfi_off >= s3_start_off && s3_pred.cfi_off <= s3_pred.end_off)))
  `SBP_ASSERT_NEVER(DropMeetsS3_A, ubtb_drop && s3_go)
  `SBP_ASSERT(GatedTageNeedsCond_A,
              lookup_o.valid && cfg_i.gate_en && |lookup_o.en.tage |-> ubtb_rsp_i.hints.has_cond)
  `SBP_COVER(Override_C, override)
  `SBP_COVER(UbtbDrop_C, ubtb_drop)
  `SBP_COVER(GatedMiss_C, lookup_o.valid && cfg_i.gate_en && !ubtb_rsp_i.hit)
  `SBP_COVER(Stall_C, stall_o)

endmodule
