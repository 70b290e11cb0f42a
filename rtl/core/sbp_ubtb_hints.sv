// Window kind hints

`include "sbp_assert.svh"

module sbp_ubtb_hints
  import sbp_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  va_t    read_pc_i,
    output hints_t read_hints_o,
    input  logic   write_i,
    input  va_t    write_pc_i,
    input  hints_t write_hints_i
);

  localparam int unsigned Windows = 1024;
  localparam int unsigned IndexWidth = 10;

  typedef logic [IndexWidth-1:0] index_t;

  hints_t [Windows-1:0] hints_q;
  index_t               read_index;
  index_t               write_index;

  // Index by the low window bits, so code within 32 KiB never aliases
  assign read_index   = read_pc_i[WindowLsb+:IndexWidth];
  assign write_index  = write_pc_i[WindowLsb+:IndexWidth];

  assign read_hints_o = hints_q[read_index];

  // Reset to all ones so that an unknown window reads every table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hints_q <= '1;
    end else if (write_i) begin
      hints_q[write_index] <= write_hints_i;
    end
  end

  // Upper address bits select nothing here
  logic unused_pc;
  assign unused_pc = ^{
    read_pc_i[VaWidth-1:WindowLsb+IndexWidth],
    read_pc_i[WindowLsb-1:0],
    write_pc_i[VaWidth-1:WindowLsb+IndexWidth],
    write_pc_i[WindowLsb-1:0]
  };

  `SBP_ASSERT_KNOWN(WriteKnown_A, write_i)
  `SBP_ASSERT(WriteDataKnown_A, write_i |-> !$isunknown({write_pc_i, write_hints_i}))

endmodule
