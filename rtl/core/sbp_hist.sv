// Speculative global and path history

`include "sbp_assert.svh"

module sbp_hist
  import sbp_pkg::*;
#(
    // Tagged tables with folds, from the shortest history
    parameter int unsigned Tables     = TageTables,
    parameter int unsigned GlobalBits = GhistBits
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // Only the S1 fire and S2 valid bits of the stage control are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pipe_ctrl_t  ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s1_push_valid_i,
    input  hist_push_t  s1_push_i,
    input  path_push_t  s1_target_i,
    input  logic        override_i,
    input  hist_push_t  override_push_i,
    input  path_push_t  override_target_i,
    input  logic        redirect_valid_i,
    // A redirect restores history from its checkpoint, push and target only
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_t   redirect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hist_ckpt_t  ckpt_o,
    output tage_folds_t folds_o,
    output path_hist_t  path_hist_o
);

  localparam int unsigned HistWindow = TageHistLen[Tables-1];
  localparam int unsigned GlobalPtrWidth = $clog2(GlobalBits);
  localparam int unsigned PathOutBits = $bits(path_hist_t);
  localparam int unsigned FoldPosWidth = $clog2(TageTagWidth + 1);

  // Fold bit that the oldest history bit of each length occupies
  function automatic int unsigned out_position(int unsigned length, int unsigned width);
    return length % width;
  endfunction

  typedef logic [FoldPosWidth-1:0] fold_pos_t;
  typedef fold_pos_t pos_table_t[Tables];

  function automatic pos_table_t out_positions(int unsigned width);
    pos_table_t positions;
    for (int t = 0; t < Tables; t++) begin
      positions[t] = FoldPosWidth'(out_position(TageHistLen[t], width));
    end
    return positions;
  endfunction

  localparam pos_table_t IdxOutPos = out_positions(TageIdxWidth);
  localparam pos_table_t TagOutPos = out_positions(TageTagWidth);

  typedef logic [GlobalBits-1:0] ghist_t;
  typedef logic [PhistBits-1:0] phist_t;
  typedef logic [GlobalPtrWidth-1:0] ghist_ptr_t;
  typedef logic [PhistPtrWidth-1:0] phist_ptr_t;
  typedef logic [HistWindow-1:0] hist_window_t;
  typedef logic [Tables-1:0][1:0] leave_t;

  // Folds of the kept tables, laid out as tage_folds_t at the full size
  typedef struct packed {
    logic [Tables-1:0][TageIdxWidth-1:0] idx;
    logic [Tables-1:0][TageTagWidth-1:0] tag;
  } fold_set_t;

  // History a block saw in S1, kept while it is in S2 and S3
  typedef struct packed {
    fold_set_t  folds;
    leave_t     leave;
    ghist_ptr_t ghist_ptr;
    phist_ptr_t phist_ptr;
  } snapshot_t;

  ghist_t             ghist_q;
  ghist_t             ghist_d;
  ghist_ptr_t         ghist_ptr_q;
  ghist_ptr_t         ghist_ptr_d;
  phist_t             phist_q;
  phist_t             phist_d;
  phist_ptr_t         phist_ptr_q;
  phist_ptr_t         phist_ptr_d;
  fold_set_t          folds_q;
  fold_set_t          folds_d;
  snapshot_t          s1_snap;
  snapshot_t          s2_snap_q;
  snapshot_t          s3_snap_q;

  leave_t             s1_leave;
  hist_window_t       restore_window;
  ghist_ptr_t         restore_ptr;
  fold_set_t          restore_base;
  leave_t             restore_leave;
  fold_set_t          restore_folds;
  fold_set_t          s1_folds;
  fold_set_t          override_folds;

  logic               write_en;
  ghist_ptr_t         write_ptr;
  hist_push_t         write_push;
  logic               path_en;
  phist_ptr_t         path_ptr;
  logic         [1:0] path_bits;

  // Rotate right by a variable amount in log stages
  function automatic ghist_t ghist_rotate(ghist_t value, ghist_ptr_t amount);
    ghist_t result;
    result = value;
    for (int k = 0; k < GlobalPtrWidth; k++) begin
      if (amount[k]) begin
        result = (result >> (1 << k)) | (result << (GlobalBits - (1 << k)));
      end
    end
    return result;
  endfunction

  function automatic phist_t phist_rotate(phist_t value, phist_ptr_t amount);
    phist_t result;
    result = value;
    for (int k = 0; k < PhistPtrWidth; k++) begin
      if (amount[k]) begin
        result = (result >> (1 << k)) | (result << (PhistBits - (1 << k)));
      end
    end
    return result;
  endfunction

  // Newest global history bits first, as seen at a write position
  function automatic hist_window_t ghist_window(ghist_t buffer, ghist_ptr_t ptr);
    ghist_t reversed;
    // Bits older than the longest history length are not folded
    /* verilator lint_off UNUSEDSIGNAL */
    ghist_t rotated;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int i = 0; i < GlobalBits; i++) begin
      reversed[i] = buffer[GlobalBits-1-i];
    end
    rotated = ghist_rotate(reversed, -ptr);
    return rotated[HistWindow-1:0];
  endfunction

  // History bits that land on one fold bit
  function automatic hist_window_t fold_mask(int unsigned length, int unsigned width,
                                             int unsigned position);
    hist_window_t mask;
    mask = '0;
    for (int i = 0; i < HistWindow; i++) begin
      mask[i] = i < length && i % width == position;
    end
    return mask;
  endfunction

  // Shift one bit into a fold and cancel the bit that leaves its length
  function automatic logic [TageTagWidth-1:0] fold_step(logic [TageTagWidth-1:0] fold,
                                                        fold_pos_t width, fold_pos_t out_pos,
                                                        logic in_bit, logic out_bit);
    logic [TageTagWidth-1:0] result;
    result = '0;
    for (int i = 1; i < TageTagWidth; i++) begin
      if (i < width) begin
        result[i] = fold[i-1];
      end
    end
    result[0] = fold[width-1] ^ in_bit;
    result[out_pos] = result[out_pos] ^ out_bit;
    return result;
  endfunction

  function automatic logic [TageTagWidth-1:0] fold_push(logic [TageTagWidth-1:0] fold,
                                                        fold_pos_t width, fold_pos_t out_pos,
                                                        hist_push_t push, logic [1:0] leave);
    logic [TageTagWidth-1:0] result;
    result = fold;
    if (push.count != 2'd0) begin
      result = fold_step(result, width, out_pos, push.bits[0], leave[0]);
    end
    if (push.count == 2'd2) begin
      result = fold_step(result, width, out_pos, push.bits[1], leave[1]);
    end
    return result;
  endfunction

  // Advance every fold by one block push
  function automatic fold_set_t advance(fold_set_t folds, hist_push_t push, leave_t leave);
    fold_set_t result;
    // Index folds are advanced at tag width and truncated
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TageTagWidth-1:0] widened;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int t = 0; t < Tables; t++) begin
      widened = fold_push(TageTagWidth'(folds.idx[t]), FoldPosWidth'(TageIdxWidth), IdxOutPos[t],
                          push, leave[t]);
      result.idx[t] = widened[TageIdxWidth-1:0];
      result.tag[t] =
          fold_push(folds.tag[t], FoldPosWidth'(TageTagWidth), TagOutPos[t], push, leave[t]);
    end
    return result;
  endfunction

  // Two path bits from a taken target
  function automatic logic [1:0] path_hash(logic [8:1] target);
    return target[2:1] ^ target[4:3] ^ target[6:5] ^ target[8:7];
  endfunction

  // Read the bits leaving each length at the current position
  always_comb begin
    for (int t = 0; t < Tables; t++) begin
      s1_leave[t][0] = ghist_q[ghist_ptr_q-GlobalPtrWidth'(TageHistLen[t])];
      s1_leave[t][1] = ghist_q[ghist_ptr_q-GlobalPtrWidth'(TageHistLen[t]-1)];
    end
  end

  assign s1_snap = '{
          folds: folds_q,
          leave: s1_leave,
          ghist_ptr: ghist_ptr_q,
          phist_ptr: phist_ptr_q
      };

  // Recompute the folds at a restored position
  assign restore_ptr = GlobalPtrWidth'(redirect_i.hist.ghist_ptr);
  assign restore_window = ghist_window(ghist_q, restore_ptr);
  for (genvar t = 0; t < Tables; t++) begin : g_restore
    for (genvar j = 0; j < TageIdxWidth; j++) begin : g_idx
      localparam hist_window_t Mask = fold_mask(TageHistLen[t], TageIdxWidth, j);
      assign restore_base.idx[t][j] = ^(restore_window & Mask);
    end
    for (genvar j = 0; j < TageTagWidth; j++) begin : g_tag
      localparam hist_window_t Mask = fold_mask(TageHistLen[t], TageTagWidth, j);
      assign restore_base.tag[t][j] = ^(restore_window & Mask);
    end
  end

  always_comb begin
    for (int t = 0; t < Tables; t++) begin
      restore_leave[t][0] = restore_window[TageHistLen[t]-1];
      restore_leave[t][1] = restore_window[TageHistLen[t]-2];
    end
  end

  assign restore_folds  = advance(restore_base, redirect_i.push, restore_leave);
  assign s1_folds       = advance(folds_q, s1_push_i, s1_leave);
  assign override_folds = advance(s3_snap_q.folds, override_push_i, s3_snap_q.leave);

  // Pick the source of this cycle's history change
  always_comb begin
    write_en    = 1'b0;
    write_ptr   = ghist_ptr_q;
    write_push  = s1_push_i;
    path_en     = 1'b0;
    path_ptr    = phist_ptr_q;
    path_bits   = path_hash(s1_target_i.target[8:1]);
    folds_d     = folds_q;
    ghist_ptr_d = ghist_ptr_q;
    phist_ptr_d = phist_ptr_q;

    if (redirect_valid_i) begin
      write_en   = 1'b1;
      write_ptr  = restore_ptr;
      write_push = redirect_i.push;
      // A value replay ends the block at a load, so nothing is taken
      path_en    = redirect_i.taken && !redirect_i.replay;
      path_ptr   = redirect_i.hist.phist_ptr;
      path_bits  = path_hash(redirect_i.target[8:1]);
      folds_d    = restore_folds;
    end else if (override_i) begin
      write_en   = 1'b1;
      write_ptr  = s3_snap_q.ghist_ptr;
      write_push = override_push_i;
      path_en    = override_target_i.taken;
      path_ptr   = s3_snap_q.phist_ptr;
      path_bits  = path_hash(override_target_i.target[8:1]);
      folds_d    = override_folds;
    end else if (s1_push_valid_i) begin
      write_en = 1'b1;
      path_en  = s1_target_i.taken;
      folds_d  = s1_folds;
    end

    if (write_en) begin
      ghist_ptr_d = write_ptr + GlobalPtrWidth'(write_push.count);
    end
    if (write_en || path_en) begin
      phist_ptr_d = path_ptr + (path_en ? PhistPtrWidth'(PhistPerCfi) : '0);
    end
  end

  // Write the pushed bits into the buffers
  always_comb begin
    ghist_d = ghist_q;
    if (write_en && write_push.count != 2'd0) begin
      ghist_d[write_ptr] = write_push.bits[0];
    end
    if (write_en && write_push.count == 2'd2) begin
      ghist_d[write_ptr+1'b1] = write_push.bits[1];
    end

    phist_d = phist_q;
    if (path_en) begin
      phist_d[path_ptr]      = path_bits[0];
      phist_d[path_ptr+1'b1] = path_bits[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghist_q     <= '0;
      ghist_ptr_q <= '0;
      phist_q     <= '0;
      phist_ptr_q <= '0;
      folds_q     <= '0;
    end else begin
      ghist_q     <= ghist_d;
      ghist_ptr_q <= ghist_ptr_d;
      phist_q     <= phist_d;
      phist_ptr_q <= phist_ptr_d;
      folds_q     <= folds_d;
    end
  end

  // Carry the S1 snapshot with the block, which S2 and S3 never stall
  always_ff @(posedge clk_i) begin
    if (s1_push_valid_i) begin
      s2_snap_q <= s1_snap;
    end
    if (ctrl_i.s2_valid) begin
      s3_snap_q <= s2_snap_q;
    end
  end

  // Outputs
  assign ckpt_o = '{ghist_ptr: GhistPtrWidth'(ghist_ptr_q), phist_ptr: phist_ptr_q};

  // Give the tables left out at a reduced size zero folds
  always_comb begin
    folds_o = '0;
    for (int t = 0; t < Tables; t++) begin
      folds_o.idx[t] = folds_q.idx[t];
      folds_o.tag[t] = folds_q.tag[t];
    end
  end

  always_comb begin
    phist_t reversed;
    // Only the newest path bits leave the unit
    /* verilator lint_off UNUSEDSIGNAL */
    phist_t rotated;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int i = 0; i < PhistBits; i++) begin
      reversed[i] = phist_q[PhistBits-1-i];
    end
    rotated = phist_rotate(reversed, -phist_ptr_q);
    path_hist_o = rotated[PathOutBits-1:0];
  end

  // Keep the longest history and every in-flight push inside the buffer
  if (Tables < 1 || Tables > TageTables) begin : g_bad_tables
    $error("history folds need 1 to %0d tables", TageTables);
  end
  if (GlobalBits != 2 ** GlobalPtrWidth || GlobalBits > GhistBits ||
      HistWindow + 2 * FtqDepth > GlobalBits) begin : g_bad_global_bits
    $error(
        "global history of %0d bits cannot hold %0d history bits and the FTQ's pushes",
        GlobalBits,
        HistWindow
    );
  end

  // Assertions
  `SBP_ASSERT(S1PushOnFire_A, s1_push_valid_i == ctrl_i.s1_fire)
  `SBP_ASSERT_NEVER(OverrideWithS1Push_A, override_i && s1_push_valid_i)
  `SBP_ASSERT_NEVER(OverrideWithoutS3_A, override_i && !ctrl_i.s3_valid)
  `SBP_ASSERT_NEVER(S1PushCount_A, s1_push_valid_i && s1_push_i.count == 2'd3)
  `SBP_ASSERT_NEVER(OverridePushCount_A, override_i && override_push_i.count == 2'd3)
  `SBP_ASSERT_NEVER(RedirectPushCount_A, redirect_valid_i && redirect_i.push.count == 2'd3)
  `SBP_ASSERT_KNOWN(FoldsKnown_A, folds_q)
  `SBP_ASSERT_KNOWN(PathHistKnown_A, path_hist_o)

`ifdef SBP_ASSERT_ON
  // Compare the incremental folds with a full recompute every cycle
  fold_set_t    folds_check;
  hist_window_t check_window;
  assign check_window = ghist_window(ghist_q, ghist_ptr_q);

  for (genvar t = 0; t < Tables; t++) begin : g_check
    for (genvar j = 0; j < TageIdxWidth; j++) begin : g_idx
      localparam hist_window_t Mask = fold_mask(TageHistLen[t], TageIdxWidth, j);
      assign folds_check.idx[t][j] = ^(check_window & Mask);
    end
    for (genvar j = 0; j < TageTagWidth; j++) begin : g_tag
      localparam hist_window_t Mask = fold_mask(TageHistLen[t], TageTagWidth, j);
      assign folds_check.tag[t][j] = ^(check_window & Mask);
    end
  end
  `SBP_ASSERT(FoldsMatchRecompute_A, folds_q == folds_check)
`endif

endmodule
