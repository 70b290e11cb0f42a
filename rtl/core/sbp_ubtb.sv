// Micro-BTB

`include "sbp_assert.svh"

module sbp_ubtb
  import sbp_pkg::*;
#(
    parameter int unsigned Entries     = UbtbEntries,
    parameter int unsigned HintWindows = 1024
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // Only the micro-BTB enable is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t        cfg_i,
    // The answer depends on the PC alone, so the other lookup fields are unused
    input  lookup_req_t lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ubtb_rsp_t   rsp_o,
    // Training matches the start PC again, because the entry that answered in
    // S1 may have been replaced by the time the block reaches S3
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubtb_train_t train_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TagWidth = 12;
  localparam int unsigned WindowTagWidth = TagWidth - OffsetWidth;
  localparam int unsigned TargetLsb = 1;
  localparam int unsigned TargetMsb = 19;
  localparam int unsigned TargetLowWidth = TargetMsb - TargetLsb + 1;
  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int unsigned PlruBits = Entries - 1;
  localparam offset_t LastOffset = offset_t'(HalfwordsPerWindow - 1);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [PlruBits-1:0] plru_t;

  // End offset and push bits are rebuilt from the other fields on a hit
  typedef struct packed {
    tag_t                      tag;
    logic                      straddle;
    logic                      taken;
    offset_t                   cfi_off;
    cfi_kind_e                 cfi_kind;
    logic                      cfi_rvc;
    logic [TargetLowWidth-1:0] target_low;
    logic [1:0]                push_count;
    hints_t                    hints;
  } entry_t;

  entry_t [Entries-1:0] entry_q;
  entry_t [Entries-1:0] entry_d;
  logic   [Entries-1:0] entry_we;
  logic   [Entries-1:0] valid_q;
  logic   [Entries-1:0] valid_d;
  plru_t                plru_q;
  plru_t                plru_d;

  tag_t                 lookup_tag;
  logic   [Entries-1:0] lookup_match;
  index_t               lookup_index;
  entry_t               hit_entry;
  logic                 lookup_hit;
  va_t                  fall_through;
  hints_t               window_hints;

  tag_t                 train_tag;
  logic   [Entries-1:0] train_match;
  logic                 train_found;
  index_t               train_match_index;
  logic                 train_keep;
  logic                 has_invalid;
  index_t               first_invalid;
  index_t               plru_victim;
  index_t               train_index;
  logic                 train_write;
  entry_t               train_entry;

  // Keep the start offset exact and fold the window address onto the rest.
  // An alias then always starts at the same offset, so it can never predict a
  // CFI before the start of the block it answers for.
  function automatic tag_t pc_tag(logic [VaWidth-1:1] pc);
    logic [WindowTagWidth-1:0] window_fold;
    window_fold = pc[12:5] ^ pc[20:13] ^ pc[28:21] ^ pc[36:29] ^ pc[44:37] ^ {5'b0, pc[47:45]};
    return {window_fold, pc[WindowLsb-1:1]};
  endfunction

  function automatic index_t encode(logic [Entries-1:0] onehot);
    index_t index;
    index = '0;
    for (int i = 0; i < Entries; i++) begin
      if (onehot[i]) begin
        index = index | index_t'(i);
      end
    end
    return index;
  endfunction

  // Point every node on the path away from the touched entry
  function automatic plru_t plru_touch(plru_t tree, index_t index);
    int unsigned node;
    node = 0;
    for (int level = 0; level < IndexWidth; level++) begin
      tree[node] = !index[IndexWidth-1-level];
      node = 2 * node + 1 + int'(index[IndexWidth-1-level]);
    end
    return tree;
  endfunction

  function automatic index_t plru_follow(plru_t tree);
    int unsigned node;
    index_t      index;
    node = 0;
    for (int level = 0; level < IndexWidth; level++) begin
      index[IndexWidth-1-level] = tree[node];
      node = 2 * node + 1 + int'(tree[node]);
    end
    return index;
  endfunction

  // Last halfword of a block: the ending CFI, or the window end
  function automatic offset_t end_of(logic taken, offset_t cfi_off, logic cfi_rvc);
    if (taken && (cfi_rvc || cfi_off == LastOffset)) begin
      return cfi_off;
    end else if (taken) begin
      return cfi_off + 1'b1;
    end
    return LastOffset;
  endfunction

  // Only the last pushed bit can be 1, for a taken conditional
  function automatic hist_push_t push_of(logic [1:0] count, logic taken, cfi_kind_e kind);
    hist_push_t push;
    push.count = count;
    push.bits  = 2'b00;
    if (count == 2'd1) begin
      push.bits[0] = taken && kind == CFI_COND;
    end else if (count == 2'd2) begin
      push.bits[1] = taken && kind == CFI_COND;
    end
    return push;
  endfunction

  //--------------------------------------------------------------------------
  // Lookup
  //--------------------------------------------------------------------------

  // Match the S1 PC
  assign lookup_tag = pc_tag(lookup_i.pc[VaWidth-1:1]);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      lookup_match[i] = cfg_i.en_ubtb && valid_q[i] && entry_q[i].tag == lookup_tag;
    end
  end

  assign lookup_hit   = |lookup_match;
  assign lookup_index = encode(lookup_match);

  always_comb begin
    hit_entry = '0;
    for (int i = 0; i < Entries; i++) begin
      hit_entry = hit_entry | (lookup_match[i] ? entry_q[i] : '0);
    end
  end

  // Read the window hints for a miss
  sbp_ubtb_hints #(
      .Windows(HintWindows)
  ) u_hints (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_pc_i    (lookup_i.pc),
      .read_hints_o (window_hints),
      .write_i      (train_i.hint_valid),
      .write_pc_i   (train_i.start_pc),
      .write_hints_i(train_i.hints)
  );

  // Fall through to the next window
  assign fall_through = {
    lookup_i.pc[VaWidth-1:WindowLsb] + 1'b1, 3'b000, lookup_hit && hit_entry.straddle, 1'b0
  };

  // Answer the hit, or the next window with the window hints
  always_comb begin
    rsp_o               = '0;
    rsp_o.hit           = lookup_hit;
    rsp_o.entry         = UbtbIdxWidth'(lookup_index);
    rsp_o.pred.end_off  = LastOffset;
    rsp_o.pred.cfi_kind = CFI_NONE;
    rsp_o.pred.target   = fall_through;
    rsp_o.hints         = window_hints;
    if (lookup_hit) begin
      rsp_o.pred.end_off  = end_of(hit_entry.taken, hit_entry.cfi_off, hit_entry.cfi_rvc);
      rsp_o.pred.straddle = hit_entry.straddle;
      rsp_o.pred.taken    = hit_entry.taken;
      rsp_o.pred.cfi_off  = hit_entry.cfi_off;
      rsp_o.pred.cfi_kind = hit_entry.cfi_kind;
      rsp_o.pred.cfi_rvc  = hit_entry.cfi_rvc;
      rsp_o.pred.push     = push_of(hit_entry.push_count, hit_entry.taken, hit_entry.cfi_kind);
      rsp_o.hints         = hit_entry.hints;
      if (hit_entry.taken) begin
        rsp_o.pred.target = {lookup_i.pc[VaWidth-1:TargetMsb+1], hit_entry.target_low, 1'b0};
      end
    end
  end

  //--------------------------------------------------------------------------
  // Training
  //--------------------------------------------------------------------------

  // Find the entry that a training or a drop writes
  assign train_tag = pc_tag(train_i.start_pc[VaWidth-1:1]);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      train_match[i] = valid_q[i] && entry_q[i].tag == train_tag;
    end
  end

  assign train_found = |train_match;
  assign train_match_index = encode(train_match);

  // A taken target outside the start PC's region cannot be stored
  assign train_keep = !train_i.pred.taken ||
      train_i.pred.target[VaWidth-1:TargetMsb+1] == train_i.start_pc[VaWidth-1:TargetMsb+1];

  always_comb begin
    has_invalid   = 1'b0;
    first_invalid = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        has_invalid   = 1'b1;
        first_invalid = index_t'(i);
      end
    end
  end

  assign plru_victim = plru_follow(plru_q);
  assign train_index = train_found ? train_match_index : has_invalid ? first_invalid : plru_victim;
  assign train_write = train_i.valid && train_keep;

  always_comb begin
    train_entry            = '0;
    train_entry.tag        = train_tag;
    train_entry.straddle   = train_i.pred.straddle;
    train_entry.taken      = train_i.pred.taken;
    train_entry.cfi_off    = train_i.pred.cfi_off;
    train_entry.cfi_kind   = train_i.pred.cfi_kind;
    train_entry.cfi_rvc    = train_i.pred.cfi_rvc;
    train_entry.target_low = train_i.pred.target[TargetMsb:TargetLsb];
    train_entry.push_count = train_i.pred.push.count;
    train_entry.hints      = train_i.hints;
  end

  // Rewrite a matching entry in place, or allocate
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic rewrite;
      logic allocate;

      rewrite = train_write && train_found && train_match[i];
      allocate = train_write && !train_found && train_index == index_t'(i);

      entry_d[i] = entry_q[i];
      if (rewrite || allocate) begin
        entry_d[i] = train_entry;
      end

      // Keep every kind the block has shown while it stays in the entry. A BTB
      // that loses a slot or misses would otherwise clear a hint that the next
      // lookups still need, and a block that skips its direction tables on a
      // clear has_cond is predicted not taken.
      if (rewrite) begin
        entry_d[i].hints = entry_q[i].hints | train_entry.hints;
      end
      entry_we[i] = rewrite || allocate;
    end
  end

  //--------------------------------------------------------------------------
  // State
  //--------------------------------------------------------------------------

  // Update valid bits and replacement state
  always_comb begin
    valid_d = valid_q;
    if (train_write) begin
      valid_d[train_index] = 1'b1;
    end else if (train_i.valid || train_i.drop) begin
      valid_d = valid_q & ~train_match;
    end

    plru_d = plru_q;
    if (lookup_i.valid && lookup_hit) begin
      plru_d = plru_touch(plru_d, lookup_index);
    end
    if (train_write) begin
      plru_d = plru_touch(plru_d, train_index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      valid_q <= valid_d;
      plru_q  <= plru_d;
    end
  end

  // Entry contents carry no reset because the valid bits guard them
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (entry_we[i]) begin
        entry_q[i] <= entry_d[i];
      end
    end
  end

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

  `SBP_ASSERT(LookupOneHot_A, $onehot0(lookup_match))
  `SBP_ASSERT(TrainOneHot_A, $onehot0(train_match))
  `SBP_ASSERT_NEVER(HitWhenDisabled_A, rsp_o.hit && !cfg_i.en_ubtb)
  `SBP_ASSERT_KNOWN(HitKnown_A, rsp_o.hit)
  `SBP_ASSERT(AnswerKnown_A, lookup_i.valid |-> !$isunknown(rsp_o))
  `SBP_ASSERT(HitInsideBlock_A,
              lookup_i.valid && rsp_o.hit && rsp_o.pred.taken |-> rsp_o.pred.cfi_off >= offset_of(
              lookup_i.pc))
  `SBP_ASSERT_NEVER(DropWithTraining_A, train_i.drop && (train_i.valid || train_i.hint_valid))

  // The entry drops the end offset and push bits, so they must follow from the rest
  `SBP_ASSERT(TrainEndDerived_A, train_i.valid |-> train_i.pred.end_off == end_of(
                                 train_i.pred.taken, train_i.pred.cfi_off, train_i.pred.cfi_rvc))
  `SBP_ASSERT(TrainPushDerived_A,
              train_i.valid && train_i.pred.push.count != 2'd3 |-> train_i.pred.push == push_of(
              train_i.pred.push.count, train_i.pred.taken, train_i.pred.cfi_kind))

  // Require a power of two for the replacement tree, within the response's entry field
  if (Entries < 2 || Entries > 2 ** UbtbIdxWidth || Entries != 2 ** IndexWidth) begin : g_bad_entries
    $error("micro-BTB entries must be a power of two from 2 to %0d", 2 ** UbtbIdxWidth);
  end

  // Every entry fits in 64 bits with its valid bit
  if ($bits(entry_t) + 1 > 64) begin : g_entry_too_wide
    $error("micro-BTB entry exceeds 64 bits");
  end

endmodule
