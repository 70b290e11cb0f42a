// Value pattern table

`include "sbp_assert.svh"

module sbp_vp_pattern
  import sbp_pkg::*;
  import sbp_vp_pkg::*;
(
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

  vp_pt_entry_t [VpPatternEntries-1:0] table_q;
  vp_pt_entry_t [VpPatternEntries-1:0] table_d;

  // The later landing already includes the earlier one when both name one entry
  always_comb begin
    table_d = table_q;
    for (int l = 0; l < VpLandings; l++) begin
      if (write_i[l]) begin
        table_d[write_idx_i[l]] = write_entry_i[l];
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
      lookup_entry_o[r] = table_q[lookup_idx_i[r]];
    end
    for (int l = 0; l < VpLandings; l++) begin
      land_entry_o[l] = table_q[land_idx_i[l]];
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
