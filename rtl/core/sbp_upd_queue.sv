// Update queue and lane heads

`include "sbp_assert.svh"

module sbp_upd_queue
  import sbp_pkg::*;
  import sbp_upd_pkg::*;
#(
    parameter  int unsigned QueueDepth = UpdQueueDepth,
    localparam int unsigned SlotWidth  = $clog2(QueueDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Record intake
    input  logic                      enqueue_i,
    input  logic     [  NumLanes-1:0] need_i,
    input  btb_op_t                   btb_op_i,
    input  bim_op_t                   bim_op_i,
    input  tage_op_t [TageTables-1:0] tage_op_i,
    input  itt_op_t  [ IttTables-1:0] itt_op_i,
    output logic                      full_o,
    output logic                      occupied_o,

    // Current and next operation of every lane
    input  logic     [   NumLanes-1:0]                   done_i,
    output logic     [   NumLanes-1:0]                   valid_o,
    output logic     [   NumLanes-1:0]                   next_valid_o,
    output btb_op_t                                      btb_head_o,
    output bim_op_t                                      bim_head_o,
    output tage_op_t [ TageTables-1:0]                   tage_head_o,
    output itt_op_t  [  IttTables-1:0]                   itt_head_o,
    output logic     [BtbSetWidth-1:0]                   btb_next_key_o,
    output logic     [BimKeyWidth-1:0]                   bim_next_key_o,
    output logic     [ TageTables-1:0][TageIdxWidth-1:0] tage_next_key_o,
    output logic     [  IttTables-1:0][ IttKeyWidth-1:0] itt_next_key_o
);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SlotWidth:0] count_t;

  // Check the depth at elaboration
  if (QueueDepth < 2 || (QueueDepth & (QueueDepth - 1)) != 0) begin : g_depth_check
    $error("sbp_upd_queue: QueueDepth must be a power of two of at least 2");
  end

  count_t                                    count_q;
  slot_t                                     head_q;
  slot_t                                     tail_q;
  logic                                      retire;
  logic     [  NumLanes-1:0][QueueDepth-1:0] pending_q;
  logic     [  NumLanes-1:0][QueueDepth-1:0] pending_d;

  btb_op_t  [QueueDepth-1:0]                 btb_ops_q;
  bim_op_t  [QueueDepth-1:0]                 bim_ops_q;
  tage_op_t [TageTables-1:0]                 tage_next_op;
  itt_op_t  [ IttTables-1:0]                 itt_next_op;

  assign full_o     = count_q == count_t'(QueueDepth);
  assign occupied_o = count_q != '0;

  //--------------------------------------------------------------------------
  // Lane pointers
  //--------------------------------------------------------------------------

  // Keep each lane's oldest pending slot in flops. The slot after it is
  // searched from the current flops, so no search sits behind the apply.
  logic  [NumLanes-1:0] lane_valid_q;
  slot_t [NumLanes-1:0] lane_slot_q;
  logic  [NumLanes-1:0] lane_next_valid;
  slot_t [NumLanes-1:0] lane_next;
  logic  [NumLanes-1:0] lane_take_next;
  logic  [NumLanes-1:0] lane_take_new;
  logic  [NumLanes-1:0] lane_valid_d;
  slot_t [NumLanes-1:0] lane_slot_d;

  always_comb begin
    slot_t slot;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_next_valid[l] = 1'b0;
      lane_next[l]       = lane_slot_q[l];
      for (int unsigned n = 1; n < QueueDepth; n++) begin
        slot = lane_slot_q[l] + slot_t'(n);
        if (!lane_next_valid[l] && pending_q[l][slot]) begin
          lane_next_valid[l] = 1'b1;
          lane_next[l]       = slot;
        end
      end

      lane_take_next[l] = lane_valid_q[l] && done_i[l] && lane_next_valid[l];
      lane_take_new[l]  = (!lane_valid_q[l] || (done_i[l] && !lane_next_valid[l])) &&
          enqueue_i && need_i[l];
      lane_valid_d[l] = (lane_valid_q[l] && !done_i[l]) || lane_take_next[l] || lane_take_new[l];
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

  assign valid_o      = lane_valid_q;
  assign next_valid_o = lane_valid_q & lane_next_valid;

  // Copy the oldest operation of every lane next to its buffer
  btb_op_t                   btb_head_q;
  bim_op_t                   bim_head_q;
  tage_op_t [TageTables-1:0] tage_head_q;
  itt_op_t  [ IttTables-1:0] itt_head_q;

  always_ff @(posedge clk_i) begin
    if (lane_take_next[LaneBtb]) begin
      btb_head_q <= btb_ops_q[lane_next[LaneBtb]];
    end else if (lane_take_new[LaneBtb]) begin
      btb_head_q <= btb_op_i;
    end
    if (lane_take_next[LaneBim]) begin
      bim_head_q <= bim_ops_q[lane_next[LaneBim]];
    end else if (lane_take_new[LaneBim]) begin
      bim_head_q <= bim_op_i;
    end
    for (int unsigned t = 0; t < TageTables; t++) begin
      if (lane_take_next[LaneTage+t]) begin
        tage_head_q[t] <= tage_next_op[t];
      end else if (lane_take_new[LaneTage+t]) begin
        tage_head_q[t] <= tage_op_i[t];
      end
    end
    for (int unsigned t = 0; t < IttTables; t++) begin
      if (lane_take_next[LaneItt+t]) begin
        itt_head_q[t] <= itt_next_op[t];
      end else if (lane_take_new[LaneItt+t]) begin
        itt_head_q[t] <= itt_op_i[t];
      end
    end
  end

  assign btb_head_o = btb_head_q;
  assign bim_head_o = bim_head_q;
  assign tage_head_o = tage_head_q;
  assign itt_head_o = itt_head_q;

  // Select the rows that the next operations will need
  assign btb_next_key_o = btb_ops_q[lane_next[LaneBtb]].set;
  assign bim_next_key_o = bim_ops_q[lane_next[LaneBim]].key;

  for (genvar t = 0; t < TageTables; t++) begin : g_tage_key
    assign tage_next_key_o[t] = tage_next_op[t].idx;
  end

  for (genvar t = 0; t < IttTables; t++) begin : g_itt_key
    assign itt_next_key_o[t] = itt_next_op[t].idx;
  end

  //--------------------------------------------------------------------------
  // Slots
  //--------------------------------------------------------------------------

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
      if (done_i[l]) begin
        pending_d[l][lane_slot_q[l]] = 1'b0;
      end
      if (enqueue_i) begin
        pending_d[l][tail_q] = need_i[l];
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
      count_q   <= count_q + count_t'(enqueue_i) - count_t'(retire);
      head_q    <= head_q + slot_t'(retire);
      tail_q    <= tail_q + slot_t'(enqueue_i);
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enqueue_i) begin
      btb_ops_q[tail_q] <= btb_op_i;
      bim_ops_q[tail_q] <= bim_op_i;
    end
  end

  // Store TAGE and ITTAGE operations one table per array, each under 4 Kbit
  for (genvar t = 0; t < TageTables; t++) begin : g_tage_ops
    tage_op_t [QueueDepth-1:0] ops_q;

    always_ff @(posedge clk_i) begin
      if (enqueue_i) begin
        ops_q[tail_q] <= tage_op_i[t];
      end
    end

    assign tage_next_op[t] = ops_q[lane_next[LaneTage+t]];
  end

  for (genvar t = 0; t < IttTables; t++) begin : g_itt_ops
    itt_op_t [QueueDepth-1:0] ops_q;

    always_ff @(posedge clk_i) begin
      if (enqueue_i) begin
        ops_q[tail_q] <= itt_op_i[t];
      end
    end

    assign itt_next_op[t] = ops_q[lane_next[LaneItt+t]];
  end

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

  `SBP_ASSERT_NEVER(EnqueueWhenFull_A, enqueue_i && full_o)
  `SBP_ASSERT_NEVER(EnqueueWithoutWork_A, enqueue_i && need_i == '0)
  `SBP_ASSERT_NEVER(DoneWithoutOp_A, |(done_i & ~lane_valid_q))
  `SBP_ASSERT(LaneInSlot_A, (|lane_valid_q) |-> count_q != '0)

endmodule
