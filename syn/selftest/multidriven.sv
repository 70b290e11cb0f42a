// Multiply driven net

module multidriven (
  input  logic a_i,
  input  logic b_i,
  output logic y_o
);

  assign y_o = a_i;
  assign y_o = b_i;

endmodule
