// Return stack unit testbench

module tb_sbp_ras;
  import sbp_pkg::*;

  localparam int Levels = RasCommitDepth;
  localparam int MaxInFlight = FtqDepth;
  localparam int Cycles = 60000;

  logic        clk;
  logic        rst_n;

  cfg_t        cfg;
  pipe_ctrl_t  ctrl;
  logic        s3_push;
  logic        s3_pop;
  va_t         s3_push_addr;
  logic        top_valid;
  va_t         top;
  ras_ckpt_t   ckpt;
  logic        redirect_valid;
  redirect_t   redirect;
  logic        redirect_top_valid;
  va_t         redirect_top;
  logic        retire_valid;
  ras_retire_t retire;

  sbp_ras u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .ctrl_i              (ctrl),
      .s3_push_i           (s3_push),
      .s3_pop_i            (s3_pop),
      .s3_push_addr_i      (s3_push_addr),
      .top_valid_o         (top_valid),
      .top_o               (top),
      .ckpt_o              (ckpt),
      .redirect_valid_i    (redirect_valid),
      .redirect_i          (redirect),
      .redirect_top_valid_o(redirect_top_valid),
      .redirect_top_o      (redirect_top),
      .retire_valid_i      (retire_valid),
      .retire_i            (retire)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference: a stack of 32 levels whose pointer wraps and whose depth saturates
  typedef struct {
    va_t         level[Levels];
    int unsigned ptr;
    int unsigned depth;
  } stack_t;

  typedef struct {
    stack_t      prior;
    ras_ckpt_t   ckpt;
    logic        push;
    logic        pop;
    va_t         addr;
    int unsigned serial;
    logic        wrong_path;
  } block_t;

  stack_t spec;
  block_t blocks[$];

  int unsigned cycle;
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned underflows;
  int unsigned max_depth_seen;
  int unsigned wraps;
  int unsigned redirects;
  int unsigned retires;
  int unsigned wrong_paths;
  int unsigned wrong_overflows;
  int unsigned wrong_underflows;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic void stack_push(ref stack_t s, input va_t addr);
    s.ptr = (s.ptr + 1) % Levels;
    s.level[s.ptr] = addr;
    if (s.depth < Levels) s.depth++;
  endfunction

  function automatic void stack_pop(ref stack_t s);
    if (s.depth != 0) begin
      s.ptr = (s.ptr + Levels - 1) % Levels;
      s.depth--;
    end
  endfunction

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic va_t rand_pc();
    return va_t'({$urandom(), $urandom()}) & 48'hffff_ffff_fffe;
  endfunction

  // Check the top against the reference
  task automatic check_top();
    logic expect_valid;
    expect_valid = cfg.en_ras && spec.depth != 0;
    if (top_valid !== expect_valid) begin
      fail($sformatf("top_valid %b, expected %b (depth %0d)", top_valid, expect_valid, spec.depth));
    end else if (expect_valid && top !== spec.level[spec.ptr]) begin
      fail($sformatf("top %h, expected %h", top, spec.level[spec.ptr]));
    end
  endtask

  // Scripted blocks and redirects for the program cases
  logic        script_mode;
  logic        script_block;
  logic        script_redirect;
  logic        script_wrong;
  logic        script_taken;
  logic        script_push;
  logic        script_pop;
  va_t         script_start;
  offset_t     script_offset;
  int unsigned script_serial;
  int unsigned serial;
  int unsigned last_serial;
  logic        seen_valid;
  va_t         seen_top;

  int unsigned p_push;
  int unsigned p_pop;
  int unsigned p_redirect;
  int unsigned p_retire;

  // One clock cycle of S3 traffic, redirects and retires
  task automatic tick();
    block_t b;
    int unsigned pick;
    @(negedge clk);
    ctrl = '0;
    s3_push = 1'b0;
    s3_pop = 1'b0;
    s3_push_addr = '0;
    redirect_valid = 1'b0;
    redirect = '0;
    retire_valid = 1'b0;
    retire = '0;
    #1;
    check_top();

    // Retire the oldest block with its final operation
    if (blocks.size() != 0 && !blocks[0].wrong_path && chance(p_retire)) begin
      b = blocks.pop_front();
      retire_valid = 1'b1;
      retire.push = b.push;
      retire.pop = b.pop;
      retire.addr = b.addr;
      retires++;
    end

    if (script_redirect || (blocks.size() != 0 && chance(p_redirect))) begin
      // Restore a block's checkpoint and apply its corrected operation
      pick = $urandom_range(blocks.size() - 1);
      if (script_redirect) begin
        foreach (blocks[i]) if (blocks[i].serial == script_serial) pick = i;
        script_redirect = 1'b0;
        script_taken = 1'b1;
      end
      b = blocks[pick];
      redirect_valid = 1'b1;
      redirect.ras = b.ckpt;
      redirect.start_pc = rand_pc();
      redirect.offset = offset_t'($urandom());
      redirect.rvc = 1'($urandom());
      case ($urandom_range(
          2
      ))
        0: redirect.kind = CFI_CALL;
        1: redirect.kind = CFI_RET;
        default: redirect.kind = CFI_COND;
      endcase
      if (script_taken) begin
        redirect.start_pc = script_start;
        redirect.offset = script_offset;
        redirect.rvc = 1'b1;
        redirect.kind = script_push ? CFI_CALL : script_pop ? CFI_RET : CFI_COND;
      end
      redirect.taken = 1'b1;
      #1;
      seen_valid = redirect_top_valid;
      seen_top   = redirect_top;
      if (redirect_top_valid !== (cfg.en_ras && b.prior.depth != 0)) begin
        fail("redirect_top_valid");
      end else if (redirect_top_valid && redirect_top !== b.prior.level[b.prior.ptr]) begin
        fail($sformatf("redirect top %h, expected %h", redirect_top, b.prior.level[b.prior.ptr]));
      end
      spec = b.prior;
      b.wrong_path = 1'b0;
      b.push = is_call(redirect.kind);
      b.pop = redirect.kind == CFI_RET;
      b.addr = {redirect.start_pc[VaWidth-1:WindowLsb], redirect.offset, 1'b0} +
          (redirect.rvc ? 48'd2 : 48'd4);
      if (b.push) stack_push(spec, b.addr);
      if (b.pop) begin
        if (spec.depth == 0) underflows++;
        stack_pop(spec);
      end
      while (blocks.size() > pick) void'(blocks.pop_back());
      blocks.push_back(b);
      redirects++;
    end else if (blocks.size() < MaxInFlight - 1 && (!script_mode || script_block)) begin
      // New block at S3
      b.prior = spec;
      b.ckpt = ckpt;
      b.push = chance(p_push);
      b.pop = !b.push && chance(p_pop);
      b.addr = rand_pc();
      b.serial = serial++;
      b.wrong_path = 1'b0;
      if (script_block) begin
        b.push = script_push;
        b.pop = script_pop;
        b.addr = {script_start[VaWidth-1:WindowLsb], script_offset, 1'b0} + 48'd2;
        b.wrong_path = script_wrong;
        if (script_wrong && script_push && spec.depth == Levels) wrong_overflows++;
        if (script_wrong && script_pop && spec.depth == 0) wrong_underflows++;
        script_block = 1'b0;
        script_taken = 1'b1;
        last_serial = b.serial;
        seen_valid = top_valid;
        seen_top = top;
      end
      ctrl.s3_valid = 1'b1;
      ctrl.s3_fire = 1'b1;
      s3_push = b.push;
      s3_pop = b.pop;
      s3_push_addr = b.addr;
      if (b.push) begin
        stack_push(spec, b.addr);
        pushes++;
      end
      if (b.pop) begin
        if (spec.depth == 0) underflows++;
        stack_pop(spec);
        pops++;
      end
      blocks.push_back(b);
    end
    if (spec.depth == Levels && s3_push) wraps++;
    if (spec.depth > max_depth_seen) max_depth_seen = spec.depth;
    @(posedge clk);
    cycle++;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    ctrl = '0;
    s3_push = 1'b0;
    s3_pop = 1'b0;
    redirect_valid = 1'b0;
    retire_valid = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    spec.ptr = 0;
    spec.depth = 0;
    blocks.delete();
  endtask

  // Issue one scripted block, or a redirect to a block, and wait until it is taken
  task automatic script_step(logic redirect_to, int unsigned target_serial, logic wrong, logic push,
                             logic pop, va_t start, offset_t offset);
    script_push = push;
    script_pop = pop;
    script_start = start;
    script_offset = offset;
    script_serial = target_serial;
    script_wrong = wrong;
    script_taken = 1'b0;
    if (redirect_to) script_redirect = 1'b1;
    else script_block = 1'b1;
    while (!script_taken) tick();
  endtask

  typedef struct {
    logic    push;
    va_t     start;
    offset_t offset;
  } op_t;

  // Run a call sequence with wrong-path blocks and check every real return
  task automatic program_case(string name, int calls, int leaf_calls, int expect_correct,
                              int expect_none);
    op_t ops[$];
    op_t op;
    va_t truth[$];
    int correct;
    int none;
    int wrong;
    int i;
    logic via_redirect;
    int unsigned wrong_serial;

    // Build the real path
    op.start  = rand_pc();
    op.offset = offset_t'($urandom());
    op.push   = 1'b1;
    if (leaf_calls == 0) begin
      repeat (calls) begin
        op.start  = rand_pc();
        op.offset = offset_t'($urandom());
        ops.push_back(op);
      end
      op.push = 1'b0;
      repeat (calls) ops.push_back(op);
    end else begin
      ops.push_back(op);
      repeat (leaf_calls) begin
        op.push   = 1'b1;
        op.start  = rand_pc();
        op.offset = offset_t'($urandom());
        ops.push_back(op);
        op.push = 1'b0;
        ops.push_back(op);
      end
      op.push = 1'b0;
      ops.push_back(op);
    end

    script_mode = 1'b1;
    p_redirect = 0;
    p_retire = 50;
    correct = 0;
    none = 0;
    wrong = 0;
    via_redirect = 1'b0;
    i = 0;
    while (i < ops.size()) begin
      op = ops[i];
      script_step(via_redirect, wrong_serial, 1'b0, op.push, !op.push, op.start, op.offset);
      if (!op.push) begin
        if (truth.size() == 0) begin
          fail($sformatf("%s: return with an empty program stack", name));
        end else if (!seen_valid) begin
          none++;
        end else if (seen_top == truth[$]) begin
          correct++;
        end else begin
          wrong++;
        end
        if (truth.size() != 0) void'(truth.pop_back());
      end else begin
        truth.push_back({op.start[VaWidth-1:WindowLsb], op.offset, 1'b0} + 48'd2);
      end
      i++;

      // Run a wrong path of calls and returns, then redirect into the next real block
      via_redirect = 1'b0;
      if (i < ops.size() && chance(30)) begin
        int unsigned length;
        length = $urandom_range(8, 1);
        for (int w = 0; w < length; w++) begin
          logic push;
          push = chance(50);
          script_step(1'b0, 0, 1'b1, push, !push, rand_pc(), offset_t'($urandom()));
          if (w == 0) wrong_serial = last_serial;
        end
        via_redirect = 1'b1;
        wrong_paths++;
      end
    end
    script_mode = 1'b0;
    $display("%s: %0d returns predicted, %0d without prediction, %0d wrong", name, correct, none,
             wrong);
    if (correct != expect_correct || none != expect_none || wrong != 0) begin
      fail(
          $sformatf(
          "%s: expected %0d predicted and %0d without prediction", name, expect_correct, expect_none
          ));
    end
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("unit_ras: seed %0d", seed);
    errors = 0;
    cycle = 0;
    pushes = 0;
    pops = 0;
    underflows = 0;
    max_depth_seen = 0;
    wraps = 0;
    redirects = 0;
    retires = 0;
    wrong_paths = 0;
    wrong_overflows = 0;
    wrong_underflows = 0;
    script_mode = 1'b0;
    script_block = 1'b0;
    script_redirect = 1'b0;
    serial = 0;
    cfg = '1;
    redirect = '0;
    s3_push_addr = '0;
    retire = '0;
    do_reset();

    for (int phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        // Balanced calls and returns
        0: begin
          p_push = 30;
          p_pop = 45;
          p_redirect = 3;
          p_retire = 50;
        end
        // Deep recursion past 32 levels
        1: begin
          p_push = 70;
          p_pop = 10;
          p_redirect = 2;
          p_retire = 60;
        end
        // Unwinding below the bottom
        2: begin
          p_push = 10;
          p_pop = 80;
          p_redirect = 4;
          p_retire = 60;
        end
        // Many redirects with a full queue
        default: begin
          p_push = 40;
          p_pop = 40;
          p_redirect = 10;
          p_retire = 20;
        end
      endcase
      $display("phase %0d: cycle %0d, depth %0d, in flight %0d, errors %0d", phase, cycle,
               spec.depth, blocks.size(), errors);
      if (phase == 6) begin
        cfg.en_ras = 1'b0;
        $display("return stack disabled");
      end
      repeat (Cycles / 8) tick();
      cfg.en_ras = 1'b1;
      if (phase == 4) begin
        $display("reset in mid-traffic at cycle %0d", cycle);
        do_reset();
      end
    end

    // Program cases with wrong paths
    do_reset();
    program_case("caller with 40 leaf calls", 0, 40, 41, 0);
    do_reset();
    program_case("recursion 32 deep", 32, 0, 32, 0);
    do_reset();
    program_case("recursion 40 deep", 40, 0, 32, 8);
    $display(
        "unit_ras: %0d wrong paths in the program cases, %0d calls past 32 levels and %0d returns below the bottom on them",
        wrong_paths, wrong_overflows, wrong_underflows);

    $display("unit_ras: %0d cycles, %0d pushes, %0d pops, %0d redirects, %0d retires", cycle,
             pushes, pops, redirects, retires);
    $display("unit_ras: %0d pops with nothing below, %0d pushes past 32 levels, deepest %0d",
             underflows, wraps, max_depth_seen);
    if (underflows == 0 || wraps == 0 || redirects == 0 || retires == 0 ||
        wrong_overflows == 0 || wrong_underflows == 0) begin
      fail("traffic did not reach every case");
    end
    if (errors != 0) begin
      $display("unit_ras: FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("unit_ras: PASSED");
    $finish;
  end

endmodule
