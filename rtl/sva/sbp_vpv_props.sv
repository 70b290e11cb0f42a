// Value tracker properties

`include "sbp_props.svh"

`ifdef SBP_PROPS_ON

module sbp_vpv_props
  import sbp_pkg::*;
  import sbp_vp_pkg::*;
#(
    parameter int unsigned Depth = VpTrackerDepth
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input vp_release_t  [VpLoadsPerBlock-1:0]            release_i,
    input logic         [VpLoadsPerBlock-1:0]            insert_i,
    input logic         [VpLoadsPerBlock-1:0][Depth-1:0] insert_slot_i,
    input load_wb_t     [ WritebackPorts-1:0]            load_wb_i,
    input vp_verdict_t  [ WritebackPorts-1:0]            verdict_i,
    input logic                                          redirect_valid_i,
    input ftq_idx_t                                      redirect_idx_i,
    input offset_t                                       redirect_offset_i,
    input logic                                          retire_valid_i,
    input ftq_idx_t                                      retire_idx_i,
    input ftq_idx_t                                      ftq_head_i,
    input logic         [          Depth-1:0]            valid_i,
    input logic                                          vflush_valid_i,
    input value_flush_t                                  vflush_i,
    input logic         [                1:0]            perf_correct_i
);

  typedef logic [FtqIdxWidth+OffsetWidth-1:0] age_key_t;
  typedef logic [$clog2(Depth+1)-1:0] slot_count_t;

  // Scoreboard index, the tag bits below the depth
  typedef logic [$clog2(Depth)-1:0] slot_t;

  function automatic logic slot_held(logic [VpTrackerTagWidth-1:0] slot);
    return 32'(slot) < Depth;
  endfunction

  function automatic age_key_t age_key(ftq_idx_t idx, offset_t offset);
    return {ftq_age(idx, ftq_head_i), offset};
  endfunction

  function automatic logic squashed_by_redirect(ftq_idx_t idx, offset_t offset);
    return redirect_valid_i && (ftq_age(idx, ftq_head_i) > ftq_age(redirect_idx_i, ftq_head_i) ||
                                (idx == redirect_idx_i && offset > redirect_offset_i));
  endfunction

  // Scoreboard of released predictions
  logic     [Depth-1:0] live_q;
  logic     [Depth-1:0] live_d;
  ftq_idx_t [Depth-1:0] load_idx_q;
  offset_t  [Depth-1:0] load_offset_q;
  value_t   [Depth-1:0] load_value_q;

  logic     [Depth-1:0] placed;
  logic     [Depth-1:0] squashed;
  logic     [Depth-1:0] retired;
  logic     [Depth-1:0] written;

  // Classify the end of every live prediction
  always_comb begin
    placed = '0;
    for (int l = 0; l < VpLoadsPerBlock; l++) begin
      if (insert_i[l]) begin
        placed = placed | insert_slot_i[l];
      end
    end

    written = '0;
    for (int p = 0; p < WritebackPorts; p++) begin
      slot_t slot;
      slot = slot_t'(load_wb_i[p].tag);
      if (load_wb_i[p].valid && slot_held(load_wb_i[p].tag) && live_q[slot]) begin
        written[slot] = 1'b1;
      end
    end

    for (int e = 0; e < Depth; e++) begin
      squashed[e] = live_q[e] && squashed_by_redirect(load_idx_q[e], load_offset_q[e]);
      retired[e]  = live_q[e] && retire_valid_i && load_idx_q[e] == retire_idx_i;
    end

    live_d = (live_q & ~squashed & ~retired & ~written) | placed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= live_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Depth; e++) begin
      for (int l = 0; l < VpLoadsPerBlock; l++) begin
        if (insert_i[l] && insert_slot_i[l][e]) begin
          load_idx_q[e]    <= release_i[l].ftq_idx;
          load_offset_q[e] <= release_i[l].offset;
          load_value_q[e]  <= release_i[l].value;
        end
      end
    end
  end

  // Expect a release to be held whenever a slot is free
  slot_count_t                       free_slots;
  logic        [VpLoadsPerBlock-1:0] expect_insert;

  always_comb begin
    slot_count_t taken;
    free_slots = slot_count_t'(Depth - $countones(live_q));
    taken = '0;
    for (int l = 0; l < VpLoadsPerBlock; l++) begin
      expect_insert[l] = release_i[l].valid && free_slots > taken &&
          !squashed_by_redirect(release_i[l].ftq_idx, release_i[l].offset);
      taken = taken + slot_count_t'(expect_insert[l]);
    end
  end

  // Validate writebacks against the scoreboard
  logic         [WritebackPorts-1:0] wb_live;
  logic         [WritebackPorts-1:0] wb_match;
  logic                              mismatch_found;
  age_key_t                          mismatch_key;
  value_flush_t                      mismatch;

  always_comb begin
    mismatch_found = 1'b0;
    mismatch_key = '1;
    mismatch = '0;
    for (int p = 0; p < WritebackPorts; p++) begin
      slot_t tag;
      tag = slot_t'(load_wb_i[p].tag);
      wb_live[p] = load_wb_i[p].valid && slot_held(load_wb_i[p].tag) && live_q[tag];
      wb_match[p] = wb_live[p] && load_value_q[tag] == load_wb_i[p].value;
      if (wb_live[p] && !wb_match[p] && !squashed[tag] && (!mismatch_found || age_key(
              load_idx_q[tag], load_offset_q[tag]
          ) < mismatch_key)) begin
        mismatch_found = 1'b1;
        mismatch_key = age_key(load_idx_q[tag], load_offset_q[tag]);
        mismatch.ftq_idx = load_idx_q[tag];
        mismatch.offset = load_offset_q[tag];
        mismatch.value = load_wb_i[p].value;
      end
    end
  end

  // Carry the outcomes to the next cycle, where a redirect can still squash them
  logic         [WritebackPorts-1:0] match_q;
  ftq_idx_t     [WritebackPorts-1:0] match_idx_q;
  offset_t      [WritebackPorts-1:0] match_offset_q;
  logic                              flush_q;
  value_flush_t                      flush_expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
      flush_q <= 1'b0;
    end else begin
      match_q <= wb_match;
      flush_q <= mismatch_found;
    end
  end

  always_ff @(posedge clk_i) begin
    flush_expect_q <= mismatch;
    for (int p = 0; p < WritebackPorts; p++) begin
      match_idx_q[p]    <= load_idx_q[slot_t'(load_wb_i[p].tag)];
      match_offset_q[p] <= load_offset_q[slot_t'(load_wb_i[p].tag)];
    end
  end

  logic [1:0] expect_correct;
  logic       expect_flush;

  always_comb begin
    expect_correct = '0;
    for (int p = 0; p < WritebackPorts; p++) begin
      if (match_q[p] && !squashed_by_redirect(match_idx_q[p], match_offset_q[p])) begin
        expect_correct = expect_correct + 2'd1;
      end
    end
    expect_flush = flush_q && !squashed_by_redirect(flush_expect_q.ftq_idx, flush_expect_q.offset);
  end

  // Check every prediction ends once and every request names the oldest mismatch
  for (genvar l = 0; l < VpLoadsPerBlock; l++) begin : g_release
    `SBP_PROP(TrackerInsertWhenFree_A, insert_i[l] == expect_insert[l])
    `SBP_PROP(TrackerInsertOneSlot_A, !insert_i[l] || $countones(insert_slot_i[l]) == 1)
  end
  `SBP_PROP(TrackerLanesApart_A,
            !(insert_i[0] && insert_i[1]) || (insert_slot_i[0] & insert_slot_i[1]) == '0)
  `SBP_PROP(TrackerNoOverwrite_A, (placed & live_q) == '0)
  `SBP_PROP(TrackerHoldsLive_A, valid_i == live_q)

  for (genvar p = 0; p < WritebackPorts; p++) begin : g_writeback
    `SBP_PROP(TrackerVerdictOnce_A, verdict_i[p].valid == wb_live[p])
    `SBP_PROP(TrackerVerdictValue_A, !wb_live[p] || verdict_i[p].correct == wb_match[p])
  end
  `SBP_PROP(TrackerCorrectCount_A, perf_correct_i == expect_correct)
  `SBP_PROP(TrackerFlushRaised_A, vflush_valid_i == expect_flush)
  `SBP_PROP(TrackerFlushOldest_A, !vflush_valid_i || vflush_i == flush_expect_q)

  // Rules of the core and the value predictor
  for (genvar p = 0; p < WritebackPorts; p++) begin : g_writeback_rule
    `SBP_RULE(RuleWritebackTagHeld_A, !load_wb_i[p].valid || slot_held(load_wb_i[p].tag))
    `SBP_RULE(RuleNoWritebackAfterSquash_A, !wb_live[p] || !squashed[slot_t'(load_wb_i[p].tag)])
    for (genvar q = p + 1; q < WritebackPorts; q++) begin : g_pair
      `SBP_RULE(RuleWritebackTagsDiffer_A,
                !(load_wb_i[p].valid && load_wb_i[q].valid && load_wb_i[p].tag == load_wb_i[q].tag))
    end
  end

  logic [VpLoadsPerBlock-1:0] release_known;

  always_comb begin
    for (int l = 0; l < VpLoadsPerBlock; l++) begin
      release_known[l] = 1'b0;
      for (int e = 0; e < Depth; e++) begin
        if (live_q[e] && load_idx_q[e] == release_i[l].ftq_idx &&
            load_offset_q[e] == release_i[l].offset) begin
          release_known[l] = 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < VpLoadsPerBlock; l++) begin : g_release_rule
    `SBP_RULE(RuleReleaseOnce_A, !release_i[l].valid || !release_known[l])
  end
  `SBP_RULE(
      RuleReleaseLanesDiffer_A,
      !(release_i[0].valid && release_i[1].valid && release_i[0].ftq_idx == release_i[1].ftq_idx && release_i[0].offset == release_i[1].offset))

endmodule

bind sbp_vpv sbp_vpv_props #(
    .Depth(Depth)
) u_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .release_i        (release_i),
    .insert_i         (insert),
    .insert_slot_i    (insert_onehot),
    .load_wb_i        (load_wb_i),
    .verdict_i        (verdict_o),
    .redirect_valid_i (redirect_valid_i),
    .redirect_idx_i   (redirect_i.ftq_idx),
    .redirect_offset_i(redirect_i.offset),
    .retire_valid_i   (retire_valid_i),
    .retire_idx_i     (retire_idx_i),
    .ftq_head_i       (ftq_head_i),
    .valid_i          (valid_q),
    .vflush_valid_i   (vflush_valid_o),
    .vflush_i         (vflush_o),
    .perf_correct_i   (perf_correct_o)
);

`endif
