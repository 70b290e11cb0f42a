// ITTAGE unit testbench

`timescale 1ns / 1ps

module tb_sbp_ittage;
  import sbp_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int CycleLimit = 40000;
  localparam int RandomCycles = 15000;
  localparam int SweepCycles = 256;
  localparam int Contexts = 16;
  localparam int ErrorLimit = 20;
  localparam int Rows[IttTables] = '{128, 128, 256};
  localparam int RowBits[IttTables] = '{7, 7, 8};
  localparam int PathLen[IttTables] = '{8, 32, 64};

  logic                          clk;
  logic                          rst_n;

  cfg_t                          cfg;
  lookup_req_t                   lookup;
  path_hist_t                    path;
  pipe_ctrl_t                    ctrl;
  upd_fwd_t                      fwd;
  itt_rsp_t                      rsp;
  itt_meta_t                     meta;
  itt_bank_req_t [IttTables-1:0] req;
  logic          [IttTables-1:0] gnt;
  itt_bank_rsp_t [IttTables-1:0] rdata;
  logic                          sweep_req;
  logic                          sweep_busy;
  logic          [          1:0] perf_sram_rd;

  sbp_ittage dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .lookup_i      (lookup),
      .path_hist_i   (path),
      .ctrl_i        (ctrl),
      .fwd_i         (fwd),
      .rsp_o         (rsp),
      .meta_o        (meta),
      .bank_req_i    (req),
      .bank_gnt_o    (gnt),
      .bank_rdata_o  (rdata),
      .sweep_req_i   (sweep_req),
      .sweep_busy_o  (sweep_busy),
      .perf_sram_rd_o(perf_sram_rd)
  );

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  //--------------------------------------------------------------------------
  // Reference model
  //--------------------------------------------------------------------------

  itt_entry_t mem        [IttTables][256];
  int         sweep_left;

  typedef struct {
    logic       valid;
    logic       read;
    itt_entry_t entry[IttTables];
    logic [7:0] idx[IttTables];
    logic [8:0] tag[IttTables];
  } expect_t;

  expect_t s1_exp;
  expect_t s2_exp;
  expect_t s3_exp;

  function automatic logic [7:0] ref_idx(int t, va_t pc, path_hist_t hist);
    logic [42:0] window;
    logic [ 7:0] idx;
    window = pc[47:5];
    idx = '0;
    for (int i = 0; i < 2 * RowBits[t]; i++) idx[i%RowBits[t]] ^= window[i];
    for (int i = 0; i < PathLen[t]; i++) idx[i%RowBits[t]] ^= hist[i];
    return idx;
  endfunction

  function automatic logic [8:0] ref_tag(int t, va_t pc, path_hist_t hist);
    logic [42:0] window;
    logic [ 8:0] first;
    logic [ 7:0] second;
    window = pc[47:5];
    first  = '0;
    second = '0;
    for (int i = 0; i < PathLen[t]; i++) begin
      first[i%9] ^= hist[i];
      second[i%8] ^= hist[i];
    end
    return window[16:8] ^ first ^ {second, 1'b0};
  endfunction

  va_t        ctx_pc        [Contexts];
  path_hist_t ctx_path      [Contexts];

  //--------------------------------------------------------------------------
  // Checking
  //--------------------------------------------------------------------------

  int         cycles;
  int         errors;
  int         checks;
  int         hits_seen;
  int         alt_used_seen;
  int         reads_checked;
  int         forwarded;

  task automatic check(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      if (errors <= ErrorLimit) begin
        $display("ERROR cycle %0d: %s is %h, expected %h", cycles, what, actual, expected);
      end
    end
  endtask

  task automatic check_answer();
    logic [IttTables-1:0] hit;
    int provider;
    int alt;
    va_t target;
    for (int t = 0; t < IttTables; t++) begin
      hit[t] = s3_exp.valid && s3_exp.read && sweep_left == 0 && s3_exp.entry[t].valid &&
          s3_exp.entry[t].tag == s3_exp.tag[t];
    end
    provider = -1;
    alt = -1;
    for (int t = IttTables - 1; t >= 0; t--) begin
      if (hit[t] && provider < 0) provider = t;
      else if (hit[t] && alt < 0) alt = t;
    end
    check("rsp.hit", 64'(rsp.hit), 64'(provider >= 0));
    check("meta.hit", 64'(meta.hit), 64'(hit));
    check("meta.provider", 64'(meta.provider), 64'(provider + 1));
    check("meta.alt", 64'(meta.alt), 64'(alt + 1));
    if (s3_exp.valid) begin
      for (int t = 0; t < IttTables; t++) begin
        check("meta.idx", 64'(meta.idx[t]), 64'(s3_exp.idx[t]));
        check("meta.tag", 64'(meta.tag[t]), 64'(s3_exp.tag[t]));
      end
    end
    if (provider < 0) return;
    hits_seen++;
    target = {s3_exp.entry[provider].target, 1'b0};
    if (s3_exp.entry[provider].conf == 0 && alt >= 0) begin
      target = {s3_exp.entry[alt].target, 1'b0};
      alt_used_seen++;
    end
    check("rsp.target", 64'(rsp.target), 64'(target));
    check("meta.provider_conf", 64'(meta.provider_conf), 64'(s3_exp.entry[provider].conf));
    check("meta.provider_useful", 64'(meta.provider_useful), 64'(s3_exp.entry[provider].useful));
  endtask

  //--------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------

  task automatic drive_lookup();
    expect_t fresh;
    int      c;
    c = $urandom_range(Contexts - 1);
    lookup.valid = ($urandom_range(6) != 0);
    lookup.pc = ctx_pc[c];
    lookup.pc[4:1] = 4'($urandom);
    lookup.ftq_idx = '0;
    lookup.en = '0;
    lookup.en.ittage = ($urandom_range(7) != 0);
    path = ctx_path[c];
    if ($urandom_range(9) == 0) path = {$urandom, $urandom};
    cfg = '1;
    cfg.en_ittage = ($urandom_range(19) != 0);
    ctrl = '0;
    ctrl.kill_s1 = ($urandom_range(19) == 0);
    ctrl.kill_s2 = ($urandom_range(19) == 0);

    fresh.valid = lookup.valid && !ctrl.kill_s1;
    fresh.read = lookup.valid && lookup.en.ittage && cfg.en_ittage && sweep_left == 0;
    for (int t = 0; t < IttTables; t++) begin
      fresh.idx[t]   = ref_idx(t, lookup.pc, path);
      fresh.tag[t]   = ref_tag(t, lookup.pc, path);
      fresh.entry[t] = mem[t][fresh.idx[t]];
    end
    s3_exp = s2_exp;
    s2_exp = s1_exp;
    if (ctrl.kill_s2) s2_exp.valid = 1'b0;
    s1_exp = fresh;
  endtask

  logic       [IttTables-1:0] done;
  logic       [IttTables-1:0] read_due;
  itt_entry_t [IttTables-1:0] read_expect;

  task automatic drive_requests();
    for (int t = 0; t < IttTables; t++) begin
      if (done[t]) req[t].valid = 1'b0;
      if (!req[t].valid && $urandom_range(2) == 0) begin
        int c;
        c = $urandom_range(Contexts - 1);
        req[t].valid = 1'b1;
        req[t].write = ($urandom_range(1) == 0);
        req[t].row = req[t].write ? ref_idx(t, ctx_pc[c], ctx_path[c]) :
            8'($urandom_range(Rows[t] - 1));
        req[t].wdata = itt_entry_t'({$urandom, $urandom});
        req[t].wdata.valid = ($urandom_range(7) != 0);
        if ($urandom_range(4) != 0) req[t].wdata.tag = ref_tag(t, ctx_pc[c], ctx_path[c]);
        req[t].wdata.pad = '0;
      end
    end
    done = '0;
  endtask

  // Lookup reads of last cycle, reported with their entry
  logic                            snoop_due;
  logic       [IttTables-1:0][7:0] snoop_row;
  itt_entry_t [IttTables-1:0]      snoop_expect;
  int                              snoops_checked;

  task automatic check_cycle(logic sweep_now);
    logic ce;
    ce = lookup.valid && lookup.en.ittage && cfg.en_ittage && sweep_left == 0;
    check("sweep_busy", 64'(sweep_busy), 64'(sweep_left != 0));
    check("perf_sram_rd", 64'(perf_sram_rd), ce ? 64'(3) : 64'(0));
    check_answer();
    for (int t = 0; t < IttTables; t++) begin
      check("bank_rdata.lookup", 64'(rdata[t].lookup), 64'(snoop_due));
      if (snoop_due) begin
        check("bank_rdata.row", 64'(rdata[t].row), 64'(snoop_row[t]));
        check("bank_rdata.data", 64'(rdata[t].data), 64'(snoop_expect[t]));
        snoops_checked++;
      end
      if (read_due[t]) begin
        check("bank_rdata", 64'(rdata[t].data), 64'(read_expect[t]));
        reads_checked++;
      end
      check("bank_gnt", 64'(gnt[t]), 64'(req[t].valid && !ce && sweep_left == 0));
    end
    read_due  = '0;
    snoop_due = ce;
    for (int t = 0; t < IttTables; t++) begin
      snoop_row[t] = ref_idx(t, lookup.pc, path);
      snoop_expect[t] = mem[t][snoop_row[t]];
    end
    for (int t = 0; t < IttTables; t++) begin
      if (req[t].valid && gnt[t]) begin
        if (req[t].write) mem[t][req[t].row] = req[t].wdata;
        else begin
          read_due[t] = 1'b1;
          read_expect[t] = mem[t][req[t].row];
        end
        done[t] = 1'b1;
      end
    end
    if (sweep_now) begin
      sweep_left = SweepCycles;
      for (int t = 0; t < IttTables; t++) for (int r = 0; r < 256; r++) mem[t][r] = '0;
    end else if (sweep_left > 0) begin
      sweep_left--;
    end
  endtask

  // Offer buffered entries, half of them for the block in S2, never one index twice
  task automatic drive_forwarding();
    fwd = '0;
    for (int t = 0; t < IttTables; t++) begin
      for (int e = 0; e < UpdWbbEntries; e++) begin
        logic [7:0] idx;
        logic       fresh_idx;
        idx = ($urandom_range(1) == 0) ? s2_exp.idx[t] : 8'($urandom_range(Rows[t] - 1));
        fresh_idx = 1'b1;
        for (int other = 0; other < e; other++) begin
          if (fwd.itt[t][other].valid && fwd.itt[t][other].idx == idx) fresh_idx = 1'b0;
        end
        if (fresh_idx && $urandom_range(2) == 0) begin
          fwd.itt[t][e].valid = 1'b1;
          fwd.itt[t][e].idx = idx;
          fwd.itt[t][e].entry = itt_entry_t'({$urandom, $urandom});
          fwd.itt[t][e].entry.valid = ($urandom_range(7) != 0);
          if ($urandom_range(3) != 0) fwd.itt[t][e].entry.tag = s2_exp.tag[t];
          fwd.itt[t][e].entry.pad = '0;
        end
      end
    end

    // Take the buffered copies for the block in S2
    for (int t = 0; t < IttTables; t++) begin
      for (int e = 0; e < UpdWbbEntries; e++) begin
        if (fwd.itt[t][e].valid && fwd.itt[t][e].idx == s2_exp.idx[t]) begin
          s2_exp.entry[t] = fwd.itt[t][e].entry;
          if (s2_exp.valid && s2_exp.read) forwarded++;
        end
      end
    end
  endtask

  task automatic run_cycle(bit sweep_now);
    cycles++;
    drive_lookup();
    drive_forwarding();
    drive_requests();
    sweep_req = sweep_now;
    @(negedge clk);
    check_cycle(sweep_now);
    @(posedge clk);
    #1;
  endtask

  //--------------------------------------------------------------------------
  // Sequence
  //--------------------------------------------------------------------------

  initial begin
    int seed;
    int busy_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sbp_ittage: seed %0d", seed);

    errors = 0;
    forwarded = 0;
    checks = 0;
    cycles = 0;
    cfg = '1;
    lookup = '0;
    path = '0;
    ctrl = '0;
    fwd = '0;
    req = '0;
    done = '0;
    read_due = '0;
    snoop_due = 1'b0;
    snoops_checked = 0;
    sweep_req = 1'b0;
    s1_exp.valid = 1'b0;
    s2_exp.valid = 1'b0;
    s3_exp.valid = 1'b0;
    for (int t = 0; t < IttTables; t++) for (int r = 0; r < 256; r++) mem[t][r] = '0;
    for (int c = 0; c < Contexts; c++) begin
      ctx_pc[c]   = va_t'({$urandom, $urandom});
      ctx_path[c] = {$urandom, $urandom};
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    $display("test: sweep after reset");
    sweep_left  = SweepCycles;
    busy_cycles = 0;
    while (sweep_left > 0) begin
      run_cycle(1'b0);
      busy_cycles++;
    end
    check("sweep length after reset", 64'(busy_cycles), 64'(SweepCycles));

    $display("test: random lookups, writes and reads");
    for (int i = 0; i < RandomCycles; i++) begin
      run_cycle(1'b0);
      if (i % 5000 == 4999) begin
        $display("  %0d cycles, %0d hits, %0d alternate targets", i + 1, hits_seen, alt_used_seen);
      end
    end

    $display("test: sweep request under traffic");
    run_cycle(1'b1);
    while (sweep_left > 0) run_cycle(1'b0);
    for (int i = 0; i < 200; i++) run_cycle(1'b0);

    $display("tb_sbp_ittage: %0d lookup reads reported with their entry", snoops_checked);
    $display("tb_sbp_ittage: %0d buffered entries taken by lookups", forwarded);
    if (hits_seen < 1000 || alt_used_seen < 50 || reads_checked < 1000 || snoops_checked < 1000 ||
        forwarded < 1000) begin
      $display("ERROR: too little coverage: %0d hits, %0d alternates, %0d reads, %0d buffered",
               hits_seen, alt_used_seen, reads_checked, forwarded);
      errors++;
    end
    $display("tb_sbp_ittage: %0d checks, %0d errors, %0d hits, %0d alternates, %0d reads", checks,
             errors, hits_seen, alt_used_seen, reads_checked);
    if (errors != 0) $fatal(1, "tb_sbp_ittage: FAILED");
    $display("tb_sbp_ittage: PASSED");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $display("ERROR: cycle limit of %0d reached", CycleLimit);
    $fatal(1, "watchdog");
  end

endmodule
