// FTQ unit testbench

module tb_sbp_ftq
  import sbp_pkg::*;
#(
    parameter int Depth = FtqDepth
);

  localparam int Cycles = 80000;

  logic                            clk;
  logic                            rst_n;

  // DUT ports
  pipe_ctrl_t                      ctrl;
  logic                            alloc_valid;
  ftq_alloc_t                      alloc;
  logic                            alloc_ready;
  ftq_idx_t                        tail;
  ftq_idx_t                        head;
  logic                            s3_valid;
  logic                            s3_override;
  ftq_s3_write_t                   s3_write;
  logic                            fetch_valid;
  logic                            fetch_ready;
  fetch_block_t                    fetch_block;
  logic                            fetch_flush_valid;
  ftq_idx_t                        fetch_flush_idx;
  logic                            pd_valid;
  pd_redirect_t                    pd_redirect;
  logic                            be_valid;
  be_redirect_t                    be_redirect;
  logic                            ras_top_valid;
  va_t                             ras_top;
  commit_lane_t  [CommitLanes-1:0] commit;
  logic                            vflush_pending;
  ftq_idx_t                        vflush_pending_idx;
  logic                            redirect_valid;
  redirect_t                       redirect;
  logic                            retire_valid;
  ftq_idx_t                        retire_idx;
  logic                            ras_retire_valid;
  ras_retire_t                     ras_retire;
  logic                            upd_valid;
  upd_record_t                     upd_record;
  logic                            perf_be;
  logic                            perf_pd;
  logic                            perf_ignored;
  logic                            perf_cond;
  logic                            perf_ind;
  logic                            perf_ret;

  sbp_ftq #(
      .Depth(Depth)
  ) u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .ctrl_i                   (ctrl),
      .alloc_valid_i            (alloc_valid),
      .alloc_i                  (alloc),
      .alloc_ready_o            (alloc_ready),
      .tail_o                   (tail),
      .head_o                   (head),
      .s3_valid_i               (s3_valid),
      .s3_override_i            (s3_override),
      .s3_write_i               (s3_write),
      .fetch_valid_o            (fetch_valid),
      .fetch_ready_i            (fetch_ready),
      .fetch_block_o            (fetch_block),
      .fetch_flush_valid_o      (fetch_flush_valid),
      .fetch_flush_idx_o        (fetch_flush_idx),
      .pd_valid_i               (pd_valid),
      .pd_redirect_i            (pd_redirect),
      .be_valid_i               (be_valid),
      .be_redirect_i            (be_redirect),
      .ras_redirect_top_valid_i (ras_top_valid),
      .ras_redirect_top_i       (ras_top),
      .commit_i                 (commit),
      .vflush_pending_i         (vflush_pending),
      .vflush_pending_idx_i     (vflush_pending_idx),
      .redirect_valid_o         (redirect_valid),
      .redirect_o               (redirect),
      .retire_valid_o           (retire_valid),
      .retire_idx_o             (retire_idx),
      .ras_retire_valid_o       (ras_retire_valid),
      .ras_retire_o             (ras_retire),
      .upd_valid_o              (upd_valid),
      .upd_record_o             (upd_record),
      .perf_redirect_backend_o  (perf_be),
      .perf_redirect_predecode_o(perf_pd),
      .perf_redirect_ignored_o  (perf_ignored),
      .perf_mispredict_cond_o   (perf_cond),
      .perf_mispredict_ind_o    (perf_ind),
      .perf_mispredict_ret_o    (perf_ret)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  //--------------------------------------------------------------------------
  // Reference model of the queue
  //--------------------------------------------------------------------------

  typedef struct packed {
    logic                      valid;
    logic                      issued;
    logic                      shown;
    logic                      s3_done;
    logic                      done;
    logic                      mispredict;
    va_t                       start;
    offset_t                   end_off;
    logic                      straddle;
    logic                      taken;
    offset_t                   cfi_off;
    cfi_kind_e                 cfi_kind;
    logic                      cfi_rvc;
    va_t                       target;
    hist_push_t                push;
    hist_ckpt_t                hist;
    slot_pred_t [NumSlots-1:0] slot;
    ras_ckpt_t                 ras;
    hints_t                    hints;
    logic                      btb_hit;
    slot_pred_t [NumSlots-1:0] cslot;
    va_t [NumSlots-1:0]        ctarget;
    logic                      any;
    offset_t                   max_off;
    logic                      load;
    pred_meta_t                meta;
  } model_entry_t;

  typedef struct packed {
    redirect_src_e src;
    int unsigned   idx;
    logic          at_offset;
    offset_t       offset;
    cfi_kind_e     kind;
    logic          rvc;
    logic          taken;
    logic          replay;
    va_t           target;
    logic          was_valid;
  } model_req_t;

  model_entry_t m_entry             [Depth];
  int unsigned  m_head;
  int unsigned  m_tail;
  int unsigned  m_count;
  logic         m_spare;
  logic         m_req_valid;
  model_req_t   m_req;
  logic         m_upd_valid;
  upd_record_t  m_upd;
  logic         m_ras_valid;
  ras_retire_t  m_ras;

  // Expected outputs of the current cycle
  logic         e_alloc_ready;
  logic         e_retire;
  logic         e_redirect;
  logic         e_override;
  logic         e_alloc;
  logic         e_fetch_valid;
  int           e_offer;
  fetch_block_t e_fetch_block;
  logic         e_flush_valid;
  int unsigned  e_flush_idx;
  redirect_t    e_redirect_out;
  model_entry_t e_corrected;
  logic         e_mispredict;
  logic         e_s3_bypass;

  int unsigned  errors;
  int unsigned  allocated;
  int unsigned  retired;
  int unsigned  squashed;
  int unsigned  redirects;
  int unsigned  ignored;
  int unsigned  overrides;
  int unsigned  early_retires;
  int unsigned  bypasses;
  int unsigned  retire_collisions;
  int unsigned  commit_collisions;
  int unsigned  s3_bypasses;
  int unsigned  both_ports;
  int unsigned  unseen_requests;
  int unsigned  predecode_overrides;
  int unsigned  redirected_offers;
  int unsigned  offset15_redirects;

  function automatic int unsigned inc(int unsigned idx);
    return (idx + 1) % Depth;
  endfunction

  function automatic int unsigned age(int unsigned idx);
    return (idx + Depth - m_head) % Depth;
  endfunction

  function automatic va_t clear0(va_t pc);
    return {pc[VaWidth-1:1], 1'b0};
  endfunction

  task automatic model_reset();
    for (int e = 0; e < Depth; e++) m_entry[e] = '0;
    m_head = 0;
    m_tail = 0;
    m_count = 0;
    m_spare = 1'b0;
    m_req_valid = 1'b0;
    m_req = '0;
    m_upd_valid = 1'b0;
    m_ras_valid = 1'b0;
  endtask

  // Entries alive at a reset are lost with it
  task automatic count_reset_losses();
    squashed += m_count;
  endtask

  // Work out every output from the state and this cycle's inputs
  task automatic model_eval();
    model_entry_t ent;
    slot_pred_t [NumSlots-1:0] slots;
    int zeros;
    e_alloc_ready = (m_count < (Depth - 1)) || (m_count == (Depth - 1) && m_spare);
    e_retire = m_entry[m_head].valid && m_entry[m_head].done &&
        !(vflush_pending && vflush_pending_idx == ftq_idx_t'(m_head));
    e_redirect = m_req_valid && m_req.was_valid && m_entry[m_req.idx].valid &&
        !(e_retire && m_head == m_req.idx);
    e_override = s3_valid && s3_override && !e_redirect;
    e_alloc = alloc_valid && e_alloc_ready && !e_redirect && !e_override;

    // Oldest block not yet handed to fetch, or the new one when none waits
    e_offer = -1;
    for (int i = 0; i < m_count; i++) begin
      int unsigned idx;
      idx = (m_head + i) % Depth;
      if (m_entry[idx].valid && !m_entry[idx].issued) begin
        e_offer = idx;
        break;
      end
    end
    e_fetch_valid = 1'b0;
    e_fetch_block = '0;
    if (e_offer >= 0) begin
      ent = m_entry[e_offer];
      e_fetch_valid = 1'b1;
      e_fetch_block = '{
          ftq_idx: ftq_idx_t'(e_offer),
          start_pc: ent.start,
          end_off: ent.end_off,
          straddle: ent.straddle,
          taken: ent.taken,
          cfi_off: ent.cfi_off,
          cfi_kind: ent.cfi_kind
      };
    end else if (e_alloc) begin
      e_offer = m_tail;
      e_fetch_valid = 1'b1;
      e_fetch_block = '{
          ftq_idx: ftq_idx_t'(m_tail),
          start_pc: clear0(alloc.start_pc),
          end_off: alloc.pred.end_off,
          straddle: alloc.pred.straddle,
          taken: alloc.pred.taken,
          cfi_off: alloc.pred.cfi_off,
          cfi_kind: alloc.pred.cfi_kind
      };
    end

    // Redirect contents
    e_redirect_out = '0;
    e_corrected = '0;
    e_mispredict = 1'b0;
    e_s3_bypass = 1'b0;
    if (e_redirect) begin
      ent = m_entry[m_req.idx];
      slots = ent.slot;
      e_redirect_out.ras = ent.ras;
      if ((s3_valid || ctrl.s3_valid) && s3_write.ftq_idx == ftq_idx_t'(m_req.idx)) begin
        e_s3_bypass = 1'b1;
        slots = s3_write.slot;
        e_redirect_out.ras = s3_write.ras;
      end
      zeros = 0;
      for (int s = 0; s < NumSlots; s++) begin
        if (slots[s].valid && slots[s].kind == CFI_COND &&
            (!m_req.at_offset || slots[s].offset < m_req.offset) &&
            !(m_req.src == SRC_PREDECODE && slots[s].taken)) begin
          zeros++;
        end
      end
      if (m_req.kind == CFI_COND) begin
        // The redirecting branch's bit is always last, after at most one zero
        e_redirect_out.push.count = (zeros == 0) ? 2'd1 : 2'd2;
        e_redirect_out.push.bits  = (zeros == 0) ? {1'b0, m_req.taken} : {m_req.taken, 1'b0};
      end else begin
        e_redirect_out.push.count = 2'(zeros);
        e_redirect_out.push.bits  = '0;
      end
      e_redirect_out.src = m_req.src;
      e_redirect_out.ftq_idx = ftq_idx_t'(m_req.idx);
      e_redirect_out.start_pc = ent.start;
      e_redirect_out.offset = m_req.offset;
      e_redirect_out.kind = m_req.kind;
      e_redirect_out.rvc = m_req.rvc;
      e_redirect_out.taken = m_req.taken;
      e_redirect_out.replay = m_req.replay;
      e_redirect_out.hist = ent.hist;
      if (m_req.src == SRC_PREDECODE && !m_req.at_offset) begin
        e_redirect_out.target = next_window(ent.start);
      end else if (m_req.src == SRC_PREDECODE && m_req.kind == CFI_RET) begin
        e_redirect_out.target = clear0(ras_top);
      end else begin
        e_redirect_out.target = clear0(m_req.target);
      end

      // Corrected prediction
      e_corrected = ent;
      if (!m_req.at_offset) begin
        e_corrected.end_off  = 4'd15;
        e_corrected.straddle = 1'b0;
      end else if (!m_req.rvc && m_req.offset == 4'd15) begin
        e_corrected.end_off  = 4'd15;
        e_corrected.straddle = m_req.kind != CFI_NONE;
      end else begin
        e_corrected.end_off  = m_req.rvc ? m_req.offset : m_req.offset + 4'd1;
        e_corrected.straddle = 1'b0;
      end
      e_corrected.taken = m_req.taken;
      e_corrected.cfi_off = m_req.offset;
      e_corrected.cfi_kind = m_req.kind;
      e_corrected.cfi_rvc = m_req.rvc;
      e_corrected.target = e_redirect_out.target;
      e_corrected.push = e_redirect_out.push;

      if (m_req.src == SRC_BACKEND && m_req.kind != CFI_NONE) begin
        logic here;
        here = ent.taken && ent.cfi_off == m_req.offset;
        e_mispredict = (m_req.taken != here) ||
            (m_req.taken && clear0(ent.target) != clear0(m_req.target));
      end
    end

    // Offer the corrected range of a redirected block that still waits on the port
    if (e_redirect && e_fetch_valid && e_offer == int'(m_req.idx)) begin
      e_fetch_block.end_off  = e_corrected.end_off;
      e_fetch_block.straddle = e_corrected.straddle;
      e_fetch_block.taken    = e_corrected.taken;
      e_fetch_block.cfi_off  = e_corrected.cfi_off;
      e_fetch_block.cfi_kind = e_corrected.cfi_kind;
    end

    // Flush
    e_flush_valid = 1'b0;
    e_flush_idx   = 0;
    if (e_redirect) begin
      e_flush_valid = 1'b1;
      e_flush_idx   = inc(m_req.idx);
    end else if (e_override && (m_entry[s3_write.ftq_idx].issued ||
                                (e_fetch_valid && e_offer == int'(s3_write.ftq_idx)))) begin
      e_flush_valid = 1'b1;
      e_flush_idx   = int'(s3_write.ftq_idx);
    end
  endtask

  // Advance the model by one clock edge
  task automatic model_step();
    model_entry_t next     [Depth];
    int unsigned  cut_idx;
    logic         transfer;
    next = m_entry;
    transfer = e_fetch_valid && fetch_ready;

    // Retire outputs follow one cycle later
    m_upd_valid = e_retire;
    m_ras_valid = 1'b0;
    if (e_retire) begin
      model_entry_t h;
      h = m_entry[m_head];
      m_upd = '0;
      m_upd.ftq_idx = ftq_idx_t'(m_head);
      m_upd.start_pc = h.start;
      m_upd.pred_slot = h.slot;
      for (int s = 0; s < NumSlots; s++) begin
        if (h.slot[s].offset > h.end_off) m_upd.pred_slot[s].valid = 1'b0;
      end
      m_upd.slot = h.cslot;
      m_upd.target = h.ctarget;
      m_upd.mispredict = h.mispredict;
      m_upd.btb_hit = h.btb_hit;
      m_upd.hints = h.hints;
      m_upd.has_value_load = h.load;
      m_upd.meta_valid = h.s3_done;
      m_upd.meta = h.s3_done ? h.meta : '0;
      m_ras = '0;
      for (int s = 0; s < NumSlots; s++) begin
        if (h.cslot[s].valid && h.cslot[s].taken) begin
          m_ras.push = is_call(h.cslot[s].kind);
          m_ras.pop = h.cslot[s].kind == CFI_RET;
          m_ras.addr = {h.start[VaWidth-1:WindowLsb], h.cslot[s].offset, 1'b0} +
              (h.cslot[s].rvc ? 48'd2 : 48'd4);
        end
      end
      m_ras_valid = m_ras.push || m_ras.pop;
    end

    // Commit lanes in order
    for (int l = 0; l < CommitLanes; l++) begin
      int unsigned idx;
      idx = int'(commit[l].ftq_idx);
      if (commit[l].valid && m_entry[idx].valid) begin
        next[idx].any = 1'b1;
        next[idx].max_off = commit[l].offset;
        if (commit[l].is_load) next[idx].load = 1'b1;
        if (commit[l].kind != CFI_NONE) begin
          int s;
          s = next[idx].cslot[0].valid ? 1 : 0;
          next[idx].cslot[s] = '{
              1'b1,
              commit[l].offset,
              commit[l].kind,
              commit[l].rvc,
              commit[l].taken
          };
          next[idx].ctarget[s] = clear0(commit[l].target);
        end
        if (commit[l].last) next[idx].done = 1'b1;
      end
    end

    if (transfer) next[e_offer].issued = 1'b1;
    if (e_fetch_valid) next[e_offer].shown = 1'b1;

    // Redirect, then override
    if (e_redirect) begin
      int unsigned k;
      k = m_req.idx;
      if (next[k].any && m_req.offset <= next[k].max_off) begin
        next[k].done = 1'b1;
        early_retires++;
      end
      next[k].end_off = e_corrected.end_off;
      next[k].straddle = e_corrected.straddle;
      next[k].taken = e_corrected.taken;
      next[k].cfi_off = e_corrected.cfi_off;
      next[k].cfi_kind = e_corrected.cfi_kind;
      next[k].cfi_rvc = e_corrected.cfi_rvc;
      next[k].target = e_corrected.target;
      next[k].push = e_corrected.push;
      if (e_mispredict) next[k].mispredict = 1'b1;
      redirects++;
    end else if (e_override) begin
      int unsigned k;
      k = int'(s3_write.ftq_idx);
      next[k].end_off = s3_write.pred.end_off;
      next[k].straddle = s3_write.pred.straddle;
      next[k].taken = s3_write.pred.taken;
      next[k].cfi_off = s3_write.pred.cfi_off;
      next[k].cfi_kind = s3_write.pred.cfi_kind;
      next[k].cfi_rvc = s3_write.pred.cfi_rvc;
      next[k].target = clear0(s3_write.pred.target);
      next[k].push = s3_write.pred.push;
      if (e_flush_valid) next[k].issued = 1'b0;
      overrides++;
    end
    if (e_redirect || e_override) begin
      int unsigned keep;
      cut_idx = e_redirect ? m_req.idx : int'(s3_write.ftq_idx);
      keep = age(cut_idx) + 1;
      for (int i = keep; i < m_count; i++) begin
        next[(m_head+i)%Depth].valid = 1'b0;
        squashed++;
      end
      m_count = keep;
      m_tail  = inc(cut_idx);
      if (e_redirect) m_spare = 1'b1;
    end

    // S3 write
    if (s3_valid || ctrl.s3_valid) begin
      next[s3_write.ftq_idx].slot = s3_write.slot;
      next[s3_write.ftq_idx].ras  = s3_write.ras;
    end
    if (s3_valid && !e_redirect) begin
      next[s3_write.ftq_idx].s3_done = 1'b1;
      next[s3_write.ftq_idx].hints = s3_write.hints;
      next[s3_write.ftq_idx].btb_hit = s3_write.btb_hit;
      next[s3_write.ftq_idx].meta = s3_write.meta;
    end

    // Retire
    if (e_retire) begin
      next[m_head].valid = 1'b0;
      m_head = inc(m_head);
      m_count--;
      retired++;
    end

    // Allocate
    if (e_alloc) begin
      model_entry_t n;
      n = '0;
      n.valid = 1'b1;
      n.issued = transfer && e_offer == int'(m_tail);
      n.shown = e_fetch_valid && e_offer == int'(m_tail);
      n.start = clear0(alloc.start_pc);
      n.end_off = alloc.pred.end_off;
      n.straddle = alloc.pred.straddle;
      n.taken = alloc.pred.taken;
      n.cfi_off = alloc.pred.cfi_off;
      n.cfi_kind = alloc.pred.cfi_kind;
      n.cfi_rvc = alloc.pred.cfi_rvc;
      n.target = clear0(alloc.pred.target);
      n.push = alloc.pred.push;
      n.hist = alloc.hist;
      next[m_tail] = n;
      if (m_entry[m_tail].valid) begin
        $error("model: allocation into a valid entry %0d", m_tail);
        errors++;
      end
      m_tail = inc(m_tail);
      m_count++;
      m_spare = 1'b0;
      allocated++;
    end

    // Register the port request
    m_req_valid = be_valid || pd_valid;
    m_req = '0;
    if (be_valid) begin
      m_req.src = SRC_BACKEND;
      m_req.idx = int'(be_redirect.ftq_idx);
      m_req.at_offset = 1'b1;
      m_req.offset = be_redirect.offset;
      m_req.kind = be_redirect.replay ? CFI_NONE : be_redirect.kind;
      m_req.rvc = be_redirect.rvc;
      m_req.taken = be_redirect.taken && !be_redirect.replay;
      m_req.replay = be_redirect.replay;
      m_req.target = be_redirect.target;
    end else if (pd_valid) begin
      m_req.src = SRC_PREDECODE;
      m_req.idx = int'(pd_redirect.ftq_idx);
      m_req.at_offset = pd_redirect.cfi_valid;
      m_req.offset = pd_redirect.cfi_valid ? pd_redirect.offset : 4'd15;
      m_req.kind = pd_redirect.cfi_valid ? pd_redirect.kind : CFI_NONE;
      m_req.rvc = pd_redirect.cfi_valid ? pd_redirect.rvc : 1'b1;
      m_req.taken = pd_redirect.cfi_valid;
      m_req.target = pd_redirect.target;
    end
    m_req.was_valid = m_entry[m_req.idx].valid && m_entry[m_req.idx].shown;
    if (m_req_valid && !e_redirect) begin
      // counted when it is dropped next cycle
    end

    m_entry = next;
  endtask

  //--------------------------------------------------------------------------
  // Comparison
  //--------------------------------------------------------------------------

  int unsigned cycle;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic compare();
    if (alloc_ready !== e_alloc_ready)
      fail($sformatf("alloc_ready %b, expected %b", alloc_ready, e_alloc_ready));
    if (tail !== ftq_idx_t'(m_tail)) fail($sformatf("tail %0d, expected %0d", tail, m_tail));
    if (head !== ftq_idx_t'(m_head)) fail($sformatf("head %0d, expected %0d", head, m_head));
    if (fetch_valid !== e_fetch_valid)
      fail($sformatf("fetch_valid %b, expected %b", fetch_valid, e_fetch_valid));
    if (e_fetch_valid && fetch_block !== e_fetch_block)
      fail($sformatf("fetch block %p, expected %p", fetch_block, e_fetch_block));
    if (fetch_flush_valid !== e_flush_valid)
      fail($sformatf("flush %b, expected %b", fetch_flush_valid, e_flush_valid));
    if (e_flush_valid && fetch_flush_idx !== ftq_idx_t'(e_flush_idx))
      fail($sformatf("flush index %0d, expected %0d", fetch_flush_idx, e_flush_idx));
    if (redirect_valid !== e_redirect)
      fail($sformatf("redirect_valid %b, expected %b", redirect_valid, e_redirect));
    if (e_redirect && redirect !== e_redirect_out)
      fail($sformatf("redirect %p, expected %p", redirect, e_redirect_out));
    if (retire_valid !== e_retire)
      fail($sformatf("retire %b, expected %b", retire_valid, e_retire));
    if (e_retire && retire_idx !== ftq_idx_t'(m_head)) fail("retire index");
    if (upd_valid !== m_upd_valid)
      fail($sformatf("upd_valid %b, expected %b", upd_valid, m_upd_valid));
    if (m_upd_valid && upd_record !== m_upd) begin
      fail($sformatf("upd record of entry %0d differs", m_upd.ftq_idx));
      if (errors <= 20) begin
        $display("  got      pc %h slot %h pred %h tgt %h misp %b hit %b hints %h load %b mv %b",
                 upd_record.start_pc, upd_record.slot, upd_record.pred_slot, upd_record.target,
                 upd_record.mispredict, upd_record.btb_hit, upd_record.hints,
                 upd_record.has_value_load, upd_record.meta_valid);
        $display("  expected pc %h slot %h pred %h tgt %h misp %b hit %b hints %h load %b mv %b",
                 m_upd.start_pc, m_upd.slot, m_upd.pred_slot, m_upd.target, m_upd.mispredict,
                 m_upd.btb_hit, m_upd.hints, m_upd.has_value_load, m_upd.meta_valid);
        $display("  meta equal %b", upd_record.meta == m_upd.meta);
      end
    end
    if (ras_retire_valid !== m_ras_valid)
      fail($sformatf("ras retire %b, expected %b", ras_retire_valid, m_ras_valid));
    if (m_ras_valid && ras_retire !== m_ras)
      fail($sformatf("ras retire %p, expected %p", ras_retire, m_ras));
    if (perf_be !== (e_redirect && m_req.src == SRC_BACKEND)) fail("perf backend");
    if (perf_pd !== (e_redirect && m_req.src == SRC_PREDECODE)) fail("perf predecode");
    if (perf_ignored !== (m_req_valid && !e_redirect)) fail("perf ignored");
    if (perf_cond !== (e_mispredict && m_req.kind == CFI_COND)) fail("perf cond");
    if (perf_ind !== (e_mispredict && is_indirect(m_req.kind))) fail("perf indirect");
    if (perf_ret !== (e_mispredict && m_req.kind == CFI_RET)) fail("perf return");
    if (m_req_valid && !e_redirect) ignored++;
    if (m_req_valid && m_req.was_valid && e_retire && m_head == m_req.idx) retire_collisions++;
    if (e_s3_bypass) s3_bypasses++;
    if (pd_valid && !be_valid && e_override && pd_redirect.ftq_idx == s3_write.ftq_idx) begin
      predecode_overrides++;
    end
    if (e_redirect && !m_req.rvc && m_req.offset == 4'd15) offset15_redirects++;
    if (e_redirect && e_fetch_valid && e_offer == int'(m_req.idx)) redirected_offers++;
    if (e_redirect && (be_valid && pd_valid)) both_ports++;
    for (int l = 0; l < CommitLanes; l++) begin
      if (e_redirect && commit[l].valid && int'(commit[l].ftq_idx) == m_req.idx) begin
        commit_collisions++;
        break;
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Pipeline, fetch and core around the queue
  //--------------------------------------------------------------------------

  typedef struct packed {
    logic       valid;
    ftq_idx_t   idx;
    ftq_alloc_t blk;
  } stage_t;

  stage_t      s2_q;
  stage_t      s3_q;

  // Core bookkeeping per entry
  int unsigned alloc_cycle          [Depth];
  int          next_off             [Depth];

  // Traffic knobs
  int unsigned p_s1;
  int unsigned p_ready;
  int unsigned p_commit;
  int unsigned p_be;
  int unsigned p_pd;
  int unsigned p_stale;
  int unsigned p_override;
  logic        hold_commit;

  // Value flush request model
  logic        vfp_q;
  int unsigned vfp_idx_q;
  int          vfp_off_q;
  int unsigned vfp_wait_q;
  logic        arm_replay;
  int unsigned arm_idx;
  int          arm_off;
  int unsigned replay_after_last;
  int unsigned replay_mid_block;
  int unsigned replay_before_commit;

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic va_t rand_pc();
    return va_t'({$urandom(), $urandom()}) & 48'hffff_ffff_fffe;
  endfunction

  function automatic ftq_alloc_t rand_block(va_t start_pc);
    ftq_alloc_t b;
    int start;
    b = '0;
    b.start_pc = start_pc;
    start = int'(b.start_pc[4:1]);
    b.hist = hist_ckpt_t'($urandom());
    b.pred.push.count = 2'($urandom_range(2));
    b.pred.push.bits = 2'($urandom());
    if (chance(60)) begin
      b.pred.taken = 1'b1;
      b.pred.cfi_off = offset_t'($urandom_range(15, start));
      b.pred.cfi_kind = cfi_kind_e'($urandom_range(6, 1));
      b.pred.cfi_rvc = (b.pred.cfi_off == 4'd15) ? 1'($urandom()) : 1'b1;
      b.pred.straddle = !b.pred.cfi_rvc;
      b.pred.end_off = b.pred.cfi_off;
      b.pred.target = rand_pc();
    end else begin
      b.pred.end_off = 4'd15;
      b.pred.target  = next_window(b.start_pc);
    end
    return b;
  endfunction

  function automatic slot_pred_t rand_slot(int low);
    slot_pred_t s;
    s.valid = 1'($urandom());
    s.offset = offset_t'($urandom_range(15, low));
    s.kind = chance(60) ? CFI_COND : cfi_kind_e'($urandom_range(6, 2));
    s.rvc = 1'($urandom());
    s.taken = 1'($urandom());
    return s;
  endfunction

  // Entry is old enough to have left S3
  function automatic logic settled(int unsigned idx);
    return cycle >= alloc_cycle[idx] + 4;
  endfunction

  // Last offset the core will commit in an entry
  function automatic int last_off(int unsigned idx);
    model_entry_t ent;
    ent = m_entry[idx];
    return ent.taken ? int'(ent.cfi_off) : int'(ent.end_off);
  endfunction

  task automatic drive_inputs();
    int unsigned lane;
    int unsigned idx;
    logic        stop;

    // S3 stage
    ctrl = '0;
    ctrl.s3_valid = s3_q.valid;
    ctrl.s3_fire = s3_q.valid;
    ctrl.s3_idx = s3_q.idx;
    s3_valid = s3_q.valid;
    s3_write = '0;
    s3_write.ftq_idx = s3_q.idx;
    s3_write.pred = s3_q.blk.pred;
    s3_write.slot[0] = rand_slot(0);
    s3_write.slot[1] = rand_slot(int'(s3_write.slot[0].offset));
    s3_write.hints = hints_t'($urandom());
    s3_write.btb_hit = 1'($urandom());
    s3_write.ras = ras_ckpt_t'({$urandom(), $urandom()});
    s3_write.meta = pred_meta_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    s3_override = s3_q.valid && chance(p_override);
    if (s3_override) begin
      s3_write.pred = rand_block(s3_q.blk.start_pc).pred;
    end

    fetch_ready = chance(p_ready);
    ras_top_valid = 1'b1;
    ras_top = rand_pc();

    // Commit lanes from the oldest entries
    commit = '0;
    lane = 0;
    stop = hold_commit || !chance(p_commit) || vfp_q;
    for (int i = 0; i < m_count && !stop && lane < CommitLanes; i++) begin
      idx = (m_head + i) % Depth;
      if (m_entry[idx].done) continue;
      if (!m_entry[idx].issued || !settled(idx)) break;
      while (lane < CommitLanes && next_off[idx] <= last_off(
          idx
      )) begin
        commit_lane_t c;
        logic is_last;
        c = '0;
        is_last = next_off[idx] == last_off(idx);
        c.valid = 1'b1;
        c.ftq_idx = ftq_idx_t'(idx);
        c.offset = offset_t'(next_off[idx]);
        c.rvc = 1'b1;
        c.is_load = chance(is_last ? 40 : 25);
        c.value = {$urandom(), $urandom()};
        if (is_last && m_entry[idx].taken) begin
          c.kind = m_entry[idx].cfi_kind;
          c.rvc = m_entry[idx].cfi_rvc;
          c.taken = 1'b1;
          c.target = m_entry[idx].target;
          c.is_load = 1'b0;
        end else if (chance(15)) begin
          c.kind = CFI_COND;
          c.target = rand_pc();
          c.is_load = 1'b0;
        end
        c.last = is_last;
        commit[lane] = c;
        lane++;
        next_off[idx]++;
        if (c.is_load && chance(6)) begin
          // Stop behind a load whose value the backend will replay
          arm_replay = 1'b1;
          arm_idx = idx;
          arm_off = int'(c.offset);
          stop = 1'b1;
          break;
        end
      end
      if (next_off[idx] <= last_off(idx)) break;
    end
  endtask

  // Choose backend and predecode requests
  task automatic drive_redirects();
    int unsigned idx;
    int unsigned pick;
    be_valid = 1'b0;
    be_redirect = '0;
    pd_valid = 1'b0;
    pd_redirect = '0;

    if (force_be) begin
      be_valid = 1'b1;
      be_redirect = forced_be;
      force_be = 1'b0;
      return;
    end

    // Replay a load when nothing younger has committed
    if (vfp_q && vfp_wait_q == 0 && m_entry[vfp_idx_q].valid) begin
      be_valid = 1'b1;
      be_redirect.ftq_idx = ftq_idx_t'(vfp_idx_q);
      be_redirect.offset = offset_t'(vfp_off_q);
      be_redirect.kind = CFI_NONE;
      be_redirect.rvc = 1'b1;
      be_redirect.replay = 1'b1;
      be_redirect.target = {m_entry[vfp_idx_q].start[VaWidth-1:WindowLsb], offset_t'(vfp_off_q),
                            1'b0} + 48'd2;
      return;
    end

    if (m_count != 0 && chance(p_be)) begin
      pick = $urandom_range(m_count - 1);
      idx  = (m_head + pick) % Depth;
      if (m_entry[idx].issued && !m_entry[idx].done && next_off[idx] <= last_off(idx)) begin
        be_valid = 1'b1;
        be_redirect.ftq_idx = ftq_idx_t'(idx);
        be_redirect.offset = offset_t'($urandom_range(last_off(idx), next_off[idx]));
        be_redirect.kind = cfi_kind_e'($urandom_range(6));
        be_redirect.rvc = chance(70);
        be_redirect.taken = (be_redirect.kind == CFI_COND) ? 1'($urandom()) :
            (be_redirect.kind != CFI_NONE);
        be_redirect.replay = (be_redirect.kind == CFI_NONE) && chance(50);
        be_redirect.target = chance(50) ? m_entry[idx].target : rand_pc();
      end
    end

    if (m_count != 0 && chance(p_pd)) begin
      pick = $urandom_range(m_count - 1);
      idx  = (m_head + pick) % Depth;
      if (m_entry[idx].issued && !m_entry[idx].any &&
          next_off[idx] == int'(m_entry[idx].start[4:1])) begin
        pd_valid = 1'b1;
        pd_redirect.ftq_idx = ftq_idx_t'(idx);
        pd_redirect.cfi_valid = chance(70);
        pd_redirect.offset = offset_t'($urandom_range(15, int'(m_entry[idx].start[4:1])));
        pd_redirect.kind = cfi_kind_e'($urandom_range(4, 2));
        pd_redirect.rvc = (pd_redirect.offset == 4'd15) ? 1'($urandom()) : 1'b1;
        pd_redirect.target = rand_pc();
      end
    end

    // Stale index
    if (!be_valid && chance(p_stale)) begin
      be_valid = 1'b1;
      be_redirect = be_redirect_t'({$urandom(), $urandom(), $urandom()});
      be_redirect.ftq_idx = ftq_idx_t'(m_tail);
      if (m_count == Depth) be_valid = 1'b0;
      // Sometimes name an allocated block that fetch has not seen yet
      if (m_count != 0 && chance(50)) begin
        idx = (m_tail + Depth - 1) % Depth;
        if (!m_entry[idx].shown) begin
          be_redirect.ftq_idx = ftq_idx_t'(idx);
          be_valid = 1'b1;
          unseen_requests++;
        end
      end
    end
  endtask

  // Advance the pipeline, the core and the value flush model after an edge
  task automatic env_step();
    stage_t s2_next;
    stage_t s3_next;

    s2_next = '0;
    s3_next = s2_q;
    if (e_alloc) begin
      s2_next = '{valid: 1'b1, idx: ftq_idx_t'(step_alloc_idx), blk: alloc};
      alloc_cycle[step_alloc_idx] = cycle;
      next_off[step_alloc_idx] = int'(alloc.start_pc[4:1]);
      bypasses += (e_offer == int'(step_alloc_idx)) ? 1 : 0;
    end
    if (e_redirect) begin
      s2_next = '0;
      s3_next = '0;
      // After a redirect inside the entry the core stops at its new end
      if (!m_entry[step_redirect_idx].done && next_off[step_redirect_idx] > last_off(
              step_redirect_idx
          ) + 1) begin
        next_off[step_redirect_idx] = last_off(step_redirect_idx) + 1;
      end
    end else if (e_override) begin
      s2_next = '0;
      s3_next = '0;
    end
    s2_q = s2_next;
    s3_q = s3_next;

    // Raise a value flush request behind a committed load, or ahead of one
    if (vfp_q) begin
      if (vfp_wait_q != 0) vfp_wait_q--;
      if (e_redirect && !m_entry[vfp_idx_q].valid) vfp_q = 1'b0;
      if (e_redirect && step_redirect_idx == vfp_idx_q) vfp_q = 1'b0;
      if (!m_entry[vfp_idx_q].valid) vfp_q = 1'b0;
    end else if (arm_replay && m_entry[arm_idx].valid) begin
      vfp_q = 1'b1;
      vfp_idx_q = arm_idx;
      vfp_off_q = arm_off;
      vfp_wait_q = $urandom_range(6);
      if (m_entry[arm_idx].done) replay_after_last++;
      else replay_mid_block++;
    end else if (m_count != 0 && chance(p_be)) begin
      int unsigned idx;
      idx = (m_head + $urandom_range(m_count - 1)) % Depth;
      if (m_entry[idx].issued && !m_entry[idx].done && next_off[idx] <= last_off(idx)) begin
        vfp_q = 1'b1;
        vfp_idx_q = idx;
        vfp_off_q = $urandom_range(last_off(idx), next_off[idx]);
        vfp_wait_q = $urandom_range(6);
        replay_before_commit++;
      end
    end
    arm_replay = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Test sequence
  //--------------------------------------------------------------------------

  task automatic set_traffic(int unsigned s1, int unsigned ready, int unsigned commit_rate,
                             int unsigned be, int unsigned pd, int unsigned stale,
                             int unsigned ovr);
    p_s1 = s1;
    p_ready = ready;
    p_commit = commit_rate;
    p_be = be;
    p_pd = pd;
    p_stale = stale;
    p_override = ovr;
  endtask

  task automatic env_reset();
    s2_q = '0;
    s3_q = '0;
    vfp_q = 1'b0;
    vfp_wait_q = 0;
    arm_replay = 1'b0;
    hold_commit = 1'b0;
    force_be = 1'b0;
  endtask

  int unsigned  full_checks;
  int unsigned  expect_fetch_cycle;
  int unsigned  expect_fetch_idx;
  logic         force_be;
  be_redirect_t forced_be;

  // Hand one cycle to the cycle process and wait for it
  logic cycle_request;
  logic cycle_force_s1;

  task automatic tick(logic force_s1 = 1'b0);
    cycle_force_s1 = force_s1;
    cycle_request  = 1'b1;
    wait (!cycle_request);
  endtask

  // Run every cycle from one call site. Verilator inlines a task at each of its
  // calls, so calling the model from every tick() compiled it once per call.
  initial begin
    cycle_request = 1'b0;
    forever begin
      wait (cycle_request);
      run_cycle(cycle_force_s1);
      cycle_request = 1'b0;
    end
  end

  // One clock cycle: inputs, decision on allocation, check, edge
  task automatic run_cycle(logic force_s1);
    logic want;
    if (errors != 0) stop(1'b0);
    @(negedge clk);
    drive_inputs();
    drive_redirects();
    vflush_pending = vfp_q;
    vflush_pending_idx = ftq_idx_t'(vfp_idx_q);
    alloc_valid = 1'b0;
    alloc = rand_block(rand_pc());
    #1;
    want = force_s1 || chance(p_s1);
    alloc_valid = want && alloc_ready && !redirect_valid && !(s3_override && s3_valid);
    #1;
    model_eval();
    if (trace) show_cycle();
    compare();
    if (cycle == expect_fetch_cycle) begin
      if (!(fetch_valid && fetch_block.ftq_idx == ftq_idx_t'(expect_fetch_idx))) begin
        fail($sformatf(
             "corrected block %0d not on the fetch port two cycles after the redirect",
             expect_fetch_idx
             ));
      end else begin
        full_checks++;
        $display("full queue: corrected block %0d on the fetch port at t+2", expect_fetch_idx);
      end
    end
    if (errors != 0) stop(!trace);

    step_alloc_idx = m_tail;
    step_redirect_idx = m_req.idx;
    model_step();
    env_step();
    if (errors != 0) stop(1'b0);
    @(posedge clk);
    cycle++;
  endtask

  task automatic do_reset(int unsigned low_cycles);
    rst_n = 1'b0;
    be_valid = 1'b0;
    pd_valid = 1'b0;
    commit = '0;
    alloc_valid = 1'b0;
    s3_valid = 1'b0;
    s3_override = 1'b0;
    ctrl = '0;
    vflush_pending = 1'b0;
    repeat (low_cycles) begin
      @(negedge clk);
      #1;
      if (fetch_valid !== 1'b0 || redirect_valid !== 1'b0 || retire_valid !== 1'b0 ||
          upd_valid !== 1'b0 || fetch_flush_valid !== 1'b0) begin
        fail("outputs active in reset");
        stop(1'b0);
      end
      @(posedge clk);
      cycle++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    count_reset_losses();
    model_reset();
    env_reset();
  endtask

  // Fill the queue, redirect to the youngest entry twice
  task automatic full_queue_case();
    int unsigned youngest;
    int unsigned guard;
    int unsigned mark;
    $display("full queue: filling");
    set_traffic(100, 100, 0, 0, 0, 0, 0);
    hold_commit = 1'b1;
    vfp_q = 1'b0;
    guard = 0;
    while (m_count < (Depth - 1) || s2_q.valid || s3_q.valid || fetch_valid) begin
      tick();
      if (++guard > 300) begin
        fail("full queue: queue did not fill");
        return;
      end
    end
    if (alloc_ready !== 1'b0) fail($sformatf("full queue: ready with %0d valid entries", Depth - 1));

    // The first redirect to the youngest takes the spare entry
    youngest = (m_tail + Depth - 1) % Depth;
    force_be = 1'b1;
    forced_be = '0;
    forced_be.ftq_idx = ftq_idx_t'(youngest);
    forced_be.offset = offset_t'(last_off(youngest));
    forced_be.kind = CFI_JUMP;
    forced_be.rvc = 1'b1;
    forced_be.taken = 1'b1;
    forced_be.target = rand_pc();
    expect_fetch_cycle = cycle + 2;
    expect_fetch_idx = (youngest + 1) % Depth;
    repeat (4) tick();
    if (m_count != Depth) fail("full queue: spare entry not taken");

    // The second one finds no entry and waits for a retire
    youngest = (m_tail + Depth - 1) % Depth;
    force_be = 1'b1;
    forced_be.ftq_idx = ftq_idx_t'(youngest);
    forced_be.offset = offset_t'(last_off(youngest));
    $display("full queue: second redirect to entry %0d", youngest);
    repeat (20) begin
      tick();
      if (alloc_ready !== 1'b0 || m_count != Depth) fail("full queue: allocation before a retire");
    end
    hold_commit = 1'b0;
    set_traffic(100, 100, 100, 0, 0, 0, 0);
    mark  = retired;
    guard = 0;
    while (retired == mark && guard < 100) begin
      tick();
      guard++;
    end
    mark = allocated;
    tick();
    if (allocated != mark + 1) fail("full queue: no allocation in the cycle after the retire");
    full_checks++;
    $display("full queue: allocation resumed after the first retire");
  endtask

  // Print the cycle's inputs and expected outputs
  task automatic show_cycle();
    $display(
        "c%0d: alloc %b@%0d s3 %b@%0d ovr %b redir %b@%0d retire %b@%0d fetch %b@%0d rdy %b flush %b@%0d count %0d",
        cycle, e_alloc, m_tail, s3_valid, s3_write.ftq_idx, s3_override, e_redirect, m_req.idx,
        e_retire, m_head, e_fetch_valid, e_offer, fetch_ready, e_flush_valid, e_flush_idx, m_count);
    $display(
        "    be %b@%0d off %0d replay %b pd %b vfp %b@%0d wait %0d commit %b hold %b head done %b next %0d last %0d issued %b",
        be_valid, be_redirect.ftq_idx, be_redirect.offset, be_redirect.replay, pd_valid, vfp_q,
        vfp_idx_q, vfp_wait_q, commit[0].valid, hold_commit, m_entry[m_head].done,
        next_off[m_head], last_off(m_head), m_entry[m_head].issued);
  endtask

  // Print the traffic counters
  task automatic report();
    $display("unit_ftq: %0d cycles, %0d allocated, %0d retired, %0d squashed", cycle, allocated,
             retired, squashed);
    $display("unit_ftq: %0d redirects, %0d ignored, %0d overrides, %0d early retires, %0d bypasses",
             redirects, ignored, overrides, early_retires, bypasses);
    $display("unit_ftq: replays after the last commit %0d, mid-block %0d, before commit %0d",
             replay_after_last, replay_mid_block, replay_before_commit);
    $display(
        "unit_ftq: redirect meets retire %0d, meets commit %0d, entry in S3 %0d, both ports %0d",
        retire_collisions, commit_collisions, s3_bypasses, both_ports);
    $display("unit_ftq: requests for blocks not yet on the fetch port %0d", unseen_requests);
    $display(
        "unit_ftq: predecode meets override of its block %0d, 4-byte redirects at offset 15 %0d",
        predecode_overrides, offset15_redirects);
    $display("unit_ftq: redirected blocks still on the fetch port %0d", redirected_offers);
  endtask

  // Stop at the first failing cycle
  task automatic stop(logic show);
    $display("unit_ftq: first failure at cycle %0d, seed %0d, depth %0d, phase %0d", cycle, seed,
             Depth, phase);
    if (show) show_cycle();
    $display("unit_ftq: add +trace to this run for a log of every cycle");
    report();
    $display("unit_ftq: FAILED with %0d errors", errors);
    $fatal(1);
  endtask

  int unsigned seed;
  int unsigned resets;
  int          phase;
  int unsigned step_alloc_idx;
  int unsigned step_redirect_idx;
  logic        trace;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("unit_ftq: seed %0d", seed);
    errors = 0;
    allocated = 0;
    retired = 0;
    squashed = 0;
    redirects = 0;
    ignored = 0;
    overrides = 0;
    early_retires = 0;
    bypasses = 0;
    cycle = 0;
    resets = 0;
    full_checks = 0;
    retire_collisions = 0;
    commit_collisions = 0;
    s3_bypasses = 0;
    both_ports = 0;
    unseen_requests = 0;
    predecode_overrides = 0;
    redirected_offers = 0;
    offset15_redirects = 0;
    expect_fetch_cycle = '1;
    replay_after_last = 0;
    replay_mid_block = 0;
    replay_before_commit = 0;
    fetch_ready = 1'b0;
    ras_top = '0;
    ras_top_valid = 1'b0;
    be_redirect = '0;
    pd_redirect = '0;
    alloc = '0;
    s3_write = '0;
    vflush_pending_idx = '0;
    set_traffic(90, 70, 70, 3, 3, 1, 10);
    do_reset(3);

    for (phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: set_traffic(90, 70, 70, 3, 3, 1, 10);
        1: set_traffic(100, 30, 90, 1, 1, 0, 5);
        2: set_traffic(60, 95, 40, 8, 8, 3, 20);
        default: set_traffic(100, 100, 100, 0, 0, 0, 0);
      endcase
      $display("phase %0d: cycle %0d, retired %0d, redirects %0d, errors %0d", phase, cycle,
               retired, redirects, errors);
      repeat (Cycles / 8) tick();
      if (phase == 5) begin
        full_queue_case();
      end
      if (phase == 3 || phase == 6) begin
        $display("reset in mid-traffic at cycle %0d", cycle);
        do_reset(2);
        resets++;
      end
    end

    report();
    if (allocated != retired + squashed + m_count) begin
      fail($sformatf(
           "%0d allocated but %0d retired, %0d squashed and %0d live",
           allocated,
           retired,
           squashed,
           m_count
           ));
    end
    if (retired == 0 || redirects == 0 || early_retires == 0 || bypasses == 0 || ignored == 0 ||
        replay_after_last == 0 || replay_mid_block == 0 || full_checks < 2 ||
        retire_collisions == 0 || commit_collisions == 0 || s3_bypasses == 0 ||
                both_ports == 0 || unseen_requests == 0 || predecode_overrides == 0 ||
        offset15_redirects == 0 || redirected_offers == 0) begin
      fail("traffic did not reach every case");
    end
    if (errors != 0) begin
      $display("unit_ftq: FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("unit_ftq: PASSED");
    $finish;
  end

endmodule
