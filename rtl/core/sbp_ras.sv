// Return address stack

`include "sbp_assert.svh"

module sbp_ras
  import sbp_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // Only the return-stack enable and the S3 fire are used from these shared structs
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t        cfg_i,
    input  pipe_ctrl_t  ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s3_push_i,
    input  logic        s3_pop_i,
    // Bit 0 of a return address is never stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  va_t         s3_push_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        top_valid_o,
    output va_t         top_o,
    output ras_ckpt_t   ckpt_o,
    input  logic        redirect_valid_i,
    // The history fields of a redirect belong to the history unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_t   redirect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        redirect_top_valid_o,
    output va_t         redirect_top_o,
    input  logic        retire_valid_i,
    input  ras_retire_t retire_i
);

  typedef logic [VaWidth-1:1] pc_t;
  typedef logic [RasSpecPtrWidth-1:0] spec_ptr_t;
  typedef logic [RasCommitPtrWidth-1:0] commit_ptr_t;
  typedef logic [RasCommitPtrWidth:0] depth_t;
  typedef logic [RasSpecPtrWidth:0] spec_count_t;

  localparam depth_t MaxDepth = depth_t'(RasCommitDepth);
  localparam spec_count_t SpecDepth = spec_count_t'(RasSpecDepth);

  // Queue entry: return address and the top it was pushed over
  typedef struct packed {
    pc_t       addr;
    spec_ptr_t link;
    logic      link_spec;
  } spec_entry_t;

  // Speculative pointers
  ras_ckpt_t   ptr_q;
  ras_ckpt_t   ptr_d;

  // Queue occupancy, oldest live entry first
  spec_ptr_t   bottom_q;
  spec_ptr_t   bottom_d;
  spec_count_t live_q;
  spec_count_t live_d;

  // Committed stack pointers
  commit_ptr_t commit_ptr_q;
  commit_ptr_t commit_ptr_d;
  depth_t      commit_depth_q;
  depth_t      commit_depth_d;

  spec_entry_t spec_q         [  RasSpecDepth];
  pc_t         stack_q        [RasCommitDepth];

  function automatic spec_ptr_t spec_inc(spec_ptr_t ptr);
    return (ptr == spec_ptr_t'(RasSpecDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic spec_count_t spec_age(spec_ptr_t ptr, spec_ptr_t base);
    spec_count_t diff;
    diff = {1'b0, ptr} - {1'b0, base};
    if (ptr < base) begin
      diff = diff + SpecDepth;
    end
    return diff;
  endfunction

  function automatic pc_t return_addr(window_t window, offset_t offset, logic rvc);
    pc_t call_pc;
    call_pc = {window, offset};
    return call_pc + (rvc ? pc_t'(1) : pc_t'(2));
  endfunction

  // Check that a queue entry still holds an unretired push
  logic [RasSpecDepth-1:0] live;

  always_comb begin
    for (int q = 0; q < RasSpecDepth; q++) begin
      live[q] = spec_age(spec_ptr_t'(q), bottom_q) < live_q;
    end
  end

  // Present the current top to S3
  pc_t top_addr;

  assign top_addr = (ptr_q.tosr_spec && live[ptr_q.tosr]) ? spec_q[ptr_q.tosr].addr :
      stack_q[ptr_q.commit_ptr];
  assign top_valid_o = cfg_i.en_ras && (ptr_q.commit_depth != '0);
  assign top_o = {top_addr, 1'b0};
  assign ckpt_o = ptr_q;

  // Present the top of the restored checkpoint
  pc_t restore_top_addr;

  assign restore_top_addr = (redirect_i.ras.tosr_spec && live[redirect_i.ras.tosr]) ?
      spec_q[redirect_i.ras.tosr].addr : stack_q[redirect_i.ras.commit_ptr];
  assign redirect_top_valid_o = cfg_i.en_ras && (redirect_i.ras.commit_depth != '0);
  assign redirect_top_o = {restore_top_addr, 1'b0};

  // Choose the speculative operation
  ras_ckpt_t base_ptr;
  logic      spec_push;
  logic      spec_pop;
  pc_t       spec_push_addr;
  logic      base_top_live;
  spec_ptr_t base_link;
  logic      base_link_spec;

  always_comb begin
    if (redirect_valid_i) begin
      base_ptr = redirect_i.ras;
      spec_push = is_call(redirect_i.kind) && redirect_i.taken;
      spec_pop = (redirect_i.kind == CFI_RET) && redirect_i.taken;
      spec_push_addr =
          return_addr(window_of(redirect_i.start_pc), redirect_i.offset, redirect_i.rvc);
    end else begin
      base_ptr = ptr_q;
      spec_push = s3_push_i && ctrl_i.s3_fire;
      spec_pop = s3_pop_i && ctrl_i.s3_fire;
      spec_push_addr = s3_push_addr_i[VaWidth-1:1];
    end
    base_top_live = base_ptr.tosr_spec && live[base_ptr.tosr];
    base_link = spec_q[base_ptr.tosr].link;
    base_link_spec = spec_q[base_ptr.tosr].link_spec;
  end

  // Retire into the committed stack
  logic retire_push;
  logic retire_pop;

  assign retire_push = retire_valid_i && retire_i.push;
  assign retire_pop  = retire_valid_i && retire_i.pop;

  always_comb begin
    commit_ptr_d   = commit_ptr_q;
    commit_depth_d = commit_depth_q;
    if (retire_push) begin
      commit_ptr_d = commit_ptr_q + 1'b1;
      if (commit_depth_q != MaxDepth) begin
        commit_depth_d = commit_depth_q + 1'b1;
      end
    end else if (retire_pop && commit_depth_q != '0) begin
      commit_ptr_d   = commit_ptr_q - 1'b1;
      commit_depth_d = commit_depth_q - 1'b1;
    end
  end

  // Free the oldest queue entry when its push retires
  logic free_bottom;

  assign free_bottom = retire_push && (live_q != '0);
  assign bottom_d = free_bottom ? spec_inc(bottom_q) : bottom_q;

  // Update the speculative pointers
  always_comb begin
    ptr_d  = base_ptr;
    live_d = live_q - (free_bottom ? spec_count_t'(1) : spec_count_t'(0));

    // Entries pushed after the checkpoint are squashed
    if (redirect_valid_i) begin
      live_d = spec_age(redirect_i.ras.tosw, bottom_d);
    end

    if (spec_push) begin
      ptr_d.tosr = base_ptr.tosw;
      ptr_d.tosr_spec = 1'b1;
      ptr_d.tosw = spec_inc(base_ptr.tosw);
      ptr_d.commit_ptr = base_ptr.commit_ptr + 1'b1;
      if (base_ptr.commit_depth != MaxDepth) begin
        ptr_d.commit_depth = base_ptr.commit_depth + 1'b1;
      end
      live_d = live_d + 1'b1;
    end else if (spec_pop && base_ptr.commit_depth != '0) begin
      if (base_top_live) begin
        ptr_d.tosr = base_link;
        ptr_d.tosr_spec = base_link_spec;
      end else begin
        ptr_d.tosr_spec = 1'b0;
      end
      ptr_d.commit_ptr   = base_ptr.commit_ptr - 1'b1;
      ptr_d.commit_depth = base_ptr.commit_depth - 1'b1;
    end
  end

  // Register pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      bottom_q <= '0;
      live_q <= '0;
      commit_ptr_q <= '0;
      commit_depth_q <= '0;
    end else begin
      ptr_q <= ptr_d;
      bottom_q <= bottom_d;
      live_q <= live_d;
      commit_ptr_q <= commit_ptr_d;
      commit_depth_q <= commit_depth_d;
    end
  end

  // Write the queue and the committed stack
  always_ff @(posedge clk_i) begin
    if (spec_push) begin
      spec_q[base_ptr.tosw] <= '{
          addr: spec_push_addr,
          link: base_ptr.tosr,
          link_spec: base_top_live
      };
    end
    if (retire_push) begin
      stack_q[commit_ptr_d] <= retire_i.addr[VaWidth-1:1];
    end
  end

  // Assertions
  `SBP_ASSERT(LiveBound_A, live_q <= SpecDepth)
  `SBP_ASSERT_NEVER(QueueOverflow_A, spec_push && !redirect_valid_i && live_q == SpecDepth)
  `SBP_ASSERT_NEVER(RetirePushEmpty_A, retire_push && live_q == '0)
  `SBP_ASSERT_NEVER(RetirePushPop_A, retire_valid_i && retire_i.push && retire_i.pop)
  `SBP_ASSERT_NEVER(S3PushPop_A, s3_push_i && s3_pop_i && ctrl_i.s3_fire)
  `SBP_ASSERT(DepthBound_A, ptr_q.commit_depth <= MaxDepth && commit_depth_q <= MaxDepth)
  `SBP_ASSERT(TopKnown_A, top_valid_o |-> !$isunknown(top_o))

`ifdef SBP_ASSERT_ON
  // Recompute the pointers a redirect must leave behind
  ras_ckpt_t expect_ptr;
  logic      expect_pop;

  always_comb begin
    expect_ptr = redirect_i.ras;
    expect_pop = 1'b0;
    if (is_call(redirect_i.kind) && redirect_i.taken) begin
      expect_ptr.tosr = redirect_i.ras.tosw;
      expect_ptr.tosr_spec = 1'b1;
      expect_ptr.tosw = spec_inc(redirect_i.ras.tosw);
      expect_ptr.commit_ptr = redirect_i.ras.commit_ptr + 1'b1;
      expect_ptr.commit_depth = (redirect_i.ras.commit_depth == MaxDepth) ?
          MaxDepth : redirect_i.ras.commit_depth + 1'b1;
    end else if (redirect_i.kind == CFI_RET && redirect_i.taken &&
                 redirect_i.ras.commit_depth != '0) begin
      expect_pop = 1'b1;
      expect_ptr.commit_ptr = redirect_i.ras.commit_ptr - 1'b1;
      expect_ptr.commit_depth = redirect_i.ras.commit_depth - 1'b1;
    end
  end

  // The link taken by a pop is checked separately below
  `SBP_ASSERT(RedirectRestore_A, redirect_valid_i |=> ptr_q.tosw == $past(expect_ptr.tosw)
                                 && ptr_q.commit_ptr == $past(expect_ptr.commit_ptr)
                                 && ptr_q.commit_depth == $past(expect_ptr.commit_depth) && ($past
                                 (expect_pop) || (ptr_q.tosr == $past(expect_ptr.tosr)
                                 && ptr_q.tosr_spec == $past(expect_ptr.tosr_spec))))

  // A live link always names an older push
  `SBP_ASSERT(
      LinkOlder_A,
      spec_pop && !spec_push && base_top_live && base_link_spec && live[base_link] |-> spec_age(
      base_link, bottom_q) < spec_age(base_ptr.tosr, bottom_q))
`endif

endmodule
