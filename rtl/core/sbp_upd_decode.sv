// Update record decode

module sbp_upd_decode
  import sbp_pkg::*;
  import sbp_hash_pkg::*;
  import sbp_upd_pkg::*;
(
    input  upd_record_t                  record_i,
    output btb_op_t                      btb_op_o,
    output logic                         btb_need_o,
    output bim_op_t                      bim_op_o,
    output logic                         bim_need_o,
    output tage_op_t    [TageTables-1:0] tage_op_o,
    output logic        [TageTables-1:0] tage_need_o,
    output itt_op_t     [ IttTables-1:0] itt_op_o,
    output logic        [ IttTables-1:0] itt_need_o
);

  localparam int unsigned SlotIdxWidth = $clog2(NumSlots);

  typedef logic [SlotIdxWidth-1:0] slot_idx_t;
  typedef logic [TageTableIdWidth-1:0] table_id_t;

  // The record's FTQ index, BTB way, ITTAGE alternate and ITTAGE hits play no
  // part in the update rules
  logic unused_fields;
  assign unused_fields = ^{
    record_i.ftq_idx,
    record_i.meta.btb.way,
    record_i.meta.itt.alt,
    record_i.meta.itt.hit
  };

  //--------------------------------------------------------------------------
  // Committed CFIs of the record
  //--------------------------------------------------------------------------

  va_t                      pc;
  logic      [NumSlots-1:0] cfi_valid;
  logic      [NumSlots-1:0] cond_valid;
  logic      [NumSlots-1:0] known;
  slot_idx_t [NumSlots-1:0] known_slot;
  logic      [NumSlots-1:0] btb_known;

  assign pc = record_i.start_pc;

  // Pair each committed conditional with the predicted slot at its offset
  always_comb begin
    for (int unsigned i = 0; i < NumSlots; i++) begin
      cfi_valid[i]  = record_i.slot[i].valid && (record_i.slot[i].kind != CFI_NONE);
      cond_valid[i] = record_i.slot[i].valid && (record_i.slot[i].kind == CFI_COND);
      known[i]      = 1'b0;
      known_slot[i] = '0;
      btb_known[i]  = 1'b0;
      for (int j = NumSlots - 1; j >= 0; j--) begin
        if (record_i.pred_slot[j].valid && record_i.pred_slot[j].offset == record_i.slot[i].offset)
        begin
          // Prediction-time counters exist only when the S3 write happened
          if (cond_valid[i] && record_i.meta_valid && record_i.pred_slot[j].kind == CFI_COND) begin
            known[i]      = 1'b1;
            known_slot[i] = slot_idx_t'(j);
          end
          if (record_i.pred_slot[j].kind == record_i.slot[i].kind &&
              record_i.pred_slot[j].rvc == record_i.slot[i].rvc) begin
            btb_known[i] = 1'b1;
          end
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // BTB operation
  //--------------------------------------------------------------------------

  btb_op_t btb_op_new;
  logic    btb_need;

  always_comb begin
    logic silent;
    va_t  branch;

    btb_op_new.set      = btb_set(pc);
    btb_op_new.tag      = btb_tag(pc);
    btb_op_new.tgt_row  = tgt_row(pc);
    btb_op_new.tgt_tag  = tgt_tag(pc);
    btb_op_new.has_load = record_i.has_value_load;

    // Encode targets as the BTB holds them
    for (int unsigned i = 0; i < NumSlots; i++) begin
      branch = branch_pc(pc, record_i.slot[i].offset);
      btb_op_new.cfi[i].valid = cfi_valid[i];
      btb_op_new.cfi[i].offset = record_i.slot[i].offset;
      btb_op_new.cfi[i].kind = record_i.slot[i].kind;
      btb_op_new.cfi[i].rvc = record_i.slot[i].rvc;
      btb_op_new.cfi[i].has_target = record_i.slot[i].taken && (record_i.slot[i].kind != CFI_RET);
      btb_op_new.cfi[i].is_far = btb_op_new.cfi[i].has_target &&
          !near_fits(branch, record_i.target[i]);
      btb_op_new.cfi[i].distance     =
          (btb_op_new.cfi[i].has_target && !btb_op_new.cfi[i].is_far) ?
          near_offset(branch, record_i.target[i]) : '0;
      btb_op_new.cfi[i].target = record_i.target[i][VaWidth-1:1];
    end

    // Predicted slots the block ran past without committing them
    for (int unsigned j = 0; j < NumSlots; j++) begin
      btb_op_new.stale[j]     = record_i.btb_hit && record_i.pred_slot[j].valid;
      btb_op_new.stale_off[j] = record_i.pred_slot[j].offset;
      for (int unsigned i = 0; i < NumSlots; i++) begin
        if (cfi_valid[i] && record_i.slot[i].offset == record_i.pred_slot[j].offset) begin
          btb_op_new.stale[j] = 1'b0;
        end
        if (cfi_valid[i] && record_i.slot[i].taken &&
            record_i.slot[i].offset < record_i.pred_slot[j].offset) begin
          btb_op_new.stale[j] = 1'b0;
        end
      end
    end

    silent = record_i.meta_valid && record_i.btb_hit && !record_i.mispredict && !(|btb_op_new.stale) &&
        ((cfi_valid & ~btb_known) == '0) && (!record_i.has_value_load || record_i.hints.has_load);
    btb_need = !silent && ((|cfi_valid) || record_i.has_value_load || (|btb_op_new.stale));
  end

  //--------------------------------------------------------------------------
  // Bimodal operation
  //--------------------------------------------------------------------------

  bim_op_t bim_op_new;
  logic    bim_need;

  always_comb begin
    logic [1:0] counter;
    logic       settled;

    bim_op_new.key = {bim_row(pc), bim_bank(pc)};
    bim_need       = 1'b0;
    for (int unsigned i = 0; i < NumSlots; i++) begin
      bim_op_new.cond[i].valid = cond_valid[i];
      bim_op_new.cond[i].offset = record_i.slot[i].offset;
      bim_op_new.cond[i].taken = record_i.slot[i].taken;
      counter = record_i.meta.tage.bim_ctr[known_slot[i]];
      settled = known[i] && (record_i.slot[i].taken ? (counter == 2'd3) : (counter == 2'd0));
      if (cond_valid[i] && !settled) begin
        bim_need = 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // TAGE operations
  //--------------------------------------------------------------------------

  tage_op_t [TageTables-1:0] tage_op_new;
  logic     [TageTables-1:0] tage_need;

  always_comb begin
    tage_meta_t  meta;
    slot_idx_t   j;
    table_id_t   provider;
    table_id_t   alt;
    logic        taken;
    logic        provider_taken;
    logic        final_taken;
    logic        useful_up;
    logic        missed;
    logic        use_alt_done;
    int unsigned allocated;

    meta         = record_i.meta.tage;
    tage_need    = '0;
    useful_up    = 1'b0;
    missed       = 1'b0;
    use_alt_done = 1'b0;
    allocated    = 0;

    for (int unsigned t = 0; t < TageTables; t++) begin
      tage_op_new[t].idx          = meta.idx[t];
      tage_op_new[t].tag          = meta.tag[t];
      tage_op_new[t].way          = meta.hit_way[t];
      tage_op_new[t].ctr_step     = {NumSlots{STEP_KEEP}};
      tage_op_new[t].useful_step  = {NumSlots{STEP_KEEP}};
      tage_op_new[t].use_alt_step = STEP_KEEP;
      tage_op_new[t].alloc        = 1'b0;
      tage_op_new[t].alloc_ctr    = {NumSlots{CtrWeakNotTaken}};
    end

    // New entries start weak in the committed direction of each slot
    for (int unsigned i = 0; i < NumSlots; i++) begin
      if (known[i]) begin
        for (int unsigned t = 0; t < TageTables; t++) begin
          tage_op_new[t].alloc_ctr[known_slot[i]] =
              record_i.slot[i].taken ? CtrWeakTaken : CtrWeakNotTaken;
        end
      end
    end

    for (int unsigned i = 0; i < NumSlots; i++) begin
      j              = known_slot[i];
      provider       = meta.provider[j];
      alt            = meta.alt[j];
      taken          = record_i.slot[i].taken;
      provider_taken = meta.provider_ctr[j][TageCtrWidth-1];
      if (meta.use_alt[j]) begin
        final_taken = meta.alt_taken[j];
      end else if (provider != '0) begin
        final_taken = provider_taken;
      end else begin
        final_taken = meta.bim_ctr[j][1];
      end

      if (known[i] && provider != '0) begin
        // Provider counter unless already saturated that way
        if (!(taken && meta.provider_ctr[j] == '1) && !(!taken && meta.provider_ctr[j] == '0)) begin
          tage_op_new[provider-1].ctr_step[j] = step_toward(taken);
        end

        // Alternate of a new provider
        if (meta.provider_new[j] && alt != '0) begin
          tage_op_new[alt-1].ctr_step[j] = step_toward(taken);
        end

        // Usefulness and use-alt when provider and alternate disagree
        if (provider_taken != meta.alt_taken[j]) begin
          useful_up = provider_taken == taken;
          if (!(useful_up && meta.provider_useful[j] == '1) &&
              !(!useful_up && meta.provider_useful[j] == '0)) begin
            tage_op_new[provider-1].useful_step[j] = useful_up ? STEP_UP : STEP_DOWN;
          end
          if (meta.provider_new[j] && !use_alt_done) begin
            tage_op_new[provider-1].use_alt_step = step_toward(meta.alt_taken[j] == taken);
            use_alt_done = 1'b1;
          end
        end
      end

      // Allocate above the provider for the first mispredicted slot
      if (known[i] && final_taken != taken && !missed) begin
        missed = 1'b1;
        for (int unsigned t = 0; t < TageTables; t++) begin
          if (t >= int'(provider) && !meta.hit[t] && allocated < 2) begin
            tage_op_new[t].alloc = 1'b1;
            allocated = allocated + 1;
          end
        end
      end
    end

    for (int unsigned t = 0; t < TageTables; t++) begin
      tage_need[t] = tage_op_new[t].alloc || (tage_op_new[t].use_alt_step != STEP_KEEP);
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (tage_op_new[t].ctr_step[s] != STEP_KEEP || tage_op_new[t].useful_step[s] != STEP_KEEP) begin
          tage_need[t] = 1'b1;
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // ITTAGE operations
  //--------------------------------------------------------------------------

  itt_op_t [IttTables-1:0] itt_op_new;
  logic    [IttTables-1:0] itt_need;

  always_comb begin
    logic               indirect;
    logic [VaWidth-2:0] target;
    logic               settled;

    indirect = 1'b0;
    target   = '0;
    for (int unsigned i = 0; i < NumSlots; i++) begin
      if (cfi_valid[i] && record_i.slot[i].taken && is_indirect(record_i.slot[i].kind)) begin
        indirect = 1'b1;
        target   = record_i.target[i][VaWidth-1:1];
      end
    end

    settled = (record_i.meta.itt.provider_conf == '1) && record_i.meta.itt.provider_useful &&
        !record_i.mispredict;
    for (int unsigned t = 0; t < IttTables; t++) begin
      itt_op_new[t].idx = record_i.meta.itt.idx[t] & IttKeyWidth'(IttRows[t] - 1);
      itt_op_new[t].tag = record_i.meta.itt.tag[t];
      itt_op_new[t].alloc = record_i.mispredict && (int'(record_i.meta.itt.provider) == t);
      itt_op_new[t].target = target;
      itt_need[t]          = record_i.meta_valid && indirect && (itt_op_new[t].alloc ||
          (int'(record_i.meta.itt.provider) == t + 1 && !settled));
    end
  end

  assign btb_op_o    = btb_op_new;
  assign btb_need_o  = btb_need;
  assign bim_op_o    = bim_op_new;
  assign bim_need_o  = bim_need;
  assign tage_op_o   = tage_op_new;
  assign tage_need_o = tage_need;
  assign itt_op_o    = itt_op_new;
  assign itt_need_o  = itt_need;

endmodule
