// Single-port SRAM wrapper

`include "sbp_assert.svh"

module sbp_sram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef SBP_ASAP7_MACROS
  // Map onto the shipped fakeram sizes
  // Every write stores the whole row because the fakeram macros have no write
  // mask.
  if (Depth == 256 && Width == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth == 256 && Width == 64) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth == 256 && Width == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth == 256 && Width == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth == 128 && Width == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_unsupported
    $error("sbp_sram_sp: no shipped macro of %0dx%0d", Depth, Width);
  end
`else
  // Behavioural model, whose contents start as the simulator randomizes them
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

  `SBP_ASSERT_KNOWN(CeKnown_A, ce_i, clk_i, 1'b1)
  `SBP_ASSERT(AddrKnown_A, ce_i |-> !$isunknown(addr_i), clk_i, 1'b1)

endmodule
