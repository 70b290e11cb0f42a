// Bank port properties

`include "sbp_props.svh"

`ifdef SBP_PROPS_ON

module sbp_bank_port_props #(
    parameter int unsigned RowWidth = 8
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                sweep_i,
    input logic                sweep_write_i,
    input logic                lookup_i,
    input logic [RowWidth-1:0] lookup_row_i,
    input logic                req_valid_i,
    input logic                req_write_i,
    input logic [RowWidth-1:0] req_row_i,
    input logic                gnt_i,
    input logic                ce_i,
    input logic                we_i,
    input logic [RowWidth-1:0] addr_i
);

  // Check that a lookup owns its bank and a grant reaches the macro
  `SBP_PROP(BankLookupAlone_A, !(lookup_i && gnt_i))
  `SBP_PROP(BankLookupRead_A, !lookup_i || (ce_i && !we_i && addr_i == lookup_row_i))
  `SBP_PROP(BankGrantAccess_A,
            !gnt_i || (req_valid_i && ce_i && we_i == req_write_i && addr_i == req_row_i))
  `SBP_PROP(BankGrantWhenFree_A, gnt_i == (req_valid_i && !lookup_i && !sweep_i))

  // Rules of the table that owns the bank
  `SBP_RULE(RuleLookupOutsideSweep_A, !(lookup_i && sweep_i))
  `SBP_RULE(RuleSweepWriteInSweep_A, !(sweep_write_i && !sweep_i))

endmodule

bind sbp_bank_port sbp_bank_port_props #(
    .RowWidth(RowWidth)
) u_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sweep_i      (sweep_i),
    .sweep_write_i(sweep_write_i),
    .lookup_i     (lookup_i),
    .lookup_row_i (lookup_row_i),
    .req_valid_i  (req_valid_i),
    .req_write_i  (req_write_i),
    .req_row_i    (req_row_i),
    .gnt_i        (gnt_o),
    .ce_i         (ce),
    .we_i         (we),
    .addr_i       (addr)
);

`endif
