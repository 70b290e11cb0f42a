// Value validation tracker

`include "sbp_assert.svh"

module sbp_vpv
  import sbp_pkg::*;
  import sbp_vp_pkg::*;
#(
    parameter int unsigned Depth = VpTrackerDepth
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The tracker drains released predictions whatever the enables say.
    input  cfg_t                               cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  vp_release_t  [VpLoadsPerBlock-1:0] release_i,
    input  rename_req_t  [    RenameLanes-1:0] rename_req_i,
    output rename_rsp_t  [    RenameLanes-1:0] rename_rsp_o,
    input  load_wb_t     [ WritebackPorts-1:0] load_wb_i,
    output logic                               vflush_valid_o,
    output value_flush_t                       vflush_o,
    output logic                               vflush_pending_o,
    output ftq_idx_t                           vflush_pending_idx_o,
    input  logic                               redirect_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the redirect point is used.
    input  redirect_t                          redirect_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               retire_valid_i,
    input  ftq_idx_t                           retire_idx_i,
    input  ftq_idx_t                           ftq_head_i,
    output vp_verdict_t  [ WritebackPorts-1:0] verdict_o,
    output logic         [                1:0] perf_used_o,
    output logic         [                1:0] perf_correct_o,
    output logic                               perf_flush_o
);

  localparam int unsigned SlotWidth = $clog2(Depth);

  typedef logic [SlotWidth-1:0] slot_t;

  // Tags and values are kept in separate arrays
  typedef struct packed {
    ftq_idx_t     ftq_idx;
    offset_t      offset;
    vp_entry_id_t entry;
  } track_tag_t;

  logic       [Depth-1:0] valid_q;
  logic       [Depth-1:0] valid_d;
  track_tag_t [Depth-1:0] tag_q;
  value_t     [Depth-1:0] value_q;

  // Age of a load against a redirect point
  ftq_idx_t               redirect_age;

  function automatic logic younger_than_redirect(ftq_idx_t idx, offset_t offset);
    ftq_idx_t age;
    age = ftq_age(idx, ftq_head_i);
    return age > redirect_age || (idx == redirect_i.ftq_idx && offset > redirect_i.offset);
  endfunction

  assign redirect_age = ftq_age(redirect_i.ftq_idx, ftq_head_i);

  logic [Depth-1:0] squash;
  logic [Depth-1:0] retiring;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      squash[e]   = redirect_valid_i && younger_than_redirect(tag_q[e].ftq_idx, tag_q[e].offset);
      retiring[e] = retire_valid_i && tag_q[e].ftq_idx == retire_idx_i;
    end
  end

  // Insert released predictions into the lowest free slots
  typedef struct packed {
    logic             found;
    logic [Depth-1:0] onehot;
  } pick_t;

  function automatic pick_t lowest_free(logic [Depth-1:0] free);
    pick_t pick;
    pick = '0;
    for (int e = 0; e < Depth; e++) begin
      if (!pick.found && free[e]) begin
        pick.found     = 1'b1;
        pick.onehot[e] = 1'b1;
      end
    end
    return pick;
  endfunction

  if (VpLoadsPerBlock != 2) begin : g_lanes_check
    $error("sbp_vpv inserts exactly two releases a cycle");
  end

  pick_t                                  first_free;
  pick_t                                  second_free;
  logic  [VpLoadsPerBlock-1:0]            release_kept;
  logic  [VpLoadsPerBlock-1:0]            insert;
  logic  [VpLoadsPerBlock-1:0][Depth-1:0] insert_onehot;

  // Find both free slots from the flops alone
  assign first_free  = lowest_free(~valid_q);
  assign second_free = lowest_free(~valid_q & ~first_free.onehot);

  // Apply the redirect last, as a select between the two slots, because it arrives late in the
  // cycle and a slot search behind it would not fit
  always_comb begin
    for (int l = 0; l < VpLoadsPerBlock; l++) begin
      release_kept[l] = release_i[l].valid &&
          !(redirect_valid_i && younger_than_redirect(release_i[l].ftq_idx, release_i[l].offset));
    end
    insert[0] = release_kept[0] && first_free.found;
    insert_onehot[0] = first_free.onehot;
    insert[1] = release_kept[1] && (insert[0] ? second_free.found : first_free.found);
    insert_onehot[1] = insert[0] ? second_free.onehot : first_free.onehot;
  end

  // Validate writebacks
  slot_t [WritebackPorts-1:0] wb_slot;
  logic  [WritebackPorts-1:0] wb_live;
  logic  [WritebackPorts-1:0] wb_match;
  logic  [WritebackPorts-1:0] wb_flush;
  logic                       request;
  logic  [WritebackPorts-1:0] request_port;

  function automatic logic [FtqIdxWidth+OffsetWidth-1:0] age_key(ftq_idx_t idx, offset_t offset);
    return {ftq_age(idx, ftq_head_i), offset};
  endfunction

  always_comb begin
    for (int p = 0; p < WritebackPorts; p++) begin
      wb_slot[p] = slot_t'(load_wb_i[p].tag);
      wb_live[p] = load_wb_i[p].valid && valid_q[wb_slot[p]];
      wb_match[p] = wb_live[p] && value_q[wb_slot[p]] == load_wb_i[p].value;
      wb_flush[p] = wb_live[p] && !wb_match[p] && !squash[wb_slot[p]];
      verdict_o[p].valid = wb_live[p];
      verdict_o[p].correct = wb_match[p];
      verdict_o[p].entry = tag_q[wb_slot[p]].entry;
      verdict_o[p].offset = tag_q[wb_slot[p]].offset;
    end
  end

  // Raise a request for the oldest mismatch of the cycle
  logic     pending_q;
  logic     pending_d;
  ftq_idx_t pending_idx_q;
  ftq_idx_t pending_idx_d;
  offset_t  pending_off_q;
  offset_t  pending_off_d;
  logic     pending_kept;
  logic     pending_fresh_q;
  logic     pending_fresh_d;

  always_comb begin
    logic [FtqIdxWidth+OffsetWidth-1:0] best_key;
    logic                               found;
    request_port = '0;
    found = 1'b0;
    best_key = '1;
    for (int p = 0; p < WritebackPorts; p++) begin
      logic [FtqIdxWidth+OffsetWidth-1:0] key;
      key = age_key(tag_q[wb_slot[p]].ftq_idx, tag_q[wb_slot[p]].offset);
      if (wb_flush[p] && (!found || key < best_key)) begin
        found = 1'b1;
        best_key = key;
        request_port = '0;
        request_port[p] = 1'b1;
      end
    end

    // In the request's own cycle the redirect was presented with the writeback,
    // so only a redirect that squashes the load ends the hold. A redirect at the
    // load itself is not its replay.
    if (pending_fresh_q) begin
      pending_kept = pending_q &&
          !(redirect_valid_i && younger_than_redirect(pending_idx_q, pending_off_q));
    end else begin
      pending_kept = pending_q &&
          !(redirect_valid_i &&
            (redirect_age < ftq_age(pending_idx_q, ftq_head_i) ||
             (redirect_i.ftq_idx == pending_idx_q && redirect_i.offset <= pending_off_q)));
    end
    request = found;

    // Hold the oldest requested entry from retiring
    pending_d = pending_kept;
    pending_fresh_d = 1'b0;
    pending_idx_d = pending_idx_q;
    pending_off_d = pending_off_q;
    if (request && (!pending_kept || best_key < age_key(pending_idx_q, pending_off_q))) begin
      pending_d = 1'b1;
      pending_fresh_d = 1'b1;
      for (int p = 0; p < WritebackPorts; p++) begin
        if (request_port[p]) begin
          pending_idx_d = tag_q[wb_slot[p]].ftq_idx;
          pending_off_d = tag_q[wb_slot[p]].offset;
        end
      end
    end
  end

  value_flush_t flush_d;
  value_flush_t flush_q;
  logic         request_q;

  always_comb begin
    flush_d = '0;
    for (int p = 0; p < WritebackPorts; p++) begin
      if (request_port[p]) begin
        flush_d.ftq_idx = tag_q[wb_slot[p]].ftq_idx;
        flush_d.offset  = tag_q[wb_slot[p]].offset;
        flush_d.value   = load_wb_i[p].value;
      end
    end
  end

  // Free validated, squashed and retired entries, then insert
  always_comb begin
    valid_d = valid_q & ~squash & ~retiring;
    for (int p = 0; p < WritebackPorts; p++) begin
      if (wb_live[p]) begin
        valid_d[wb_slot[p]] = 1'b0;
      end
    end
    for (int l = 0; l < VpLoadsPerBlock; l++) begin
      if (insert[l]) begin
        valid_d = valid_d | insert_onehot[l];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Depth; e++) begin
      for (int l = 0; l < VpLoadsPerBlock; l++) begin
        if (insert[l] && insert_onehot[l][e]) begin
          tag_q[e].ftq_idx <= release_i[l].ftq_idx;
          tag_q[e].offset <= release_i[l].offset;
          tag_q[e].entry <= release_i[l].entry;
          value_q[e] <= release_i[l].value;
        end
      end
    end
  end

  // Count matches in the next cycle, without those the port redirect of their cycle squashed
  logic    [WritebackPorts-1:0] match_q;
  track_tag_t [WritebackPorts-1:0] match_tag_q;
  logic    [WritebackPorts-1:0] match_kept;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < WritebackPorts; p++) begin
      match_tag_q[p] <= tag_q[wb_slot[p]];
    end
  end

  always_comb begin
    for (int p = 0; p < WritebackPorts; p++) begin
      match_kept[p] = match_q[p] && !(
          redirect_valid_i && younger_than_redirect(match_tag_q[p].ftq_idx, match_tag_q[p].offset));
    end
  end

  assign perf_correct_o = 2'($countones(match_kept));

  // Answer rename in the next cycle
  logic  [RenameLanes-1:0] rsp_hit_q;
  slot_t [RenameLanes-1:0] rsp_slot_q;
  logic  [RenameLanes-1:0] rsp_hit_d;
  slot_t [RenameLanes-1:0] rsp_slot_d;

  always_comb begin
    for (int r = 0; r < RenameLanes; r++) begin
      rsp_hit_d[r]  = 1'b0;
      rsp_slot_d[r] = '0;
      for (int e = 0; e < Depth; e++) begin
        if (rename_req_i[r].valid && valid_q[e] && !squash[e] && !retiring[e] &&
            tag_q[e].ftq_idx == rename_req_i[r].ftq_idx &&
            tag_q[e].offset == rename_req_i[r].offset) begin
          rsp_hit_d[r]  = 1'b1;
          rsp_slot_d[r] = slot_t'(e);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pending_q <= 1'b0;
      pending_fresh_q <= 1'b0;
      pending_idx_q <= '0;
      pending_off_q <= '0;
      request_q <= 1'b0;
      flush_q <= '0;
      rsp_hit_q <= '0;
      rsp_slot_q <= '0;
      match_q <= '0;
    end else begin
      valid_q <= valid_d;
      pending_q <= pending_d;
      pending_fresh_q <= pending_fresh_d;
      pending_idx_q <= pending_idx_d;
      pending_off_q <= pending_off_d;
      request_q <= request;
      flush_q <= flush_d;
      rsp_hit_q <= rsp_hit_d;
      rsp_slot_q <= rsp_slot_d;
      match_q <= wb_match;
    end
  end

  always_comb begin
    for (int r = 0; r < RenameLanes; r++) begin
      rename_rsp_o[r].hit   = rsp_hit_q[r];
      rename_rsp_o[r].value = value_q[rsp_slot_q[r]];
      rename_rsp_o[r].tag   = VpTrackerTagWidth'(rsp_slot_q[r]);
    end
  end

  // A redirect that arrives with the request squashes it, because the core sent that redirect
  // in the same cycle as the writeback
  assign vflush_valid_o = request_q && !(redirect_valid_i && younger_than_redirect(
      flush_q.ftq_idx, flush_q.offset
  ));
  assign vflush_o = flush_q;
  assign vflush_pending_o = pending_q;
  assign vflush_pending_idx_o = pending_idx_q;
  assign perf_used_o = 2'($countones(rsp_hit_q));
  assign perf_flush_o = vflush_valid_o;

  // Take tracker tags below the depth alone, which the core never exceeds
  if (SlotWidth < VpTrackerTagWidth) begin : g_high_tag
    logic [WritebackPorts-1:0][VpTrackerTagWidth-SlotWidth-1:0] unused_high_tag;
    for (genvar p = 0; p < WritebackPorts; p++) begin : g_port
      assign unused_high_tag[p] = load_wb_i[p].tag[VpTrackerTagWidth-1:SlotWidth];
    end
  end

  // Require a power of two that the tracker tag can name
  if (Depth < 2 || Depth > 2 ** VpTrackerTagWidth || Depth != 2 ** SlotWidth) begin : g_bad_depth
    $error("tracker depth must be a power of two from 2 to %0d", 2 ** VpTrackerTagWidth);
  end

  // One entry per released load
  for (genvar l = 0; l < VpLoadsPerBlock; l++) begin : g_release_check
    for (genvar e = 0; e < Depth; e++) begin : g_entry
      `SBP_ASSERT_NEVER(ReleaseTwice_A,
                        release_i[l].valid && valid_q[e] &&
                        tag_q[e].ftq_idx == release_i[l].ftq_idx &&
                        tag_q[e].offset == release_i[l].offset)
    end
  end

  for (genvar p = 0; p < WritebackPorts; p++) begin : g_wb_check
    for (genvar q = p + 1; q < WritebackPorts; q++) begin : g_pair
      `SBP_ASSERT_NEVER(
          WritebackSameTag_A,
          load_wb_i[p].valid && load_wb_i[q].valid && load_wb_i[p].tag == load_wb_i[q].tag)
    end
  end

  `SBP_ASSERT(FlushOneCycle_A, vflush_valid_o |-> $past(|wb_flush))
  `SBP_ASSERT_KNOWN(FlushValidKnown_A, vflush_valid_o)
  `SBP_ASSERT(PendingWithFlush_A, vflush_valid_o |-> vflush_pending_o)
  `SBP_ASSERT(PendingIsOldest_A, vflush_valid_o |-> age_key(vflush_pending_idx_o, pending_off_q
                                 ) <= age_key(vflush_o.ftq_idx, vflush_o.offset))

endmodule
