// ASAP7 fakeram model

module sbp_fakeram_model #(
    parameter integer Depth = 256,
    parameter integer Width = 64,
    parameter integer AddrWidth = 8
) (
    input  wire                 clk,
    input  wire                 ce_in,
    input  wire                 we_in,
    input  wire [AddrWidth-1:0] addr_in,
    input  wire [    Width-1:0] wd_in,
    output wire [    Width-1:0] rd_out
);

  reg [Width-1:0] mem[0:Depth-1];
  reg [Width-1:0] rdata;

  // Write the whole row, or read it when not writing
  // The read data holds while the macro is idle or writing, as the RAM
  // wrapper's behavioural model does, because the design was verified
  // against that model.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rdata <= mem[addr_in];
      end
    end
  end

  assign rd_out = rdata;

endmodule
