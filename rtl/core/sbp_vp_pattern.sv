// Value pattern table

`include "sbp_assert.svh"

module sbp_vp_pattern
  import sbp_pkg::*;
  import sbp_vp_pkg::*;
#(
    // Table entries. A layout copy may hold fewer, a power of two, and then takes the low bits of
    // an index.
    parameter  int unsigned Entries  = VpPatternEntries,
    localparam int unsigned IdxWidth = $clog2(Entries)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  vp_pt_idx_t   [VpPatternReadPorts-1:0] lookup_idx_i,
    output vp_pt_entry_t [VpPatternReadPorts-1:0] lookup_entry_o,
    input  vp_pt_idx_t   [        VpLandings-1:0] land_idx_i,
    output vp_pt_entry_t [        VpLandings-1:0] land_entry_o,
    input  logic         [        VpLandings-1:0] write_i,
    input  vp_pt_idx_t   [        VpLandings-1:0] write_idx_i,
    input  vp_pt_entry_t [        VpLandings-1:0] write_entry_i
);

  if (Entries < 2 || Entries > VpPatternEntries || Entries != 2 ** IdxWidth) begin : g_entry_check
    $error(
        "sbp_vp_pattern: %0d entries are not a power of two up to %0d", Entries, VpPatternEntries
    );
  end

  vp_pt_entry_t [Entries-1:0] table_q;
  vp_pt_entry_t [Entries-1:0] table_d;

  // verilator lint_off UNUSEDSIGNAL
  // A copy with fewer entries uses only the low bits of an index.
  function automatic logic [IdxWidth-1:0] entry_of(vp_pt_idx_t idx);
    return idx[IdxWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The later landing already includes the earlier one when both name one entry
  always_comb begin
    table_d = table_q;
    for (int l = 0; l < VpLandings; l++) begin
      if (write_i[l]) begin
        table_d[entry_of(write_idx_i[l])] = write_entry_i[l];
      end
    end
    if (clear_i) begin
      table_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
    end else begin
      table_q <= table_d;
    end
  end

  always_comb begin
    for (int r = 0; r < VpPatternReadPorts; r++) begin
      lookup_entry_o[r] = table_q[entry_of(lookup_idx_i[r])];
    end
    for (int l = 0; l < VpLandings; l++) begin
      land_entry_o[l] = table_q[entry_of(land_idx_i[l])];
    end
  end

  // At most one saturated counter per entry, checked where entries are written
  for (genvar l = 0; l < VpLandings; l++) begin : g_write_check
    `SBP_ASSERT(
        OneNamed_A, !write_i[l] || $countones(
        {&write_entry_i[l][3], &write_entry_i[l][2], &write_entry_i[l][1], &write_entry_i[l][0]}
        ) <= 1)
  end
  `SBP_ASSERT(TableFitsFlopLimit_A, $bits(table_q) <= 4096)

endmodule
