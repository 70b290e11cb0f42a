// Window kind hints

`include "sbp_assert.svh"

module sbp_ubtb_hints
  import sbp_pkg::*;
#(
    parameter int unsigned Windows = 1024
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  va_t    read_pc_i,
    output hints_t read_hints_o,
    input  logic   write_i,
    input  va_t    write_pc_i,
    input  hints_t write_hints_i
);

  localparam int unsigned IndexWidth = $clog2(Windows);
  localparam int unsigned TagLsb = WindowLsb + IndexWidth;
  localparam int unsigned TagWidth = 4;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [TagWidth-1:0] tag_t;

  hints_t [Windows-1:0] hints_q;
  tag_t   [Windows-1:0] tag_q;
  index_t               read_index;
  index_t               write_index;

  // Index by the low window bits, so code within Windows windows (32 KiB at the
  // default) never aliases
  assign read_index = read_pc_i[WindowLsb+:IndexWidth];
  assign write_index = write_pc_i[WindowLsb+:IndexWidth];

  // Answer all ones for a window whose entry another window wrote, because a
  // straight-line window would otherwise clear has_cond of a hot loop that shares its entry
  assign read_hints_o = tag_q[read_index] == read_pc_i[TagLsb+:TagWidth] ? hints_q[read_index] : '1;

  // Reset to all ones so that an unknown window reads every table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hints_q <= '1;
      tag_q   <= '0;
    end else if (write_i) begin
      hints_q[write_index] <= write_hints_i;
      tag_q[write_index]   <= write_pc_i[TagLsb+:TagWidth];
    end
  end

  // Upper address bits select nothing here
  logic unused_pc;
  assign unused_pc = ^{
    read_pc_i[VaWidth-1:TagLsb+TagWidth],
    read_pc_i[WindowLsb-1:0],
    write_pc_i[VaWidth-1:TagLsb+TagWidth],
    write_pc_i[WindowLsb-1:0]
  };

  // Require a power of two for the index
  if (Windows < 2 || Windows != 2 ** IndexWidth) begin : g_bad_windows
    $error("window hint count must be a power of two");
  end

  `SBP_ASSERT_KNOWN(WriteKnown_A, write_i)
  `SBP_ASSERT(WriteDataKnown_A, write_i |-> !$isunknown({write_pc_i, write_hints_i}))

endmodule
