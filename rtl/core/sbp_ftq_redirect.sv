// FTQ redirect requests and corrections

`include "sbp_assert.svh"

module sbp_ftq_redirect
  import sbp_pkg::*;
  import sbp_ftq_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            pd_valid_i,
    input  pd_redirect_t    pd_redirect_i,
    input  logic            be_valid_i,
    input  be_redirect_t    be_redirect_i,
    output ftq_idx_t        req_idx_o,
    input  logic            req_live_i,
    output logic            req_live_o,
    input  logic            redirect_valid_i,
    input  logic            s3_present_i,
    input  ftq_idx_t        s3_idx_i,
    input  ftq_entry_s3_t   s3_entry_i,
    output ftq_idx_t        entry_idx_o,
    input  ftq_pc_t         entry_start_i,
    input  hist_ckpt_t      entry_hist_i,
    input  ftq_entry_s3_t   entry_s3_i,
    // Only the predicted taken flag and CFI offset are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  ftq_entry_pred_t entry_pred_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ftq_pc_t         entry_target_i,
    input  logic            ras_top_valid_i,
    // Bit 0 of a return address is never used
    /* verilator lint_off UNUSEDSIGNAL */
    input  va_t             ras_top_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output redirect_t       redirect_o,
    output ftq_entry_pred_t pred_o,
    output logic            mispredict_o,
    output logic            perf_backend_o,
    output logic            perf_predecode_o,
    output logic            perf_ignored_o,
    output logic            perf_mispredict_cond_o,
    output logic            perf_mispredict_ind_o,
    output logic            perf_mispredict_ret_o
);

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
  } redirect_req_t;

  //--------------------------------------------------------------------------
  // Request register
  //--------------------------------------------------------------------------

  // Bring both ports to one form, backend first
  redirect_req_t req_d;
  redirect_req_t req_q;
  logic          req_valid_q;
  logic          req_live_q;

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
  end

  assign req_idx_o = req_d.idx;

  // Keep whether the named entry is still in flight at the end of the request cycle, so that the
  // apply cycle only has to look at its own retire, which the queue checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_live_q  <= 1'b0;
    end else begin
      req_valid_q <= be_valid_i || pd_valid_i;
      req_live_q  <= (be_valid_i || pd_valid_i) && req_live_i;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q <= req_d;
  end

  //--------------------------------------------------------------------------
  // Apply
  //--------------------------------------------------------------------------

  ftq_idx_t redirect_idx;
  logic     redirect;

  assign redirect_idx = req_q.idx;
  assign redirect = redirect_valid_i;
  assign req_live_o = req_live_q;
  assign entry_idx_o = redirect_idx;

  // Take slots and return-stack pointers from S3 when the entry is there now
  ftq_entry_s3_t redirect_s3;

  assign redirect_s3 = (s3_present_i && s3_idx_i == redirect_idx) ? s3_entry_i : entry_s3_i;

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
  ftq_pc_t    redirect_target;

  assign redirect_push = corrected_push(
      redirect_s3.slot, req_q.src, req_q.at_offset, req_q.offset, req_q.kind, req_q.taken
  );

  // Pick the corrected next PC
  always_comb begin
    if (req_q.src == SRC_PREDECODE && !req_q.at_offset) begin
      redirect_target = {window_of({entry_start_i, 1'b0}) + 1'b1, {(WindowLsb - 1) {1'b0}}};
    end else if (req_q.src == SRC_PREDECODE && req_q.kind == CFI_RET && ras_top_valid_i) begin
      redirect_target = ras_top_i[VaWidth-1:1];
    end else begin
      redirect_target = req_q.target[VaWidth-1:1];
    end
  end

  always_comb begin
    redirect_o = '0;
    redirect_o.src = req_q.src;
    redirect_o.ftq_idx = redirect_idx;
    redirect_o.start_pc = {entry_start_i, 1'b0};
    redirect_o.offset = req_q.offset;
    redirect_o.kind = req_q.kind;
    redirect_o.rvc = req_q.rvc;
    redirect_o.taken = req_q.taken;
    redirect_o.replay = req_q.replay;
    redirect_o.target = {redirect_target, 1'b0};
    redirect_o.hist = entry_hist_i;
    redirect_o.push = redirect_push;
    redirect_o.ras = redirect_s3.ras;
  end

  // Form the corrected prediction of the entry
  always_comb begin
    logic last_halfword;
    pred_o = '0;
    last_halfword = 1'b0;
    if (req_q.at_offset) begin
      // A 4-byte instruction at offset 15 straddles only when it is a CFI
      last_halfword   = req_q.offset == offset_t'(HalfwordsPerWindow - 1);
      pred_o.straddle = !req_q.rvc && last_halfword && req_q.kind != CFI_NONE;
      pred_o.end_off  = (req_q.rvc || last_halfword) ? req_q.offset : req_q.offset + 1'b1;
    end else begin
      pred_o.end_off = offset_t'(HalfwordsPerWindow - 1);
    end
    pred_o.taken = req_q.taken;
    pred_o.cfi_off = req_q.offset;
    pred_o.cfi_kind = req_q.kind;
  end

  // Classify a backend redirect against the stored prediction
  logic redirect_backend;
  logic predicted_here;
  logic mispredict;

  assign redirect_backend = redirect && req_q.src == SRC_BACKEND;
  assign predicted_here = entry_pred_i.taken && (entry_pred_i.cfi_off == req_q.offset);
  assign mispredict = redirect_backend && req_q.kind != CFI_NONE &&
      ((req_q.taken != predicted_here) ||
       (req_q.taken && entry_target_i != req_q.target[VaWidth-1:1]));
  assign mispredict_o = mispredict;

  assign perf_backend_o = redirect_backend;
  assign perf_predecode_o = redirect && req_q.src == SRC_PREDECODE;
  assign perf_ignored_o = req_valid_q && !redirect;
  assign perf_mispredict_cond_o = mispredict && req_q.kind == CFI_COND;
  assign perf_mispredict_ind_o = mispredict && is_indirect(req_q.kind);
  assign perf_mispredict_ret_o = mispredict && req_q.kind == CFI_RET;

  `SBP_ASSERT(LiveOnlyWithRequest_A, req_live_q |-> req_valid_q)
  `SBP_ASSERT(AppliedOnlyWhenLive_A, redirect_valid_i |-> req_live_q)
  `SBP_ASSERT(RedirectKnown_A, redirect_valid_i |-> !$isunknown(redirect_o))

endmodule
