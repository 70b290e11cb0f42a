// ASAP7 fakeram7_128x64 model

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  sbp_fakeram_model #(
      .Depth    (128),
      .Width    (64),
      .AddrWidth(7)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
