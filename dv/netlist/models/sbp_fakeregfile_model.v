// ASAP7 fakeregfile model

module sbp_fakeregfile_model #(
    parameter integer Depth = 64,
    parameter integer Width = 64,
    parameter integer AddrWidth = 6
) (
    input  wire                 wclk,
    input  wire                 wen_in,
    input  wire [AddrWidth-1:0] waddr_in,
    input  wire [    Width-1:0] wdata_in,
    input  wire [    Width-1:0] wmask_in,
    input  wire                 rclk,
    input  wire                 ren_in,
    input  wire [AddrWidth-1:0] raddr_in,
    output wire [    Width-1:0] rdata_out
);

  reg [Width-1:0] mem[0:Depth-1];
  reg [Width-1:0] rdata;

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read on the read clock and hold otherwise
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata <= mem[raddr_in];
    end
  end

  assign rdata_out = rdata;

endmodule
