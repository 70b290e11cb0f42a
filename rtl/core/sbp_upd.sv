// Table update engine

`include "sbp_assert.svh"

module sbp_upd
  import sbp_pkg::*;
  import sbp_hash_pkg::*;
  import sbp_upd_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  cfg_t                                           cfg_i,
    input  logic                                           record_valid_i,
    input  upd_record_t                                    record_i,
    input  sweep_busy_t                                    sweep_busy_i,
    output btb_bank_req_t  [  BtbBanks-1:0]                btb_bank_req_o,
    input  logic           [  BtbBanks-1:0]                btb_bank_gnt_i,
    input  btb_bank_rsp_t  [  BtbBanks-1:0]                btb_bank_rdata_i,
    output tgt_bank_req_t  [  TgtBanks-1:0]                tgt_bank_req_o,
    input  logic           [  TgtBanks-1:0]                tgt_bank_gnt_i,
    input  tgt_entry_t     [  TgtBanks-1:0]                tgt_bank_rdata_i,
    output bim_bank_req_t  [  BimBanks-1:0]                bim_bank_req_o,
    input  logic           [  BimBanks-1:0]                bim_bank_gnt_i,
    input  bim_bank_rsp_t  [  BimBanks-1:0]                bim_bank_rdata_i,
    output tage_bank_req_t [TageTables-1:0][TageBanks-1:0] tage_bank_req_o,
    input  logic           [TageTables-1:0][TageBanks-1:0] tage_bank_gnt_i,
    input  tage_bank_rsp_t [TageTables-1:0][TageBanks-1:0] tage_bank_rdata_i,
    output itt_bank_req_t  [ IttTables-1:0]                itt_bank_req_o,
    input  logic           [ IttTables-1:0]                itt_bank_gnt_i,
    input  itt_bank_rsp_t  [ IttTables-1:0]                itt_bank_rdata_i,
    output upd_fwd_t                                       fwd_o,
    output ubtb_mask_set_t                                 ubtb_mask_set_o,
    output logic                                           busy_o,
    output logic                                           perf_drop_o,
    output logic                                           perf_discard_o
);

  localparam int unsigned SlotIdxWidth = $clog2(NumSlots);
  localparam int unsigned TageIdxMax = TageSets - 1;

  typedef logic [SlotIdxWidth-1:0] slot_idx_t;
  typedef logic [TageTableIdWidth-1:0] table_id_t;

  // The target table is written blind, and the record's FTQ index, BTB way,
  // ITTAGE alternate and ITTAGE hits play no part in the update rules.
  logic unused_inputs;
  assign unused_inputs = ^{
    tgt_bank_rdata_i,
    record_i.ftq_idx,
    record_i.meta.btb.way,
    record_i.meta.itt.alt,
    record_i.meta.itt.hit,
    sweep_busy_i.vp,
    cfg_i.en_ubtb,
    cfg_i.en_ras,
    cfg_i.en_vp,
    cfg_i.gate_en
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

  //--------------------------------------------------------------------------
  // Queue intake
  //--------------------------------------------------------------------------

  logic btb_on;
  logic bim_on;
  logic tage_on;
  logic itt_on;
  logic [NumLanes-1:0] lane_need;
  logic discard;
  logic full;
  logic enqueue;

  assign btb_on  = cfg_i.en_btb && !sweep_busy_i.btb;
  assign bim_on  = !sweep_busy_i.bim;
  assign tage_on = cfg_i.en_tage && !sweep_busy_i.tage;
  assign itt_on  = cfg_i.en_ittage && !sweep_busy_i.ittage;

  always_comb begin
    lane_need          = '0;
    lane_need[LaneBtb] = btb_need && btb_on;
    lane_need[LaneBim] = bim_need && bim_on;
    for (int unsigned t = 0; t < TageTables; t++) begin
      lane_need[LaneTage+t] = tage_need[t] && tage_on;
    end
    for (int unsigned t = 0; t < IttTables; t++) begin
      lane_need[LaneItt+t] = itt_need[t] && itt_on;
    end
  end

  logic      [UpdSlotWidth:0] count_q;
  upd_slot_t                  head_q;
  upd_slot_t                  tail_q;
  logic                       retire;

  assign discard = (btb_need && !btb_on) || (bim_need && !bim_on) ||
      ((|tage_need) && !tage_on) || ((|itt_need) && !itt_on);
  assign full = count_q == (UpdSlotWidth + 1)'(UpdQueueDepth);
  assign enqueue = record_valid_i && (|lane_need) && !full;

  assign perf_drop_o = record_valid_i && (|lane_need) && full;
  assign perf_discard_o = record_valid_i && discard && !perf_drop_o;

  //--------------------------------------------------------------------------
  // Queue slots
  //--------------------------------------------------------------------------

  logic      [     NumLanes-1:0][UpdQueueDepth-1:0] pending_q;
  logic      [     NumLanes-1:0][UpdQueueDepth-1:0] pending_d;
  logic      [     NumLanes-1:0]                    lane_valid_q;
  upd_slot_t [     NumLanes-1:0]                    lane_slot_q;
  logic      [     NumLanes-1:0]                    lane_done;
  logic      [     NumLanes-1:0]                    lane_rows_busy;

  btb_op_t   [UpdQueueDepth-1:0]                    btb_ops_q;
  bim_op_t   [UpdQueueDepth-1:0]                    bim_ops_q;
  tage_op_t  [   TageTables-1:0]                    tage_next_op;
  itt_op_t   [    IttTables-1:0]                    itt_next_op;
  va_t       [UpdQueueDepth-1:0]                    pc_q;

  // Keep each lane's oldest pending slot in flops. The slot after it is
  // searched from the current flops, so no search sits behind the apply.
  logic      [     NumLanes-1:0]                    lane_next_valid;
  upd_slot_t [     NumLanes-1:0]                    lane_next;
  logic      [     NumLanes-1:0]                    lane_take_next;
  logic      [     NumLanes-1:0]                    lane_take_new;
  logic      [     NumLanes-1:0]                    lane_valid_d;
  upd_slot_t [     NumLanes-1:0]                    lane_slot_d;

  always_comb begin
    upd_slot_t slot;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_next_valid[l] = 1'b0;
      lane_next[l]       = lane_slot_q[l];
      for (int unsigned n = 1; n < UpdQueueDepth; n++) begin
        slot = lane_slot_q[l] + upd_slot_t'(n);
        if (!lane_next_valid[l] && pending_q[l][slot]) begin
          lane_next_valid[l] = 1'b1;
          lane_next[l]       = slot;
        end
      end

      lane_take_next[l] = lane_valid_q[l] && lane_done[l] && lane_next_valid[l];
      lane_take_new[l]  = (!lane_valid_q[l] || (lane_done[l] && !lane_next_valid[l])) &&
          enqueue && lane_need[l];
      lane_valid_d[l] = (lane_valid_q[l] && !lane_done[l]) || lane_take_next[l] || lane_take_new[l];
      lane_slot_d[l] = lane_slot_q[l];
      if (lane_take_next[l]) begin
        lane_slot_d[l] = lane_next[l];
      end else if (lane_take_new[l]) begin
        lane_slot_d[l] = tail_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_slot_q  <= '0;
    end else begin
      lane_valid_q <= lane_valid_d;
      lane_slot_q  <= lane_slot_d;
    end
  end

  // Copy the oldest operation of every lane next to its buffer
  btb_op_t                   btb_head_q;
  bim_op_t                   bim_head_q;
  tage_op_t [TageTables-1:0] tage_head_q;
  itt_op_t  [ IttTables-1:0] itt_head_q;

  always_ff @(posedge clk_i) begin
    if (lane_take_next[LaneBtb]) begin
      btb_head_q <= btb_ops_q[lane_next[LaneBtb]];
    end else if (lane_take_new[LaneBtb]) begin
      btb_head_q <= btb_op_new;
    end
    if (lane_take_next[LaneBim]) begin
      bim_head_q <= bim_ops_q[lane_next[LaneBim]];
    end else if (lane_take_new[LaneBim]) begin
      bim_head_q <= bim_op_new;
    end
    for (int unsigned t = 0; t < TageTables; t++) begin
      if (lane_take_next[LaneTage+t]) begin
        tage_head_q[t] <= tage_next_op[t];
      end else if (lane_take_new[LaneTage+t]) begin
        tage_head_q[t] <= tage_op_new[t];
      end
    end
    for (int unsigned t = 0; t < IttTables; t++) begin
      if (lane_take_next[LaneItt+t]) begin
        itt_head_q[t] <= itt_next_op[t];
      end else if (lane_take_new[LaneItt+t]) begin
        itt_head_q[t] <= itt_op_new[t];
      end
    end
  end

  logic head_busy;

  always_comb begin
    head_busy = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      head_busy = head_busy | pending_q[l][head_q];
    end
  end

  assign retire = (count_q != '0) && !head_busy;

  always_comb begin
    pending_d = pending_q;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (lane_done[l]) begin
        pending_d[l][lane_slot_q[l]] = 1'b0;
      end
      if (enqueue) begin
        pending_d[l][tail_q] = lane_need[l];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      pending_q <= '0;
    end else begin
      count_q   <= count_q + (UpdSlotWidth + 1)'(enqueue) - (UpdSlotWidth + 1)'(retire);
      head_q    <= head_q + upd_slot_t'(retire);
      tail_q    <= tail_q + upd_slot_t'(enqueue);
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enqueue) begin
      btb_ops_q[tail_q] <= btb_op_new;
      bim_ops_q[tail_q] <= bim_op_new;
      pc_q[tail_q]      <= pc;
    end
  end

  // Store TAGE and ITTAGE operations one table per array, each under 4 Kbit
  for (genvar t = 0; t < TageTables; t++) begin : g_tage_ops
    tage_op_t [UpdQueueDepth-1:0] ops_q;

    always_ff @(posedge clk_i) begin
      if (enqueue) begin
        ops_q[tail_q] <= tage_op_new[t];
      end
    end

    assign tage_next_op[t] = ops_q[lane_next[LaneTage+t]];
  end

  for (genvar t = 0; t < IttTables; t++) begin : g_itt_ops
    itt_op_t [UpdQueueDepth-1:0] ops_q;

    always_ff @(posedge clk_i) begin
      if (enqueue) begin
        ops_q[tail_q] <= itt_op_new[t];
      end
    end

    assign itt_next_op[t] = ops_q[lane_next[LaneItt+t]];
  end

  //--------------------------------------------------------------------------
  // Far-target write queues
  //--------------------------------------------------------------------------

  localparam int unsigned TgtPtrWidth = $clog2(TgtFifoDepth);

  btb_result_t                btb_result;
  logic        [TgtBanks-1:0] tgt_room;
  logic        [TgtBanks-1:0] tgt_pending;

  for (genvar s = 0; s < TgtBanks; s++) begin : g_tgt
    tgt_write_t [TgtFifoDepth-1:0] fifo_q;
    logic       [ TgtPtrWidth-1:0] rd_q;
    logic       [ TgtPtrWidth-1:0] wr_q;
    logic       [   TgtPtrWidth:0] count_tgt_q;
    logic                          push;
    logic                          pop;

    assign tgt_room[s] = count_tgt_q != (TgtPtrWidth + 1)'(TgtFifoDepth);
    assign tgt_pending[s] = count_tgt_q != '0;
    assign push = lane_done[LaneBtb] && btb_result.tgt_valid[s];
    assign pop = tgt_bank_req_o[s].valid && tgt_bank_gnt_i[s];

    assign tgt_bank_req_o[s].valid = (count_tgt_q != '0) && !sweep_busy_i.btb;
    assign tgt_bank_req_o[s].write = 1'b1;
    assign tgt_bank_req_o[s].row = fifo_q[rd_q].row;
    assign tgt_bank_req_o[s].wdata = fifo_q[rd_q].entry;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_q        <= '0;
        wr_q        <= '0;
        count_tgt_q <= '0;
      end else if (sweep_busy_i.btb) begin
        rd_q        <= '0;
        wr_q        <= '0;
        count_tgt_q <= '0;
      end else begin
        rd_q        <= rd_q + TgtPtrWidth'(pop);
        wr_q        <= wr_q + TgtPtrWidth'(push);
        count_tgt_q <= count_tgt_q + (TgtPtrWidth + 1)'(push) - (TgtPtrWidth + 1)'(pop);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        fifo_q[wr_q] <= btb_result.tgt[s];
      end
    end

    `SBP_ASSERT_NEVER(TgtOverflow_A, push && !tgt_room[s])
  end

  //--------------------------------------------------------------------------
  // BTB lane
  //--------------------------------------------------------------------------

  logic                                      btb_hit;
  logic [  BtbLineBits-1:0]                  btb_line;
  logic [UpdWbbEntries-1:0]                  btb_fwd_valid;
  logic [UpdWbbEntries-1:0][BtbSetWidth-1:0] btb_fwd_key;
  logic [UpdWbbEntries-1:0][BtbLineBits-1:0] btb_fwd_line;

  assign btb_result = btb_apply(btb_line, btb_head_q);

  sbp_upd_wbb #(
      .Entries  (UpdWbbEntries),
      .Banks    (BtbBanks),
      .KeyWidth (BtbSetWidth),
      .DataWidth(BtbLineBits),
      .req_t    (btb_bank_req_t),
      .rsp_t    (btb_bank_rsp_t)
  ) u_btb_wbb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (sweep_busy_i.btb),
      .op_valid_i (lane_valid_q[LaneBtb]),
      .op_key_i   (btb_head_q.set),
      .op_ready_i (&tgt_room),
      .op_hit_o   (btb_hit),
      .op_line_o  (btb_line),
      .op_line_i  (btb_result.line),
      .op_done_o  (lane_done[LaneBtb]),
      .pre_valid_i(lane_valid_q[LaneBtb] && lane_next_valid[LaneBtb]),
      .pre_key_i  (btb_ops_q[lane_next[LaneBtb]].set),
      .req_o      (btb_bank_req_o),
      .gnt_i      (btb_bank_gnt_i),
      .rsp_i      (btb_bank_rdata_i),
      .fwd_valid_o(btb_fwd_valid),
      .fwd_key_o  (btb_fwd_key),
      .fwd_line_o (btb_fwd_line),
      .busy_o     (lane_rows_busy[LaneBtb])
  );

  for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_btb_fwd
    assign fwd_o.btb[e].valid = btb_fwd_valid[e];
    assign fwd_o.btb[e].set   = btb_fwd_key[e];
    assign fwd_o.btb[e].line  = btb_fwd_line[e];
  end

  //--------------------------------------------------------------------------
  // Bimodal lane
  //--------------------------------------------------------------------------

  logic                                      bim_hit;
  logic [  BimLineBits-1:0]                  bim_line;
  logic [UpdWbbEntries-1:0]                  bim_fwd_valid;
  logic [UpdWbbEntries-1:0][BimKeyWidth-1:0] bim_fwd_key;
  logic [UpdWbbEntries-1:0][BimLineBits-1:0] bim_fwd_line;

  sbp_upd_wbb #(
      .Entries  (UpdWbbEntries),
      .Banks    (BimBanks),
      .KeyWidth (BimKeyWidth),
      .DataWidth(BimLineBits),
      .req_t    (bim_bank_req_t),
      .rsp_t    (bim_bank_rsp_t)
  ) u_bim_wbb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (sweep_busy_i.bim),
      .op_valid_i (lane_valid_q[LaneBim]),
      .op_key_i   (bim_head_q.key),
      .op_ready_i (1'b1),
      .op_hit_o   (bim_hit),
      .op_line_o  (bim_line),
      .op_line_i  (bim_apply(bim_line, bim_head_q)),
      .op_done_o  (lane_done[LaneBim]),
      .pre_valid_i(lane_valid_q[LaneBim] && lane_next_valid[LaneBim]),
      .pre_key_i  (bim_ops_q[lane_next[LaneBim]].key),
      .req_o      (bim_bank_req_o),
      .gnt_i      (bim_bank_gnt_i),
      .rsp_i      (bim_bank_rdata_i),
      .fwd_valid_o(bim_fwd_valid),
      .fwd_key_o  (bim_fwd_key),
      .fwd_line_o (bim_fwd_line),
      .busy_o     (lane_rows_busy[LaneBim])
  );

  for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_bim_fwd
    assign fwd_o.bim[e].valid = bim_fwd_valid[e];
    assign fwd_o.bim[e].key   = bim_fwd_key[e];
    assign fwd_o.bim[e].line  = bim_fwd_line[e];
  end

  //--------------------------------------------------------------------------
  // TAGE lanes and usefulness ageing
  //--------------------------------------------------------------------------

  logic         [   TageTables-1:0]                   tage_hit;
  logic         [   TageTables-1:0]                   tage_ready;
  logic         [   TageTables-1:0]                   tage_age;
  logic         [   TageTables-1:0]                   tage_alloc;
  logic         [   TageTables-1:0]                   tage_installed;
  logic         [   TageTables-1:0]                   tage_failed;
  tage_result_t [   TageTables-1:0]                   tage_result;
  logic         [   TageTables-1:0][TageLineBits-1:0] tage_line;
  logic         [   TageTables-1:0]                   tage_valid;
  logic         [   TageTables-1:0]                   tage_done;

  logic         [AgeCountWidth-1:0]                   fail_count_q;
  logic         [   TageTables-1:0]                   age_active_q;
  logic         [   TageTables-1:0][TageIdxWidth-1:0] age_set_q;

  for (genvar t = 0; t < TageTables; t++) begin : g_tage
    logic [UpdWbbEntries-1:0]                   fwd_valid;
    logic [UpdWbbEntries-1:0][TageIdxWidth-1:0] fwd_key;
    logic [UpdWbbEntries-1:0][TageLineBits-1:0] fwd_line;
    logic [ TageIdxWidth-1:0]                   key;

    // Ageing runs only while the lane has no queued operation
    assign tage_age[t]           = !lane_valid_q[LaneTage+t] && age_active_q[t];
    assign tage_valid[t]         = lane_valid_q[LaneTage+t] || tage_age[t];
    assign key                   = tage_age[t] ? age_set_q[t] : tage_head_q[t].idx;
    assign tage_alloc[t]         = !tage_age[t] && tage_head_q[t].alloc;
    assign tage_result[t]        = tage_apply(tage_line[t], tage_head_q[t], tage_age[t]);
    assign tage_installed[t]     = tage_done[t] && tage_alloc[t] && tage_result[t].installed;
    assign tage_failed[t]        = tage_done[t] && tage_alloc[t] && tage_result[t].failed;
    assign lane_done[LaneTage+t] = tage_done[t] && !tage_age[t];

    sbp_upd_wbb #(
        .Entries  (UpdWbbEntries),
        .Banks    (TageBanks),
        .KeyWidth (TageIdxWidth),
        .DataWidth(TageLineBits),
        .req_t    (tage_bank_req_t),
        .rsp_t    (tage_bank_rsp_t)
    ) u_tage_wbb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (sweep_busy_i.tage),
        .op_valid_i (tage_valid[t]),
        .op_key_i   (key),
        .op_ready_i (tage_ready[t]),
        .op_hit_o   (tage_hit[t]),
        .op_line_o  (tage_line[t]),
        .op_line_i  (tage_result[t].line),
        .op_done_o  (tage_done[t]),
        .pre_valid_i(lane_valid_q[LaneTage+t] && lane_next_valid[LaneTage+t]),
        .pre_key_i  (tage_next_op[t].idx),
        .req_o      (tage_bank_req_o[t]),
        .gnt_i      (tage_bank_gnt_i[t]),
        .rsp_i      (tage_bank_rdata_i[t]),
        .fwd_valid_o(fwd_valid),
        .fwd_key_o  (fwd_key),
        .fwd_line_o (fwd_line),
        .busy_o     (lane_rows_busy[LaneTage+t])
    );

    for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_fwd
      assign fwd_o.tage[t][e].valid = fwd_valid[e];
      assign fwd_o.tage[t][e].idx   = fwd_key[e];
      assign fwd_o.tage[t][e].line  = fwd_line[e];
    end
  end

  // Allocations of blocks with one start PC share the micro-BTB mask port,
  // others wait a cycle
  logic      mask_owner_valid;
  upd_slot_t mask_owner;

  always_comb begin
    mask_owner_valid = 1'b0;
    mask_owner       = '0;
    for (int t = TageTables - 1; t >= 0; t--) begin
      if (tage_alloc[t] && tage_hit[t]) begin
        mask_owner_valid = 1'b1;
        mask_owner       = lane_slot_q[LaneTage+t];
      end
    end
    for (int unsigned t = 0; t < TageTables; t++) begin
      tage_ready[t] = !tage_alloc[t] ||
          (mask_owner_valid && pc_q[lane_slot_q[LaneTage+t]] == pc_q[mask_owner]);
    end
  end

  assign ubtb_mask_set_o.valid    = |tage_installed;
  assign ubtb_mask_set_o.start_pc = pc_q[mask_owner];
  assign ubtb_mask_set_o.set_mask = tage_installed;

  // Halve usefulness of every set after enough failed allocations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q <= '0;
      age_active_q <= '0;
      age_set_q    <= '0;
    end else if (sweep_busy_i.tage) begin
      fail_count_q <= '0;
      age_active_q <= '0;
    end else if (|age_active_q) begin
      for (int unsigned t = 0; t < TageTables; t++) begin
        if (tage_done[t] && tage_age[t]) begin
          age_set_q[t] <= age_set_q[t] + 1'b1;
          if (age_set_q[t] == TageIdxWidth'(TageIdxMax)) begin
            age_active_q[t] <= 1'b0;
          end
        end
      end
    end else if (fail_count_q + AgeCountWidth'($countones(
            tage_failed
        )) >= AgeCountWidth'(AgeThreshold)) begin
      fail_count_q <= '0;
      age_active_q <= '1;
      age_set_q    <= '0;
    end else begin
      fail_count_q <= fail_count_q + AgeCountWidth'($countones(tage_failed));
    end
  end

  // Ask for the clock while any work is held
  // A lane's operation always sits in an occupied slot, so the slot count
  // covers the lanes. Valid rows that are not marked change only by an
  // operation or a sweep.
  assign busy_o = (count_q != '0) || (|tgt_pending) || (|age_active_q) || (|lane_rows_busy);

  //--------------------------------------------------------------------------
  // ITTAGE lanes
  //--------------------------------------------------------------------------

  logic [IttTables-1:0] itt_hit;

  for (genvar t = 0; t < IttTables; t++) begin : g_itt
    itt_op_t                                      op;
    logic    [  IttLineBits-1:0]                  line;
    logic    [UpdWbbEntries-1:0]                  fwd_valid;
    logic    [UpdWbbEntries-1:0][IttKeyWidth-1:0] fwd_key;
    logic    [UpdWbbEntries-1:0][IttLineBits-1:0] fwd_line;

    assign op = itt_head_q[t];

    sbp_upd_wbb #(
        .Entries  (UpdWbbEntries),
        .Banks    (1),
        .KeyWidth (IttKeyWidth),
        .DataWidth(IttLineBits),
        .req_t    (itt_bank_req_t),
        .rsp_t    (itt_bank_rsp_t)
    ) u_itt_wbb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (sweep_busy_i.ittage),
        .op_valid_i (lane_valid_q[LaneItt+t]),
        .op_key_i   (op.idx),
        .op_ready_i (1'b1),
        .op_hit_o   (itt_hit[t]),
        .op_line_o  (line),
        .op_line_i  (itt_apply(line, op)),
        .op_done_o  (lane_done[LaneItt+t]),
        .pre_valid_i(lane_valid_q[LaneItt+t] && lane_next_valid[LaneItt+t]),
        .pre_key_i  (itt_next_op[t].idx),
        .req_o      (itt_bank_req_o[t]),
        .gnt_i      (itt_bank_gnt_i[t]),
        .rsp_i      (itt_bank_rdata_i[t]),
        .fwd_valid_o(fwd_valid),
        .fwd_key_o  (fwd_key),
        .fwd_line_o (fwd_line),
        .busy_o     (lane_rows_busy[LaneItt+t])
    );

    for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_fwd
      assign fwd_o.itt[t][e].valid = fwd_valid[e];
      assign fwd_o.itt[t][e].idx   = fwd_key[e];
      assign fwd_o.itt[t][e].entry = fwd_line[e];
    end
  end

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

  // Lanes answer hits through op_done, so the hit flags only feed the mask port
  logic unused_hits;
  assign unused_hits = ^{btb_hit, bim_hit, itt_hit};

`ifdef SBP_ASSERT_ON
  logic      [NumLanes-1:0] pending_outside;
  logic      [NumLanes-1:0] oldest_valid;
  upd_slot_t [NumLanes-1:0] oldest_slot;

  // Search the oldest pending slot the long way for comparison
  always_comb begin
    upd_slot_t slot;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      oldest_valid[l] = 1'b0;
      oldest_slot[l]  = '0;
      for (int unsigned n = 0; n < UpdQueueDepth; n++) begin
        slot = head_q + upd_slot_t'(n);
        if (!oldest_valid[l] && pending_q[l][slot]) begin
          oldest_valid[l] = 1'b1;
          oldest_slot[l]  = slot;
        end
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_check
    `SBP_ASSERT(LaneValid_A, lane_valid_q[l] == oldest_valid[l])
    `SBP_ASSERT(LaneSlot_A, !lane_valid_q[l] || lane_slot_q[l] == oldest_slot[l])
  end

  // A pending bit never sits in a free slot
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      pending_outside[l] = 1'b0;
      for (int unsigned n = 0; n < UpdQueueDepth; n++) begin
        if (pending_q[l][head_q+upd_slot_t'(n)] && n >= int'(count_q)) begin
          pending_outside[l] = 1'b1;
        end
      end
    end
  end

  `SBP_ASSERT(CountRange_A, count_q <= (UpdSlotWidth + 1)'(UpdQueueDepth))
  `SBP_ASSERT(TailFollowsHead_A, tail_q == head_q + upd_slot_t'(count_q))
  `SBP_ASSERT(PendingInQueue_A, pending_outside == '0)
`endif

  `SBP_ASSERT_NEVER(DropWhenRoom_A, perf_drop_o && !full)
  `SBP_ASSERT_NEVER(DoneWithoutOp_A, |(lane_done & ~lane_valid_q))
  `SBP_ASSERT(LaneInSlot_A, (|lane_valid_q) |-> count_q != '0)
  `SBP_ASSERT_NEVER(DropAndDiscard_A, perf_drop_o && perf_discard_o)
  `SBP_ASSERT_KNOWN(PerfKnown_A, {perf_drop_o, perf_discard_o})
  `SBP_ASSERT_KNOWN(MaskSetKnown_A, ubtb_mask_set_o.valid)
  `SBP_COVER(QueueFull_C, full && record_valid_i)
  `SBP_COVER(AgeingStarts_C, $rose(|age_active_q))

endmodule
