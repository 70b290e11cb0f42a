// FTQ age function probe

module sbp_ftq_age_probe
  import sbp_pkg::*;
(
    input  ftq_idx_t idx_i,
    input  ftq_idx_t head_i,
    output ftq_idx_t age_o
);

  assign age_o = ftq_age(idx_i, head_i);

endmodule
