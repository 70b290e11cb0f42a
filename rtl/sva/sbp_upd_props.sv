// Update engine acceptance properties

`include "sbp_props.svh"

`ifdef SBP_PROPS_ON

module sbp_upd_props
  import sbp_pkg::*;
  import sbp_upd_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                record_valid_i,
    input logic [NumLanes-1:0] need_i,
    input logic                enqueue_i,
    input logic                drop_i
);

  logic work;

  assign work = record_valid_i && (need_i != '0);

  // Check that a record with work is either queued or counted as dropped
  `SBP_PROP(UpdAcceptOrDrop_A, !work || (enqueue_i != drop_i))
  `SBP_PROP(UpdEnqueueHasWork_A, !enqueue_i || work)
  `SBP_PROP(UpdDropHasWork_A, !drop_i || work)

endmodule

bind sbp_upd sbp_upd_props u_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .record_valid_i(record_valid_i),
    .need_i        (lane_need),
    .enqueue_i     (enqueue),
    .drop_i        (perf_drop_o)
);

`endif
