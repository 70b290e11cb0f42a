// Micro-BTB

`include "sbp_assert.svh"

module sbp_ubtb
  import sbp_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    // Only the micro-BTB enable is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t           cfg_i,
    // The answer depends on the PC alone, so the other lookup fields are unused
    input  lookup_req_t    lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ubtb_rsp_t      rsp_o,
    // Training matches the start PC again, because the entry that answered in
    // S1 may have been replaced by the time the block reaches S3
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubtb_train_t    train_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ubtb_mask_set_t mask_set_i
);

  localparam int unsigned TagWidth = 12;
  localparam int unsigned TargetLsb = 1;
  localparam int unsigned TargetMsb = 21;
  localparam int unsigned TargetLowWidth = TargetMsb - TargetLsb + 1;
  localparam int unsigned PlruBits = UbtbEntries - 1;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [UbtbIdxWidth-1:0] index_t;
  typedef logic [PlruBits-1:0] plru_t;

  typedef struct packed {
    tag_t                      tag;
    offset_t                   end_off;
    logic                      straddle;
    logic                      taken;
    offset_t                   cfi_off;
    cfi_kind_e                 cfi_kind;
    logic                      cfi_rvc;
    logic [TargetLowWidth-1:0] target_low;
    hist_push_t                push;
    hints_t                    hints;
    logic [TageTables-1:0]     tage_mask;
  } entry_t;

  entry_t [UbtbEntries-1:0] entry_q;
  logic   [UbtbEntries-1:0] valid_q;
  logic   [UbtbEntries-1:0] valid_d;
  plru_t                    plru_q;
  plru_t                    plru_d;

  tag_t                     lookup_tag;
  logic   [UbtbEntries-1:0] lookup_match;
  index_t                   lookup_index;
  entry_t                   hit_entry;
  logic                     lookup_hit;
  va_t                      fall_through;

  tag_t                     train_tag;
  logic   [UbtbEntries-1:0] train_match;
  index_t                   train_match_index;
  logic                     train_keep;
  logic                     has_invalid;
  index_t                   first_invalid;
  index_t                   plru_victim;
  index_t                   train_index;
  logic                     train_write;
  entry_t                   train_entry;

  tag_t                     mask_tag;
  logic   [UbtbEntries-1:0] mask_match;

  // Fold the start PC onto the partial tag
  function automatic tag_t pc_tag(logic [VaWidth-1:1] pc);
    return pc[12:1] ^ pc[24:13] ^ pc[36:25] ^ {1'b0, pc[47:37]};
  endfunction

  function automatic index_t encode(logic [UbtbEntries-1:0] onehot);
    index_t index;
    index = '0;
    for (int i = 0; i < UbtbEntries; i++) begin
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
    for (int level = 0; level < UbtbIdxWidth; level++) begin
      tree[node] = !index[UbtbIdxWidth-1-level];
      node = 2 * node + 1 + int'(index[UbtbIdxWidth-1-level]);
    end
    return tree;
  endfunction

  function automatic index_t plru_follow(plru_t tree);
    int unsigned node;
    index_t      index;
    node = 0;
    for (int level = 0; level < UbtbIdxWidth; level++) begin
      index[UbtbIdxWidth-1-level] = tree[node];
      node = 2 * node + 1 + int'(tree[node]);
    end
    return index;
  endfunction

  // Match the S1 PC
  assign lookup_tag = pc_tag(lookup_i.pc[VaWidth-1:1]);

  always_comb begin
    for (int i = 0; i < UbtbEntries; i++) begin
      lookup_match[i] = cfg_i.en_ubtb && valid_q[i] && entry_q[i].tag == lookup_tag;
    end
  end

  assign lookup_hit   = |lookup_match;
  assign lookup_index = encode(lookup_match);

  always_comb begin
    hit_entry = '0;
    for (int i = 0; i < UbtbEntries; i++) begin
      hit_entry = hit_entry | (lookup_match[i] ? entry_q[i] : '0);
    end
  end

  // Answer, with the next window as the fallback
  assign fall_through = {
    lookup_i.pc[VaWidth-1:WindowLsb] + 1'b1, 3'b000, lookup_hit && hit_entry.straddle, 1'b0
  };

  always_comb begin
    rsp_o               = '0;
    rsp_o.hit           = lookup_hit;
    rsp_o.entry         = lookup_index;
    rsp_o.pred.end_off  = offset_t'(HalfwordsPerWindow - 1);
    rsp_o.pred.cfi_kind = CFI_NONE;
    rsp_o.pred.target   = fall_through;
    if (lookup_hit) begin
      rsp_o.pred.end_off  = hit_entry.end_off;
      rsp_o.pred.straddle = hit_entry.straddle;
      rsp_o.pred.taken    = hit_entry.taken;
      rsp_o.pred.cfi_off  = hit_entry.cfi_off;
      rsp_o.pred.cfi_kind = hit_entry.cfi_kind;
      rsp_o.pred.cfi_rvc  = hit_entry.cfi_rvc;
      rsp_o.pred.push     = hit_entry.push;
      rsp_o.hints         = hit_entry.hints;
      rsp_o.tage_mask     = hit_entry.tage_mask;
      if (hit_entry.taken) begin
        rsp_o.pred.target = {lookup_i.pc[VaWidth-1:TargetMsb+1], hit_entry.target_low, 1'b0};
      end
    end
  end

  // Find the entry that a training writes
  assign train_tag = pc_tag(train_i.start_pc[VaWidth-1:1]);

  always_comb begin
    for (int i = 0; i < UbtbEntries; i++) begin
      train_match[i] = valid_q[i] && entry_q[i].tag == train_tag;
    end
  end

  assign train_match_index = encode(train_match);

  // A taken target outside the start PC's region cannot be stored
  assign train_keep = !train_i.pred.taken ||
      train_i.pred.target[VaWidth-1:TargetMsb+1] == train_i.start_pc[VaWidth-1:TargetMsb+1];

  always_comb begin
    has_invalid   = 1'b0;
    first_invalid = '0;
    for (int i = UbtbEntries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        has_invalid   = 1'b1;
        first_invalid = index_t'(i);
      end
    end
  end

  assign plru_victim = plru_follow(plru_q);
  assign train_index = |train_match ? train_match_index : has_invalid ? first_invalid : plru_victim;
  assign train_write = train_i.valid && train_keep;

  always_comb begin
    train_entry            = '0;
    train_entry.tag        = train_tag;
    train_entry.end_off    = train_i.pred.end_off;
    train_entry.straddle   = train_i.pred.straddle;
    train_entry.taken      = train_i.pred.taken;
    train_entry.cfi_off    = train_i.pred.cfi_off;
    train_entry.cfi_kind   = train_i.pred.cfi_kind;
    train_entry.cfi_rvc    = train_i.pred.cfi_rvc;
    train_entry.target_low = train_i.pred.target[TargetMsb:TargetLsb];
    train_entry.push       = train_i.pred.push;
    train_entry.hints      = train_i.hints;
    train_entry.tage_mask  = train_i.tage_mask;
  end

  // Match the update engine's mask change
  assign mask_tag = pc_tag(mask_set_i.start_pc[VaWidth-1:1]);

  always_comb begin
    for (int i = 0; i < UbtbEntries; i++) begin
      mask_match[i] = mask_set_i.valid && valid_q[i] && entry_q[i].tag == mask_tag;
    end
  end

  // Update valid bits and replacement state
  always_comb begin
    valid_d = valid_q;
    if (train_write) begin
      valid_d[train_index] = 1'b1;
    end else if (train_i.valid) begin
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
    for (int i = 0; i < UbtbEntries; i++) begin
      if (train_write && train_index == index_t'(i)) begin
        entry_q[i] <= train_entry;
        if (mask_match[i] && train_match[i]) begin
          entry_q[i].tage_mask <= train_entry.tage_mask | mask_set_i.set_mask;
        end
      end else if (mask_match[i]) begin
        entry_q[i].tage_mask <= entry_q[i].tage_mask | mask_set_i.set_mask;
      end
    end
  end

  // Assertions
  `SBP_ASSERT(LookupOneHot_A, $onehot0(lookup_match))
  `SBP_ASSERT(TrainOneHot_A, $onehot0(train_match))
  `SBP_ASSERT_NEVER(HitWhenDisabled_A, rsp_o.hit && !cfg_i.en_ubtb)
  `SBP_ASSERT_KNOWN(HitKnown_A, rsp_o.hit)
  `SBP_ASSERT(AnswerKnown_A, lookup_i.valid |-> !$isunknown(rsp_o))

endmodule
