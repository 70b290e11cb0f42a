// ITTAGE idle answer checks

`include "sbp_assert.svh"

module sbp_ittage_ports
  import sbp_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input itt_rsp_t  rsp_i,
    input itt_meta_t meta_i
);

  // Check the zero answer with no provider
  `SBP_ASSERT(NoHitTargetZero_A, !rsp_i.hit |-> rsp_i.target == '0)
  `SBP_ASSERT(NoProviderConfZero_A, meta_i.provider == '0 |-> meta_i.provider_conf == '0)
  `SBP_ASSERT(NoProviderUsefulZero_A, meta_i.provider == '0 |-> !meta_i.provider_useful)

  // Count the cycles the checks saw, so the test can fail when none came
  int unsigned idle_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cycles <= 0;
    end else if (!rsp_i.hit) begin
      idle_cycles <= idle_cycles + 1;
    end
  end

  final begin
    $display("sbp_ittage_ports: %0d cycles without a provider checked", idle_cycles);
    if (idle_cycles == 0) $error("sbp_ittage_ports: no cycle without a provider was checked");
  end

endmodule

bind sbp_ittage sbp_ittage_ports u_ports (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rsp_i (rsp_o),
    .meta_i(meta_o)
);
