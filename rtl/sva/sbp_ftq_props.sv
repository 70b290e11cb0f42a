// FTQ properties

`include "sbp_props.svh"

`ifdef SBP_PROPS_ON

module sbp_ftq_props
  import sbp_pkg::*;
#(
    parameter int unsigned Depth = FtqDepth
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           alloc_i,
    input ftq_idx_t                       tail_i,
    input logic                           cut_i,
    input ftq_idx_t                       redirect_idx_i,
    input logic                           retire_i,
    input ftq_idx_t                       retire_idx_i,
    input logic         [      Depth-1:0] valid_i,
    input logic                           redirect_i,
    input logic                           s3_valid_i,
    input logic                           s3_override_i,
    input ftq_idx_t                       s3_idx_i,
    input commit_lane_t [CommitLanes-1:0] commit_i,
    input logic                           be_valid_i,
    input ftq_idx_t                       be_idx_i,
    input logic                           pd_valid_i,
    input ftq_idx_t                       pd_idx_i,
    input logic                           vflush_pending_i,
    input ftq_idx_t                       vflush_pending_idx_i
);

  typedef logic [FtqIdxWidth:0] count_t;

  function automatic logic index_held(ftq_idx_t idx);
    return 32'(idx) < Depth;
  endfunction

  // Step and age an index around the ring of this depth
  function automatic ftq_idx_t ring_next(ftq_idx_t idx);
    return (32'(idx) == Depth - 1) ? '0 : idx + 1'b1;
  endfunction

  function automatic count_t ring_age(ftq_idx_t idx, ftq_idx_t head);
    count_t diff;
    diff = {1'b0, idx} - {1'b0, head};
    if (idx < head) begin
      diff = diff + count_t'(Depth);
    end
    return diff;
  endfunction

  // Scoreboard of allocated entries, oldest at the head
  logic     [Depth-1:0] live_q;
  logic     [Depth-1:0] live_d;
  ftq_idx_t             head_q;
  count_t               live_count;
  ftq_idx_t             append_idx;
  logic     [Depth-1:0] squashed;
  ftq_idx_t             cut_idx;

  // Cut after the redirected entry, or else after the overriding one
  assign cut_idx = redirect_i ? redirect_idx_i : s3_idx_i;

  // Find the slot after the youngest entry and the entries younger than the cut
  always_comb begin
    count_t append_age;
    live_count = count_t'($countones(live_q));
    append_age = count_t'(head_q) + live_count;
    if (append_age >= count_t'(Depth)) begin
      append_age = append_age - count_t'(Depth);
    end
    append_idx = ftq_idx_t'(append_age);

    squashed   = '0;
    if (cut_i) begin
      for (int e = 0; e < Depth; e++) begin
        squashed[e] = live_q[e] && ring_age(ftq_idx_t'(e), head_q) > ring_age(cut_idx, head_q);
      end
    end
  end

  // Squash, retire, then allocate
  always_comb begin
    live_d = live_q & ~squashed;
    if (retire_i && index_held(retire_idx_i)) begin
      live_d[retire_idx_i] = 1'b0;
    end
    if (alloc_i && index_held(tail_i)) begin
      live_d[tail_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      head_q <= '0;
    end else begin
      live_q <= live_d;
      if (retire_i) begin
        head_q <= ring_next(head_q);
      end
    end
  end

  // Check that entries append, retire oldest first, and leave once
  `SBP_PROP(FtqAllocAppends_A, !alloc_i || (tail_i == append_idx && live_count < count_t'(Depth)))
  `SBP_PROP(FtqRetireOldest_A, !retire_i || (live_q[head_q] && retire_idx_i == head_q))
  `SBP_PROP(FtqRetireNotSquashed_A, !retire_i || !squashed[head_q])
  `SBP_PROP(FtqCutLive_A, !cut_i || (index_held(cut_idx) && live_q[cut_idx]))
  `SBP_PROP(FtqHoldsLive_A, valid_i == live_q)

  // Rules of the pipeline and the core
  `SBP_RULE(RuleOverrideWithWrite_A, !s3_override_i || s3_valid_i)
  `SBP_RULE(RuleS3EntryLive_A, !s3_valid_i || redirect_i || (index_held(s3_idx_i
            ) && live_q[s3_idx_i]))
  `SBP_RULE(RuleBackendIndex_A, !be_valid_i || index_held(be_idx_i))
  `SBP_RULE(RulePredecodeIndex_A, !pd_valid_i || index_held(pd_idx_i))
  `SBP_RULE(RulePendingIndex_A, !vflush_pending_i || index_held(vflush_pending_idx_i))
  for (genvar l = 0; l < CommitLanes; l++) begin : g_commit_rule
    `SBP_RULE(RuleCommitInFlight_A, !commit_i[l].valid || (index_held(commit_i[l].ftq_idx
              ) && live_q[commit_i[l].ftq_idx]))
  end

endmodule

bind sbp_ftq sbp_ftq_props #(
    .Depth(Depth)
) u_props (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .alloc_i             (alloc),
    .tail_i              (tail_q),
    .cut_i               (cut),
    .redirect_idx_i      (redirect_idx),
    .retire_i            (retire),
    .retire_idx_i        (retire_idx_o),
    .valid_i             (valid_q),
    .redirect_i          (redirect),
    .s3_valid_i          (s3_valid_i),
    .s3_override_i       (s3_override_i),
    .s3_idx_i            (s3_idx),
    .commit_i            (commit_i),
    .be_valid_i          (be_valid_i),
    .be_idx_i            (be_redirect_i.ftq_idx),
    .pd_valid_i          (pd_valid_i),
    .pd_idx_i            (pd_redirect_i.ftq_idx),
    .vflush_pending_i    (vflush_pending_i),
    .vflush_pending_idx_i(vflush_pending_idx_i)
);

`endif
