// Undriven net

module undriven (
  input  logic a_i,
  output logic y_o
);

  logic b;

  assign y_o = a_i & b;

endmodule
