// History unit testbench

module tb_sbp_hist;
  import sbp_pkg::*;

  localparam int unsigned ModelBits = GhistBits;
  localparam int unsigned ModelPathBits = PhistBits;
  localparam int unsigned MaxInFlight = FtqAllocLimit;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetCycle = Cycles / 2;

  typedef logic [ModelBits-1:0] model_hist_t;
  typedef logic [ModelPathBits-1:0] model_path_t;

  // A block in flight with the history it saw before its own push
  typedef struct {
    model_hist_t global_bits;
    model_path_t path_bits;
    hist_ckpt_t  ckpt;
  } block_t;

  logic        clk;
  logic        rst_n;
  pipe_ctrl_t  ctrl;
  logic        s1_push_valid;
  hist_push_t  s1_push;
  path_push_t  s1_target;
  logic        override_valid;
  hist_push_t  override_push;
  path_push_t  override_target;
  logic        redirect_valid;
  redirect_t   redirect;
  hist_ckpt_t  ckpt;
  tage_folds_t folds;
  path_hist_t  path_hist;

  sbp_hist u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .s1_push_valid_i  (s1_push_valid),
      .s1_push_i        (s1_push),
      .s1_target_i      (s1_target),
      .override_i       (override_valid),
      .override_push_i  (override_push),
      .override_target_i(override_target),
      .redirect_valid_i (redirect_valid),
      .redirect_i       (redirect),
      .ckpt_o           (ckpt),
      .folds_o          (folds),
      .path_hist_o      (path_hist)
  );

  // Model state, newest bit at index 0
  model_hist_t model_global;
  model_path_t model_path;
  block_t      in_flight       [$];
  logic        s2_valid;
  logic        s3_valid;

  int unsigned errors;
  int unsigned checks;
  int unsigned fires;
  int unsigned overrides;
  int unsigned redirects;
  int unsigned redirect_checks;
  int unsigned taken_pushes;
  int unsigned two_bit_pushes;
  int unsigned full_cycles;
  int unsigned seed;
  logic        slow_retire;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Push a block outcome onto model history
  function automatic void model_push(ref model_hist_t global_bits, ref model_path_t path_bits,
                                     input hist_push_t push, input logic taken, input va_t target);
    logic [1:0] path_pair;
    for (int b = 0; b < int'(push.count); b++) begin
      global_bits = {global_bits[ModelBits-2:0], push.bits[b]};
    end
    if (taken) begin
      path_pair = target[2:1] ^ target[4:3] ^ target[6:5] ^ target[8:7];
      path_bits = {path_bits[ModelPathBits-3:0], path_pair[0], path_pair[1]};
    end
  endfunction

  // Fold the newest bits of each length by the definition
  function automatic tage_folds_t model_folds(model_hist_t global_bits);
    tage_folds_t result;
    result = '0;
    for (int t = 0; t < TageTables; t++) begin
      for (int i = 0; i < int'(TageHistLen[t]); i++) begin
        result.idx[t][i%TageIdxWidth] ^= global_bits[i];
        result.tag[t][i%TageTagWidth] ^= global_bits[i];
      end
    end
    return result;
  endfunction

  function automatic hist_push_t random_push();
    hist_push_t push;
    push.count = 2'($urandom_range(0, 2));
    push.bits  = 2'($urandom);
    return push;
  endfunction

  function automatic va_t random_target();
    return {$urandom, 16'($urandom)} & ~va_t'(1);
  endfunction

  // Compare the unit's outputs with the model
  task automatic check(string what);
    tage_folds_t expected;
    expected = model_folds(model_global);
    checks++;
    for (int t = 0; t < TageTables; t++) begin
      if (folds.idx[t] !== expected.idx[t] || folds.tag[t] !== expected.tag[t]) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR %s at %0t: table %0d folds idx %h tag %h, expected idx %h tag %h", what,
                   $time, t, folds.idx[t], folds.tag[t], expected.idx[t], expected.tag[t]);
        end
      end
    end
    if (path_hist !== model_path[$bits(path_hist_t)-1:0]) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %s at %0t: path history %h, expected %h", what, $time, path_hist,
                 model_path[$bits(path_hist_t)-1:0]);
      end
    end
  endtask

  task automatic idle_inputs();
    ctrl            = '0;
    s1_push_valid   = 1'b0;
    s1_push         = '0;
    s1_target       = '0;
    override_valid  = 1'b0;
    override_push   = '0;
    override_target = '0;
    redirect_valid  = 1'b0;
    redirect        = '0;
  endtask

  task automatic apply_reset();
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n        = 1'b1;
    model_global = '0;
    model_path   = '0;
    in_flight.delete();
    s2_valid = 1'b0;
    s3_valid = 1'b0;
  endtask

  // One cycle of random pipeline traffic
  task automatic step();
    int unsigned roll;
    logic        fire;
    logic        do_override;
    logic        do_redirect;
    int unsigned pick;
    int unsigned s3_pos;
    block_t      block;
    hist_ckpt_t  expected_ckpt;

    idle_inputs();
    roll = $urandom_range(0, 99);
    do_redirect = in_flight.size() != 0 && roll < 4;
    do_override = !do_redirect && s3_valid && roll < 16;
    fire = !do_redirect && !do_override && in_flight.size() < MaxInFlight &&
        $urandom_range(0, 99) < 85;
    if (in_flight.size() >= MaxInFlight) begin
      full_cycles++;
    end

    ctrl.s1_valid = 1'b1;
    ctrl.s1_fire  = fire;
    ctrl.s2_valid = s2_valid;
    ctrl.s2_fire  = s2_valid;
    ctrl.s3_valid = s3_valid;
    ctrl.s3_fire  = s3_valid;
    ctrl.kill_s1  = do_redirect || do_override;
    ctrl.kill_s2  = do_redirect || do_override;
    ctrl.kill_s3  = do_redirect;

    if (do_redirect) begin
      pick             = $urandom_range(0, in_flight.size() - 1);
      block            = in_flight[pick];
      redirect_valid   = 1'b1;
      redirect.src     = redirect_src_e'($urandom_range(0, 1));
      redirect.hist    = block.ckpt;
      redirect.push    = random_push();
      redirect.taken   = 1'($urandom);
      redirect.replay  = $urandom_range(0, 7) == 0;
      redirect.target  = random_target();
      redirect.ftq_idx = ftq_idx_t'(pick);
      model_global     = block.global_bits;
      model_path       = block.path_bits;
      model_push(model_global, model_path, redirect.push, redirect.taken && !redirect.replay,
                 redirect.target);
      expected_ckpt.ghist_ptr = block.ckpt.ghist_ptr + GhistPtrWidth'(redirect.push.count);
      expected_ckpt.phist_ptr = block.ckpt.phist_ptr +
          ((redirect.taken && !redirect.replay) ? PhistPtrWidth'(PhistPerCfi) : '0);
      // Younger blocks are squashed and the redirected one stays in flight
      while (in_flight.size() > pick + 1) begin
        void'(in_flight.pop_back());
      end
      redirects++;
    end else if (do_override) begin
      // The block in S3 is the youngest unless S2 also holds one
      s3_pos          = in_flight.size() - (s2_valid ? 2 : 1);
      block           = in_flight[s3_pos];
      override_valid  = 1'b1;
      override_push   = random_push();
      override_target = '{taken: 1'($urandom), target: random_target()};
      model_global    = block.global_bits;
      model_path      = block.path_bits;
      model_push(model_global, model_path, override_push, override_target.taken,
                 override_target.target);
      while (in_flight.size() > s3_pos + 1) begin
        void'(in_flight.pop_back());
      end
      overrides++;
    end else if (fire) begin
      s1_push       = random_push();
      s1_target     = '{taken: 1'($urandom), target: random_target()};
      s1_push_valid = 1'b1;
      block         = '{global_bits: model_global, path_bits: model_path, ckpt: ckpt};
      in_flight.push_back(block);
      model_push(model_global, model_path, s1_push, s1_target.taken, s1_target.target);
      fires++;
      if (s1_target.taken) begin
        taken_pushes++;
      end
      if (s1_push.count == 2'd2) begin
        two_bit_pushes++;
      end
    end

    // Retire the oldest block now and then, slowly in alternate phases to fill the queue
    if (in_flight.size() > 2 && $urandom_range(0, 99) < (slow_retire ? 3 : 70)) begin
      void'(in_flight.pop_front());
    end

    @(posedge clk);
    #1;

    // Advance the stage valids as the pipeline would
    s3_valid = s2_valid && !do_redirect && !do_override;
    s2_valid = fire;
    if (do_redirect) begin
      s3_valid = 1'b0;
    end

    if (do_redirect) begin
      if (ckpt !== expected_ckpt) begin
        errors++;
        $display("ERROR redirect at %0t: positions %h, expected %h", $time, ckpt, expected_ckpt);
      end
      redirect_checks++;
      check("after redirect");
    end else begin
      check("cycle");
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("unit_hist: seed %0d, %0d cycles", seed, Cycles);

    errors = 0;
    checks = 0;
    fires = 0;
    overrides = 0;
    redirects = 0;
    redirect_checks = 0;
    taken_pushes = 0;
    two_bit_pushes = 0;
    full_cycles = 0;

    apply_reset();
    check("after reset");

    for (int unsigned cycle = 1; cycle <= Cycles; cycle++) begin
      slow_retire = (cycle / 1000) % 2 == 1;
      step();
      if (cycle == ResetCycle) begin
        $display("unit_hist: reset in mid-traffic at cycle %0d", cycle);
        apply_reset();
        check("after mid-traffic reset");
      end
      if (cycle % 5000 == 0) begin
        $display("unit_hist: %0d cycles, %0d blocks, %0d overrides, %0d redirects, %0d errors",
                 cycle, fires, overrides, redirects, errors);
      end
    end

    // The run must have exercised every kind of history change
    if (fires == 0 || overrides == 0 || redirects == 0 || taken_pushes == 0 ||
        two_bit_pushes == 0 || full_cycles == 0) begin
      errors++;
      $display(
          "ERROR traffic too thin: %0d blocks, %0d overrides, %0d redirects, %0d taken, %0d two-bit, %0d full cycles",
          fires, overrides, redirects, taken_pushes, two_bit_pushes, full_cycles);
    end

    $display("unit_hist: %0d checks, %0d redirect checks, %0d full-queue cycles", checks,
             redirect_checks, full_cycles);
    if (errors != 0) begin
      $display("unit_hist: FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("unit_hist: PASSED");
    $finish;
  end

  // Stop a hung run
  initial begin
    #(10 * (Cycles + 100) * 2);
    $display("unit_hist: FAILED, cycle watchdog expired");
    $fatal(1);
  end

endmodule
