// TAGE unit testbench

`timescale 1ns / 1ps

module tb_sbp_tage;
  import sbp_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int CycleLimit = 60000;
  localparam int RandomCycles = 20000;
  localparam int SweepCycles = 256;
  localparam int Contexts = 24;
  localparam int ErrorLimit = 20;

  logic                                           clk;
  logic                                           rst_n;

  cfg_t                                           cfg;
  lookup_req_t                                    lookup;
  tage_folds_t                                    folds;
  pipe_ctrl_t                                     ctrl;
  upd_fwd_t                                       fwd;
  btb_rsp_t                                       btb_rsp;
  tage_rsp_t                                      rsp;
  tage_meta_t                                     meta;
  bim_bank_req_t  [  BimBanks-1:0]                bim_req;
  logic           [  BimBanks-1:0]                bim_gnt;
  bim_bank_rsp_t  [  BimBanks-1:0]                bim_rdata;
  tage_bank_req_t [TageTables-1:0][TageBanks-1:0] tage_req;
  logic           [TageTables-1:0][TageBanks-1:0] tage_gnt;
  tage_bank_rsp_t [TageTables-1:0][TageBanks-1:0] tage_rdata;
  logic                                           sweep_req;
  logic                                           bim_busy;
  logic                                           tage_busy;
  logic           [           1:0]                perf_bim;
  logic           [           3:0]                perf_tage;

  sbp_tage dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .lookup_i           (lookup),
      .folds_i            (folds),
      .ctrl_i             (ctrl),
      .fwd_i              (fwd),
      .btb_rsp_i          (btb_rsp),
      .rsp_o              (rsp),
      .meta_o             (meta),
      .bim_bank_req_i     (bim_req),
      .bim_bank_gnt_o     (bim_gnt),
      .bim_bank_rdata_o   (bim_rdata),
      .tage_bank_req_i    (tage_req),
      .tage_bank_gnt_o    (tage_gnt),
      .tage_bank_rdata_o  (tage_rdata),
      .sweep_req_i        (sweep_req),
      .bim_sweep_busy_o   (bim_busy),
      .tage_sweep_busy_o  (tage_busy),
      .perf_sram_rd_bim_o (perf_bim),
      .perf_sram_rd_tage_o(perf_tage)
  );

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  //--------------------------------------------------------------------------
  // Reference model
  //--------------------------------------------------------------------------

  logic [ BimLineBits-1:0] bim_mem    [  BimBanks][  BimRows];
  logic [TageLineBits-1:0] tage_mem   [TageTables][TageBanks] [TageRows];
  int                      sweep_left;

  typedef struct {
    logic                    valid;
    logic                    bim_read;
    logic [BimKeyWidth-1:0]  bim_key;
    logic [TageTables-1:0]   read;
    logic [BimLineBits-1:0]  bim_line;
    logic [TageLineBits-1:0] row[TageTables];
    logic [8:0]              idx[TageTables];
    logic [11:0]             tag[TageTables];
  } expect_t;

  expect_t s1_exp;
  expect_t s2_exp;
  expect_t s3_exp;

  function automatic logic [8:0] ref_idx(int t, va_t pc, logic [8:0] fold);
    logic [42:0] window;
    logic [ 8:0] high;
    logic [ 8:0] rotated;
    window = pc[47:5];
    high   = window[17:9];
    for (int i = 0; i < 9; i++) rotated[i] = high[(i+t)%9];
    return window[8:0] ^ rotated ^ fold;
  endfunction

  function automatic logic [11:0] ref_tag(va_t pc, logic [11:0] fold);
    logic [42:0] window;
    window = pc[47:5];
    return window[20:9] ^ window[32:21] ^ fold;
  endfunction

  // Lookup contexts that the table writes aim at
  va_t         ctx_pc   [Contexts];
  tage_folds_t ctx_folds[Contexts];

  task automatic build_contexts();
    for (int c = 0; c < Contexts; c++) begin
      ctx_pc[c] = va_t'({$urandom, $urandom});
      ctx_pc[c][0] = 1'b0;
      for (int t = 0; t < TageTables; t++) begin
        ctx_folds[c].idx[t] = 9'($urandom);
        ctx_folds[c].tag[t] = 12'($urandom);
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Checking
  //--------------------------------------------------------------------------

  int cycles;
  int errors;
  int checks;
  int provider_seen;
  int forwarded;
  int alt_tagged_seen;
  int use_alt_seen;
  int reads_checked;

  task automatic check(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      if (errors <= ErrorLimit) begin
        $display("ERROR cycle %0d: %s is %h, expected %h", cycles, what, actual, expected);
      end
    end
  endtask

  // Compare the S3 answer and metadata with the reference
  task automatic check_answer();
    logic        [TageTables-1:0] hit;
    logic        [TageTables-1:0] hit_way;
    tage_entry_t                  entry       [TageTables];
    int                           provider;
    int                           alt;
    logic        [           3:0] use_alt_ctr;
    for (int t = 0; t < TageTables; t++) begin
      tage_entry_t way0;
      tage_entry_t way1;
      way0 = s3_exp.row[t][31:0];
      way1 = s3_exp.row[t][63:32];
      hit[t] = 1'b0;
      hit_way[t] = 1'b0;
      entry[t] = way0;
      if (s3_exp.valid && s3_exp.read[t] && sweep_left == 0) begin
        if (way0.valid && way0.tag == s3_exp.tag[t]) begin
          hit[t] = 1'b1;
        end else if (way1.valid && way1.tag == s3_exp.tag[t]) begin
          hit[t] = 1'b1;
          hit_way[t] = 1'b1;
          entry[t] = way1;
        end
      end
    end
    provider = -1;
    alt = -1;
    for (int t = TageTables - 1; t >= 0; t--) begin
      if (hit[t] && provider < 0) provider = t;
      else if (hit[t] && alt < 0) alt = t;
    end
    use_alt_ctr = 4'(s3_exp.row[provider<0?0 : provider][24:21]);

    check("meta.hit", 64'(meta.hit), 64'(hit));
    check("meta.hit_way", 64'(meta.hit_way), 64'(hit_way));
    if (provider >= 0) provider_seen++;
    if (alt >= 0) alt_tagged_seen++;
    for (int t = 0; t < TageTables; t++) begin
      if (s3_exp.valid) begin
        check("meta.idx", 64'(meta.idx[t]), 64'(s3_exp.idx[t]));
        check("meta.tag", 64'(meta.tag[t]), 64'(s3_exp.tag[t]));
      end
    end

    for (int s = 0; s < NumSlots; s++) begin
      logic [1:0] bim;
      logic [2:0] ctr;
      logic       is_new;
      logic       use_alt;
      logic       alt_taken;
      logic       taken;
      int         offset;
      offset = int'(btb_rsp.slot[s].offset);
      bim = (s3_exp.valid && s3_exp.bim_read && sweep_left == 0) ?
          s3_exp.bim_line[2*offset+:2] : 2'b01;
      ctr = (provider >= 0) ? entry[provider].ctr[s] : 3'd0;
      is_new = (provider >= 0) && entry[provider].useful == 0 && (ctr == 3 || ctr == 4);
      use_alt = is_new && use_alt_ctr >= 8;
      alt_taken = (alt >= 0) ? entry[alt].ctr[s][2] : bim[1];
      if (provider < 0) taken = bim[1];
      else if (use_alt) taken = alt_taken;
      else taken = ctr[2];
      if (use_alt) use_alt_seen++;

      check("rsp.taken", 64'(rsp.taken[s]), 64'(taken));
      check("rsp.from_tagged", 64'(rsp.from_tagged[s]),
            64'((provider >= 0) && (!use_alt || alt >= 0)));
      check("meta.bim_ctr", 64'(meta.bim_ctr[s]), 64'(bim));
      check("meta.provider", 64'(meta.provider[s]), 64'(provider + 1));
      check("meta.alt", 64'(meta.alt[s]), 64'(alt + 1));
      check("meta.provider_ctr", 64'(meta.provider_ctr[s]), 64'(ctr));
      check("meta.provider_useful", 64'(meta.provider_useful[s]),
            64'((provider >= 0) ? entry[provider].useful : 2'd0));
      check("meta.provider_new", 64'(meta.provider_new[s]), 64'(is_new));
      check("meta.use_alt", 64'(meta.use_alt[s]), 64'(use_alt));
      check("meta.alt_taken", 64'(meta.alt_taken[s]), 64'(alt_taken));
    end
  endtask

  //--------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------

  task automatic shift_pipeline(expect_t fresh, logic kill_s2);
    s3_exp = s2_exp;
    s2_exp = s1_exp;
    if (kill_s2) s2_exp.valid = 1'b0;
    s1_exp = fresh;
  endtask

  task automatic drive_lookup();
    expect_t fresh;
    int      c;
    va_t     pc;
    c = $urandom_range(Contexts - 1);
    pc = ctx_pc[c];
    pc[4:1] = 4'($urandom);
    folds = ctx_folds[c];
    if ($urandom_range(9) == 0) begin
      pc = va_t'({$urandom, $urandom});
      folds = tage_folds_t
          '($bits(tage_folds_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
    end
    lookup.valid = ($urandom_range(6) != 0);
    lookup.pc = pc;
    lookup.ftq_idx = ftq_idx_t'($urandom_range(FtqDepth - 1));
    lookup.en = '0;
    lookup.en.bim = ($urandom_range(5) != 0);
    lookup.en.tage = ($urandom_range(3) == 0) ? 8'hff : 8'($urandom);
    cfg = '1;
    cfg.en_tage = ($urandom_range(19) != 0);
    ctrl = '0;
    ctrl.kill_s1 = ($urandom_range(19) == 0);
    ctrl.kill_s2 = ($urandom_range(19) == 0);

    fresh.valid = lookup.valid && !ctrl.kill_s1;
    fresh.bim_read = lookup.valid && lookup.en.bim && sweep_left == 0;
    fresh.bim_key = pc[14:5];
    fresh.bim_line = bim_mem[pc[6:5]][pc[14:7]];
    for (int t = 0; t < TageTables; t++) begin
      fresh.idx[t]  = ref_idx(t, pc, folds.idx[t]);
      fresh.tag[t]  = ref_tag(pc, folds.tag[t]);
      fresh.read[t] = lookup.valid && lookup.en.tage[t] && cfg.en_tage && sweep_left == 0;
      fresh.row[t]  = tage_mem[t][fresh.idx[t][0]][fresh.idx[t][8:1]];
    end
    shift_pipeline(fresh, ctrl.kill_s2);

    // The BTB answer of the block now in S3 names the slot offsets
    btb_rsp = '0;
    btb_rsp.slot[0].offset = 4'($urandom);
    btb_rsp.slot[1].offset = 4'($urandom);
  endtask

  function automatic logic [TageLineBits-1:0] random_tagged_row(int t, int c);
    logic [TageLineBits-1:0] row;
    logic [8:0] idx;
    int way;
    tage_entry_t entry;
    idx = ref_idx(t, ctx_pc[c], ctx_folds[c].idx[t]);
    row = tage_mem[t][idx[0]][idx[8:1]];
    way = $urandom_range(1);
    entry = tage_entry_t'($urandom);
    entry.valid = ($urandom_range(7) != 0);
    if ($urandom_range(4) != 0) entry.tag = ref_tag(ctx_pc[c], ctx_folds[c].tag[t]);
    // Favour weak counters and idle entries so that new providers occur
    if ($urandom_range(2) == 0) begin
      entry.ctr[0] = 3'($urandom_range(4, 3));
      entry.ctr[1] = 3'($urandom_range(4, 3));
      entry.useful = '0;
    end
    row[way*32+:32] = entry;
    return row;
  endfunction

  logic [BimBanks-1:0] bim_done;
  logic [TageTables-1:0][TageBanks-1:0] tage_done;
  logic [BimBanks-1:0] bim_read_due;
  logic [BimBanks-1:0][BimLineBits-1:0] bim_read_expect;
  logic [TageTables-1:0][TageBanks-1:0] tage_read_due;
  logic [TageTables-1:0][TageBanks-1:0][TageLineBits-1:0] tage_read_expect;

  task automatic withdraw_granted();
    for (int b = 0; b < BimBanks; b++) if (bim_done[b]) bim_req[b].valid = 1'b0;
    for (int t = 0; t < TageTables; t++) begin
      for (int b = 0; b < TageBanks; b++) if (tage_done[t][b]) tage_req[t][b].valid = 1'b0;
    end
    bim_done  = '0;
    tage_done = '0;
  endtask

  task automatic drive_requests();
    for (int b = 0; b < BimBanks; b++) begin
      if (!bim_req[b].valid && $urandom_range(3) == 0) begin
        int c;
        c = $urandom_range(Contexts - 1);
        bim_req[b].valid = 1'b1;
        bim_req[b].write = (ctx_pc[c][6:5] == 2'(b)) && ($urandom_range(1) == 0);
        bim_req[b].row = bim_req[b].write ? ctx_pc[c][14:7] : 8'($urandom);
        bim_req[b].wdata = $urandom;
      end
    end
    for (int t = 0; t < TageTables; t++) begin
      for (int b = 0; b < TageBanks; b++) begin
        if (!tage_req[t][b].valid && $urandom_range(3) == 0) begin
          int c;
          logic [8:0] idx;
          c = $urandom_range(Contexts - 1);
          idx = ref_idx(t, ctx_pc[c], ctx_folds[c].idx[t]);
          tage_req[t][b].valid = 1'b1;
          tage_req[t][b].write = (idx[0] == 1'(b)) && ($urandom_range(1) == 0);
          tage_req[t][b].row = tage_req[t][b].write ? idx[8:1] : 8'($urandom);
          tage_req[t][b].wdata = random_tagged_row(t, c);
        end
      end
    end
  endtask

  task automatic clear_model();
    for (int b = 0; b < BimBanks; b++) begin
      for (int r = 0; r < BimRows; r++) bim_mem[b][r] = {16{2'b01}};
    end
    for (int t = 0; t < TageTables; t++) begin
      for (int b = 0; b < TageBanks; b++) begin
        for (int r = 0; r < TageRows; r++) tage_mem[t][b][r] = '0;
      end
    end
  endtask

  // Lookup reads of last cycle, reported with their row
  logic [  BimBanks-1:0]                                    bim_snoop_due;
  logic [  BimBanks-1:0][BimRowWidth-1:0]                   bim_snoop_row;
  logic [  BimBanks-1:0][BimLineBits-1:0]                   bim_snoop_expect;
  logic [TageTables-1:0][  TageBanks-1:0]                   tage_snoop_due;
  logic [TageTables-1:0][  TageBanks-1:0][TageRowWidth-1:0] tage_snoop_row;
  logic [TageTables-1:0][  TageBanks-1:0][TageLineBits-1:0] tage_snoop_expect;
  int                                                       snoops_checked;

  task automatic check_snoops();
    for (int b = 0; b < BimBanks; b++) begin
      check("bim_bank_rdata.lookup", 64'(bim_rdata[b].lookup), 64'(bim_snoop_due[b]));
      if (bim_snoop_due[b]) begin
        check("bim_bank_rdata.row", 64'(bim_rdata[b].row), 64'(bim_snoop_row[b]));
        check("bim_bank_rdata.data", 64'(bim_rdata[b].data), 64'(bim_snoop_expect[b]));
        snoops_checked++;
      end
    end
    for (int t = 0; t < TageTables; t++) begin
      for (int b = 0; b < TageBanks; b++) begin
        check("tage_bank_rdata.lookup", 64'(tage_rdata[t][b].lookup), 64'(tage_snoop_due[t][b]));
        if (tage_snoop_due[t][b]) begin
          check("tage_bank_rdata.row", 64'(tage_rdata[t][b].row), 64'(tage_snoop_row[t][b]));
          check("tage_bank_rdata.data", tage_rdata[t][b].data, tage_snoop_expect[t][b]);
          snoops_checked++;
        end
      end
    end
  endtask

  task automatic note_snoops(logic bim_ce, logic [TageTables-1:0][TageBanks-1:0] tage_rd);
    bim_snoop_due = '0;
    if (bim_ce) begin
      bim_snoop_due[lookup.pc[6:5]] = 1'b1;
      bim_snoop_row[lookup.pc[6:5]] = lookup.pc[14:7];
      bim_snoop_expect[lookup.pc[6:5]] = bim_mem[lookup.pc[6:5]][lookup.pc[14:7]];
    end
    tage_snoop_due = tage_rd;
    for (int t = 0; t < TageTables; t++) begin
      for (int b = 0; b < TageBanks; b++) begin
        if (tage_rd[t][b]) begin
          tage_snoop_row[t][b] = TageRowWidth'(ref_idx(t, lookup.pc, folds.idx[t]) >> 1);
          tage_snoop_expect[t][b] = tage_mem[t][b][ref_idx(t, lookup.pc, folds.idx[t])>>1];
        end
      end
    end
  endtask

  task automatic check_cycle(logic sweep_now);
    logic                                 bim_ce;
    logic [TageTables-1:0]                tage_ce;
    logic [TageTables-1:0][TageBanks-1:0] tage_rd;
    int                                   tage_count;
    bim_ce = lookup.valid && lookup.en.bim && sweep_left == 0;
    tage_count = 0;
    tage_rd = '0;
    for (int t = 0; t < TageTables; t++) begin
      tage_ce[t] = lookup.valid && lookup.en.tage[t] && cfg.en_tage && sweep_left == 0;
      if (tage_ce[t]) begin
        tage_count++;
        tage_rd[t][ref_idx(t, lookup.pc, folds.idx[t])&1] = 1'b1;
      end
    end

    check("bim_sweep_busy", 64'(bim_busy), 64'(sweep_left != 0));
    check("tage_sweep_busy", 64'(tage_busy), 64'(sweep_left != 0));
    check("perf_sram_rd_bim", 64'(perf_bim), 64'(bim_ce));
    check("perf_sram_rd_tage", 64'(perf_tage), 64'(tage_count));
    check_answer();
    check_snoops();

    for (int b = 0; b < BimBanks; b++) begin
      if (bim_read_due[b]) begin
        check("bim_bank_rdata", 64'(bim_rdata[b].data), 64'(bim_read_expect[b]));
        reads_checked++;
      end
      check("bim_bank_gnt", 64'(bim_gnt[b]),
            64'(bim_req[b].valid && sweep_left == 0 && !(bim_ce && lookup.pc[6:5] == 2'(b))));
    end
    for (int t = 0; t < TageTables; t++) begin
      for (int b = 0; b < TageBanks; b++) begin
        if (tage_read_due[t][b]) begin
          check("tage_bank_rdata", tage_rdata[t][b].data, tage_read_expect[t][b]);
          reads_checked++;
        end
        check("tage_bank_gnt", 64'(tage_gnt[t][b]),
              64'(tage_req[t][b].valid && sweep_left == 0 && !tage_rd[t][b]));
      end
    end

    note_snoops(bim_ce, tage_rd);
    bim_read_due  = '0;
    tage_read_due = '0;
    for (int b = 0; b < BimBanks; b++) begin
      if (bim_req[b].valid && bim_gnt[b]) begin
        if (bim_req[b].write) bim_mem[b][bim_req[b].row] = bim_req[b].wdata;
        else begin
          bim_read_due[b] = 1'b1;
          bim_read_expect[b] = bim_mem[b][bim_req[b].row];
        end
        bim_done[b] = 1'b1;
      end
    end
    for (int t = 0; t < TageTables; t++) begin
      for (int b = 0; b < TageBanks; b++) begin
        if (tage_req[t][b].valid && tage_gnt[t][b]) begin
          if (tage_req[t][b].write) tage_mem[t][b][tage_req[t][b].row] = tage_req[t][b].wdata;
          else begin
            tage_read_due[t][b] = 1'b1;
            tage_read_expect[t][b] = tage_mem[t][b][tage_req[t][b].row];
          end
          tage_done[t][b] = 1'b1;
        end
      end
    end

    if (sweep_now) begin
      sweep_left = SweepCycles;
      clear_model();
    end else if (sweep_left > 0) begin
      sweep_left--;
    end
  endtask

  // Offer buffered rows, half of them keyed to the block in S2, never one key twice
  task automatic drive_forwarding();
    fwd = '0;
    for (int e = 0; e < UpdWbbEntries; e++) begin
      logic [BimKeyWidth-1:0] key;
      logic                   fresh_key;
      key = ($urandom_range(1) == 0) ? s2_exp.bim_key : BimKeyWidth'($urandom);
      fresh_key = 1'b1;
      for (int other = 0; other < e; other++) begin
        if (fwd.bim[other].valid && fwd.bim[other].key == key) fresh_key = 1'b0;
      end
      if (fresh_key && $urandom_range(2) == 0) begin
        fwd.bim[e].valid = 1'b1;
        fwd.bim[e].key   = key;
        fwd.bim[e].line  = $urandom;
      end
      for (int t = 0; t < TageTables; t++) begin
        logic [8:0] idx;
        tage_entry_t entry;
        idx = ($urandom_range(1) == 0) ? s2_exp.idx[t] : 9'($urandom);
        fresh_key = 1'b1;
        for (int other = 0; other < e; other++) begin
          if (fwd.tage[t][other].valid && fwd.tage[t][other].idx == idx) fresh_key = 1'b0;
        end
        if (fresh_key && $urandom_range(2) == 0) begin
          entry = tage_entry_t'($urandom);
          entry.valid = ($urandom_range(7) != 0);
          if ($urandom_range(3) != 0) entry.tag = s2_exp.tag[t];
          fwd.tage[t][e].valid = 1'b1;
          fwd.tage[t][e].idx   = idx;
          fwd.tage[t][e].line  = {$urandom, $urandom};
          fwd.tage[t][e].line[$urandom_range(1)*32+:32] = entry;
        end
      end
    end

    // Take the buffered copies for the block in S2
    for (int e = 0; e < UpdWbbEntries; e++) begin
      if (fwd.bim[e].valid && fwd.bim[e].key == s2_exp.bim_key) begin
        s2_exp.bim_line = fwd.bim[e].line;
        if (s2_exp.valid && s2_exp.bim_read) forwarded++;
      end
      for (int t = 0; t < TageTables; t++) begin
        if (fwd.tage[t][e].valid && fwd.tage[t][e].idx == s2_exp.idx[t]) begin
          s2_exp.row[t] = fwd.tage[t][e].line;
          if (s2_exp.valid && s2_exp.read[t]) forwarded++;
        end
      end
    end
  endtask

  task automatic run_cycle(bit requests, bit sweep_now);
    cycles++;
    withdraw_granted();
    drive_lookup();
    drive_forwarding();
    if (requests) drive_requests();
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
    $display("tb_sbp_tage: seed %0d", seed);

    errors = 0;
    forwarded = 0;
    checks = 0;
    cycles = 0;
    cfg = '1;
    lookup = '0;
    folds = '0;
    ctrl = '0;
    fwd = '0;
    btb_rsp = '0;
    bim_req = '0;
    tage_req = '0;
    sweep_req = 1'b0;
    bim_done = '0;
    tage_done = '0;
    bim_read_due = '0;
    tage_read_due = '0;
    bim_snoop_due = '0;
    tage_snoop_due = '0;
    snoops_checked = 0;
    s1_exp.valid = 1'b0;
    s2_exp.valid = 1'b0;
    s3_exp.valid = 1'b0;
    clear_model();
    build_contexts();

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    $display("test: sweep after reset");
    sweep_left  = SweepCycles;
    busy_cycles = 0;
    while (sweep_left > 0) begin
      run_cycle(1'b1, 1'b0);
      busy_cycles++;
    end
    check("sweep length after reset", 64'(busy_cycles), 64'(SweepCycles));

    $display("test: random lookups, writes and reads");
    for (int i = 0; i < RandomCycles; i++) begin
      run_cycle(1'b1, 1'b0);
      if (i % 5000 == 4999) begin
        $display("  %0d cycles, %0d tagged providers, %0d tagged alternates, %0d use-alt", i + 1,
                 provider_seen, alt_tagged_seen, use_alt_seen);
      end
    end

    $display("test: sweep request under traffic");
    run_cycle(1'b1, 1'b1);
    while (sweep_left > 0) run_cycle(1'b1, 1'b0);
    for (int i = 0; i < 300; i++) run_cycle(1'b0, 1'b0);

    $display("tb_sbp_tage: %0d lookup reads reported with their row", snoops_checked);
    $display("tb_sbp_tage: %0d buffered rows taken by lookups", forwarded);
    if (provider_seen < 1000 || alt_tagged_seen < 300 || use_alt_seen < 50 ||
        reads_checked < 2000 || snoops_checked < 2000 || forwarded < 2000) begin
      $display(
          "ERROR: too little coverage: %0d providers, %0d alternates, %0d use-alt, %0d reads, %0d buffered",
          provider_seen, alt_tagged_seen, use_alt_seen, reads_checked, forwarded);
      errors++;
    end
    $display("tb_sbp_tage: %0d checks, %0d errors, %0d providers, %0d alternates, %0d use-alt",
             checks, errors, provider_seen, alt_tagged_seen, use_alt_seen);
    if (errors != 0) $fatal(1, "tb_sbp_tage: FAILED");
    $display("tb_sbp_tage: PASSED");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $display("ERROR: cycle limit of %0d reached", CycleLimit);
    $fatal(1, "watchdog");
  end

endmodule
