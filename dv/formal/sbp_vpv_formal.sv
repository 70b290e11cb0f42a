// Tracker proof harness

module sbp_vpv_formal
  import sbp_pkg::*;
  import sbp_vp_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input cfg_t                                cfg_i,
    input vp_release_t   [VpLoadsPerBlock-1:0] release_i,
    input rename_req_t   [    RenameLanes-1:0] rename_req_i,
    input load_wb_t      [ WritebackPorts-1:0] load_wb_i,
    input logic                                redirect_valid_i,
    input redirect_t                           redirect_i,
    input logic                                retire_valid_i,
    input ftq_idx_t                            retire_idx_i,
    input ftq_idx_t                            ftq_head_i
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

  sbp_vpv #(
      .Depth(Depth)
  ) u_vpv (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .release_i           (release_i),
      .rename_req_i        (rename_req_i),
      .rename_rsp_o        (),
      .load_wb_i           (load_wb_i),
      .vflush_valid_o      (),
      .vflush_o            (),
      .vflush_pending_o    (),
      .vflush_pending_idx_o(),
      .redirect_valid_i    (redirect_valid_i),
      .redirect_i          (redirect_i),
      .retire_valid_i      (retire_valid_i),
      .retire_idx_i        (retire_idx_i),
      .ftq_head_i          (ftq_head_i),
      .verdict_o           (),
      .perf_used_o         (),
      .perf_correct_o      (),
      .perf_flush_o        ()
  );

endmodule
