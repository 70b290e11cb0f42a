// Bank port proof harness

module sbp_bank_port_formal #(
    parameter  int unsigned Depth    = 4,
    parameter  int unsigned Width    = 4,
    localparam int unsigned RowWidth = $clog2(Depth)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                sweep_i,
    input logic                sweep_write_i,
    input logic [RowWidth-1:0] sweep_row_i,
    input logic [   Width-1:0] sweep_data_i,
    input logic                lookup_i,
    input logic [RowWidth-1:0] lookup_row_i,
    input logic                req_valid_i,
    input logic                req_write_i,
    input logic [RowWidth-1:0] req_row_i,
    input logic [   Width-1:0] req_wdata_i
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

  sbp_bank_port #(
      .Depth(Depth),
      .Width(Width)
  ) u_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sweep_i      (sweep_i),
      .sweep_write_i(sweep_write_i),
      .sweep_row_i  (sweep_row_i),
      .sweep_data_i (sweep_data_i),
      .lookup_i     (lookup_i),
      .lookup_row_i (lookup_row_i),
      .req_valid_i  (req_valid_i),
      .req_write_i  (req_write_i),
      .req_row_i    (req_row_i),
      .req_wdata_i  (req_wdata_i),
      .gnt_o        (),
      .rdata_o      ()
  );

endmodule
