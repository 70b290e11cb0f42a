// Unintended latch

module latch (
  input  logic a_i,
  input  logic en_i,
  output logic y_o
);

  always_comb begin
    if (en_i) begin
      y_o = a_i;
    end
  end

endmodule
