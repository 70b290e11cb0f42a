// One-read one-write register-file wrapper

`include "sbp_assert.svh"

module sbp_rf_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef SBP_ASAP7_MACROS
  if (Depth == 64 && Width == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ({Width{1'b1}}),
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o)
    );
  end else if (Depth == 128 && Width == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ({Width{1'b1}}),
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o)
    );
  end else begin : g_unsupported
    $error("sbp_rf_1r1w: no shipped register file of %0dx%0d", Depth, Width);
  end
`else
  // Behavioural model with a registered read, which sees a write from the next cycle on
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;
`endif

  `SBP_ASSERT(WaddrKnown_A, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `SBP_ASSERT(RaddrKnown_A, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)

endmodule
