// Fetch target queue

`include "sbp_assert.svh"

module sbp_ftq
  import sbp_pkg::*;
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
    // The return stack answers for every redirect, but only a predecode return uses it
    /* verilator lint_off UNUSEDSIGNAL */
    input  va_t                             ras_redirect_top_i,
    // Non-CFI lanes carry a load value that only the value predictor uses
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

  typedef logic [VaWidth-1:1] pc_t;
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

  // Fetch range of the current prediction
  typedef struct packed {
    offset_t   end_off;
    logic      straddle;
    logic      taken;
    offset_t   cfi_off;
    cfi_kind_e cfi_kind;
  } entry_pred_t;

  // Slots and return-stack pointers seen at S3
  typedef struct packed {
    slot_pred_t [NumSlots-1:0] slot;
    ras_ckpt_t                 ras;
  } entry_s3_t;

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

  // Redirect request held for one cycle
  typedef struct packed {
    redirect_src_e src;
    ftq_idx_t      idx;
    logic          at_offset;
    offset_t       offset;
    cfi_kind_e     kind;
    logic          rvc;
    logic          taken;
    logic          replay;
    va_t           target;
    logic          was_valid;
  } redirect_req_t;

  //--------------------------------------------------------------------------
  // State
  //--------------------------------------------------------------------------

  ftq_idx_t                  head_q;
  ftq_idx_t                  head_d;
  ftq_idx_t                  tail_q;
  ftq_idx_t                  tail_d;
  ftq_idx_t                  issue_q;
  ftq_idx_t                  issue_d;
  count_t                    count_q;
  count_t                    count_d;
  logic                      spare_q;
  logic                      spare_d;

  logic          [Depth-1:0] valid_q;
  logic          [Depth-1:0] valid_d;
  logic          [Depth-1:0] issued_q;
  logic          [Depth-1:0] issued_d;
  logic          [Depth-1:0] shown_q;
  logic          [Depth-1:0] shown_d;
  logic          [Depth-1:0] s3_done_q;
  logic          [Depth-1:0] s3_done_d;
  logic          [Depth-1:0] done_q;
  logic          [Depth-1:0] done_d;
  logic          [Depth-1:0] mispredict_q;
  logic          [Depth-1:0] mispredict_d;

  // Hot fields, one flop array each so that none exceeds 4,096 bits
  pc_t                       start_q        [Depth];
  pc_t                       target_q       [Depth];
  entry_pred_t               pred_q         [Depth];
  hist_ckpt_t                hist_q         [Depth];
  entry_s3_t                 s3_q           [Depth];
  entry_info_t               info_q         [Depth];
  entry_commit_t             commit_q       [Depth];
  entry_commit_t             commit_d       [Depth];
  pc_t                       first_target_q [Depth];
  pc_t                       first_target_d [Depth];
  pc_t                       second_target_q[Depth];
  pc_t                       second_target_d[Depth];

  logic                      req_valid_q;
  redirect_req_t             req_q;

  //--------------------------------------------------------------------------
  // Retire
  //--------------------------------------------------------------------------

  logic                      retire;
  logic                      retire_hold;

  assign retire_hold = vflush_pending_i && (vflush_pending_idx_i == head_q);
  assign retire = valid_q[head_q] && done_q[head_q] && !retire_hold;
  assign retire_valid_o = retire;
  assign retire_idx_o = head_q;
  assign head_o = head_q;
  assign tail_o = tail_q;

  //--------------------------------------------------------------------------
  // Redirect
  //--------------------------------------------------------------------------

  // Register the predecode and backend ports, backend first
  redirect_req_t req_d;

  always_comb begin
    req_d = '0;
    if (be_valid_i) begin
      req_d.src = SRC_BACKEND;
      req_d.idx = be_redirect_i.ftq_idx;
      req_d.at_offset = 1'b1;
      req_d.offset = be_redirect_i.offset;
      req_d.kind = be_redirect_i.replay ? CFI_NONE : be_redirect_i.kind;
      req_d.rvc = be_redirect_i.rvc;
      req_d.taken = be_redirect_i.taken && !be_redirect_i.replay;
      req_d.replay = be_redirect_i.replay;
      req_d.target = be_redirect_i.target;
    end else begin
      req_d.src = SRC_PREDECODE;
      req_d.idx = pd_redirect_i.ftq_idx;
      req_d.at_offset = pd_redirect_i.cfi_valid;
      req_d.offset = pd_redirect_i.cfi_valid ? pd_redirect_i.offset : offset_t'(HalfwordsPerWindow - 1);
      req_d.kind = pd_redirect_i.cfi_valid ? pd_redirect_i.kind : CFI_NONE;
      req_d.rvc = pd_redirect_i.cfi_valid ? pd_redirect_i.rvc : 1'b1;
      req_d.taken = pd_redirect_i.cfi_valid;
      req_d.target = pd_redirect_i.target;
    end
    req_d.was_valid = valid_q[req_d.idx] && shown_q[req_d.idx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= be_valid_i || pd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q <= req_d;
  end

  // Check the index is still in flight
  ftq_idx_t redirect_idx;
  logic     redirect;

  assign redirect_idx = req_q.idx;
  assign redirect = req_valid_q && req_q.was_valid && valid_q[redirect_idx] &&
      !(retire && head_q == redirect_idx);

  // Take slots and return-stack pointers from S3 when the entry is there now
  logic      s3_present;
  logic      s3_bypass;
  entry_s3_t s3_entry;
  entry_s3_t redirect_s3;

  assign s3_present = s3_valid_i || ctrl_i.s3_valid;
  assign s3_bypass = s3_present && (s3_write_i.ftq_idx == redirect_idx);
  assign s3_entry = '{slot: s3_write_i.slot, ras: s3_write_i.ras};
  assign redirect_s3 = s3_bypass ? s3_entry : s3_q[redirect_idx];

  // Build the corrected history push
  function automatic hist_push_t corrected_push(slot_pred_t [NumSlots-1:0] slot, redirect_src_e src,
                                                logic at_offset, offset_t offset, cfi_kind_e kind,
                                                logic taken);
    hist_push_t push;
    logic [1:0] zeros;
    zeros = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot[s].valid && slot[s].kind == CFI_COND &&
          (!at_offset || slot[s].offset < offset) &&
          !(src == SRC_PREDECODE && slot[s].taken)) begin
        zeros = zeros + 1'b1;
      end
    end
    push = '0;
    if (kind == CFI_COND) begin
      // Keep the redirecting branch when three bits would be pushed
      push.count = (zeros == '0) ? 2'd1 : 2'd2;
      push.bits  = (zeros == '0) ? {1'b0, taken} : {taken, 1'b0};
    end else begin
      push.count = zeros;
    end
    return push;
  endfunction

  hist_push_t redirect_push;
  pc_t        redirect_start;
  pc_t        redirect_target;

  assign redirect_push = corrected_push(
      redirect_s3.slot, req_q.src, req_q.at_offset, req_q.offset, req_q.kind, req_q.taken
  );
  assign redirect_start = start_q[redirect_idx];

  // Pick the corrected next PC
  always_comb begin
    if (req_q.src == SRC_PREDECODE && !req_q.at_offset) begin
      redirect_target = {window_of({redirect_start, 1'b0}) + 1'b1, {(WindowLsb - 1) {1'b0}}};
    end else if (req_q.src == SRC_PREDECODE && req_q.kind == CFI_RET && ras_redirect_top_valid_i) begin
      redirect_target = ras_redirect_top_i[VaWidth-1:1];
    end else begin
      redirect_target = req_q.target[VaWidth-1:1];
    end
  end

  always_comb begin
    redirect_o = '0;
    redirect_o.src = req_q.src;
    redirect_o.ftq_idx = redirect_idx;
    redirect_o.start_pc = {redirect_start, 1'b0};
    redirect_o.offset = req_q.offset;
    redirect_o.kind = req_q.kind;
    redirect_o.rvc = req_q.rvc;
    redirect_o.taken = req_q.taken;
    redirect_o.replay = req_q.replay;
    redirect_o.target = {redirect_target, 1'b0};
    redirect_o.hist = hist_q[redirect_idx];
    redirect_o.push = redirect_push;
    redirect_o.ras = redirect_s3.ras;
  end

  assign redirect_valid_o = redirect;

  // Form the corrected prediction of the entry
  entry_pred_t redirect_pred;
  logic        last_halfword;

  always_comb begin
    redirect_pred = '0;
    last_halfword = 1'b0;
    if (req_q.at_offset) begin
      // A 4-byte instruction at offset 15 straddles only when it is a CFI
      last_halfword = req_q.offset == offset_t'(HalfwordsPerWindow - 1);
      redirect_pred.straddle = !req_q.rvc && last_halfword && req_q.kind != CFI_NONE;
      redirect_pred.end_off = (req_q.rvc || last_halfword) ? req_q.offset : req_q.offset + 1'b1;
    end else begin
      redirect_pred.end_off = offset_t'(HalfwordsPerWindow - 1);
    end
    redirect_pred.taken = req_q.taken;
    redirect_pred.cfi_off = req_q.offset;
    redirect_pred.cfi_kind = req_q.kind;
  end

  // Classify a backend redirect against the stored prediction
  logic redirect_backend;
  logic predicted_here;
  logic mispredict;

  assign redirect_backend = redirect && req_q.src == SRC_BACKEND;
  assign predicted_here = pred_q[redirect_idx].taken &&
      (pred_q[redirect_idx].cfi_off == req_q.offset);
  assign mispredict = redirect_backend && req_q.kind != CFI_NONE &&
      ((req_q.taken != predicted_here) ||
       (req_q.taken && target_q[redirect_idx] != req_q.target[VaWidth-1:1]));

  assign perf_redirect_backend_o = redirect_backend;
  assign perf_redirect_predecode_o = redirect && req_q.src == SRC_PREDECODE;
  assign perf_redirect_ignored_o = req_valid_q && !redirect;
  assign perf_mispredict_cond_o = mispredict && req_q.kind == CFI_COND;
  assign perf_mispredict_ind_o = mispredict && is_indirect(req_q.kind);
  assign perf_mispredict_ret_o = mispredict && req_q.kind == CFI_RET;

  //--------------------------------------------------------------------------
  // S3 write and override
  //--------------------------------------------------------------------------

  logic     s3_write;
  logic     override;
  ftq_idx_t s3_idx;

  assign s3_idx   = s3_write_i.ftq_idx;
  assign s3_write = s3_valid_i && !redirect;
  assign override = s3_write && s3_override_i;

  //--------------------------------------------------------------------------
  // Allocate and issue
  //--------------------------------------------------------------------------

  logic alloc;
  logic waiting;
  logic bypass;
  logic transfer;

  assign alloc_ready_o = (count_q < AllocLimit) || (count_q == AllocLimit && spare_q);
  assign alloc = alloc_valid_i && alloc_ready_o && !redirect && !override;

  assign waiting = valid_q[issue_q] && !issued_q[issue_q];

  // Offer the corrected range when the redirected block still waits on the port, because its
  // entry is rewritten only at the end of this cycle
  logic offer_corrected;

  assign offer_corrected = redirect && waiting && issue_q == redirect_idx;

  assign bypass = !waiting && alloc;
  assign fetch_valid_o = waiting || bypass;
  assign transfer = fetch_valid_o && fetch_ready_i;

  always_comb begin
    fetch_block_o.ftq_idx = issue_q;
    if (bypass) begin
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
  ftq_idx_t cut_idx;
  logic     cut;
  ftq_idx_t cut_age;

  assign issue_next = transfer ? next_idx(issue_q) : issue_q;
  assign cut = redirect || override;
  assign cut_idx = redirect ? redirect_idx : s3_idx;
  assign cut_age = age_of(cut_idx, head_q);

  always_comb begin
    head_d  = retire ? next_idx(head_q) : head_q;
    tail_d  = tail_q;
    count_d = count_q;
    issue_d = issue_next;
    spare_d = spare_q;

    if (cut) begin
      tail_d  = next_idx(cut_idx);
      count_d = count_t'(cut_age) + 1'b1;
    end else if (alloc) begin
      tail_d  = next_idx(tail_q);
      count_d = count_q + 1'b1;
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
        req_q.offset <= commit_d[redirect_idx].max_off) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

  // A redirect never squashes an instruction that has already committed
  `SBP_ASSERT_NEVER(
      RedirectBelowCommit_A,
      redirect && commit_q[redirect_idx].any && req_q.offset < commit_q[redirect_idx].max_off)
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
  `SBP_ASSERT(RedirectKnown_A, redirect_valid_o |-> !$isunknown(redirect_o))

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
