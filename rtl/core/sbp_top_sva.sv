// Top-level invariant checks

`include "sbp_assert.svh"

`ifdef SBP_ASSERT_ON

module sbp_top_sva
  import sbp_pkg::*;
  import sbp_vp_pkg::*;
(
    input logic clk_i,
    input logic pipe_clk_i,
    input logic vp_clk_i,
    input logic rst_ni,

    // FTQ events and status
    input logic                     ftq_alloc_valid_i,
    input logic                     ftq_alloc_ready_i,
    input ftq_idx_t                 ftq_tail_i,
    input logic      [FtqDepth-1:0] ftq_valid_i,
    input logic                     ftq_s3_valid_i,
    input logic                     ftq_s3_override_i,
    input ftq_idx_t                 ftq_s3_idx_i,
    input logic                     retire_valid_i,
    input ftq_idx_t                 retire_idx_i,
    input logic                     redirect_valid_i,
    // The checkpoints in the redirect are the design's own copies and are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input redirect_t                redirect_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // History state
    input logic        [    GhistBits-1:0] ghist_i,
    input logic        [GhistPtrWidth-1:0] ghist_ptr_i,
    input logic        [    PhistBits-1:0] phist_i,
    input logic        [PhistPtrWidth-1:0] phist_ptr_i,
    input tage_folds_t                     folds_i,

    // Return stack state and its S3 operations
    input logic     [      RasCommitPtrWidth-1:0] ras_ptr_i,
    input logic     [        RasCommitPtrWidth:0] ras_depth_i,
    input logic     [                VaWidth-1:1] ras_top_i,
    input logic     [        RasSpecPtrWidth-1:0] ras_tosr_i,
    input logic                                   ras_tosr_spec_i,
    input logic     [           RasSpecDepth-1:0] ras_live_i,
    // Queue entries as sbp_ras packs them: address, link, link in the queue
    input logic     [VaWidth+RasSpecPtrWidth-1:0] ras_spec_i        [  RasSpecDepth],
    input logic     [                VaWidth-1:1] ras_stack_i       [RasCommitDepth],
    input logic                                   s3_valid_i,
    input logic                                   s3_fire_i,
    input ftq_idx_t                               s3_idx_i,
    input logic                                   ras_s3_push_i,
    input logic                                   ras_s3_pop_i,
    // Bit 0 of a return address is never stored
    /* verilator lint_off UNUSEDSIGNAL */
    input va_t                                    ras_s3_push_addr_i,
    // Only the valid, tag and offset of each way are checked
    input vp_row_t                                vp_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                   vp_row_write_i
);

  localparam int unsigned HistWindow = TageHistLen[TageTables-1];
  localparam int unsigned PathWindow = $bits(path_hist_t);
  localparam int unsigned SeqWidth = 32;

  typedef logic [HistWindow-1:0] hist_window_t;
  typedef logic [PathWindow-1:0] path_window_t;
  typedef logic [GhistPtrWidth-1:0] ghist_ptr_t;
  typedef logic [PhistPtrWidth-1:0] phist_ptr_t;
  typedef logic [VaWidth-1:1] ret_addr_t;

  typedef struct packed {
    ret_addr_t                  addr;
    logic [RasSpecPtrWidth-1:0] link;
    logic                       link_spec;
  } ras_entry_t;

  // The 32-level stack of the return-stack chapter
  typedef struct packed {
    ret_addr_t [RasCommitDepth-1:0] level;
    logic [RasCommitPtrWidth-1:0]   ptr;
    logic [RasCommitPtrWidth:0]     depth;
  } ras_stack_t;

  //--------------------------------------------------------------------------
  // FTQ events
  //--------------------------------------------------------------------------

  logic     override_accept;
  logic     cut;
  ftq_idx_t cut_idx;
  logic     alloc;

  // An allocation is ignored in a cycle that cuts the queue
  assign override_accept = ftq_s3_valid_i && ftq_s3_override_i && !redirect_valid_i;
  assign cut = redirect_valid_i || override_accept;
  assign cut_idx = redirect_valid_i ? redirect_i.ftq_idx : ftq_s3_idx_i;
  assign alloc = ftq_alloc_valid_i && ftq_alloc_ready_i && !cut;

  //--------------------------------------------------------------------------
  // History recompute
  //--------------------------------------------------------------------------

  hist_window_t ghist_window;
  path_window_t phist_window;
  tage_folds_t  folds_recomputed;

  localparam int unsigned GhistSkip = GhistBits - HistWindow;
  localparam int unsigned PhistSkip = PhistBits - PathWindow;

  logic [GhistPtrWidth:0] ghist_shift;
  logic [PhistPtrWidth:0] phist_shift;

  // Cut the newest bits out of both buffers, oldest at bit 0 and newest at the top
  assign ghist_shift  = {1'b0, ghist_ptr_i} + (GhistPtrWidth + 1)'(GhistSkip);
  assign phist_shift  = {1'b0, phist_ptr_i} + (PhistPtrWidth + 1)'(PhistSkip);
  assign ghist_window = hist_window_t'({ghist_i, ghist_i} >> ghist_shift);
  assign phist_window = path_window_t'({phist_i, phist_i} >> phist_shift);

  // Fold every table's history length into its index and tag widths
  for (genvar t = 0; t < TageTables; t++) begin : g_fold
    localparam int unsigned Length = TageHistLen[t];
    localparam int unsigned IdxChunks = (Length + TageIdxWidth - 1) / TageIdxWidth;
    localparam int unsigned TagChunks = (Length + TageTagWidth - 1) / TageTagWidth;
    localparam hist_window_t Keep = ~((hist_window_t'(1) << (HistWindow - Length)) - 1'b1);

    logic [HistWindow+TageTagWidth-1:0] padded;
    logic [           TageIdxWidth-1:0] idx_reversed;
    logic [           TageTagWidth-1:0] tag_reversed;

    // Pad below the oldest bit so that the last chunk is filled with zeros
    assign padded = {ghist_window & Keep, TageTagWidth'(0)};

    // XOR the chunks, starting with the newest
    always_comb begin
      idx_reversed = '0;
      for (int k = 0; k < IdxChunks; k++) begin
        idx_reversed = idx_reversed ^
            padded[HistWindow+TageTagWidth-(k+1)*TageIdxWidth+:TageIdxWidth];
      end
      tag_reversed = '0;
      for (int k = 0; k < TagChunks; k++) begin
        tag_reversed = tag_reversed ^
            padded[HistWindow+TageTagWidth-(k+1)*TageTagWidth+:TageTagWidth];
      end
    end

    // Reverse each chunk sum, because the newest bit of a chunk is its top bit
    for (genvar j = 0; j < TageIdxWidth; j++) begin : g_idx
      assign folds_recomputed.idx[t][j] = idx_reversed[TageIdxWidth-1-j];
    end
    for (genvar j = 0; j < TageTagWidth; j++) begin : g_tag
      assign folds_recomputed.tag[t][j] = tag_reversed[TageTagWidth-1-j];
    end
  end

  //--------------------------------------------------------------------------
  // History checkpoints
  //--------------------------------------------------------------------------

  hist_window_t shadow_window_q[FtqDepth];
  path_window_t shadow_path_q  [FtqDepth];
  ghist_ptr_t   shadow_gptr_q  [FtqDepth];
  phist_ptr_t   shadow_pptr_q  [FtqDepth];

  // Copy the history that each block sees when it is allocated
  always_ff @(posedge pipe_clk_i) begin
    if (alloc) begin
      shadow_window_q[ftq_tail_i] <= ghist_window;
      shadow_path_q[ftq_tail_i]   <= phist_window;
      shadow_gptr_q[ftq_tail_i]   <= ghist_ptr_i;
      shadow_pptr_q[ftq_tail_i]   <= phist_ptr_i;
    end
  end

  // Apply the corrected outcome to the checkpoint of the redirected entry
  hist_window_t       restored_window;
  path_window_t       restored_path;
  ghist_ptr_t         restored_gptr;
  phist_ptr_t         restored_pptr;
  logic               path_taken;
  logic         [1:0] path_bits;

  always_comb begin
    hist_window_t base_window;
    path_window_t base_path;
    base_window = shadow_window_q[redirect_i.ftq_idx];
    base_path   = shadow_path_q[redirect_i.ftq_idx];

    unique case (redirect_i.push.count)
      2'd1: restored_window = {redirect_i.push.bits[0], base_window[HistWindow-1:1]};
      2'd2:
      restored_window = {
        redirect_i.push.bits[1], redirect_i.push.bits[0], base_window[HistWindow-1:2]
      };
      default: restored_window = base_window;
    endcase
    restored_gptr = shadow_gptr_q[redirect_i.ftq_idx] + GhistPtrWidth'(redirect_i.push.count);

    // A value replay ends its block at a load, so it writes no path bits
    path_taken = redirect_i.taken && !redirect_i.replay;
    path_bits = redirect_i.target[2:1] ^ redirect_i.target[4:3] ^ redirect_i.target[6:5] ^
        redirect_i.target[8:7];
    restored_path = path_taken ? {path_bits[1], path_bits[0], base_path[PathWindow-1:2]} :
        base_path;
    restored_pptr = shadow_pptr_q[redirect_i.ftq_idx] + (path_taken ? PhistPtrWidth'(2) : '0);
  end

  logic         hist_check_q;
  hist_window_t expect_window_q;
  path_window_t expect_path_q;
  ghist_ptr_t   expect_gptr_q;
  phist_ptr_t   expect_pptr_q;

  always_ff @(posedge pipe_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_check_q <= 1'b0;
    end else begin
      hist_check_q <= redirect_valid_i;
    end
  end

  always_ff @(posedge pipe_clk_i) begin
    if (redirect_valid_i) begin
      expect_window_q <= restored_window;
      expect_path_q   <= restored_path;
      expect_gptr_q   <= restored_gptr;
      expect_pptr_q   <= restored_pptr;
    end
  end

  //--------------------------------------------------------------------------
  // Return stack
  //--------------------------------------------------------------------------

  ret_addr_t  [   RasCommitDepth-1:0] ras_level_q;
  logic       [RasCommitPtrWidth-1:0] ras_ptr_q;
  logic       [  RasCommitPtrWidth:0] ras_depth_q;
  ras_stack_t                         ras_q;
  ras_stack_t                         ras_d;
  ras_stack_t                         ras_shadow_q[FtqDepth];
  logic                               ras_check_q;

  assign ras_q = '{level: ras_level_q, ptr: ras_ptr_q, depth: ras_depth_q};

  // Follow the S3 operations, or restore a checkpoint and apply the corrected call or return
  always_comb begin
    ras_stack_t base;
    logic       push;
    logic       pop;
    ret_addr_t  push_addr;
    base = ras_q;
    push = ras_s3_push_i && s3_fire_i;
    pop = ras_s3_pop_i && s3_fire_i;
    push_addr = ras_s3_push_addr_i[VaWidth-1:1];

    // Take the live stack when the redirected block is in S3, because its copy is written only
    // at the end of this cycle
    if (redirect_valid_i) begin
      base = (s3_valid_i && s3_idx_i == redirect_i.ftq_idx) ? ras_q :
          ras_shadow_q[redirect_i.ftq_idx];
      push = redirect_i.taken && (redirect_i.kind == CFI_CALL || redirect_i.kind == CFI_ICALL);
      pop = redirect_i.taken && redirect_i.kind == CFI_RET;
      push_addr = {redirect_i.start_pc[VaWidth-1:WindowLsb], redirect_i.offset} +
          (redirect_i.rvc ? ret_addr_t'(1) : ret_addr_t'(2));
    end

    ras_d = base;
    if (push) begin
      ras_d.ptr = base.ptr + 1'b1;
      ras_d.level[ras_d.ptr] = push_addr;
      if (base.depth != (RasCommitPtrWidth + 1)'(RasCommitDepth)) begin
        ras_d.depth = base.depth + 1'b1;
      end
    end else if (pop && base.depth != '0) begin
      ras_d.ptr   = base.ptr - 1'b1;
      ras_d.depth = base.depth - 1'b1;
    end
  end

  always_ff @(posedge pipe_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ras_ptr_q   <= '0;
      ras_depth_q <= '0;
      ras_check_q <= 1'b0;
    end else begin
      ras_ptr_q   <= ras_d.ptr;
      ras_depth_q <= ras_d.depth;
      ras_check_q <= redirect_valid_i;
    end
  end

  // Levels are read only below the depth, so they need no reset
  always_ff @(posedge pipe_clk_i) begin
    ras_level_q <= ras_d.level;
    if (s3_valid_i) begin
      ras_shadow_q[s3_idx_i] <= ras_q;
    end
  end

  logic ras_match;

  assign ras_match = ras_ptr_i == ras_q.ptr && ras_depth_i == ras_q.depth &&
      (ras_q.depth == '0 || ras_top_i == ras_q.level[ras_q.ptr]);

  // Read every level of the design's stack by following its pops: a live queue entry gives its
  // address and link, anything else falls back to the committed stack
  ret_addr_t [RasCommitDepth-1:0] ras_design_level;

  always_comb begin
    logic [  RasSpecPtrWidth-1:0] entry;
    logic                         entry_spec;
    logic [RasCommitPtrWidth-1:0] position;
    entry = ras_tosr_i;
    entry_spec = ras_tosr_spec_i;
    position = ras_ptr_i;
    for (int k = 0; k < RasCommitDepth; k++) begin
      ras_entry_t queued;
      queued = ras_entry_t'(ras_spec_i[entry]);
      if (entry_spec && ras_live_i[entry]) begin
        ras_design_level[k] = queued.addr;
        entry_spec = queued.link_spec;
        entry = queued.link;
      end else begin
        ras_design_level[k] = ras_stack_i[position];
        entry_spec = 1'b0;
      end
      position = position - 1'b1;
    end
  end

  // Compare every level below the depth with the checker's stack
  logic ras_levels_match;

  always_comb begin
    ras_levels_match = 1'b1;
    for (int k = 0; k < RasCommitDepth; k++) begin
      if ((RasCommitPtrWidth + 1)'(k) < ras_q.depth &&
          ras_design_level[k] != ras_q.level[ras_q.ptr-RasCommitPtrWidth'(k)]) begin
        ras_levels_match = 1'b0;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Value store rows
  //--------------------------------------------------------------------------

  logic vp_duplicate;

  // Compare every pair of ways, narrow and wide, in the row being written
  always_comb begin
    vp_meta_t way_meta[VpWays];
    for (int w = 0; w < VpNarrowWays; w++) begin
      way_meta[w] = vp_row_i.narrow[w].meta;
    end
    way_meta[VpWideWay] = vp_row_i.wide.meta;

    vp_duplicate = 1'b0;
    for (int a = 0; a < VpWays; a++) begin
      for (int b = a + 1; b < VpWays; b++) begin
        if (way_meta[a].valid && way_meta[b].valid && way_meta[a].tag == way_meta[b].tag &&
            way_meta[a].offset == way_meta[b].offset) begin
          vp_duplicate = 1'b1;
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // FTQ scoreboard
  //--------------------------------------------------------------------------

  logic     [FtqDepth-1:0] live_q;
  logic     [FtqDepth-1:0] live_d;
  logic     [SeqWidth-1:0] seq_q        [FtqDepth];
  logic     [SeqWidth-1:0] next_seq_q;
  logic                    oldest_found;
  ftq_idx_t                oldest_idx;

  // Find the oldest live entry by allocation number
  always_comb begin
    oldest_found = 1'b0;
    oldest_idx   = '0;
    for (int e = 0; e < FtqDepth; e++) begin
      if (live_q[e] && (!oldest_found || $signed(seq_q[e] - seq_q[oldest_idx]) < 0)) begin
        oldest_found = 1'b1;
        oldest_idx   = ftq_idx_t'(e);
      end
    end
  end

  // Squash the entries allocated after the cut, retire, then allocate
  always_comb begin
    live_d = live_q;
    if (cut) begin
      for (int e = 0; e < FtqDepth; e++) begin
        if ($signed(seq_q[e] - seq_q[cut_idx]) > 0) begin
          live_d[e] = 1'b0;
        end
      end
    end
    if (retire_valid_i) begin
      live_d[retire_idx_i] = 1'b0;
    end
    if (alloc) begin
      live_d[ftq_tail_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      next_seq_q <= '0;
    end else begin
      live_q <= live_d;
      if (alloc) begin
        next_seq_q <= next_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      seq_q[ftq_tail_i] <= next_seq_q;
    end
  end

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

  // History, folds and return stack after a redirect
  `SBP_ASSERT(FoldsFromBuffer_A, folds_i == folds_recomputed, pipe_clk_i, rst_ni)
  `SBP_ASSERT(RedirectGlobalHistory_A,
              hist_check_q |-> ghist_ptr_i == expect_gptr_q && ghist_window == expect_window_q,
              pipe_clk_i, rst_ni)
  `SBP_ASSERT(RedirectPathHistory_A,
              hist_check_q |-> phist_ptr_i == expect_pptr_q && phist_window == expect_path_q,
              pipe_clk_i, rst_ni)
  `SBP_ASSERT(RedirectReturnStack_A, ras_check_q |-> ras_match, pipe_clk_i, rst_ni)
  `SBP_ASSERT(RedirectReturnLevels_A, ras_check_q |-> ras_levels_match, pipe_clk_i, rst_ni)
  `SBP_ASSERT(ReturnStackFollows_A, !ras_check_q |-> ras_match, pipe_clk_i, rst_ni)

  // One value entry per load across the narrow and wide ways
  `SBP_ASSERT_NEVER(ValueEntryUnique_A, vp_row_write_i && vp_duplicate, vp_clk_i, rst_ni)

  // Every FTQ entry retires or squashes once, in order
  `SBP_ASSERT(FtqRetireOldest_A, retire_valid_i |-> oldest_found && retire_idx_i == oldest_idx,
              clk_i, rst_ni)
  `SBP_ASSERT(FtqCutLive_A, cut |-> live_q[cut_idx], clk_i, rst_ni)
  `SBP_ASSERT(FtqAllocFree_A, alloc |-> !live_q[ftq_tail_i], clk_i, rst_ni)
  `SBP_ASSERT(FtqLiveMatch_A, ftq_valid_i == live_q, clk_i, rst_ni)

endmodule

bind sbp_top sbp_top_sva u_top_sva (
    .clk_i             (clk_i),
    .pipe_clk_i        (u_hist.clk_i),
    .vp_clk_i          (u_vp.clk_i),
    .rst_ni            (u_ftq.rst_ni),
    .ftq_alloc_valid_i (u_ftq.alloc_valid_i),
    .ftq_alloc_ready_i (u_ftq.alloc_ready_o),
    .ftq_tail_i        (u_ftq.tail_o),
    .ftq_valid_i       (u_ftq.valid_q),
    .ftq_s3_valid_i    (u_ftq.s3_valid_i),
    .ftq_s3_override_i (u_ftq.s3_override_i),
    .ftq_s3_idx_i      (u_ftq.s3_write_i.ftq_idx),
    .retire_valid_i    (u_ftq.retire_valid_o),
    .retire_idx_i      (u_ftq.retire_idx_o),
    .redirect_valid_i  (u_ftq.redirect_valid_o),
    .redirect_i        (u_ftq.redirect_o),
    .ghist_i           (u_hist.ghist_q),
    .ghist_ptr_i       (u_hist.ghist_ptr_q),
    .phist_i           (u_hist.phist_q),
    .phist_ptr_i       (u_hist.phist_ptr_q),
    .folds_i           (u_hist.folds_q),
    .ras_ptr_i         (u_ras.ptr_q.commit_ptr),
    .ras_depth_i       (u_ras.ptr_q.commit_depth),
    .ras_top_i         (u_ras.top_addr),
    .ras_tosr_i        (u_ras.ptr_q.tosr),
    .ras_tosr_spec_i   (u_ras.ptr_q.tosr_spec),
    .ras_live_i        (u_ras.live),
    .ras_spec_i        (u_ras.spec_q),
    .ras_stack_i       (u_ras.stack_q),
    .s3_valid_i        (u_ras.ctrl_i.s3_valid),
    .s3_fire_i         (u_ras.ctrl_i.s3_fire),
    .s3_idx_i          (u_ras.ctrl_i.s3_idx),
    .ras_s3_push_i     (u_ras.s3_push_i),
    .ras_s3_pop_i      (u_ras.s3_pop_i),
    .ras_s3_push_addr_i(u_ras.s3_push_addr_i),
    .vp_row_i          (u_vp.u_store.wbb_write_row),
    .vp_row_write_i    (u_vp.u_store.wbb_write)
);

`endif
