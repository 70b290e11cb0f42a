// FTQ proof harness

module sbp_ftq_formal
  import sbp_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input pipe_ctrl_t                     ctrl_i,
    input logic                           alloc_valid_i,
    input ftq_alloc_t                     alloc_i,
    input logic                           s3_valid_i,
    input logic                           s3_override_i,
    input ftq_s3_write_t                  s3_write_i,
    input logic                           fetch_ready_i,
    input logic                           pd_valid_i,
    input pd_redirect_t                   pd_redirect_i,
    input logic                           be_valid_i,
    input be_redirect_t                   be_redirect_i,
    input logic                           ras_redirect_top_valid_i,
    input va_t                            ras_redirect_top_i,
    input commit_lane_t [CommitLanes-1:0] commit_i,
    input logic                           vflush_pending_i,
    input ftq_idx_t                       vflush_pending_idx_i
);

  // Start in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  sbp_ftq #(
      .Depth(Depth)
  ) u_ftq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .ctrl_i                   (ctrl_i),
      .alloc_valid_i            (alloc_valid_i),
      .alloc_i                  (alloc_i),
      .alloc_ready_o            (),
      .tail_o                   (),
      .head_o                   (),
      .s3_valid_i               (s3_valid_i),
      .s3_override_i            (s3_override_i),
      .s3_write_i               (s3_write_i),
      .fetch_valid_o            (),
      .fetch_ready_i            (fetch_ready_i),
      .fetch_block_o            (),
      .fetch_flush_valid_o      (),
      .fetch_flush_idx_o        (),
      .pd_valid_i               (pd_valid_i),
      .pd_redirect_i            (pd_redirect_i),
      .be_valid_i               (be_valid_i),
      .be_redirect_i            (be_redirect_i),
      .ras_redirect_top_valid_i (ras_redirect_top_valid_i),
      .ras_redirect_top_i       (ras_redirect_top_i),
      .commit_i                 (commit_i),
      .vflush_pending_i         (vflush_pending_i),
      .vflush_pending_idx_i     (vflush_pending_idx_i),
      .redirect_valid_o         (),
      .redirect_o               (),
      .retire_valid_o           (),
      .retire_idx_o             (),
      .ras_retire_valid_o       (),
      .ras_retire_o             (),
      .upd_valid_o              (),
      .upd_record_o             (),
      .perf_redirect_backend_o  (),
      .perf_redirect_predecode_o(),
      .perf_redirect_ignored_o  (),
      .perf_mispredict_cond_o   (),
      .perf_mispredict_ind_o    (),
      .perf_mispredict_ret_o    ()
  );

endmodule
