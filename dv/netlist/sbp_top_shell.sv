// Gate-level top for the harness

module sbp_top
  import sbp_pkg::*;
  import sbp_vp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input va_t  boot_addr_i,

    // Fetch
    output logic         fetch_valid_o,
    input  logic         fetch_ready_i,
    output fetch_block_t fetch_block_o,
    output logic         fetch_flush_valid_o,
    output ftq_idx_t     fetch_flush_idx_o,

    // Predecode correction
    input logic         pd_valid_i,
    input pd_redirect_t pd_redirect_i,

    // Rename
    input  rename_req_t [RenameLanes-1:0] rename_req_i,
    output rename_rsp_t [RenameLanes-1:0] rename_rsp_o,

    // Load writeback validation
    input load_wb_t [WritebackPorts-1:0] load_wb_i,

    // Value flush request
    output logic         vflush_valid_o,
    output value_flush_t vflush_o,

    // Commit
    input commit_lane_t [     CommitLanes-1:0] commit_i,
    input logic         [CommitCountWidth-1:0] commit_count_i,

    // Backend redirect
    input logic         be_valid_i,
    input be_redirect_t be_redirect_i,

    // Configuration
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o
);

  // Expose the update record under its RTL name
  // The harness compares the record between the FTQ and the update engine in
  // lockstep. The netlist keeps the update engine as a module, so its input
  // ports carry the record whatever Yosys named the nets above it.
  logic        upd_valid  /* verilator public_flat_rd */;
  upd_record_t upd_record  /* verilator public_flat_rd */;

  assign upd_valid  = u_gates.u_upd.record_valid_i;
  assign upd_record = u_gates.u_upd.record_i;

  sbp_top_gates u_gates (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boot_addr_i        (boot_addr_i),
      .fetch_valid_o      (fetch_valid_o),
      .fetch_ready_i      (fetch_ready_i),
      .fetch_block_o      (fetch_block_o),
      .fetch_flush_valid_o(fetch_flush_valid_o),
      .fetch_flush_idx_o  (fetch_flush_idx_o),
      .pd_valid_i         (pd_valid_i),
      .pd_redirect_i      (pd_redirect_i),
      .rename_req_i       (rename_req_i),
      .rename_rsp_o       (rename_rsp_o),
      .load_wb_i          (load_wb_i),
      .vflush_valid_o     (vflush_valid_o),
      .vflush_o           (vflush_o),
      .commit_i           (commit_i),
      .commit_count_i     (commit_count_i),
      .be_valid_i         (be_valid_i),
      .be_redirect_i      (be_redirect_i),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o)
  );

endmodule
