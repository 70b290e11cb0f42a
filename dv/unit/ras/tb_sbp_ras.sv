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
    stack_t    prior;
    ras_ckpt_t ckpt;
    logic      push;
    logic      pop;
    va_t       addr;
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
    if (blocks.size() != 0 && chance(p_retire)) begin
      b = blocks.pop_front();
      retire_valid = 1'b1;
      retire.push = b.push;
      retire.pop = b.pop;
      retire.addr = b.addr;
      retires++;
    end

    if (blocks.size() != 0 && chance(p_redirect)) begin
      // Restore a block's checkpoint and apply its corrected operation
      pick = $urandom_range(blocks.size() - 1);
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
      redirect.taken = 1'b1;
      #1;
      if (redirect_top_valid !== (cfg.en_ras && b.prior.depth != 0)) begin
        fail("redirect_top_valid");
      end else if (redirect_top_valid && redirect_top !== b.prior.level[b.prior.ptr]) begin
        fail($sformatf("redirect top %h, expected %h", redirect_top, b.prior.level[b.prior.ptr]));
      end
      spec = b.prior;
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
    end else if (blocks.size() < MaxInFlight - 1) begin
      // New block at S3
      b.prior = spec;
      b.ckpt = ckpt;
      b.push = chance(p_push);
      b.pop = !b.push && chance(p_pop);
      b.addr = rand_pc();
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

    $display("unit_ras: %0d cycles, %0d pushes, %0d pops, %0d redirects, %0d retires", cycle,
             pushes, pops, redirects, retires);
    $display("unit_ras: %0d pops with nothing below, %0d pushes past 32 levels, deepest %0d",
             underflows, wraps, max_depth_seen);
    if (underflows == 0 || wraps == 0 || redirects == 0 || retires == 0) begin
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
