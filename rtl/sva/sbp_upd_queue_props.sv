// Update queue application properties

`include "sbp_props.svh"

`ifdef SBP_PROPS_ON

module sbp_upd_queue_props
  import sbp_pkg::*;
  import sbp_upd_pkg::*;
#(
    parameter  int unsigned QueueDepth = UpdQueueDepth,
    localparam int unsigned SlotWidth  = $clog2(QueueDepth)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 enqueue_i,
    input logic [ NumLanes-1:0]                 need_i,
    input logic [ NumLanes-1:0]                 done_i,
    input logic [ NumLanes-1:0][ SlotWidth-1:0] lane_slot_i,
    input logic                                 retire_i,
    input logic [ NumLanes-1:0]                 lane_valid_i,
    input logic [ NumLanes-1:0][QueueDepth-1:0] pending_i,
    input logic [  SlotWidth:0]                 queue_count_i,
    input logic [SlotWidth-1:0]                 queue_head_i,
    input logic [SlotWidth-1:0]                 queue_tail_i
);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SlotWidth:0] count_t;

  // Shadow of the operations still owed to each lane, by slot
  logic   [NumLanes-1:0][QueueDepth-1:0] owed_q;
  logic   [NumLanes-1:0][QueueDepth-1:0] owed_d;
  slot_t                                 head_q;
  slot_t                                 tail_q;
  count_t                                count_q;
  logic   [NumLanes-1:0]                 head_owed;
  logic   [NumLanes-1:0]                 done_owed;
  logic   [NumLanes-1:0]                 done_oldest;

  // Find whether each lane applies its oldest owed operation
  always_comb begin
    slot_t slot;
    logic  found;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      head_owed[l] = owed_q[l][head_q];
      done_owed[l] = owed_q[l][lane_slot_i[l]];
      done_oldest[l] = 1'b0;
      found = 1'b0;
      for (int unsigned n = 0; n < QueueDepth; n++) begin
        slot = head_q + slot_t'(n);
        if (!found && owed_q[l][slot]) begin
          found = 1'b1;
          done_oldest[l] = slot == lane_slot_i[l];
        end
      end
    end
  end

  // Clear applied operations, then owe the new record's
  always_comb begin
    owed_d = owed_q;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (done_i[l]) begin
        owed_d[l][lane_slot_i[l]] = 1'b0;
      end
      if (enqueue_i) begin
        owed_d[l][tail_q] = need_i[l];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q  <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      owed_q  <= owed_d;
      head_q  <= head_q + slot_t'(retire_i);
      tail_q  <= tail_q + slot_t'(enqueue_i);
      count_q <= count_q + count_t'(enqueue_i) - count_t'(retire_i);
    end
  end

  // Check that every queued operation is applied once, in order, before its slot is freed
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    `SBP_PROP(UpdApplyOwed_A, !done_i[l] || done_owed[l])
    `SBP_PROP(UpdApplyOldest_A, !done_i[l] || done_oldest[l])
  end
  `SBP_PROP(UpdFreeApplied_A, !retire_i || (count_q != '0 && head_owed == '0))
  `SBP_PROP(UpdEnqueueRoom_A, !enqueue_i || count_q != count_t'(QueueDepth))

  // Search the oldest pending slot of every lane the long way
  logic  [NumLanes-1:0] oldest_valid;
  slot_t [NumLanes-1:0] oldest_slot;
  logic  [NumLanes-1:0] pending_outside;

  always_comb begin
    slot_t slot;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      oldest_valid[l] = 1'b0;
      oldest_slot[l]  = '0;
      for (int unsigned n = 0; n < QueueDepth; n++) begin
        slot = queue_head_i + slot_t'(n);
        if (!oldest_valid[l] && pending_i[l][slot]) begin
          oldest_valid[l] = 1'b1;
          oldest_slot[l]  = slot;
        end
      end
    end
  end

  // Find pending bits in free slots
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      pending_outside[l] = 1'b0;
      for (int unsigned n = 0; n < QueueDepth; n++) begin
        if (pending_i[l][queue_head_i+slot_t'(n)] && n >= int'(queue_count_i)) begin
          pending_outside[l] = 1'b1;
        end
      end
    end
  end

  // Check that the lane pointers name the oldest pending slot and the pending bits match the shadow
  for (genvar l = 0; l < NumLanes; l++) begin : g_pointer
    `SBP_PROP(LaneValid_A, lane_valid_i[l] == oldest_valid[l])
    `SBP_PROP(LaneSlot_A, !lane_valid_i[l] || lane_slot_i[l] == oldest_slot[l])
  end
  `SBP_PROP(PendingOwed_A, pending_i == owed_q)
  `SBP_PROP(CountRange_A, queue_count_i <= count_t'(QueueDepth))
  `SBP_PROP(CountShadow_A,
            queue_count_i == count_q && queue_head_i == head_q && queue_tail_i == tail_q)
  `SBP_PROP(TailFollowsHead_A, queue_tail_i == queue_head_i + slot_t'(queue_count_i))
  `SBP_PROP(PendingInQueue_A, pending_outside == '0)

endmodule

bind sbp_upd_queue sbp_upd_queue_props #(
    .QueueDepth(QueueDepth)
) u_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enqueue_i    (enqueue_i),
    .need_i       (need_i),
    .done_i       (done_i),
    .lane_slot_i  (lane_slot_q),
    .retire_i     (retire),
    .lane_valid_i (lane_valid_q),
    .pending_i    (pending_q),
    .queue_count_i(count_q),
    .queue_head_i (head_q),
    .queue_tail_i (tail_q)
);

`endif
