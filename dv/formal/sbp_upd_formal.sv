// Update engine proof harness

module sbp_upd_formal
  import sbp_pkg::*;
  import sbp_upd_pkg::*;
#(
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned BufferRows = UpdWbbEntries
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input cfg_t                                           cfg_i,
    input logic                                           record_valid_i,
    input upd_record_t                                    record_i,
    input sweep_busy_t                                    sweep_busy_i,
    input logic           [  BtbBanks-1:0]                btb_bank_gnt_i,
    input btb_bank_rsp_t  [  BtbBanks-1:0]                btb_bank_rdata_i,
    input logic           [  TgtBanks-1:0]                tgt_bank_gnt_i,
    input tgt_entry_t     [  TgtBanks-1:0]                tgt_bank_rdata_i,
    input logic           [  BimBanks-1:0]                bim_bank_gnt_i,
    input bim_bank_rsp_t  [  BimBanks-1:0]                bim_bank_rdata_i,
    input logic           [TageTables-1:0][TageBanks-1:0] tage_bank_gnt_i,
    input tage_bank_rsp_t [TageTables-1:0][TageBanks-1:0] tage_bank_rdata_i,
    input logic           [ IttTables-1:0]                itt_bank_gnt_i,
    input itt_bank_rsp_t  [ IttTables-1:0]                itt_bank_rdata_i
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

  sbp_upd #(
      .QueueDepth(QueueDepth),
      .BufferRows(BufferRows)
  ) u_upd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .record_valid_i   (record_valid_i),
      .record_i         (record_i),
      .sweep_busy_i     (sweep_busy_i),
      .btb_bank_req_o   (),
      .btb_bank_gnt_i   (btb_bank_gnt_i),
      .btb_bank_rdata_i (btb_bank_rdata_i),
      .tgt_bank_req_o   (),
      .tgt_bank_gnt_i   (tgt_bank_gnt_i),
      .tgt_bank_rdata_i (tgt_bank_rdata_i),
      .bim_bank_req_o   (),
      .bim_bank_gnt_i   (bim_bank_gnt_i),
      .bim_bank_rdata_i (bim_bank_rdata_i),
      .tage_bank_req_o  (),
      .tage_bank_gnt_i  (tage_bank_gnt_i),
      .tage_bank_rdata_i(tage_bank_rdata_i),
      .itt_bank_req_o   (),
      .itt_bank_gnt_i   (itt_bank_gnt_i),
      .itt_bank_rdata_i (itt_bank_rdata_i),
      .fwd_o            (),
      .tage_install_o   (),
      .busy_o           (),
      .perf_drop_o      (),
      .perf_discard_o   (),
      .perf_sram_rd_o   ()
  );

endmodule
