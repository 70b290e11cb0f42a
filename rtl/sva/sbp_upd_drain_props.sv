// Update queue drain property

`include "sbp_props.svh"

`ifdef SBP_PROPS_ON

module sbp_upd_drain_props
  import sbp_pkg::*;
  import sbp_upd_pkg::*;
#(
    parameter int unsigned QueueDepth = UpdQueueDepth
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
    input logic                                           occupied_i
);

  // Drain bound of the update engine chapter
  localparam int unsigned DrainBound = 13 * QueueDepth + 2;
  localparam int unsigned QuietWidth = $clog2(DrainBound + 1);

  typedef logic [QuietWidth-1:0] quiet_t;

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

endmodule

bind sbp_upd sbp_upd_drain_props #(
    .QueueDepth(QueueDepth)
) u_drain_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .record_valid_i(record_valid_i),
    .sweep_busy_i  (sweep_busy_i),
    .btb_req_i     (btb_bank_req_o),
    .btb_gnt_i     (btb_bank_gnt_i),
    .tgt_req_i     (tgt_bank_req_o),
    .tgt_gnt_i     (tgt_bank_gnt_i),
    .bim_req_i     (bim_bank_req_o),
    .bim_gnt_i     (bim_bank_gnt_i),
    .tage_req_i    (tage_bank_req_o),
    .tage_gnt_i    (tage_bank_gnt_i),
    .itt_req_i     (itt_bank_req_o),
    .itt_gnt_i     (itt_bank_gnt_i),
    .occupied_i    (occupied)
);

`endif
