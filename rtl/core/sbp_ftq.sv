// Fetch target queue

`include "sbp_assert.svh"

module sbp_ftq
  import sbp_pkg::*;
  import sbp_ftq_pkg::*;
#(
    parameter int unsigned Depth = FtqDepth
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only the S3 stage fields are used from the stage control
    /* verilator lint_off UNUSEDSIGNAL */
    input  pipe_ctrl_t                      ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            alloc_valid_i,
    input  ftq_alloc_t                      alloc_i,
    output logic                            alloc_ready_o,
    output ftq_idx_t                        tail_o,
    output ftq_idx_t                        head_o,
    input  logic                            s3_valid_i,
    input  logic                            s3_override_i,
    input  ftq_s3_write_t                   s3_write_i,
    output logic                            fetch_valid_o,
    input  logic                            fetch_ready_i,
    output fetch_block_t                    fetch_block_o,
    output logic                            fetch_flush_valid_o,
    output ftq_idx_t                        fetch_flush_idx_o,
    input  logic                            pd_valid_i,
    input  pd_redirect_t                    pd_redirect_i,
    input  logic                            be_valid_i,
    input  be_redirect_t                    be_redirect_i,
    input  logic                            ras_redirect_top_valid_i,
    input  va_t                             ras_redirect_top_i,
    // Non-CFI lanes carry a load value that only the value predictor uses
    /* verilator lint_off UNUSEDSIGNAL */
    input  commit_lane_t  [CommitLanes-1:0] commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            vflush_pending_i,
    input  ftq_idx_t                        vflush_pending_idx_i,
    output logic                            redirect_valid_o,
    output redirect_t                       redirect_o,
    output logic                            retire_valid_o,
    output ftq_idx_t                        retire_idx_o,
    output logic                            ras_retire_valid_o,
    output ras_retire_t                     ras_retire_o,
    output logic                            upd_valid_o,
    output upd_record_t                     upd_record_o,
    output logic                            perf_redirect_backend_o,
    output logic                            perf_redirect_predecode_o,
    output logic                            perf_redirect_ignored_o,
    output logic                            perf_mispredict_cond_o,
    output logic                            perf_mispredict_ind_o,
    output logic                            perf_mispredict_ret_o
);

  typedef logic [FtqIdxWidth:0] count_t;

  // Check the depth fits the package index
  if (Depth < 2 || Depth > 2 ** FtqIdxWidth) begin : g_depth_check
    $error("FTQ depth %0d does not fit the index width", Depth);
  end

  // Keep one entry back for the redirect that follows a full queue
  localparam count_t AllocLimit = count_t'(Depth - 1);

  // Step and age an index, wrapping at the depth
  function automatic ftq_idx_t next_idx(ftq_idx_t idx);
    return (idx == ftq_idx_t'(Depth - 1)) ? '0 : idx + 1'b1;
  endfunction

  function automatic ftq_idx_t age_of(ftq_idx_t idx, ftq_idx_t head);
    count_t diff;
    diff = {1'b0, idx} - {1'b0, head};
    if (idx < head) begin
      diff = diff + count_t'(Depth);
    end
    return diff[FtqIdxWidth-1:0];
  endfunction

  typedef struct packed {
    hints_t hints;
    logic   btb_hit;
  } entry_info_t;

  // Outcome accumulated from the commit lanes
  typedef struct packed {
    slot_pred_t [NumSlots-1:0] slot;
    logic                      any;
    offset_t                   max_off;
    logic                      load;
  } entry_commit_t;

  //--------------------------------------------------------------------------
  // State
  //--------------------------------------------------------------------------

  ftq_idx_t                    head_q;
  ftq_idx_t                    head_d;
  ftq_idx_t                    tail_q;
  ftq_idx_t                    tail_d;
  ftq_idx_t                    issue_q;
  ftq_idx_t                    issue_d;
  count_t                      count_q;
  count_t                      count_d;
  logic                        spare_q;
  logic                        spare_d;

  logic            [Depth-1:0] valid_q;
  logic            [Depth-1:0] valid_d;
  logic            [Depth-1:0] issued_q;
  logic            [Depth-1:0] issued_d;
  logic            [Depth-1:0] shown_q;
  logic            [Depth-1:0] shown_d;
  logic            [Depth-1:0] s3_done_q;
  logic            [Depth-1:0] s3_done_d;
  logic            [Depth-1:0] done_q;
  logic            [Depth-1:0] done_d;
  logic            [Depth-1:0] mispredict_q;
  logic            [Depth-1:0] mispredict_d;

  // Hot fields, one flop array each so that none exceeds 4,096 bits
  ftq_pc_t                     start_q        [Depth];
  ftq_pc_t                     target_q       [Depth];
  ftq_entry_pred_t             pred_q         [Depth];
  hist_ckpt_t                  hist_q         [Depth];
  ftq_entry_s3_t               s3_q           [Depth];
  entry_info_t                 info_q         [Depth];
  entry_commit_t               commit_q       [Depth];
  entry_commit_t               commit_d       [Depth];
  ftq_pc_t                     first_target_q [Depth];
  ftq_pc_t                     first_target_d [Depth];
  ftq_pc_t                     second_target_q[Depth];
  ftq_pc_t                     second_target_d[Depth];

  logic                        alloc_ready_q;
  logic                        alloc_ready_d;
  logic                        head_ready_q;
  logic                        head_ready_d;

  //--------------------------------------------------------------------------
  // Retire
  //--------------------------------------------------------------------------

  logic                        retire;
  logic                        retire_hold;

  assign retire_hold = vflush_pending_i && (vflush_pending_idx_i == head_q);
  assign retire = head_ready_q && !retire_hold;
  assign retire_valid_o = retire;
  assign retire_idx_o = head_q;
  assign head_o = head_q;
  assign tail_o = tail_q;

  //--------------------------------------------------------------------------
  // Redirect
  //--------------------------------------------------------------------------

  ftq_idx_t        req_idx;
  logic            req_live;
  logic            req_live_q;
  logic            s3_present;
  ftq_entry_s3_t   s3_entry;
  ftq_idx_t        redirect_idx;
  logic            redirect;
  ftq_entry_pred_t redirect_pred;
  ftq_pc_t         redirect_target;
  logic            mispredict;

  assign s3_present = s3_valid_i || ctrl_i.s3_valid;
  assign s3_entry   = '{slot: s3_write_i.slot, ras: s3_write_i.ras};

  sbp_ftq_redirect u_redirect (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .pd_valid_i            (pd_valid_i),
      .pd_redirect_i         (pd_redirect_i),
      .be_valid_i            (be_valid_i),
      .be_redirect_i         (be_redirect_i),
      .req_idx_o             (req_idx),
      .req_live_i            (req_live),
      .req_live_o            (req_live_q),
      .redirect_valid_i      (redirect),
      .s3_present_i          (s3_present),
      .s3_idx_i              (s3_write_i.ftq_idx),
      .s3_entry_i            (s3_entry),
      .entry_idx_o           (redirect_idx),
      .entry_start_i         (start_q[redirect_idx]),
      .entry_hist_i          (hist_q[redirect_idx]),
      .entry_s3_i            (s3_q[redirect_idx]),
      .entry_pred_i          (pred_q[redirect_idx]),
      .entry_target_i        (target_q[redirect_idx]),
      .ras_top_valid_i       (ras_redirect_top_valid_i),
      .ras_top_i             (ras_redirect_top_i),
      .redirect_o            (redirect_o),
      .pred_o                (redirect_pred),
      .mispredict_o          (mispredict),
      .perf_backend_o        (perf_redirect_backend_o),
      .perf_predecode_o      (perf_redirect_predecode_o),
      .perf_ignored_o        (perf_redirect_ignored_o),
      .perf_mispredict_cond_o(perf_mispredict_cond_o),
      .perf_mispredict_ind_o (perf_mispredict_ind_o),
      .perf_mispredict_ret_o (perf_mispredict_ret_o)
  );

  // Drop the request when its entry retires now
  assign redirect = req_live_q && !(retire && head_q == redirect_idx);
  assign redirect_valid_o = redirect;
  assign redirect_target = redirect_o.target[VaWidth-1:1];

  //--------------------------------------------------------------------------
  // S3 write and override
  //--------------------------------------------------------------------------

  logic     s3_write;
  logic     override;
  ftq_idx_t s3_idx;

  assign s3_idx   = s3_write_i.ftq_idx;
  assign s3_write = s3_valid_i && !redirect;
  assign override = s3_write && s3_override_i;

  // Ages of the named entries
  ftq_idx_t req_age;
  ftq_idx_t redirect_age;
  ftq_idx_t override_age;

  assign req_age = age_of(req_idx, head_q);
  assign redirect_age = age_of(redirect_idx, head_q);
  assign override_age = age_of(s3_idx, head_q);

  // The named entry was offered before and survives this cycle. The squash and retire terms
  // repeat the valid update so that they enter last, after the entry's own bits.
  logic req_retired;
  logic req_squashed;

  assign req_retired = retire && head_q == req_idx;
  assign req_squashed = (redirect && req_age > redirect_age) || (override && req_age > override_age);
  assign req_live = valid_q[req_idx] && shown_q[req_idx] && !req_retired && !req_squashed;

  //--------------------------------------------------------------------------
  // Allocate and issue
  //--------------------------------------------------------------------------

  logic alloc;
  logic waiting;
  logic bypass;
  logic transfer;

  assign alloc_ready_o = alloc_ready_q;
  assign alloc = alloc_valid_i && alloc_ready_q && !redirect && !override;

  assign waiting = valid_q[issue_q] && !issued_q[issue_q];

  // Offer the corrected range when the redirected block still waits on the port, because its
  // entry is rewritten only at the end of this cycle
  logic offer_corrected;

  assign offer_corrected = redirect && waiting && issue_q == redirect_idx;

  assign bypass = !waiting && alloc;
  assign fetch_valid_o = waiting || bypass;
  assign transfer = fetch_valid_o && fetch_ready_i;

  // The block fields select on the queue state alone. An S3 override or a redirect only clears
  // the valid, so the late override decision does not reach the wide field multiplexer. The
  // fields are meaningful only while the valid is set.
  always_comb begin
    fetch_block_o.ftq_idx = issue_q;
    if (!waiting) begin
      fetch_block_o.start_pc = alloc_i.start_pc;
      fetch_block_o.end_off = alloc_i.pred.end_off;
      fetch_block_o.straddle = alloc_i.pred.straddle;
      fetch_block_o.taken = alloc_i.pred.taken;
      fetch_block_o.cfi_off = alloc_i.pred.cfi_off;
      fetch_block_o.cfi_kind = alloc_i.pred.cfi_kind;
    end else if (offer_corrected) begin
      fetch_block_o.start_pc = {start_q[issue_q], 1'b0};
      fetch_block_o.end_off = redirect_pred.end_off;
      fetch_block_o.straddle = redirect_pred.straddle;
      fetch_block_o.taken = redirect_pred.taken;
      fetch_block_o.cfi_off = redirect_pred.cfi_off;
      fetch_block_o.cfi_kind = redirect_pred.cfi_kind;
    end else begin
      fetch_block_o.start_pc = {start_q[issue_q], 1'b0};
      fetch_block_o.end_off = pred_q[issue_q].end_off;
      fetch_block_o.straddle = pred_q[issue_q].straddle;
      fetch_block_o.taken = pred_q[issue_q].taken;
      fetch_block_o.cfi_off = pred_q[issue_q].cfi_off;
      fetch_block_o.cfi_kind = pred_q[issue_q].cfi_kind;
    end
  end

  // Void issued blocks on a redirect or on an override of an issued block
  logic override_flush;

  assign override_flush = override && (issued_q[s3_idx] || (fetch_valid_o && issue_q == s3_idx));
  assign fetch_flush_valid_o = redirect || override_flush;
  assign fetch_flush_idx_o = redirect ? next_idx(redirect_idx) : s3_idx;

  //--------------------------------------------------------------------------
  // Pointers and status
  //--------------------------------------------------------------------------

  ftq_idx_t issue_next;
  logic     cut;
  ftq_idx_t cut_age;
  count_t   redirect_count;
  count_t   override_count;
  count_t   alloc_count;

  assign issue_next = transfer ? next_idx(issue_q) : issue_q;
  assign cut = redirect || override;
  assign cut_age = redirect ? redirect_age : override_age;

  // Count after each kind of change, before a retire
  assign redirect_count = count_t'(redirect_age) + 1'b1;
  assign override_count = count_t'(override_age) + 1'b1;
  assign alloc_count = count_q + 1'b1;

  always_comb begin
    head_d  = retire ? next_idx(head_q) : head_q;
    tail_d  = tail_q;
    count_d = count_q;
    issue_d = issue_next;
    spare_d = spare_q;

    if (redirect) begin
      tail_d  = next_idx(redirect_idx);
      count_d = redirect_count;
    end else if (override) begin
      tail_d  = next_idx(s3_idx);
      count_d = override_count;
    end else if (alloc) begin
      tail_d  = next_idx(tail_q);
      count_d = alloc_count;
    end
    if (retire) begin
      count_d = count_d - 1'b1;
    end

    if (redirect) begin
      spare_d = 1'b1;
      if (issued_q[redirect_idx] || (transfer && issue_q == redirect_idx)) begin
        issue_d = next_idx(redirect_idx);
      end
    end else if (override_flush) begin
      issue_d = s3_idx;
    end else if (alloc) begin
      spare_d = 1'b0;
    end
  end

  // Decide the next cycle's allocation from the candidate counts. Each one gets its answer with
  // and without a retire, and the late redirect, override, allocate and retire terms only select,
  // so that S1 reads a flop and never waits on a count compare.
  function automatic logic has_room(count_t count, logic spare);
    return count < AllocLimit || (count == AllocLimit && spare);
  endfunction

  logic [1:0] redirect_room;
  logic [1:0] override_room;
  logic [1:0] alloc_room;
  logic [1:0] hold_room;

  assign redirect_room = {has_room(redirect_count - 1'b1, 1'b1), has_room(redirect_count, 1'b1)};
  assign override_room = {
    has_room(override_count - 1'b1, spare_q), has_room(override_count, spare_q)
  };
  assign alloc_room = {has_room(count_q, 1'b0), has_room(alloc_count, 1'b0)};
  assign hold_room = {has_room(count_q - 1'b1, spare_q), has_room(count_q, spare_q)};

  always_comb begin
    if (redirect) begin
      alloc_ready_d = redirect_room[retire];
    end else if (override) begin
      alloc_ready_d = override_room[retire];
    end else if (alloc) begin
      alloc_ready_d = alloc_room[retire];
    end else begin
      alloc_ready_d = hold_room[retire];
    end
  end

  // Accumulate the commit lanes in program order
  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      commit_d[e] = commit_q[e];
      first_target_d[e] = first_target_q[e];
      second_target_d[e] = second_target_q[e];
    end
    done_d = done_q;

    for (int l = 0; l < CommitLanes; l++) begin
      for (int e = 0; e < Depth; e++) begin
        if (commit_i[l].valid && commit_i[l].ftq_idx == ftq_idx_t'(e) && valid_q[e]) begin
          commit_d[e].any = 1'b1;
          commit_d[e].max_off = commit_i[l].offset;
          commit_d[e].load = commit_d[e].load || commit_i[l].is_load;
          if (commit_i[l].kind != CFI_NONE) begin
            // A third CFI in one block replaces the second slot
            if (!commit_d[e].slot[0].valid) begin
              commit_d[e].slot[0] = '{
                  valid: 1'b1,
                  offset: commit_i[l].offset,
                  kind: commit_i[l].kind,
                  rvc: commit_i[l].rvc,
                  taken: commit_i[l].taken
              };
              first_target_d[e] = commit_i[l].target[VaWidth-1:1];
            end else begin
              commit_d[e].slot[1] = '{
                  valid: 1'b1,
                  offset: commit_i[l].offset,
                  kind: commit_i[l].kind,
                  rvc: commit_i[l].rvc,
                  taken: commit_i[l].taken
              };
              second_target_d[e] = commit_i[l].target[VaWidth-1:1];
            end
          end
          if (commit_i[l].last) begin
            done_d[e] = 1'b1;
          end
        end
      end
    end

    // A redirect inside the committed part ends the block now
    if (redirect && commit_d[redirect_idx].any &&
        redirect_o.offset <= commit_d[redirect_idx].max_off) begin
      done_d[redirect_idx] = 1'b1;
    end

    if (alloc) begin
      done_d[tail_q] = 1'b0;
    end
  end

  // Update the status vectors
  always_comb begin
    valid_d = valid_q;
    issued_d = issued_q;
    shown_d = shown_q;
    s3_done_d = s3_done_q;
    mispredict_d = mispredict_q;

    if (fetch_valid_o) begin
      shown_d[issue_q] = 1'b1;
    end
    if (transfer) begin
      issued_d[issue_q] = 1'b1;
    end
    if (override_flush) begin
      issued_d[s3_idx] = 1'b0;
    end

    if (cut) begin
      for (int e = 0; e < Depth; e++) begin
        if (age_of(ftq_idx_t'(e), head_q) > cut_age) begin
          valid_d[e] = 1'b0;
        end
      end
    end
    if (retire) begin
      valid_d[head_q] = 1'b0;
    end

    if (s3_write) begin
      s3_done_d[s3_idx] = 1'b1;
    end
    if (mispredict) begin
      mispredict_d[redirect_idx] = 1'b1;
    end

    if (alloc) begin
      valid_d[tail_q] = 1'b1;
      issued_d[tail_q] = bypass && fetch_ready_i;
      shown_d[tail_q] = bypass;
      s3_done_d[tail_q] = 1'b0;
      mispredict_d[tail_q] = 1'b0;
    end
  end

  // Register whether the next head can retire, with the retire as the last select
  ftq_idx_t head_next;

  assign head_next = next_idx(head_q);
  assign head_ready_d = retire ? valid_d[head_next] && done_d[head_next] :
      valid_d[head_q] && done_d[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ready_q <= 1'b1;
      head_ready_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      issue_q <= '0;
      count_q <= '0;
      spare_q <= 1'b0;
      valid_q <= '0;
      issued_q <= '0;
      shown_q <= '0;
      s3_done_q <= '0;
      done_q <= '0;
      mispredict_q <= '0;
    end else begin
      alloc_ready_q <= alloc_ready_d;
      head_ready_q <= head_ready_d;
      head_q <= head_d;
      tail_q <= tail_d;
      issue_q <= issue_d;
      count_q <= count_d;
      spare_q <= spare_d;
      valid_q <= valid_d;
      issued_q <= issued_d;
      shown_q <= shown_d;
      s3_done_q <= s3_done_d;
      done_q <= done_d;
      mispredict_q <= mispredict_d;
    end
  end

  //--------------------------------------------------------------------------
  // Entry fields
  //--------------------------------------------------------------------------

  // Store the S1 prediction, then an override or a redirect correction
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      start_q[tail_q] <= alloc_i.start_pc[VaWidth-1:1];
      hist_q[tail_q]  <= alloc_i.hist;
      info_q[tail_q]  <= '0;
    end

    if (alloc) begin
      pred_q[tail_q] <= '{
          end_off: alloc_i.pred.end_off,
          straddle: alloc_i.pred.straddle,
          taken: alloc_i.pred.taken,
          cfi_off: alloc_i.pred.cfi_off,
          cfi_kind: alloc_i.pred.cfi_kind
      };
      target_q[tail_q] <= alloc_i.pred.target[VaWidth-1:1];
    end else if (redirect) begin
      pred_q[redirect_idx]   <= redirect_pred;
      target_q[redirect_idx] <= redirect_target;
    end else if (override) begin
      pred_q[s3_idx] <= '{
          end_off: s3_write_i.pred.end_off,
          straddle: s3_write_i.pred.straddle,
          taken: s3_write_i.pred.taken,
          cfi_off: s3_write_i.pred.cfi_off,
          cfi_kind: s3_write_i.pred.cfi_kind
      };
      target_q[s3_idx] <= s3_write_i.pred.target[VaWidth-1:1];
    end

    // Slots and pointers are kept even when a redirect kills the S3 write
    if (s3_present) begin
      s3_q[s3_idx] <= s3_entry;
    end
    if (s3_write) begin
      info_q[s3_idx] <= '{hints: s3_write_i.hints, btb_hit: s3_write_i.btb_hit};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Depth; e++) begin
      commit_q[e] <= commit_d[e];
      first_target_q[e] <= first_target_d[e];
      second_target_q[e] <= second_target_d[e];
    end
    if (alloc) begin
      commit_q[tail_q] <= '0;
    end
  end

  //--------------------------------------------------------------------------
  // Retire record
  //--------------------------------------------------------------------------

  upd_record_t                record_d;
  slot_pred_t  [NumSlots-1:0] head_slot;

  assign head_slot = commit_q[head_q].slot;

  always_comb begin
    record_d = '0;
    record_d.ftq_idx = head_q;
    record_d.start_pc = {start_q[head_q], 1'b0};
    record_d.pred_slot = s3_q[head_q].slot;

    // Drop predicted slots past the entry's end. A redirect that cut the entry below such a slot
    // sent its instructions to a younger entry, so the update engine must not judge it stale.
    for (int j = 0; j < NumSlots; j++) begin
      if (record_d.pred_slot[j].offset > pred_q[head_q].end_off) begin
        record_d.pred_slot[j].valid = 1'b0;
      end
    end

    record_d.slot = head_slot;
    if (head_slot[0].valid) begin
      record_d.target[0] = {first_target_q[head_q], 1'b0};
    end
    if (head_slot[1].valid) begin
      record_d.target[1] = {second_target_q[head_q], 1'b0};
    end
    record_d.mispredict = mispredict_q[head_q];
    record_d.btb_hit = info_q[head_q].btb_hit;
    record_d.hints = info_q[head_q].hints;
    record_d.has_value_load = commit_q[head_q].load;
    record_d.meta_valid = s3_done_q[head_q];
  end

  sbp_ftq_retire u_retire (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .meta_we_i         (s3_write),
      .meta_waddr_i      (s3_idx),
      .meta_wdata_i      (s3_write_i.meta),
      .retire_i          (retire),
      .record_i          (record_d),
      .upd_valid_o       (upd_valid_o),
      .upd_record_o      (upd_record_o),
      .ras_retire_valid_o(ras_retire_valid_o),
      .ras_retire_o      (ras_retire_o)
  );

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

  `SBP_ASSERT(CountBound_A, count_q <= count_t'(Depth))
  `SBP_ASSERT(AllocReadyFromCount_A, alloc_ready_q == has_room(count_q, spare_q))
  `SBP_ASSERT(HeadReadyFromStatus_A, head_ready_q == (valid_q[head_q] && done_q[head_q]))
  `SBP_ASSERT(
      RequestLiveFromStatus_A,
      be_valid_i || pd_valid_i |-> req_live == (valid_q[req_idx] && shown_q[req_idx] && valid_d[req_idx]))

  // A redirect never squashes an instruction that has already committed
  `SBP_ASSERT_NEVER(
      RedirectBelowCommit_A,
      redirect && commit_q[redirect_idx].any && redirect_o.offset < commit_q[redirect_idx].max_off)
  `SBP_ASSERT_NEVER(AllocIntoValid_A, alloc && valid_q[tail_q])
  `SBP_ASSERT_NEVER(AllocNotReady_A, alloc_valid_i && !alloc_ready_o)
  `SBP_ASSERT_NEVER(AllocOnCut_A, alloc_valid_i && cut)
  `SBP_ASSERT(BypassAtTail_A, bypass |-> issue_q == tail_q)
  `SBP_ASSERT(OverrideWithWrite_A, s3_override_i |-> s3_valid_i)
  `SBP_ASSERT(S3EntryValid_A, s3_valid_i && !redirect |-> valid_q[s3_idx])
  `SBP_ASSERT(RetireHead_A, retire_valid_o |-> valid_q[retire_idx_o] && retire_idx_o == head_q)
  // A redirect of the waiting block changes its range in place
  `SBP_ASSERT(
      FetchStable_A,
      fetch_valid_o && !fetch_ready_i && !fetch_flush_valid_o |=> fetch_valid_o && (offer_corrected || $stable
      (fetch_block_o)))
  `SBP_ASSERT(FetchKnown_A, fetch_valid_o |-> !$isunknown(fetch_block_o))

  for (genvar l = 0; l < CommitLanes; l++) begin : g_commit_assert
    `SBP_ASSERT(CommitInFlight_A, commit_i[l].valid |-> valid_q[commit_i[l].ftq_idx])
  end

`ifdef SBP_ASSERT_ON
  // Count retires apart from the head pointer
  ftq_idx_t shadow_next_retire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_next_retire_q <= '0;
    end else if (retire) begin
      shadow_next_retire_q <= next_idx(shadow_next_retire_q);
    end
  end

  `SBP_ASSERT(RetireInOrder_A, retire_valid_o |-> retire_idx_o == shadow_next_retire_q)

  // Bound the cycles without progress
  localparam int unsigned IdleWidth = 7;
  localparam int unsigned HoldWidth = 12;
  localparam logic [IdleWidth-1:0] IdleBound = 64;
  localparam logic [HoldWidth-1:0] HoldBound = 2048;

  logic [IdleWidth-1:0] idle_cycles_q;
  logic [HoldWidth-1:0] hold_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cycles_q <= '0;
      hold_cycles_q <= '0;
    end else begin
      idle_cycles_q <= (count_q == '0 && !alloc) ? idle_cycles_q + 1'b1 : '0;
      hold_cycles_q <= (valid_q[head_q] && done_q[head_q] && retire_hold) ?
          hold_cycles_q + 1'b1 : '0;
    end
  end

  `SBP_ASSERT(EmptyQueueAllocates_A, idle_cycles_q < IdleBound)
  `SBP_ASSERT(HeldRetireReleased_A, hold_cycles_q < HoldBound)
  `SBP_ASSERT(HoldOnLiveEntry_A, vflush_pending_i |-> valid_q[vflush_pending_idx_i])

  // Check every kept transfer against the entry it leaves behind
  logic         kept_transfer_q;
  fetch_block_t kept_block_q;
  fetch_block_t kept_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_transfer_q <= 1'b0;
    end else begin
      kept_transfer_q <= transfer && !(override_flush && s3_idx == issue_q);
    end
  end

  always_ff @(posedge clk_i) begin
    kept_block_q <= fetch_block_o;
  end

  always_comb begin
    kept_entry.ftq_idx = kept_block_q.ftq_idx;
    kept_entry.start_pc = {start_q[kept_block_q.ftq_idx], 1'b0};
    kept_entry.end_off = pred_q[kept_block_q.ftq_idx].end_off;
    kept_entry.straddle = pred_q[kept_block_q.ftq_idx].straddle;
    kept_entry.taken = pred_q[kept_block_q.ftq_idx].taken;
    kept_entry.cfi_off = pred_q[kept_block_q.ftq_idx].cfi_off;
    kept_entry.cfi_kind = pred_q[kept_block_q.ftq_idx].cfi_kind;
  end

  `SBP_ASSERT(TransferMatchesEntry_A, kept_transfer_q |-> kept_block_q == kept_entry)
  `SBP_ASSERT(RetireOnce_A, retire_valid_o |=> !valid_q[$past(retire_idx_o)] || $past
                            (alloc && tail_q == retire_idx_o))
`endif

endmodule
