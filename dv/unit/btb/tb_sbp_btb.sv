// BTB unit testbench

`timescale 1ns / 1ps

module tb_sbp_btb;
  import sbp_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int CycleLimit = 60000;
  localparam int RandomCycles = 20000;
  localparam int SweepCycles = 256;
  localparam int PoolSize = 48;
  localparam int PoolSets = 12;
  localparam int ErrorLimit = 20;

  logic                         clk;
  logic                         rst_n;

  cfg_t                         cfg;
  lookup_req_t                  lookup;
  pipe_ctrl_t                   ctrl;
  upd_fwd_t                     fwd;
  btb_rsp_t                     rsp;
  btb_meta_t                    meta;
  btb_bank_req_t [BtbBanks-1:0] bank_req;
  logic          [BtbBanks-1:0] bank_gnt;
  btb_bank_rsp_t [BtbBanks-1:0] bank_rdata;
  tgt_bank_req_t [TgtBanks-1:0] tgt_req;
  logic          [TgtBanks-1:0] tgt_gnt;
  tgt_entry_t    [TgtBanks-1:0] tgt_rdata;
  logic                         sweep_req;
  logic                         sweep_busy;
  logic          [         2:0] perf_sram_rd;

  sbp_btb dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .lookup_i        (lookup),
      .ctrl_i          (ctrl),
      .fwd_i           (fwd),
      .rsp_o           (rsp),
      .meta_o          (meta),
      .bank_req_i      (bank_req),
      .bank_gnt_o      (bank_gnt),
      .bank_rdata_o    (bank_rdata),
      .tgt_bank_req_i  (tgt_req),
      .tgt_bank_gnt_o  (tgt_gnt),
      .tgt_bank_rdata_o(tgt_rdata),
      .sweep_req_i     (sweep_req),
      .sweep_busy_o    (sweep_busy),
      .perf_sram_rd_o  (perf_sram_rd)
  );

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  //--------------------------------------------------------------------------
  // Reference model
  //--------------------------------------------------------------------------

  logic       [BtbLineBits-1:0] btb_mem    [BtbBanks][BtbRows];
  tgt_entry_t                   tgt_mem    [TgtBanks][TgtRows];
  int                           sweep_left;

  // Expected answer of one lookup as it moves down the pipeline
  typedef struct {
    logic       valid;
    logic       read;
    logic       tgt_read;
    va_t        pc;
    btb_way_t   way[BtbWays];
    tgt_entry_t tgt[TgtBanks];
  } expect_t;

  expect_t s1_exp;
  expect_t s2_exp;
  expect_t s3_exp;

  // Move the expected answers one stage and kill the block leaving S2
  task automatic shift_pipeline(expect_t fresh, logic kill_s2);
    s3_exp = s2_exp;
    s2_exp = s1_exp;
    if (kill_s2) s2_exp.valid = 1'b0;
    s1_exp = fresh;
  endtask

  function automatic logic [42:0] window_bits(va_t pc);
    return pc[47:5];
  endfunction

  function automatic int set_of(va_t pc);
    return int'(pc[14:5]);
  endfunction

  function automatic logic [11:0] ref_btb_tag(va_t pc);
    logic [42:0] window;
    logic [11:0] tag;
    window = window_bits(pc);
    tag = '0;
    for (int i = 0; i < 33; i++) tag[i%12] ^= window[10+i];
    return tag;
  endfunction

  function automatic logic [6:0] ref_tgt_row(va_t pc);
    logic [42:0] window;
    logic [ 6:0] row;
    window = window_bits(pc);
    row = '0;
    for (int i = 0; i < 43; i++) row[i%7] ^= window[i];
    return row;
  endfunction

  function automatic logic [14:0] ref_tgt_tag(va_t pc);
    logic [42:0] window;
    logic [14:0] tag;
    window = window_bits(pc);
    tag = '0;
    for (int i = 0; i < 43; i++) tag[i%15] ^= window[i];
    return tag;
  endfunction

  function automatic va_t ref_near_target(va_t pc, logic [3:0] offset, logic [11:0] near);
    va_t branch;
    va_t distance;
    branch   = {pc[47:5], offset, 1'b0};
    distance = {{35{near[11]}}, near, 1'b0};
    return branch + distance;
  endfunction

  function automatic btb_way_t way_of(logic [BtbLineBits-1:0] line, int w);
    return line[w*BtbWayBits+:BtbWayBits];
  endfunction

  //--------------------------------------------------------------------------
  // Checking
  //--------------------------------------------------------------------------

  int cycles;
  int errors;
  int checks;
  int hits_seen;
  int forced_seen;
  int far_seen;
  int near_seen;
  int near_zero_seen;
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

  // Compare the S3 answer with the reference
  task automatic check_answer();
    int             match;
    logic           hit;
    logic     [3:0] start;
    btb_way_t       way;
    match = -1;
    if (s3_exp.valid && s3_exp.read && sweep_left == 0) begin
      for (int w = 0; w < BtbWays; w++) begin
        if (s3_exp.way[w].valid && s3_exp.way[w].tag == ref_btb_tag(s3_exp.pc)) match = w;
      end
    end
    hit = (match >= 0);
    if (s3_exp.valid && s3_exp.read && sweep_left != 0) forced_seen++;
    check("rsp.read", 64'(rsp.read), 64'(s3_exp.valid && s3_exp.read && sweep_left == 0));
    check("rsp.hit", 64'(rsp.hit), 64'(hit));
    check("meta.hit", 64'(meta.hit), 64'(hit));
    if (!hit) begin
      check("rsp.hints on miss", 64'(rsp.hints), 64'(0));
      check("rsp.slot valid on miss", 64'({rsp.slot[1].valid, rsp.slot[0].valid}), 64'(0));
      check("rsp.slot on miss", 64'(rsp.slot), 64'(0));
      check("rsp.way on miss", 64'(rsp.way), 64'(0));
      check("meta.way on miss", 64'(meta.way), 64'(0));
      check("rsp.target_valid on miss", 64'(rsp.target_valid), 64'(0));
      return;
    end
    hits_seen++;
    way   = s3_exp.way[match];
    start = s3_exp.pc[4:1];
    check("rsp.way", 64'(rsp.way), 64'(match));
    check("meta.way", 64'(meta.way), 64'(match));
    check("rsp.hints", 64'(rsp.hints), 64'(way.hints));
    for (int s = 0; s < NumSlots; s++) begin
      logic slot_valid;
      logic target_valid;
      va_t  target;
      slot_valid = way.slot[s].valid && way.slot[s].offset >= start;
      check("rsp.slot.valid", 64'(rsp.slot[s].valid), 64'(slot_valid));
      check("rsp.slot.offset", 64'(rsp.slot[s].offset), 64'(way.slot[s].offset));
      check("rsp.slot.kind", 64'(rsp.slot[s].kind), 64'(way.slot[s].kind));
      check("rsp.slot.rvc", 64'(rsp.slot[s].rvc), 64'(way.slot[s].rvc));
      check("rsp.slot.far", 64'(rsp.slot[s].far), 64'(way.slot[s].far));
      if (way.slot[s].far) begin
        target_valid = slot_valid && s3_exp.tgt_read && s3_exp.tgt[s].valid &&
            s3_exp.tgt[s].tag == ref_tgt_tag(s3_exp.pc);
        target = {s3_exp.tgt[s].target, 1'b0};
        if (target_valid) far_seen++;
      end else begin
        target_valid = slot_valid && way.slot[s].near != '0;
        target = ref_near_target(s3_exp.pc, way.slot[s].offset, way.slot[s].near);
        if (target_valid) near_seen++;
        if (slot_valid && way.slot[s].near == '0) near_zero_seen++;
      end
      check("rsp.target_valid", 64'(rsp.target_valid[s]), 64'(target_valid));
      if (target_valid) begin
        check("rsp.target", 64'(rsp.target[s]), 64'(target));
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------

  va_t pool[PoolSize];
  int pool_sets[PoolSets];

  // Windows spread over a few sets, with the address-space edges included
  task automatic build_pool();
    for (int i = 0; i < PoolSets; i++) pool_sets[i] = $urandom_range(BtbSets - 1);
    pool_sets[0] = 0;
    pool_sets[1] = BtbSets - 1;
    for (int i = 0; i < PoolSize; i++) begin
      va_t pc;
      pc = va_t'({$urandom, $urandom});
      pc[14:5] = 10'(pool_sets[i%PoolSets]);
      pc[4:0] = '0;
      pool[i] = pc;
    end
    pool[0] = '0;
    pool[1] = {{43{1'b1}}, 5'b0};
  endtask

  function automatic btb_way_t random_way(va_t pc);
    btb_way_t way;
    logic [3:0] first;
    logic [3:0] second;
    way = '0;
    way.pad = 3'($urandom);
    way.valid = ($urandom_range(9) != 0);
    way.tag = ref_btb_tag(pc);
    first = 4'($urandom);
    second = 4'($urandom_range(15, int'(first)));
    way.slot[0].offset = first;
    way.slot[1].offset = second;
    for (int s = 0; s < NumSlots; s++) begin
      way.slot[s].valid = ($urandom_range(4) != 0);
      way.slot[s].kind  = cfi_kind_e'($urandom_range(6, 1));
      way.slot[s].rvc   = 1'($urandom);
      way.slot[s].far   = ($urandom_range(3) == 0);
      way.slot[s].near  = ($urandom_range(7) == 0) ? '0 : 12'($urandom);
    end
    way.hints = hints_t'(4'($urandom));
    return way;
  endfunction

  // Place a window in its set without duplicating a tag
  function automatic logic [BtbLineBits-1:0] place(va_t pc, btb_way_t entry);
    logic [BtbLineBits-1:0] line;
    int bank;
    int row;
    int target_way;
    bank = set_of(pc) % BtbBanks;
    row = set_of(pc) / BtbBanks;
    line = btb_mem[bank][row];
    target_way = $urandom_range(BtbWays - 1);
    for (int w = 0; w < BtbWays; w++) begin
      btb_way_t way;
      way = way_of(line, w);
      if (way.valid && way.tag == ref_btb_tag(pc)) target_way = w;
    end
    line[target_way*BtbWayBits+:BtbWayBits] = entry;
    return line;
  endfunction

  function automatic logic [BtbLineBits-1:0] install(va_t pc);
    return place(pc, random_way(pc));
  endfunction

  // Lookup of a directed case, taken instead of a random one when set
  logic directed_on;
  va_t  directed_pc;

  // Start the pipeline shift for a new cycle
  task automatic drive_lookup();
    expect_t fresh;
    va_t pc;
    pc = pool[$urandom_range(PoolSize-1)];
    if ($urandom_range(9) == 0) pc = va_t'({$urandom, $urandom});
    pc[4:1] = 4'($urandom);
    pc[0] = 1'b0;
    lookup.valid = ($urandom_range(6) != 0);
    lookup.pc = pc;
    lookup.ftq_idx = ftq_idx_t'($urandom_range(FtqDepth - 1));
    lookup.en = '0;
    lookup.en.btb = ($urandom_range(9) != 0);
    lookup.en.tgt = 1'($urandom);
    cfg = '1;
    cfg.en_btb = ($urandom_range(19) != 0);
    ctrl = '0;
    ctrl.kill_s1 = ($urandom_range(19) == 0);
    ctrl.kill_s2 = ($urandom_range(19) == 0);
    if (directed_on) begin
      pc = directed_pc;
      lookup.valid = 1'b1;
      lookup.pc = pc;
      lookup.en.btb = 1'b1;
      lookup.en.tgt = 1'b1;
      cfg.en_btb = 1'b1;
      ctrl = '0;
    end

    fresh.valid = !ctrl.kill_s1;
    fresh.read = lookup.valid && lookup.en.btb && cfg.en_btb && sweep_left == 0;
    fresh.tgt_read = lookup.valid && lookup.en.tgt && cfg.en_btb && sweep_left == 0;
    fresh.pc = pc;
    for (int w = 0; w < BtbWays; w++) begin
      fresh.way[w] = way_of(btb_mem[set_of(pc)%BtbBanks][set_of(pc)/BtbBanks], w);
    end
    for (int s = 0; s < TgtBanks; s++) fresh.tgt[s] = tgt_mem[s][ref_tgt_row(pc)];

    shift_pipeline(fresh, ctrl.kill_s2);
  endtask

  // Offer buffered rows of the update engine, keyed by distinct sets
  int forwarded;

  task automatic drive_forwarding(bit enable);
    fwd = '0;
    if (!enable || $urandom_range(2) != 0) return;
    for (int e = 0; e < UpdWbbEntries; e++) begin
      va_t  pc;
      logic unique_key;
      pc = pool[$urandom_range(PoolSize-1)];
      unique_key = 1'b1;
      for (int other = 0; other < e; other++) begin
        if (fwd.btb[other].valid && fwd.btb[other].set == 10'(set_of(pc))) unique_key = 1'b0;
      end
      fwd.btb[e].valid = unique_key && ($urandom_range(3) != 0);
      fwd.btb[e].set   = 10'(set_of(pc));
      fwd.btb[e].line  = install(pc);
    end
    fwd.bim = {UpdWbbEntries{bim_fwd_t'({$urandom, $urandom})}};
  endtask

  // A block in S2 takes a matching buffered row instead of the macro row
  task automatic apply_forwarding();
    if (!s2_exp.valid || !s2_exp.read) return;
    for (int e = 0; e < UpdWbbEntries; e++) begin
      if (fwd.btb[e].valid && fwd.btb[e].set == 10'(set_of(s2_exp.pc))) begin
        for (int w = 0; w < BtbWays; w++) s2_exp.way[w] = way_of(fwd.btb[e].line, w);
        forwarded++;
      end
    end
  endtask

  // Hold a request until granted, then maybe start another
  task automatic drive_requests(bit allow_writes);
    for (int b = 0; b < BtbBanks; b++) begin
      if (!bank_req[b].valid && $urandom_range(2) == 0) begin
        va_t pc;
        pc = pool[$urandom_range(PoolSize-1)];
        bank_req[b].valid = 1'b1;
        bank_req[b].write = allow_writes && ($urandom_range(2) != 0);
        bank_req[b].row = 8'($urandom);
        bank_req[b].wdata = {8{$urandom}};
        if (bank_req[b].write && set_of(pc) % BtbBanks == b) begin
          bank_req[b].row   = 8'(set_of(pc) / BtbBanks);
          bank_req[b].wdata = install(pc);
        end else if (bank_req[b].write) begin
          bank_req[b].write = 1'b0;
        end
      end
    end
    for (int s = 0; s < TgtBanks; s++) begin
      if (!tgt_req[s].valid && $urandom_range(3) == 0) begin
        va_t pc;
        pc = pool[$urandom_range(PoolSize-1)];
        tgt_req[s].valid = 1'b1;
        tgt_req[s].write = allow_writes && ($urandom_range(2) != 0);
        tgt_req[s].row = ref_tgt_row(pc);
        tgt_req[s].wdata.valid = ($urandom_range(9) != 0);
        tgt_req[s].wdata.tag = ($urandom_range(9) != 0) ? ref_tgt_tag(pc) : 15'($urandom);
        tgt_req[s].wdata.target = 47'({$urandom, $urandom});
        if (!tgt_req[s].write) tgt_req[s].row = 7'($urandom);
      end
    end
  endtask

  // Requests granted last cycle, withdrawn after the clock edge
  logic [BtbBanks-1:0] bank_done;
  logic [TgtBanks-1:0] tgt_done;

  task automatic withdraw_granted();
    for (int b = 0; b < BtbBanks; b++) begin
      if (bank_done[b]) bank_req[b].valid = 1'b0;
    end
    for (int s = 0; s < TgtBanks; s++) begin
      if (tgt_done[s]) tgt_req[s].valid = 1'b0;
    end
    bank_done = '0;
    tgt_done  = '0;
  endtask

  // Reads granted last cycle, checked this cycle
  logic       [BtbBanks-1:0]                  read_due;
  logic       [BtbBanks-1:0][BtbLineBits-1:0] read_expect;
  logic       [TgtBanks-1:0]                  tgt_read_due;
  tgt_entry_t [TgtBanks-1:0]                  tgt_read_expect;

  // Lookup reads of last cycle, reported with their row
  logic       [BtbBanks-1:0]                  snoop_due;
  logic       [BtbBanks-1:0][BtbRowWidth-1:0] snoop_row;
  logic       [BtbBanks-1:0][BtbLineBits-1:0] snoop_expect;
  int                                         snoops_checked;

  // Check grants, counters and read data, then apply this cycle's writes
  task automatic check_cycle(logic sweep_now);
    logic [BtbBanks-1:0] lookup_banks;
    logic                btb_ce;
    logic                tgt_ce;
    btb_ce = lookup.valid && lookup.en.btb && cfg.en_btb && sweep_left == 0;
    tgt_ce = lookup.valid && lookup.en.tgt && cfg.en_btb && sweep_left == 0;
    lookup_banks = '0;
    if (btb_ce) lookup_banks[set_of(lookup.pc)%BtbBanks] = 1'b1;

    check("sweep_busy", 64'(sweep_busy), 64'(sweep_left != 0));
    check("perf_sram_rd", 64'(perf_sram_rd), 64'(btb_ce) + (tgt_ce ? 64'(2) : 64'(0)));
    check_answer();

    for (int b = 0; b < BtbBanks; b++) begin
      check("bank_rdata.lookup", 64'(bank_rdata[b].lookup), 64'(snoop_due[b]));
      if (snoop_due[b]) begin
        check("bank_rdata.row", 64'(bank_rdata[b].row), 64'(snoop_row[b]));
        for (int w = 0; w < BtbWays; w++) begin
          check("bank_rdata.data", bank_rdata[b].data[w*64+:64], snoop_expect[b][w*64+:64]);
        end
        snoops_checked++;
      end
      if (read_due[b]) begin
        for (int w = 0; w < BtbWays; w++) begin
          check("bank_rdata", bank_rdata[b].data[w*64+:64], read_expect[b][w*64+:64]);
        end
        reads_checked++;
      end
      check("bank_gnt", 64'(bank_gnt[b]),
            64'(bank_req[b].valid && !lookup_banks[b] && sweep_left == 0));
    end
    for (int s = 0; s < TgtBanks; s++) begin
      if (tgt_read_due[s]) begin
        check("tgt_bank_rdata", 64'(tgt_rdata[s]), 64'(tgt_read_expect[s]));
        reads_checked++;
      end
      check("tgt_bank_gnt", 64'(tgt_gnt[s]), 64'(tgt_req[s].valid && !tgt_ce && sweep_left == 0));
    end

    read_due = '0;
    tgt_read_due = '0;
    snoop_due = lookup_banks;
    for (int b = 0; b < BtbBanks; b++) begin
      if (lookup_banks[b]) begin
        snoop_row[b] = BtbRowWidth'(set_of(lookup.pc) / BtbBanks);
        snoop_expect[b] = btb_mem[b][set_of(lookup.pc)/BtbBanks];
      end
    end
    for (int b = 0; b < BtbBanks; b++) begin
      if (bank_req[b].valid && bank_gnt[b]) begin
        if (bank_req[b].write) begin
          btb_mem[b][bank_req[b].row] = bank_req[b].wdata;
        end else begin
          read_due[b] = 1'b1;
          read_expect[b] = btb_mem[b][bank_req[b].row];
        end
        bank_done[b] = 1'b1;
      end
    end
    for (int s = 0; s < TgtBanks; s++) begin
      if (tgt_req[s].valid && tgt_gnt[s]) begin
        if (tgt_req[s].write) begin
          tgt_mem[s][tgt_req[s].row] = tgt_req[s].wdata;
        end else begin
          tgt_read_due[s] = 1'b1;
          tgt_read_expect[s] = tgt_mem[s][tgt_req[s].row];
        end
        tgt_done[s] = 1'b1;
      end
    end

    // A sweep clears everything from its first cycle on
    if (sweep_now) begin
      sweep_left = SweepCycles;
      clear_model();
    end else if (sweep_left > 0) begin
      sweep_left--;
    end
  endtask

  task automatic clear_model();
    for (int b = 0; b < BtbBanks; b++) begin
      for (int r = 0; r < BtbRows; r++) btb_mem[b][r] = '0;
    end
    for (int s = 0; s < TgtBanks; s++) begin
      for (int r = 0; r < TgtRows; r++) tgt_mem[s][r] = '0;
    end
  endtask

  // One clock: drive after the edge, check before the next
  task automatic run_cycle(bit lookups, bit requests, bit allow_writes, bit sweep_now);
    expect_t idle;
    cycles++;
    withdraw_granted();
    if (lookups) begin
      drive_lookup();
    end else begin
      lookup = '0;
      ctrl = '0;
      idle.valid = 1'b0;
      shift_pipeline(idle, 1'b0);
    end
    drive_forwarding(lookups && !directed_on);
    apply_forwarding();
    if (requests) drive_requests(allow_writes);
    sweep_req = sweep_now;
    @(negedge clk);
    check_cycle(sweep_now);
    @(posedge clk);
    #1;
  endtask

  //--------------------------------------------------------------------------
  // Zero-distance slots
  //--------------------------------------------------------------------------

  int zero_checked;

  // Pair a zero-distance near slot with a near slot that has a target
  function automatic btb_way_t zero_pair_way(va_t pc, cfi_kind_e kind, int zero_slot);
    btb_way_t way;
    way = '0;
    way.valid = 1'b1;
    way.tag = ref_btb_tag(pc);
    way.slot[0].offset = 4'(int'(kind) + 2);
    way.slot[1].offset = 4'(int'(kind) + 7);
    for (int s = 0; s < NumSlots; s++) begin
      way.slot[s].valid = 1'b1;
      way.slot[s].kind  = kind;
      way.slot[s].rvc   = 1'($urandom);
      way.slot[s].near  = 12'($urandom_range(4095, 1));
    end
    way.slot[zero_slot].near = '0;
    way.hints.has_cond = (kind == CFI_COND);
    way.hints.has_ind = (kind == CFI_IND || kind == CFI_ICALL);
    return way;
  endfunction

  // Check one S3 answer of the directed case against the written way
  task automatic check_zero_pair(va_t pc, btb_way_t way, int zero_slot);
    logic [3:0] start;
    start = pc[4:1];
    check("zero pair rsp.hit", 64'(rsp.hit), 64'(1));
    for (int s = 0; s < NumSlots; s++) begin
      logic slot_valid;
      slot_valid = way.slot[s].offset >= start;
      check("zero pair rsp.slot.valid", 64'(rsp.slot[s].valid), 64'(slot_valid));
      if (s == zero_slot) begin
        check("zero pair target_valid of the zero slot", 64'(rsp.target_valid[s]), 64'(0));
        if (slot_valid) zero_checked++;
      end else begin
        check("zero pair target_valid of the other slot", 64'(rsp.target_valid[s]),
              64'(slot_valid));
        if (slot_valid) begin
          check("zero pair rsp.target", 64'(rsp.target[s]), 64'(ref_near_target(
                pc, way.slot[s].offset, way.slot[s].near)));
        end
      end
    end
  endtask

  // Write each pair through the bank port, then look it up from several starts
  task automatic run_zero_pairs();
    for (int k = int'(CFI_COND); k <= int'(CFI_ICALL); k++) begin
      for (int zero_slot = 0; zero_slot < NumSlots; zero_slot++) begin
        va_t            pc;
        btb_way_t       way;
        int             bank;
        logic     [3:0] starts[4];

        pc   = pool[(k-1)*NumSlots+zero_slot];
        way  = zero_pair_way(pc, cfi_kind_e'(k), zero_slot);
        bank = set_of(pc) % BtbBanks;

        // Let earlier requests finish, then write the row
        run_cycle(1'b0, 1'b0, 1'b0, 1'b0);
        run_cycle(1'b0, 1'b0, 1'b0, 1'b0);
        bank_req[bank] = '{
            valid: 1'b1,
            write: 1'b1,
            row: 8'(set_of(pc) / BtbBanks),
            wdata: place(pc, way)
        };
        run_cycle(1'b0, 1'b0, 1'b0, 1'b0);

        starts[0] = 4'd0;
        starts[1] = way.slot[0].offset;
        starts[2] = way.slot[0].offset + 4'd1;
        starts[3] = way.slot[1].offset;
        foreach (starts[i]) begin
          directed_on = 1'b1;
          directed_pc = {pc[47:5], starts[i], 1'b0};
          run_cycle(1'b1, 1'b0, 1'b0, 1'b0);
          directed_on = 1'b0;
          run_cycle(1'b0, 1'b0, 1'b0, 1'b0);
          check_zero_pair(directed_pc, way, zero_slot);
        end
        run_cycle(1'b0, 1'b0, 1'b0, 1'b0);
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Sequence
  //--------------------------------------------------------------------------

  initial begin
    int seed;
    int busy_cycles;
    expect_t idle;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sbp_btb: seed %0d", seed);

    errors = 0;
    checks = 0;
    cycles = 0;
    cfg = '1;
    lookup = '0;
    ctrl = '0;
    fwd = '0;
    forwarded = 0;
    bank_req = '0;
    tgt_req = '0;
    sweep_req = 1'b0;
    read_due = '0;
    tgt_read_due = '0;
    snoop_due = '0;
    snoops_checked = 0;
    near_zero_seen = 0;
    zero_checked = 0;
    directed_on = 1'b0;
    directed_pc = '0;
    bank_done = '0;
    tgt_done = '0;
    s1_exp.valid = 1'b0;
    s2_exp.valid = 1'b0;
    s3_exp.valid = 1'b0;
    clear_model();
    build_pool();

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    $display("test: sweep after reset");
    sweep_left  = SweepCycles;
    busy_cycles = 0;
    while (sweep_left > 0) begin
      run_cycle(1'b1, 1'b1, 1'b0, 1'b0);
      busy_cycles++;
    end
    check("sweep length after reset", 64'(busy_cycles), 64'(SweepCycles));

    $display("test: random lookups, writes and reads");
    for (int i = 0; i < RandomCycles; i++) begin
      run_cycle(1'b1, 1'b1, 1'b1, 1'b0);
      if (i % 5000 == 4999) begin
        $display("  %0d cycles, %0d hits, %0d near and %0d far targets checked", i + 1, hits_seen,
                 near_seen, far_seen);
      end
    end

    $display("test: near slots with a distance of zero answer no target");
    run_zero_pairs();
    $display("  %0d zero-distance slots checked in the directed case, %0d by the model so far",
             zero_checked, near_zero_seen);

    // Start sweeps from idle under traffic, so that blocks read before each
    // start meet the sweep in S3
    $display("test: sweep request under traffic");
    for (int sweep = 0; sweep < 8; sweep++) begin
      while (sweep_left > 0) run_cycle(1'b1, 1'b1, 1'b1, 1'b0);
      for (int i = 0; i < 20; i++) run_cycle(1'b1, 1'b1, 1'b1, 1'b0);
      run_cycle(1'b1, 1'b1, 1'b1, 1'b1);
    end
    for (int i = 0; i < 100; i++) run_cycle(1'b1, 1'b1, 1'b1, 1'b0);
    $display("  %0d blocks read before a sweep answered during it", forced_seen);
    $display("test: sweep restart");
    run_cycle(1'b1, 1'b1, 1'b1, 1'b1);
    while (sweep_left > 0) run_cycle(1'b1, 1'b1, 1'b1, 1'b0);

    $display("test: every row reads back as zero");
    for (int r = 0; r < BtbRows; r++) begin
      cycles++;
      withdraw_granted();
      lookup = '0;
      ctrl = '0;
      fwd = '0;
      idle.valid = 1'b0;
      shift_pipeline(idle, 1'b0);
      for (int b = 0; b < BtbBanks; b++) begin
        bank_req[b] = '{valid: 1'b1, write: 1'b0, row: 8'(r), wdata: '0};
      end
      for (int s = 0; s < TgtBanks; s++) begin
        tgt_req[s] = '{valid: (r < TgtRows), write: 1'b0, row: 7'(r), wdata: '0};
      end
      @(negedge clk);
      check_cycle(1'b0);
      @(posedge clk);
      #1;
    end
    run_cycle(1'b0, 1'b0, 1'b0, 1'b0);

    $display("test: lookups after the sweep miss");
    for (int i = 0; i < 200; i++) run_cycle(1'b1, 1'b0, 1'b0, 1'b0);

    $display("tb_sbp_btb: %0d lookups took a buffered row", forwarded);
    $display("tb_sbp_btb: %0d lookup reads reported with their row", snoops_checked);
    if (hits_seen < 1000 || near_seen < 500 || far_seen < 100 || reads_checked < 2000 ||
        forwarded < 500 || snoops_checked < 2000 || near_zero_seen < 100 || zero_checked < 36 ||
        forced_seen < 4) begin
      $display("ERROR: too little coverage: %0d hits, %0d near, %0d far, %0d reads, %0d snoops",
               hits_seen, near_seen, far_seen, reads_checked, snoops_checked);
      $display("ERROR: %0d zero-distance slots checked by the model, %0d in the directed case",
               near_zero_seen, zero_checked);
      $display("ERROR: %0d blocks read before a sweep answered during it", forced_seen);
      errors++;
    end
    $display("tb_sbp_btb: %0d checks, %0d errors, %0d hits, %0d near, %0d far, %0d reads", checks,
             errors, hits_seen, near_seen, far_seen, reads_checked);
    if (errors != 0) $fatal(1, "tb_sbp_btb: FAILED");
    $display("tb_sbp_btb: PASSED");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $display("ERROR: cycle limit of %0d reached", CycleLimit);
    $fatal(1, "watchdog");
  end

endmodule
