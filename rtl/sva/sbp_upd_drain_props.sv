// Update queue drain and buffer row properties

`include "sbp_props.svh"

`ifdef SBP_PROPS_ON

module sbp_upd_drain_props
  import sbp_pkg::*;
  import sbp_upd_pkg::*;
#(
    parameter  int unsigned QueueDepth = UpdQueueDepth,
    parameter  int unsigned BufferRows = UpdWbbEntries,
    localparam int unsigned SlotWidth  = $clog2(QueueDepth)
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           record_valid_i,
    input sweep_busy_t                                    sweep_busy_i,
    input btb_bank_req_t  [  BtbBanks-1:0]                btb_req_i,
    input logic           [  BtbBanks-1:0]                btb_gnt_i,
    input tgt_bank_req_t  [  TgtBanks-1:0]                tgt_req_i,
    input logic           [  TgtBanks-1:0]                tgt_gnt_i,
    input bim_bank_req_t  [  BimBanks-1:0]                bim_req_i,
    input logic           [  BimBanks-1:0]                bim_gnt_i,
    input tage_bank_req_t [TageTables-1:0][TageBanks-1:0] tage_req_i,
    input logic           [TageTables-1:0][TageBanks-1:0] tage_gnt_i,
    input itt_bank_req_t  [ IttTables-1:0]                itt_req_i,
    input logic           [ IttTables-1:0]                itt_gnt_i,
    input upd_fwd_t                                       fwd_i,
    input logic                                           occupied_i,
    input logic                                           full_i,
    input logic           [  NumLanes-1:0]                lane_valid_i,
    input logic           [  NumLanes-1:0]                lane_done_i,
    input tage_op_t       [TageTables-1:0]                tage_head_i,
    input logic           [  NumLanes-1:0]                rows_busy_i,
    input logic           [TageTables-1:0]                ageing_i,
    input logic                                           busy_i,

    // Buffer rows and the keys of the lanes' work
    input logic    [   NumLanes-1:0][  BufferRows-1:0] rows_fill_i,
    input logic    [BtbSetWidth-1:0]                   btb_head_key_i,
    input logic    [BimKeyWidth-1:0]                   bim_head_key_i,
    input itt_op_t [  IttTables-1:0]                   itt_head_i,
    input logic    [   NumLanes-1:0]                   next_valid_i,
    input logic    [BtbSetWidth-1:0]                   btb_next_key_i,
    input logic    [BimKeyWidth-1:0]                   bim_next_key_i,
    input logic    [ TageTables-1:0][TageIdxWidth-1:0] tage_next_key_i,
    input logic    [  IttTables-1:0][ IttKeyWidth-1:0] itt_next_key_i,
    input logic    [ TageTables-1:0][TageIdxWidth-1:0] age_set_i,

    // Queue state
    input logic [ SlotWidth:0]                 queue_count_i,
    input logic [NumLanes-1:0][QueueDepth-1:0] pending_i
);

  // Drain bound of the update engine chapter, and the cycles a lane may wait on one operation
  localparam int unsigned DrainBound = 12 * QueueDepth + 2;
  localparam int unsigned BtbWait = 11;
  localparam int unsigned LaneWait = 10;
  localparam int unsigned LaneBound = 12 * QueueDepth;
  localparam int unsigned QuietWidth = $clog2(DrainBound + 1);
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);

  typedef logic [QuietWidth-1:0] quiet_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic int unsigned wait_of(int unsigned lane);
    return (lane == LaneBtb) ? BtbWait : LaneWait;
  endfunction

  // The value predictor's sweep holds no update engine table
  logic unused_sweep;
  assign unused_sweep = sweep_busy_i.vp;

  // A quiet cycle has no record, no sweep and no refused bank request. A lookup refuses a request
  // on its bank, so every cycle without a lookup is quiet once records and sweeps stop.
  logic   quiet;
  logic   refused;
  quiet_t quiet_q;

  always_comb begin
    refused = 1'b0;
    for (int unsigned b = 0; b < BtbBanks; b++) begin
      refused = refused | (btb_req_i[b].valid && !btb_gnt_i[b]);
    end
    for (int unsigned b = 0; b < TgtBanks; b++) begin
      refused = refused | (tgt_req_i[b].valid && !tgt_gnt_i[b]);
    end
    for (int unsigned b = 0; b < BimBanks; b++) begin
      refused = refused | (bim_req_i[b].valid && !bim_gnt_i[b]);
    end
    for (int unsigned t = 0; t < TageTables; t++) begin
      for (int unsigned b = 0; b < TageBanks; b++) begin
        refused = refused | (tage_req_i[t][b].valid && !tage_gnt_i[t][b]);
      end
    end
    for (int unsigned t = 0; t < IttTables; t++) begin
      refused = refused | (itt_req_i[t].valid && !itt_gnt_i[t]);
    end
  end

  assign quiet = !record_valid_i && !sweep_busy_i.btb && !sweep_busy_i.bim &&
      !sweep_busy_i.tage && !sweep_busy_i.ittage && !refused;

  // Count the quiet cycles in a row, saturating at the bound
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (!quiet) begin
      quiet_q <= '0;
    end else if (quiet_q != quiet_t'(DrainBound)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Check that the queue is empty once the bound has passed
  `SBP_PROP(UpdDrained_A, quiet_q != quiet_t'(DrainBound) || !occupied_i)

  //--------------------------------------------------------------------------
  // Lane progress in a quiet run
  //--------------------------------------------------------------------------

  // Count, over the quiet run so far, the cycles each lane waits on its current operation and the
  // operations it applies
  quiet_t [NumLanes-1:0] wait_q;
  count_t [NumLanes-1:0] done_run_q;
  quiet_t                idle_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q     <= '0;
      done_run_q <= '0;
      idle_run_q <= '0;
    end else if (!quiet) begin
      wait_q     <= '0;
      done_run_q <= '0;
      idle_run_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (!lane_valid_i[l] || lane_done_i[l]) begin
          wait_q[l] <= '0;
        end else if (wait_q[l] != '1) begin
          wait_q[l] <= wait_q[l] + 1'b1;
        end
        if (lane_done_i[l] && done_run_q[l] != '1) begin
          done_run_q[l] <= done_run_q[l] + 1'b1;
        end
      end
      if (lane_valid_i == '0 && idle_run_q != '1) begin
        idle_run_q <= idle_run_q + 1'b1;
      end
    end
  end

  // Count the operations each lane still owes
  count_t [NumLanes-1:0] owed;
  int                    run_time[NumLanes];

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      owed[l] = '0;
      for (int unsigned n = 0; n < QueueDepth; n++) begin
        owed[l] = owed[l] + count_t'(pending_i[l][n]);
      end
    end
  end

  // Bound the quiet cycles a lane with work can have seen, from the operations it has applied
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      run_time[l] = int'(done_run_q[l]) * int'(wait_of(l) + 1) + int'(wait_q[l]);
    end
  end

  // Check the bound on each wait and on the quiet cycles of each lane with work
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    `SBP_PROP(LaneWait_A, wait_q[l] <= quiet_t'(wait_of(l)))
    `SBP_PROP(LaneRunOps_A, int'(done_run_q[l]) + int'(owed[l]) <= QueueDepth)
    `SBP_PROP(LaneRunTime_A, !lane_valid_i[l] || int'(quiet_q) <= run_time[l])
  end

  // Check that the slots drain one a cycle once no lane has work
  `SBP_PROP(IdleStart_A, lane_valid_i == '0 || idle_run_q == '0)
  `SBP_PROP(IdleRun_A, lane_valid_i != '0 || int'(quiet_q) <= int'(idle_run_q) + LaneBound)
  `SBP_PROP(
      IdleDrain_A,
      lane_valid_i != '0 || queue_count_i == '0 || int'(queue_count_i) + int'(idle_run_q) <= QueueDepth)

  //--------------------------------------------------------------------------
  // Buffer rows
  //--------------------------------------------------------------------------

  localparam int unsigned KeyWidth = BtbSetWidth;

  typedef logic [KeyWidth-1:0] key_t;

  logic [NumLanes-1:0]                 lane_ageing;
  logic [NumLanes-1:0]                 lane_fill;
  logic [NumLanes-1:0][BufferRows-1:0] row_valid;
  key_t [NumLanes-1:0][BufferRows-1:0] row_key;
  key_t [NumLanes-1:0]                 head_key;
  key_t [NumLanes-1:0]                 next_key;
  key_t [NumLanes-1:0]                 age_key;

  // Gather the rows of every lane and the keys of its current, next and ageing operations
  always_comb begin
    lane_ageing = '0;
    age_key     = '0;
    for (int unsigned e = 0; e < BufferRows; e++) begin
      row_valid[LaneBtb][e] = fwd_i.btb[e].valid;
      row_key[LaneBtb][e]   = key_t'(fwd_i.btb[e].set);
      row_valid[LaneBim][e] = fwd_i.bim[e].valid;
      row_key[LaneBim][e]   = key_t'(fwd_i.bim[e].key);
      for (int unsigned t = 0; t < TageTables; t++) begin
        row_valid[LaneTage+t][e] = fwd_i.tage[t][e].valid;
        row_key[LaneTage+t][e]   = key_t'(fwd_i.tage[t][e].idx);
      end
      for (int unsigned t = 0; t < IttTables; t++) begin
        row_valid[LaneItt+t][e] = fwd_i.itt[t][e].valid;
        row_key[LaneItt+t][e]   = key_t'(fwd_i.itt[t][e].idx);
      end
    end
    head_key[LaneBtb] = key_t'(btb_head_key_i);
    next_key[LaneBtb] = key_t'(btb_next_key_i);
    head_key[LaneBim] = key_t'(bim_head_key_i);
    next_key[LaneBim] = key_t'(bim_next_key_i);
    for (int unsigned t = 0; t < TageTables; t++) begin
      head_key[LaneTage+t]    = key_t'(tage_head_i[t].idx);
      next_key[LaneTage+t]    = key_t'(tage_next_key_i[t]);
      age_key[LaneTage+t]     = key_t'(age_set_i[t]);
      lane_ageing[LaneTage+t] = ageing_i[t];
    end
    for (int unsigned t = 0; t < IttTables; t++) begin
      head_key[LaneItt+t] = key_t'(itt_head_i[t].idx);
      next_key[LaneItt+t] = key_t'(itt_next_key_i[t]);
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_fill[l] = rows_fill_i[l] != '0;
    end
  end

  // Check that busy_o covers every row that reads, waits or writes back
  `SBP_PROP(RowsNeedWork_A, rows_busy_i == '0 || busy_i)

  // Check that a row reads or waits only for queued work or an ageing pass
  `SBP_PROP(RowsFillForWork_A, (lane_fill & ~lane_valid_i & ~lane_ageing) == '0)

  // Check that a filling row holds the key of the lane's current, next or ageing operation, and
  // that no key is held twice
  for (genvar l = 0; l < NumLanes; l++) begin : g_rows
    for (genvar e = 0; e < BufferRows; e++) begin : g_row
      `SBP_PROP(FillKey_A,
                !rows_fill_i[l][e] ||
                (lane_valid_i[l] && row_key[l][e] == head_key[l]) ||
                (next_valid_i[l] && row_key[l][e] == next_key[l]) ||
                (lane_ageing[l] && row_key[l][e] == age_key[l]))
      for (genvar f = e + 1; f < BufferRows; f++) begin : g_other
        `SBP_PROP(RowKeysUnique_A,
                  !(row_valid[l][e] || rows_fill_i[l][e]) ||
                  !(row_valid[l][f] || rows_fill_i[l][f]) || row_key[l][e] != row_key[l][f])
      end
    end
  end

  // Gather the valid rows of every buffer
  logic rows_full;

  always_comb begin
    rows_full = 1'b1;
    for (int unsigned e = 0; e < BufferRows; e++) begin
      rows_full = rows_full && fwd_i.btb[e].valid && fwd_i.bim[e].valid;
      for (int unsigned t = 0; t < TageTables; t++) begin
        rows_full = rows_full && fwd_i.tage[t][e].valid;
      end
      for (int unsigned t = 0; t < IttTables; t++) begin
        rows_full = rows_full && fwd_i.itt[t][e].valid;
      end
    end
  end

  // Follow a quiet run that starts with a full queue and every buffer row valid
  logic full_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_run_q <= 1'b0;
    end else if (!quiet) begin
      full_run_q <= 1'b0;
    end else if (quiet_q == '0) begin
      full_run_q <= full_i && rows_full;
    end
  end

  // Reach a full queue with every buffer row valid, and the end of a drain that starts there
  UpdFullRows_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (full_i && rows_full));
  UpdFullDrain_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (full_run_q && quiet_q == quiet_t'(DrainBound)));

endmodule

bind sbp_upd sbp_upd_drain_props #(
    .QueueDepth(QueueDepth),
    .BufferRows(BufferRows)
) u_drain_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .record_valid_i (record_valid_i),
    .sweep_busy_i   (sweep_busy_i),
    .btb_req_i      (btb_bank_req_o),
    .btb_gnt_i      (btb_bank_gnt_i),
    .tgt_req_i      (tgt_bank_req_o),
    .tgt_gnt_i      (tgt_bank_gnt_i),
    .bim_req_i      (bim_bank_req_o),
    .bim_gnt_i      (bim_bank_gnt_i),
    .tage_req_i     (tage_bank_req_o),
    .tage_gnt_i     (tage_bank_gnt_i),
    .itt_req_i      (itt_bank_req_o),
    .itt_gnt_i      (itt_bank_gnt_i),
    .fwd_i          (fwd_o),
    .occupied_i     (occupied),
    .full_i         (full),
    .lane_valid_i   (lane_valid),
    .lane_done_i    (lane_done),
    .tage_head_i    (tage_head),
    .rows_busy_i    (lane_rows_busy),
    .ageing_i       (age_active_q),
    .busy_i         (busy_o),
    .rows_fill_i    (lane_rows_fill),
    .btb_head_key_i (btb_head.set),
    .bim_head_key_i (bim_head.key),
    .itt_head_i     (itt_head),
    .next_valid_i   (lane_next_valid),
    .btb_next_key_i (btb_next_key),
    .bim_next_key_i (bim_next_key),
    .tage_next_key_i(tage_next_key),
    .itt_next_key_i (itt_next_key),
    .age_set_i      (age_set_q),
    .queue_count_i  (u_queue.count_q),
    .pending_i      (u_queue.pending_q)
);

`endif
