// Table bank port

`include "sbp_assert.svh"

module sbp_bank_port #(
    parameter  int unsigned Depth    = 256,
    parameter  int unsigned Width    = 64,
    localparam int unsigned RowWidth = $clog2(Depth)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                sweep_i,
    input  logic                sweep_write_i,
    input  logic [RowWidth-1:0] sweep_row_i,
    input  logic [   Width-1:0] sweep_data_i,
    input  logic                lookup_i,
    input  logic [RowWidth-1:0] lookup_row_i,
    input  logic                req_valid_i,
    input  logic                req_write_i,
    input  logic [RowWidth-1:0] req_row_i,
    input  logic [   Width-1:0] req_wdata_i,
    output logic                gnt_o,
    output logic [   Width-1:0] rdata_o
);

  logic                ce;
  logic                we;
  logic [RowWidth-1:0] addr;
  logic [   Width-1:0] wdata;

  // Grant the update engine only a bank that the sweep and lookup leave free
  assign gnt_o = req_valid_i && !lookup_i && !sweep_i;

  // Select sweep, lookup or update
  always_comb begin
    ce    = sweep_write_i || lookup_i || gnt_o;
    we    = sweep_write_i || (gnt_o && req_write_i);
    addr  = req_row_i;
    wdata = req_wdata_i;
    if (sweep_i) begin
      addr  = sweep_row_i;
      wdata = sweep_data_i;
    end else if (lookup_i) begin
      addr = lookup_row_i;
    end
  end

  sbp_sram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_sram (
      .clk_i  (clk_i),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata_o)
  );

  // The reset only qualifies the checks
  logic unused_reset;
  assign unused_reset = rst_ni;

  `SBP_ASSERT_NEVER(LookupDuringSweep_A, lookup_i && sweep_i)
  `SBP_ASSERT_NEVER(SweepWriteOutsideSweep_A, sweep_write_i && !sweep_i)
  `SBP_ASSERT_NEVER(GrantWithoutRequest_A, gnt_o && !req_valid_i)
  `SBP_ASSERT_NEVER(GrantOnLookup_A, gnt_o && (lookup_i || sweep_i))
  `SBP_ASSERT_KNOWN(RequestKnown_A, req_valid_i)
  `SBP_ASSERT(GrantedRequestKnown_A, gnt_o |-> !$isunknown({req_write_i, req_row_i}))

endmodule
