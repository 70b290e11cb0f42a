// Table update engine

`include "sbp_assert.svh"

module sbp_upd
  import sbp_pkg::*;
  import sbp_upd_pkg::*;
#(
    parameter int unsigned QueueDepth = UpdQueueDepth,
    parameter int unsigned BufferRows = UpdWbbEntries,
    parameter int unsigned TageLanes  = TageTables
) (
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
    output tage_install_t                                  tage_install_o,
    output logic                                           busy_o,
    output logic                                           perf_drop_o,
    output logic                                           perf_discard_o,
    output upd_reads_t                                     perf_sram_rd_o
);

  localparam int unsigned TageIdxMax = TageSets - 1;
  localparam logic [TageTables-1:0] TageBuilt = TageTables'((1 << TageLanes) - 1);

  // Check the sizes at elaboration
  if (BufferRows < 2 || BufferRows > UpdWbbEntries) begin : g_rows_check
    $error("sbp_upd: BufferRows must be from 2 to UpdWbbEntries");
  end
  if (TageLanes < 1 || TageLanes > TageTables) begin : g_lanes_check
    $error("sbp_upd: TageLanes must be from 1 to TageTables");
  end

  // The target table is written blind
  logic unused_inputs;
  assign unused_inputs = ^{
    tgt_bank_rdata_i,
    sweep_busy_i.vp,
    cfg_i.en_ubtb,
    cfg_i.en_ras,
    cfg_i.en_vp,
    cfg_i.gate_en
  };

  //--------------------------------------------------------------------------
  // Record decode
  //--------------------------------------------------------------------------

  btb_op_t                   btb_op_new;
  logic                      btb_need;
  bim_op_t                   bim_op_new;
  logic                      bim_need;
  tage_op_t [TageTables-1:0] tage_op_new;
  logic     [TageTables-1:0] tage_need;
  itt_op_t  [ IttTables-1:0] itt_op_new;
  logic     [ IttTables-1:0] itt_need;

  sbp_upd_decode u_decode (
      .record_i   (record_i),
      .btb_op_o   (btb_op_new),
      .btb_need_o (btb_need),
      .bim_op_o   (bim_op_new),
      .bim_need_o (bim_need),
      .tage_op_o  (tage_op_new),
      .tage_need_o(tage_need),
      .itt_op_o   (itt_op_new),
      .itt_need_o (itt_need)
  );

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
      lane_need[LaneTage+t] = tage_need[t] && tage_on && TageBuilt[t];
    end
    for (int unsigned t = 0; t < IttTables; t++) begin
      lane_need[LaneItt+t] = itt_need[t] && itt_on;
    end
  end

  logic occupied;

  // A reduced engine discards the work of tagged tables it has no lane for
  assign discard = (btb_need && !btb_on) || (bim_need && !bim_on) ||
      ((|tage_need) && !tage_on) || ((tage_need & ~TageBuilt) != '0) || ((|itt_need) && !itt_on);
  assign enqueue = record_valid_i && (|lane_need) && !full;

  assign perf_drop_o = record_valid_i && (|lane_need) && full;
  assign perf_discard_o = record_valid_i && discard && !perf_drop_o;

  //--------------------------------------------------------------------------
  // Queue slots
  //--------------------------------------------------------------------------

  logic     [   NumLanes-1:0]                   lane_valid;
  logic     [   NumLanes-1:0]                   lane_next_valid;
  logic     [   NumLanes-1:0]                   lane_done;
  logic     [   NumLanes-1:0]                   lane_rows_busy;
  logic     [   NumLanes-1:0][  BufferRows-1:0] lane_rows_fill;
  btb_op_t                                      btb_head;
  bim_op_t                                      bim_head;
  tage_op_t [ TageTables-1:0]                   tage_head;
  itt_op_t  [  IttTables-1:0]                   itt_head;
  logic     [BtbSetWidth-1:0]                   btb_next_key;
  logic     [BimKeyWidth-1:0]                   bim_next_key;
  logic     [ TageTables-1:0][TageIdxWidth-1:0] tage_next_key;
  logic     [  IttTables-1:0][ IttKeyWidth-1:0] itt_next_key;

  sbp_upd_queue #(
      .QueueDepth(QueueDepth)
  ) u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enqueue_i      (enqueue),
      .need_i         (lane_need),
      .btb_op_i       (btb_op_new),
      .bim_op_i       (bim_op_new),
      .tage_op_i      (tage_op_new),
      .itt_op_i       (itt_op_new),
      .full_o         (full),
      .occupied_o     (occupied),
      .done_i         (lane_done),
      .valid_o        (lane_valid),
      .next_valid_o   (lane_next_valid),
      .btb_head_o     (btb_head),
      .bim_head_o     (bim_head),
      .tage_head_o    (tage_head),
      .itt_head_o     (itt_head),
      .btb_next_key_o (btb_next_key),
      .bim_next_key_o (bim_next_key),
      .tage_next_key_o(tage_next_key),
      .itt_next_key_o (itt_next_key)
  );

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

  logic                                    btb_hit;
  logic [BtbLineBits-1:0]                  btb_line;
  logic [ BufferRows-1:0]                  btb_fwd_valid;
  logic [ BufferRows-1:0][BtbSetWidth-1:0] btb_fwd_key;
  logic [ BufferRows-1:0][BtbLineBits-1:0] btb_fwd_line;

  assign btb_result = btb_apply(btb_line, btb_head);

  sbp_upd_wbb #(
      .Entries  (BufferRows),
      .Banks    (BtbBanks),
      .KeyWidth (BtbSetWidth),
      .DataWidth(BtbLineBits),
      .req_t    (btb_bank_req_t),
      .rsp_t    (btb_bank_rsp_t)
  ) u_btb_wbb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (sweep_busy_i.btb),
      .op_valid_i (lane_valid[LaneBtb]),
      .op_key_i   (btb_head.set),
      .op_ready_i (&tgt_room),
      .op_hit_o   (btb_hit),
      .op_line_o  (btb_line),
      .op_line_i  (btb_result.line),
      .op_done_o  (lane_done[LaneBtb]),
      .pre_valid_i(lane_next_valid[LaneBtb]),
      .pre_key_i  (btb_next_key),
      .req_o      (btb_bank_req_o),
      .gnt_i      (btb_bank_gnt_i),
      .rsp_i      (btb_bank_rdata_i),
      .fwd_valid_o(btb_fwd_valid),
      .fwd_key_o  (btb_fwd_key),
      .fwd_line_o (btb_fwd_line),
      .fill_o     (lane_rows_fill[LaneBtb]),
      .busy_o     (lane_rows_busy[LaneBtb])
  );

  for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_btb_fwd
    if (e < BufferRows) begin : g_row
      assign fwd_o.btb[e].valid = btb_fwd_valid[e];
      assign fwd_o.btb[e].set   = btb_fwd_key[e];
      assign fwd_o.btb[e].line  = btb_fwd_line[e];
    end else begin : g_unused
      assign fwd_o.btb[e] = '0;
    end
  end

  //--------------------------------------------------------------------------
  // Bimodal lane
  //--------------------------------------------------------------------------

  logic                                    bim_hit;
  logic [BimLineBits-1:0]                  bim_line;
  logic [ BufferRows-1:0]                  bim_fwd_valid;
  logic [ BufferRows-1:0][BimKeyWidth-1:0] bim_fwd_key;
  logic [ BufferRows-1:0][BimLineBits-1:0] bim_fwd_line;

  sbp_upd_wbb #(
      .Entries  (BufferRows),
      .Banks    (BimBanks),
      .KeyWidth (BimKeyWidth),
      .DataWidth(BimLineBits),
      .req_t    (bim_bank_req_t),
      .rsp_t    (bim_bank_rsp_t)
  ) u_bim_wbb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (sweep_busy_i.bim),
      .op_valid_i (lane_valid[LaneBim]),
      .op_key_i   (bim_head.key),
      .op_ready_i (1'b1),
      .op_hit_o   (bim_hit),
      .op_line_o  (bim_line),
      .op_line_i  (bim_apply(bim_line, bim_head)),
      .op_done_o  (lane_done[LaneBim]),
      .pre_valid_i(lane_next_valid[LaneBim]),
      .pre_key_i  (bim_next_key),
      .req_o      (bim_bank_req_o),
      .gnt_i      (bim_bank_gnt_i),
      .rsp_i      (bim_bank_rdata_i),
      .fwd_valid_o(bim_fwd_valid),
      .fwd_key_o  (bim_fwd_key),
      .fwd_line_o (bim_fwd_line),
      .fill_o     (lane_rows_fill[LaneBim]),
      .busy_o     (lane_rows_busy[LaneBim])
  );

  for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_bim_fwd
    if (e < BufferRows) begin : g_row
      assign fwd_o.bim[e].valid = bim_fwd_valid[e];
      assign fwd_o.bim[e].key   = bim_fwd_key[e];
      assign fwd_o.bim[e].line  = bim_fwd_line[e];
    end else begin : g_unused
      assign fwd_o.bim[e] = '0;
    end
  end

  //--------------------------------------------------------------------------
  // TAGE lanes and usefulness ageing
  //--------------------------------------------------------------------------

  logic [   TageTables-1:0]                   tage_hit;
  logic [   TageTables-1:0]                   tage_age;
  logic [   TageTables-1:0]                   tage_alloc;
  logic [   TageTables-1:0]                   tage_installed;
  logic [   TageTables-1:0]                   tage_failed;
  logic [   TageTables-1:0]                   tage_done;

  logic [AgeCountWidth-1:0]                   fail_count_q;
  logic [   TageTables-1:0]                   age_active_q;
  logic [   TageTables-1:0][TageIdxWidth-1:0] age_set_q;

  for (genvar t = 0; t < TageTables; t++) begin : g_tage
    if (t < TageLanes) begin : g_lane
      logic         [  BufferRows-1:0]                   fwd_valid;
      logic         [  BufferRows-1:0][TageIdxWidth-1:0] fwd_key;
      logic         [  BufferRows-1:0][TageLineBits-1:0] fwd_line;
      logic                                              valid;
      logic         [TageIdxWidth-1:0]                   key;
      logic         [TageLineBits-1:0]                   line;
      tage_result_t                                      result;

      // Ageing runs only while the lane has no queued operation
      assign tage_age[t]           = !lane_valid[LaneTage+t] && age_active_q[t];
      assign valid                 = lane_valid[LaneTage+t] || tage_age[t];
      assign key                   = tage_age[t] ? age_set_q[t] : tage_head[t].idx;
      assign tage_alloc[t]         = !tage_age[t] && tage_head[t].alloc;
      assign result                = tage_apply(line, tage_head[t], tage_age[t]);
      assign tage_installed[t]     = tage_done[t] && tage_alloc[t] && result.installed;
      assign tage_failed[t]        = tage_done[t] && tage_alloc[t] && result.failed;
      assign lane_done[LaneTage+t] = tage_done[t] && !tage_age[t];

      sbp_upd_wbb #(
          .Entries  (BufferRows),
          .Banks    (TageBanks),
          .KeyWidth (TageIdxWidth),
          .DataWidth(TageLineBits),
          .req_t    (tage_bank_req_t),
          .rsp_t    (tage_bank_rsp_t)
      ) u_tage_wbb (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (sweep_busy_i.tage),
          .op_valid_i (valid),
          .op_key_i   (key),
          .op_ready_i (1'b1),
          .op_hit_o   (tage_hit[t]),
          .op_line_o  (line),
          .op_line_i  (result.line),
          .op_done_o  (tage_done[t]),
          .pre_valid_i(lane_next_valid[LaneTage+t]),
          .pre_key_i  (tage_next_key[t]),
          .req_o      (tage_bank_req_o[t]),
          .gnt_i      (tage_bank_gnt_i[t]),
          .rsp_i      (tage_bank_rdata_i[t]),
          .fwd_valid_o(fwd_valid),
          .fwd_key_o  (fwd_key),
          .fwd_line_o (fwd_line),
          .fill_o     (lane_rows_fill[LaneTage+t]),
          .busy_o     (lane_rows_busy[LaneTage+t])
      );

      for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_fwd
        if (e < BufferRows) begin : g_row
          assign fwd_o.tage[t][e].valid = fwd_valid[e];
          assign fwd_o.tage[t][e].idx   = fwd_key[e];
          assign fwd_o.tage[t][e].line  = fwd_line[e];
        end else begin : g_unused
          assign fwd_o.tage[t][e] = '0;
        end
      end
    end else begin : g_none
      // Tie off a table that has no lane
      logic unused_lane;

      assign unused_lane = ^{
        tage_bank_gnt_i[t],
        tage_bank_rdata_i[t],
        tage_head[t],
        tage_next_key[t],
        lane_valid[LaneTage+t],
        lane_next_valid[LaneTage+t],
        age_set_q[t]
      };

      assign tage_age[t] = 1'b0;
      assign tage_alloc[t] = 1'b0;
      assign tage_installed[t] = 1'b0;
      assign tage_failed[t] = 1'b0;
      assign tage_hit[t] = 1'b0;
      assign tage_done[t] = 1'b0;
      assign lane_done[LaneTage+t] = 1'b0;
      assign lane_rows_busy[LaneTage+t] = 1'b0;
      assign lane_rows_fill[LaneTage+t] = '0;
      assign tage_bank_req_o[t] = '0;
      assign fwd_o.tage[t] = '0;
    end
  end

  // Tell the presence filter which tables gained an entry
  assign tage_install_o.valid    = |tage_installed;
  assign tage_install_o.set_mask = tage_installed;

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
      age_active_q <= TageBuilt;
      age_set_q    <= '0;
    end else begin
      fail_count_q <= fail_count_q + AgeCountWidth'($countones(tage_failed));
    end
  end

  // Ask for the clock while any work is held
  // A row marked for eviction can outlive the ageing pass that marked it, so
  // the rows keep a term of their own beside the slots and the ageing flags.
  assign busy_o = occupied || (|tgt_pending) || (|age_active_q) || (|lane_rows_busy);

  //--------------------------------------------------------------------------
  // ITTAGE lanes
  //--------------------------------------------------------------------------

  logic [IttTables-1:0] itt_hit;

  for (genvar t = 0; t < IttTables; t++) begin : g_itt
    itt_op_t                                    op;
    logic    [IttLineBits-1:0]                  line;
    logic    [ BufferRows-1:0]                  fwd_valid;
    logic    [ BufferRows-1:0][IttKeyWidth-1:0] fwd_key;
    logic    [ BufferRows-1:0][IttLineBits-1:0] fwd_line;

    assign op = itt_head[t];

    sbp_upd_wbb #(
        .Entries  (BufferRows),
        .Banks    (1),
        .KeyWidth (IttKeyWidth),
        .DataWidth(IttLineBits),
        .req_t    (itt_bank_req_t),
        .rsp_t    (itt_bank_rsp_t)
    ) u_itt_wbb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (sweep_busy_i.ittage),
        .op_valid_i (lane_valid[LaneItt+t]),
        .op_key_i   (op.idx),
        .op_ready_i (1'b1),
        .op_hit_o   (itt_hit[t]),
        .op_line_o  (line),
        .op_line_i  (itt_apply(line, op)),
        .op_done_o  (lane_done[LaneItt+t]),
        .pre_valid_i(lane_next_valid[LaneItt+t]),
        .pre_key_i  (itt_next_key[t]),
        .req_o      (itt_bank_req_o[t]),
        .gnt_i      (itt_bank_gnt_i[t]),
        .rsp_i      (itt_bank_rdata_i[t]),
        .fwd_valid_o(fwd_valid),
        .fwd_key_o  (fwd_key),
        .fwd_line_o (fwd_line),
        .fill_o     (lane_rows_fill[LaneItt+t]),
        .busy_o     (lane_rows_busy[LaneItt+t])
    );

    for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_fwd
      if (e < BufferRows) begin : g_row
        assign fwd_o.itt[t][e].valid = fwd_valid[e];
        assign fwd_o.itt[t][e].idx   = fwd_key[e];
        assign fwd_o.itt[t][e].entry = fwd_line[e];
      end else begin : g_unused
        assign fwd_o.itt[t][e] = '0;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Read enables
  //--------------------------------------------------------------------------

  // Flag the granted bank reads of every lane
  // The grants settle late, behind the lookups' chip enables, so the power
  // unit registers these flags and counts them in the next cycle.
  always_comb begin
    perf_sram_rd_o = '0;
    for (int unsigned b = 0; b < BtbBanks; b++) begin
      perf_sram_rd_o[b] = btb_bank_req_o[b].valid && !btb_bank_req_o[b].write && btb_bank_gnt_i[b];
    end
    for (int unsigned b = 0; b < BimBanks; b++) begin
      perf_sram_rd_o[BtbBanks+b] = bim_bank_req_o[b].valid && !bim_bank_req_o[b].write &&
          bim_bank_gnt_i[b];
    end
    for (int unsigned t = 0; t < TageTables; t++) begin
      for (int unsigned b = 0; b < TageBanks; b++) begin
        perf_sram_rd_o[BtbBanks+BimBanks+t*TageBanks+b] = tage_bank_req_o[t][b].valid &&
            !tage_bank_req_o[t][b].write && tage_bank_gnt_i[t][b];
      end
    end
    for (int unsigned t = 0; t < IttTables; t++) begin
      perf_sram_rd_o[BtbBanks+BimBanks+TageTables*TageBanks+t] = itt_bank_req_o[t].valid &&
          !itt_bank_req_o[t].write && itt_bank_gnt_i[t];
    end
  end

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

  // Leave the hits unused, and the fill flags to the drain checker alone
  logic unused_hits;
  assign unused_hits = ^{btb_hit, bim_hit, tage_hit, itt_hit, lane_rows_fill};

`ifdef SBP_ASSERT_ON
  // Bound the granted reads: two fills each for the BTB and bimodal lanes,
  // one per tagged bank and one per ITTAGE table
  localparam int unsigned MaxReads = 2 + 2 + TageTables * TageBanks + IttTables;

  `SBP_ASSERT(ReadsGranted_A, $countones(perf_sram_rd_o) <= MaxReads)
`endif

  `SBP_ASSERT_NEVER(DropWhenRoom_A, perf_drop_o && !full)
  `SBP_ASSERT_NEVER(DropAndDiscard_A, perf_drop_o && perf_discard_o)
  `SBP_ASSERT_KNOWN(PerfKnown_A, {perf_drop_o, perf_discard_o, perf_sram_rd_o})
  `SBP_ASSERT_KNOWN(InstallKnown_A, tage_install_o.valid)
  `SBP_COVER(QueueFull_C, full && record_valid_i)
  `SBP_COVER(AgeingStarts_C, $rose(|age_active_q))

endmodule
