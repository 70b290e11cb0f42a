// Combinational loop

module loop (
  input  logic a_i,
  output logic y_o
);

  logic b;
  logic c;

  assign b   = a_i ^ c;
  assign c   = b & a_i;
  assign y_o = c;

endmodule
