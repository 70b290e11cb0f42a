// Clean design with a clock gate

module clean (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic en_i,
  input  logic d_i,
  output logic q_o
);

  logic gated_clk;

  sbp_clock_gate u_clock_gate (
    .clk_i    (clk_i),
    .en_i     (en_i),
    .test_en_i(1'b0),
    .clk_o    (gated_clk)
  );

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      q_o <= 1'b0;
    end else begin
      q_o <= d_i;
    end
  end

endmodule
