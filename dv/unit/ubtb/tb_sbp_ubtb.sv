// Micro-BTB unit testbench

module tb_sbp_ubtb;
  import sbp_pkg::*;

  localparam int unsigned MainWindows = 1024;
  localparam int unsigned SmallEntries = 4;
  localparam int unsigned SmallWindows = 256;
  localparam int unsigned PoolBlocks = 112;
  localparam int unsigned HotBlocks = 40;
  localparam int unsigned RandomCycles = 60000;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned RingBlocks = 8;
  localparam int unsigned RingCycles = 256;
  localparam hints_t AllHints = '1;

  // Stored fields of one entry
  typedef struct packed {
    logic [11:0] tag;
    logic        straddle;
    logic        taken;
    offset_t     cfi_off;
    cfi_kind_e   cfi_kind;
    logic        cfi_rvc;
    logic [18:0] target_low;
    logic [1:0]  push_count;
    hints_t      hints;
  } entry_t;

  typedef enum int {
    TRAIN_NONE,
    TRAIN_REWRITE,
    TRAIN_FILL,
    TRAIN_REPLACE,
    TRAIN_DROP,
    TRAIN_DROP_MISS,
    TRAIN_FAR_INVALIDATE,
    TRAIN_FAR_SKIP
  } train_result_e;

  // A block of the program with the prediction that S3 gives for it
  typedef struct {
    va_t         pc;
    block_pred_t pred;
    hints_t      hints;
    logic        btb_hit;
  } block_t;

  // A block in S2 or S3 of the testbench's pipeline
  typedef struct {
    logic        valid;
    va_t         pc;
    block_pred_t pred;
    hints_t      hints;
    logic        btb_hit;
    logic        s1_hit;
    block_pred_t s1_pred;
  } stage_t;

  // A trained shape and the answer it must give
  typedef struct {
    int         start;
    logic       taken;
    int         cfi_off;
    cfi_kind_e  kind;
    logic       rvc;
    int         count;
    logic       straddle;
    int         end_off;
    logic       want_straddle;
    logic [1:0] bits;
  } shape_t;

  // Model of the entries, the replacement tree and the window hint array
  class ubtb_model;
    int unsigned         entries;
    int unsigned         windows;
    int unsigned         index_bits;
    int unsigned         window_bits;
    logic                valid       [];
    entry_t              store       [];
    logic                tree        [];
    hints_t              window_hints[];
    logic          [3:0] window_tag  [];
    train_result_e       last_result;
    int                  last_entry;

    function new(int unsigned entry_count, int unsigned window_count);
      entries = entry_count;
      windows = window_count;
      index_bits = $clog2(entries);
      window_bits = $clog2(windows);
      valid = new[entries];
      store = new[entries];
      tree = new[entries - 1];
      window_hints = new[windows];
      window_tag = new[windows];
      reset();
    endfunction

    function void reset();
      foreach (valid[i]) valid[i] = 1'b0;
      foreach (tree[i]) tree[i] = 1'b0;
      foreach (window_hints[i]) begin
        window_hints[i] = AllHints;
        window_tag[i]   = '0;
      end
      last_result = TRAIN_NONE;
      last_entry  = -1;
    endfunction

    function int find(logic [11:0] tag);
      int found;
      found = -1;
      for (int i = 0; i < int'(entries); i++) begin
        if (valid[i] && store[i].tag == tag) begin
          if (found >= 0) $fatal(1, "unit_ubtb: model holds tag %h twice", tag);
          found = i;
        end
      end
      return found;
    endfunction

    function int lowest_invalid();
      for (int i = 0; i < int'(entries); i++) begin
        if (!valid[i]) return i;
      end
      return -1;
    endfunction

    // Point every node on the path of the entry away from it
    function void touch(int entry);
      int node;
      int bit_value;
      node = 0;
      for (int level = int'(index_bits) - 1; level >= 0; level--) begin
        bit_value  = (entry >> level) & 1;
        tree[node] = bit_value == 0;
        node       = 2 * node + 1 + bit_value;
      end
    endfunction

    function int victim();
      int node;
      int entry;
      node  = 0;
      entry = 0;
      for (int level = 0; level < int'(index_bits); level++) begin
        entry = 2 * entry + int'(tree[node]);
        node  = 2 * node + 1 + int'(tree[node]);
      end
      return entry;
    endfunction

    function int window_index(va_t pc);
      return int'((pc >> WindowLsb) & (va_t'(windows) - va_t'(1)));
    endfunction

    function logic [3:0] window_pc_tag(va_t pc);
      return 4'(pc >> (WindowLsb + window_bits));
    endfunction

    function hints_t window_read(va_t pc);
      int index;
      index = window_index(pc);
      return window_tag[index] == window_pc_tag(pc) ? window_hints[index] : AllHints;
    endfunction

    // Expected S1 answer for a PC
    function ubtb_rsp_t lookup(va_t pc, logic enable, output int hit_index);
      ubtb_rsp_t rsp;
      entry_t    entry;
      va_t       fall_through;
      fall_through = next_window_of(pc);
      hit_index = enable ? find(tag_of(pc)) : -1;
      rsp = '0;
      rsp.pred.end_off = 4'd15;
      rsp.pred.cfi_kind = CFI_NONE;
      rsp.pred.target = fall_through;
      if (hit_index < 0) begin
        rsp.hints = window_read(pc);
        return rsp;
      end
      entry = store[hit_index];
      rsp.hit = 1'b1;
      rsp.entry = UbtbIdxWidth'(hit_index);
      rsp.pred.end_off = model_end_off(entry.taken, entry.cfi_off, entry.cfi_rvc);
      rsp.pred.straddle = entry.straddle;
      rsp.pred.taken = entry.taken;
      rsp.pred.cfi_off = entry.cfi_off;
      rsp.pred.cfi_kind = entry.cfi_kind;
      rsp.pred.cfi_rvc = entry.cfi_rvc;
      rsp.pred.target      = entry.taken ? {pc[VaWidth-1:20], entry.target_low, 1'b0} :
          fall_through + (entry.straddle ? va_t'(2) : va_t'(0));
      rsp.pred.push.count = entry.push_count;
      rsp.pred.push.bits = model_push_bits(entry.push_count, entry.taken, entry.cfi_kind);
      rsp.hints = entry.hints;
      return rsp;
    endfunction

    // Advance one clock edge out of reset
    function void step(lookup_req_t request, logic enable, ubtb_train_t training);
      int            lookup_hit;
      int            train_hit;
      int            free_entry;
      int            old_victim;
      logic          leaves_region;
      logic   [11:0] tag;
      entry_t        written;

      // Decide from the state before the edge
      lookup_hit = (request.valid && enable) ? find(tag_of(request.pc)) : -1;
      tag = tag_of(training.start_pc);
      train_hit = find(tag);
      free_entry = lowest_invalid();
      old_victim = victim();
      leaves_region = training.pred.taken && training.pred.target[VaWidth-1:20] != training.start_pc[VaWidth-1:20];
      last_result = TRAIN_NONE;
      last_entry = -1;

      // Lookup touch first, then the training
      if (lookup_hit >= 0) touch(lookup_hit);
      if (training.drop) begin
        last_result = train_hit >= 0 ? TRAIN_DROP : TRAIN_DROP_MISS;
        last_entry  = train_hit;
        if (train_hit >= 0) valid[train_hit] = 1'b0;
      end else if (training.valid && leaves_region) begin
        last_result = train_hit >= 0 ? TRAIN_FAR_INVALIDATE : TRAIN_FAR_SKIP;
        last_entry  = train_hit;
        if (train_hit >= 0) valid[train_hit] = 1'b0;
      end else if (training.valid) begin
        written.tag        = tag;
        written.straddle   = training.pred.straddle;
        written.taken      = training.pred.taken;
        written.cfi_off    = training.pred.cfi_off;
        written.cfi_kind   = training.pred.cfi_kind;
        written.cfi_rvc    = training.pred.cfi_rvc;
        written.target_low = training.pred.target[19:1];
        written.push_count = training.pred.push.count;
        written.hints      = training.hints;
        if (train_hit >= 0) begin
          written.hints = training.hints | store[train_hit].hints;
          last_result   = TRAIN_REWRITE;
          last_entry    = train_hit;
        end else if (free_entry >= 0) begin
          last_result = TRAIN_FILL;
          last_entry  = free_entry;
        end else begin
          last_result = TRAIN_REPLACE;
          last_entry  = old_victim;
        end
        store[last_entry] = written;
        valid[last_entry] = 1'b1;
        touch(last_entry);
      end

      if (training.hint_valid) begin
        window_hints[window_index(training.start_pc)] = training.hints;
        window_tag[window_index(training.start_pc)]   = window_pc_tag(training.start_pc);
      end
    endfunction
  endclass

  function automatic logic [11:0] tag_of(va_t pc);
    logic [7:0] folded;
    folded = pc[12:5] ^ pc[20:13] ^ pc[28:21] ^ pc[36:29] ^ pc[44:37] ^ {5'b0, pc[47:45]};
    return {folded, pc[4:1]};
  endfunction

  function automatic offset_t model_end_off(logic taken, offset_t cfi_off, logic cfi_rvc);
    if (!taken) return 4'd15;
    if (cfi_rvc || cfi_off == 4'd15) return cfi_off;
    return cfi_off + 4'd1;
  endfunction

  function automatic logic [1:0] model_push_bits(logic [1:0] count, logic taken, cfi_kind_e kind);
    logic last;
    last = taken && kind == CFI_COND;
    case (count)
      2'd1: return {1'b0, last};
      2'd2: return {last, 1'b0};
      default: return 2'b00;
    endcase
  endfunction

  function automatic int unsigned bit_reverse(int unsigned value, int unsigned width);
    int unsigned result;
    result = 0;
    for (int unsigned b = 0; b < width; b++) begin
      result = (result << 1) | ((value >> b) & 1);
    end
    return result;
  endfunction

  function automatic va_t to_va(int unsigned value);
    return {16'b0, value};
  endfunction

  function automatic va_t next_window_of(va_t pc);
    return {pc[VaWidth-1:WindowLsb] + 1'b1, 5'b0};
  endfunction

  // Build a prediction as S3 would give it
  function automatic block_pred_t make_pred(va_t pc, logic taken, offset_t cfi_off, cfi_kind_e kind,
                                            logic rvc, logic [1:0] count, logic straddle,
                                            va_t target);
    block_pred_t pred;
    pred = '0;
    pred.cfi_kind = CFI_NONE;
    pred.push.count = count;
    if (taken) begin
      pred.taken     = 1'b1;
      pred.cfi_off   = cfi_off;
      pred.cfi_kind  = kind;
      pred.cfi_rvc   = rvc;
      pred.straddle  = !rvc && cfi_off == 4'd15;
      pred.end_off   = model_end_off(1'b1, cfi_off, rvc);
      pred.target    = target;
      pred.push.bits = model_push_bits(count, 1'b1, kind);
    end else begin
      pred.end_off  = 4'd15;
      pred.straddle = straddle;
      pred.target   = next_window_of(pc) + (straddle ? va_t'(2) : va_t'(0));
    end
    return pred;
  endfunction

  function automatic va_t near_target(va_t pc);
    return {pc[VaWidth-1:20], 19'($urandom), 1'b0};
  endfunction

  function automatic va_t far_target(va_t pc);
    va_t target;
    target = {$urandom, 16'($urandom)} & ~va_t'(1);
    if (target[VaWidth-1:20] == pc[VaWidth-1:20]) target[VaWidth-1] = !target[VaWidth-1];
    return target;
  endfunction

  function automatic block_pred_t random_pred(va_t pc, va_t target);
    int unsigned       start;
    offset_t           cfi_off;
    cfi_kind_e         kind;
    logic              rvc;
    logic              straddle;
    int unsigned       count_low;
    int unsigned       count_high;
    logic        [1:0] count;
    start = int'(pc[4:1]);

    // Not taken, with up to two conditionals and sometimes a straddling slot
    if ($urandom_range(0, 99) >= 65) begin
      count_high = 16 - start < 2 ? 16 - start : 2;
      count = 2'($urandom_range(0, count_high));
      straddle = $urandom_range(0, 99) < 20;
      return make_pred(pc, 1'b0, '0, CFI_NONE, 1'b0, count, straddle, '0);
    end

    // Taken, with a conditional before the CFI only where there is room
    cfi_off = 4'($urandom_range(start, 15));
    kind = cfi_kind_e'($urandom_range(1, 6));
    rvc = 1'($urandom);
    count_low = kind == CFI_COND ? 1 : 0;
    count_high = int'(cfi_off) - start + count_low;
    if (count_high > 2) count_high = 2;
    count = 2'($urandom_range(count_low, count_high));
    return make_pred(pc, 1'b1, cfi_off, kind, rvc, count, 1'b0, target);
  endfunction

  function automatic va_t random_pc();
    return {$urandom, 16'($urandom)} & ~va_t'(1);
  endfunction

  // Ports
  logic        clk;
  logic        rst_n;
  cfg_t        cfg;
  lookup_req_t lookup;
  ubtb_train_t train;
  ubtb_rsp_t   rsp_main;
  ubtb_rsp_t   rsp_small;

  sbp_ubtb u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cfg_i   (cfg),
      .lookup_i(lookup),
      .rsp_o   (rsp_main),
      .train_i (train)
  );

  sbp_ubtb #(
      .Entries    (SmallEntries),
      .HintWindows(SmallWindows)
  ) u_dut_small (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cfg_i   (cfg),
      .lookup_i(lookup),
      .rsp_o   (rsp_small),
      .train_i (train)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ubtb_model   model_main;
  ubtb_model   model_small;
  ubtb_rsp_t   seen_main;
  ubtb_rsp_t   seen_small;
  int          seen_hit;
  int unsigned cycle;
  int unsigned seed;
  string       scenario;

  // Counts
  int unsigned checks;
  int unsigned lookups;
  int unsigned hits;
  int unsigned taken_hits;
  int unsigned disabled_lookups;
  int unsigned fills;
  int unsigned replacements;
  int unsigned small_replacements;
  int unsigned rewrites;
  int unsigned drops;
  int unsigned drop_misses;
  int unsigned far_invalidates;
  int unsigned far_skips;
  int unsigned window_writes;
  int unsigned window_answers;
  int unsigned overrides;
  int unsigned resets;
  int unsigned reset_cycles;
  int unsigned first_cycle_lookups;
  int unsigned ring_blocks;
  int unsigned directed_checks;

  // The testbench's pipeline and program
  block_t      pool                [PoolBlocks];
  int          pool_index          [      va_t];
  stage_t      s2;
  stage_t      s3;
  va_t         s1_pc;

  function automatic string describe(ubtb_rsp_t rsp);
    return $sformatf(
        "hit %b entry %0d end %0d straddle %b taken %b cfi %0d/%0d/%b target %h push %0d/%b hints %b",
        rsp.hit,
        rsp.entry,
        rsp.pred.end_off,
        rsp.pred.straddle,
        rsp.pred.taken,
        rsp.pred.cfi_off,
        rsp.pred.cfi_kind,
        rsp.pred.cfi_rvc,
        rsp.pred.target,
        rsp.pred.push.count,
        rsp.pred.push.bits,
        rsp.hints
    );
  endfunction

  task automatic summary();
    $display("unit_ubtb: %0d cycles, %0d answers compared, %0d directed checks", cycle, checks,
             directed_checks);
    $display("unit_ubtb: %0d lookups, %0d hits (%0d taken), %0d while disabled", lookups, hits,
             taken_hits, disabled_lookups);
    $display(
        "unit_ubtb: %0d allocations into free entries, %0d replacements (%0d in the %0d-entry unit)",
        fills, replacements, small_replacements, SmallEntries);
    $display("unit_ubtb: %0d rewrites, %0d S3 overrides, %0d drops (%0d of absent blocks)",
             rewrites, overrides, drops, drop_misses);
    $display("unit_ubtb: %0d far-target invalidations, %0d far-target blocks not held",
             far_invalidates, far_skips);
    $display("unit_ubtb: %0d window hint writes, %0d misses answered from a written window",
             window_writes, window_answers);
    $display(
        "unit_ubtb: %0d resets (%0d cycles in reset), %0d lookups in the first cycle after reset",
        resets, reset_cycles, first_cycle_lookups);
    $display("unit_ubtb: %0d taken loop blocks at one a cycle", ring_blocks);
  endtask

  // Stop at the first wrong answer, so that the cycle is the first failing one
  task automatic fail(string text);
    $display("unit_ubtb: ERROR cycle %0d (%s): %s", cycle, scenario, text);
    summary();
    $display("unit_ubtb: FAILED");
    $fatal(1);
  endtask

  task automatic expect_true(logic condition, string text);
    directed_checks++;
    if (!condition) fail(text);
  endtask

  task automatic check_rsp(string unit, ubtb_model model, ubtb_rsp_t seen, output int hit_index);
    ubtb_rsp_t expected;
    string     where;
    expected = model.lookup(lookup.pc, cfg.en_ubtb, hit_index);
    checks++;
    if (seen !== expected) begin
      where = $sformatf("%s unit, lookup %h (valid %b, enable %b)", unit, lookup.pc, lookup.valid,
                        cfg.en_ubtb);
      fail({where, "\n  seen     ", describe(seen), "\n  expected ", describe(expected)});
    end
  endtask

  // Count the lookup of the main unit in this cycle
  task automatic count_lookup(int hit_index);
    if (lookup.valid) begin
      lookups++;
      if (!cfg.en_ubtb) disabled_lookups++;
      if (hit_index >= 0) hits++;
      if (hit_index >= 0 && seen_main.pred.taken) taken_hits++;
    end
    if (hit_index < 0 && model_main.window_read(lookup.pc) != AllHints) window_answers++;
  endtask

  // Count the training outcome of this cycle
  task automatic count_train();
    if (train.hint_valid) window_writes++;
    case (model_main.last_result)
      TRAIN_REWRITE: rewrites++;
      TRAIN_FILL: fills++;
      TRAIN_REPLACE: replacements++;
      TRAIN_DROP: drops++;
      TRAIN_DROP_MISS: drop_misses++;
      TRAIN_FAR_INVALIDATE: far_invalidates++;
      TRAIN_FAR_SKIP: far_skips++;
      default: ;
    endcase
    if (model_small.last_result == TRAIN_REPLACE) small_replacements++;
  endtask

  // One clock cycle: compare the answers, then advance the models at the edge
  task automatic tick(logic reset_mid_cycle = 1'b0);
    int small_hit;
    #2;
    if (reset_mid_cycle) rst_n = 1'b0;
    #2;
    seen_main  = rsp_main;
    seen_small = rsp_small;
    if (rst_n) begin
      check_rsp("main", model_main, seen_main, seen_hit);
      check_rsp("small", model_small, seen_small, small_hit);
      count_lookup(seen_hit);
      model_main.step(lookup, cfg.en_ubtb, train);
      model_small.step(lookup, cfg.en_ubtb, train);
      count_train();
    end else begin
      model_main.reset();
      model_small.reset();
      reset_cycles++;
    end
    @(posedge clk);
    #1;
    cycle++;
  endtask

  function automatic void idle_inputs();
    cfg = cfg_t'($urandom);
    cfg.en_ubtb = 1'b1;
    lookup = lookup_req_t'({$urandom, $urandom, $urandom});
    lookup.valid = 1'b0;
    lookup.pc = lookup.pc & ~va_t'(1);
    train = '0;
    train.start_pc = random_pc();
    train.hit = 1'($urandom);
    train.entry = UbtbIdxWidth'($urandom);
  endfunction

  function automatic ubtb_train_t make_train(va_t pc, block_pred_t pred, hints_t hints,
                                             logic hint_valid);
    ubtb_train_t result;
    result            = '0;
    result.valid      = 1'b1;
    result.start_pc   = pc;
    result.hit        = 1'($urandom);
    result.entry      = UbtbIdxWidth'($urandom);
    result.pred       = pred;
    result.hints      = hints;
    result.hint_valid = hint_valid;
    return result;
  endfunction

  // Train one block with no lookup firing
  task automatic train_block(va_t pc, block_pred_t pred, hints_t hints, logic hint_valid = 1'b1);
    idle_inputs();
    train = make_train(pc, pred, hints, hint_valid);
    tick();
  endtask

  task automatic drop_block(va_t pc);
    idle_inputs();
    train.drop = 1'b1;
    train.start_pc = pc;
    tick();
  endtask

  // Look a PC up without firing, so that nothing is touched
  task automatic probe(va_t pc, logic enable = 1'b1);
    idle_inputs();
    cfg.en_ubtb = enable;
    lookup.pc   = pc;
    tick();
  endtask

  // Reset with random inputs on every port, asserted at an edge or between edges
  task automatic apply_reset(int unsigned length, logic mid_cycle);
    resets++;
    if (mid_cycle) begin
      tick(1'b1);
    end else begin
      rst_n = 1'b0;
    end
    for (int unsigned i = 0; i < length; i++) begin
      cfg    = cfg_t'($urandom);
      lookup = lookup_req_t'({$urandom, $urandom, $urandom});
      train  = ubtb_train_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      tick();
    end
    rst_n = 1'b1;
    s2.valid = 1'b0;
    s3.valid = 1'b0;
  endtask

  // The cycle after reset: a lookup that fires must miss with every hint set
  task automatic first_cycle(va_t pc, ubtb_train_t first_train);
    idle_inputs();
    lookup.valid = 1'b1;
    lookup.pc = pc;
    train = first_train;
    tick();
    first_cycle_lookups++;
    expect_true(!seen_main.hit && !seen_small.hit, "a lookup in the first cycle after reset hit");
    expect_true(seen_main.hints == AllHints && seen_small.hints == AllHints,
                "a lookup in the first cycle after reset did not read every table");
    expect_true(seen_main.pred.target == next_window_of(pc),
                "a lookup in the first cycle after reset did not answer the next window");
  endtask

  task automatic start(string name);
    scenario = name;
    $display("unit_ubtb: %s at cycle %0d", name, cycle);
  endtask

  // Power-on reset, then a lookup and a training in the first cycle
  task automatic run_power_on();
    va_t         pc;
    block_pred_t pred;
    start("power_on");
    pc   = random_pc();
    pred = make_pred(pc, 1'b1, 4'd15, CFI_JUMP, 1'b1, 2'd0, 1'b0, near_target(pc));
    apply_reset(3, 1'b0);
    first_cycle(pc, make_train(pc, pred, 4'b0010, 1'b1));
    probe(pc);
    expect_true(seen_main.hit && seen_main.entry == 0 && seen_small.hit && seen_small.entry == 0,
                "a training in the first cycle after reset was not allocated to entry 0");
  endtask

  // Fill every entry, then replace in the order of the tree
  task automatic run_fill_replace();
    va_t         base;
    va_t         old_pc      [UbtbEntries];
    va_t         new_pc      [UbtbEntries];
    block_pred_t pred;
    int unsigned expected;
    int          next_victim;
    va_t         held;
    start("fill_replace");
    apply_reset(2, 1'b0);
    first_cycle(random_pc(), '0);
    base = {28'($urandom), 20'h0};

    // Fill in order, each block in its own window
    for (int k = 0; k < int'(UbtbEntries); k++) begin
      old_pc[k] = base + va_t'(k * WindowBytes);
      new_pc[k] = old_pc[k] + va_t'(2);
      pred = random_pred(old_pc[k], near_target(old_pc[k]));
      train_block(old_pc[k], pred, hints_t'($urandom));
      expect_true(model_main.last_result == TRAIN_FILL && model_main.last_entry == k, $sformatf(
                  "block %0d was not allocated to the lowest free entry", k));
    end
    for (int k = 0; k < int'(UbtbEntries); k++) begin
      probe(old_pc[k]);
      expect_true(seen_main.hit && seen_main.entry == UbtbIdxWidth'(k), $sformatf(
                  "block %0d is not in entry %0d after the fill", k, k));
    end

    // With no lookup touches the victims follow the bit-reversed order twice over
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < int'(UbtbEntries); k++) begin
        expected = bit_reverse(k, UbtbIdxWidth);
        pred = random_pred(new_pc[k], near_target(new_pc[k]));
        train_block(round == 0 ? new_pc[k] : old_pc[expected], pred, hints_t'($urandom));
        expect_true(
            model_main.last_result == TRAIN_REPLACE && model_main.last_entry == expected, $sformatf(
            "model replaced entry %0d, the tree order gives %0d", model_main.last_entry, expected));
        probe(round == 0 ? new_pc[k] : old_pc[expected]);
        expect_true(seen_main.hit && seen_main.entry == UbtbIdxWidth'(expected), $sformatf(
                    "replacement %0d did not land in entry %0d", k, expected));
      end
    end

    // A firing hit protects the next victim, a lookup that does not fire does not
    probe(old_pc[0]);
    expect_true(seen_main.hit && seen_main.entry == 0, "entry 0 does not hold its block");
    idle_inputs();
    lookup.valid = 1'b1;
    lookup.pc = old_pc[0];
    tick();
    train_block(new_pc[0], random_pred(new_pc[0], near_target(new_pc[0])), 4'b0001);
    expect_true(model_main.last_entry == 32, "model did not skip the entry hit by a lookup");
    probe(new_pc[0]);
    expect_true(seen_main.entry == 32, "a hit that fired did not protect its entry");

    probe(old_pc[16]);
    expect_true(seen_main.hit && seen_main.entry == 16, "entry 16 does not hold its block");
    train_block(new_pc[16], random_pred(new_pc[16], near_target(new_pc[16])), 4'b0001);
    probe(new_pc[16]);
    expect_true(seen_main.entry == 16, "a lookup that did not fire protected its entry");

    // A disabled unit never hits, so its lookups touch nothing
    idle_inputs();
    lookup.valid = 1'b1;
    lookup.pc = old_pc[48];
    cfg.en_ubtb = 1'b0;
    tick();
    train_block(new_pc[48], random_pred(new_pc[48], near_target(new_pc[48])), 4'b0001);
    probe(new_pc[48]);
    expect_true(seen_main.entry == 48, "a lookup of the disabled unit protected its entry");

    // Lookup touch and training touch in one cycle: the training's is applied last
    next_victim = model_main.victim();
    expect_true(next_victim == 8, $sformatf(
                "next victim is %0d, the tree order gives 8", next_victim));
    idle_inputs();
    lookup.valid = 1'b1;
    lookup.pc = old_pc[8];
    train = make_train(old_pc[40], random_pred(old_pc[40], near_target(old_pc[40])), 4'b0100, 1'b1);
    tick();
    expect_true(model_main.last_result == TRAIN_REWRITE && model_main.last_entry == 40,
                "the same-cycle training did not rewrite entry 40");
    train_block(new_pc[8], random_pred(new_pc[8], near_target(new_pc[8])), 4'b0001);
    expect_true(model_main.last_entry < 32, "model victim is not below entry 32");
    probe(new_pc[8]);
    expect_true(seen_main.hit && seen_main.entry < 32, $sformatf(
                "after a lookup of entry 8 and a rewrite of entry 40 in one cycle, entry %0d was replaced",
                seen_main.entry
                ));

    // An allocation takes the victim of the tree before the edge, even when a
    // lookup of the same cycle hits that entry
    next_victim = model_main.victim();
    held = '0;
    for (int k = 0; k < int'(UbtbEntries); k++) begin
      probe(old_pc[k]);
      if (seen_main.hit && int'(seen_main.entry) == next_victim) held = old_pc[k];
      probe(new_pc[k]);
      if (seen_main.hit && int'(seen_main.entry) == next_victim) held = new_pc[k];
    end
    expect_true(held != '0, $sformatf("no block found in entry %0d", next_victim));
    idle_inputs();
    lookup.valid = 1'b1;
    lookup.pc = held;
    train =
        make_train(held + va_t'(4), random_pred(held + va_t'(4), near_target(held)), 4'b0001, 1'b1);
    tick();
    expect_true(seen_main.hit && int'(seen_main.entry) == next_victim,
                "the lookup did not hit the victim");
    probe(held + va_t'(4));
    expect_true(seen_main.hit && int'(seen_main.entry) == next_victim, $sformatf(
                "an allocation beside a lookup of victim %0d went to entry %0d",
                next_victim,
                seen_main.entry
                ));
    probe(held);
    expect_true(!seen_main.hit, "the replaced block still hits");
  endtask

  // Drops and far targets leave holes that the next allocations fill first
  task automatic run_invalidate();
    va_t         pc   [12];
    va_t         base;
    block_pred_t pred;
    start("invalidate");
    apply_reset(1, 1'b1);
    first_cycle(random_pc(), '0);
    base = {28'($urandom), 20'h0};
    for (int k = 0; k < 12; k++) pc[k] = base + to_va(k * 4 * WindowBytes + 2 * (k % 16));
    for (int k = 0; k < 8; k++) begin
      train_block(pc[k], random_pred(pc[k], near_target(pc[k])), hints_t'($urandom));
    end

    drop_block(pc[5]);
    expect_true(model_main.last_result == TRAIN_DROP && model_main.last_entry == 5,
                "drop did not find entry 5");
    probe(pc[5]);
    expect_true(!seen_main.hit, "a dropped block still hits");
    drop_block(pc[2]);
    drop_block(pc[10]);
    expect_true(model_main.last_result == TRAIN_DROP_MISS,
                "drop of an absent block found an entry");
    for (int k = 0; k < 8; k++) begin
      probe(pc[k]);
      expect_true(seen_main.hit == (k != 2 && k != 5), $sformatf(
                  "block %0d hit %b after the drops", k, seen_main.hit));
    end

    train_block(pc[8], random_pred(pc[8], near_target(pc[8])), 4'b0001);
    probe(pc[8]);
    expect_true(seen_main.entry == 2, "first allocation after the drops did not take entry 2");
    train_block(pc[9], random_pred(pc[9], near_target(pc[9])), 4'b0001);
    probe(pc[9]);
    expect_true(seen_main.entry == 5, "second allocation after the drops did not take entry 5");
    train_block(pc[10], random_pred(pc[10], near_target(pc[10])), 4'b0001);
    probe(pc[10]);
    expect_true(seen_main.entry == 8, "third allocation after the drops did not take entry 8");

    // A taken block whose target leaves the 1 MiB region is never held
    pred = make_pred(pc[3], 1'b1, 4'd15, CFI_JUMP, 1'b1, 2'd0, 1'b0, far_target(pc[3]));
    train_block(pc[3], pred, 4'b0001);
    expect_true(model_main.last_result == TRAIN_FAR_INVALIDATE, "far target did not invalidate");
    probe(pc[3]);
    expect_true(!seen_main.hit, "a block with a far target still hits");
    pred = make_pred(pc[11], 1'b1, 4'd15, CFI_CALL, 1'b0, 2'd0, 1'b0, far_target(pc[11]));
    train_block(pc[11], pred, 4'b0001);
    probe(pc[11]);
    expect_true(!seen_main.hit, "a block with a far target was allocated");
    train_block(pc[11], random_pred(pc[11], near_target(pc[11])), 4'b0001);
    probe(pc[11]);
    expect_true(seen_main.hit && seen_main.entry == 3,
                "allocation after a far target missed entry 3");
  endtask

  // A rewrite ORs its hints in, an allocation starts afresh
  task automatic run_hint_keep();
    va_t         pc;
    va_t         other;
    block_pred_t pred;
    start("hint_keep");
    apply_reset(1, 1'b0);
    first_cycle(random_pc(), '0);
    pc = random_pc();
    other = pc ^ va_t'(1 << 16);
    pred = make_pred(pc, 1'b0, '0, CFI_NONE, 1'b0, 2'd1, 1'b0, '0);
    train_block(pc, pred, 4'b0001);
    probe(pc);
    expect_true(seen_main.hit && seen_main.hints == 4'b0001, "allocation hints wrong");
    train_block(pc, pred, 4'b0100);
    probe(pc);
    expect_true(seen_main.hints == 4'b0101, "rewrite did not OR the hints");
    train_block(pc, pred, 4'b0000);
    probe(pc);
    expect_true(seen_main.hints == 4'b0101, "rewrite with no hints cleared a hint");
    train_block(pc, pred, 4'b1000, 1'b0);
    probe(pc);
    expect_true(seen_main.hints == 4'b1101, "rewrite without a window write lost its hints");
    drop_block(pc);
    train_block(pc, pred, 4'b0010);
    probe(pc);
    expect_true(seen_main.hit && seen_main.hints == 4'b0010, "reallocation kept old hints");
    train_block(other, pred, 4'b0000);
    probe(other);
    expect_true(seen_main.hit && seen_main.hints == 4'b0000,
                "allocation took hints of another entry");
  endtask

  // Window hints: reset to all ones, written with their tag, shared 32 KiB apart only by index
  task automatic run_window_hints();
    va_t         pc;
    va_t         nearby;
    va_t         alias_32k;
    va_t         alias_512k;
    va_t         other_index;
    block_pred_t pred;
    start("window_hints");
    apply_reset(2, 1'b0);
    first_cycle(random_pc(), '0);
    pc          = {28'($urandom), 20'($urandom)} & ~va_t'(31);
    nearby      = pc + va_t'(6);
    alias_32k   = pc ^ va_t'(1 << 15);
    alias_512k  = pc ^ va_t'(1 << 19);
    other_index = pc ^ va_t'(1 << 14);
    for (int k = 0; k < 16; k++) begin
      probe(random_pc());
      expect_true(!seen_main.hit && seen_main.hints == AllHints,
                  "a window read after reset is not all ones");
    end

    // A window write alone, as for a block with no micro-BTB training
    idle_inputs();
    train.start_pc = pc;
    train.hints = 4'b0101;
    train.hint_valid = 1'b1;
    tick();
    probe(pc);
    expect_true(seen_main.hints == 4'b0101, "window hint write not read back");
    probe(nearby);
    expect_true(seen_main.hints == 4'b0101, "another start in the window missed its hints");
    probe(alias_512k);
    expect_true(seen_main.hints == 4'b0101, "a window 512 KiB away does not share the hints");
    probe(alias_32k);
    expect_true(seen_main.hints == AllHints, "a window 32 KiB away read another window's hints");
    probe(other_index);
    expect_true(seen_main.hints == AllHints, "a window 16 KiB away read another window's hints");

    idle_inputs();
    train.start_pc = alias_32k + va_t'(4);
    train.hints = 4'b0011;
    train.hint_valid = 1'b1;
    tick();
    probe(pc);
    expect_true(seen_main.hints == AllHints,
                "a window kept its hints after the 32 KiB alias wrote");
    probe(alias_32k);
    expect_true(seen_main.hints == 4'b0011, "the 32 KiB alias did not write its hints");

    // A training without a BTB read leaves the window alone
    pred = make_pred(other_index, 1'b0, '0, CFI_NONE, 1'b0, 2'd0, 1'b0, '0);
    train_block(other_index + va_t'(2), pred, 4'b0110, 1'b0);
    probe(other_index);
    expect_true(seen_main.hints == AllHints, "a training without hint_valid wrote the window");

    // An entry answers with its own hints, a disabled unit with the window's
    pred = make_pred(pc, 1'b1, 4'd7, CFI_COND, 1'b0, 2'd1, 1'b0, near_target(pc));
    train_block(pc, pred, 4'b1000);
    idle_inputs();
    train.start_pc = pc + va_t'(30);
    train.hints = 4'b0110;
    train.hint_valid = 1'b1;
    tick();
    probe(pc);
    expect_true(seen_main.hit && seen_main.hints == 4'b1000,
                "a hit did not answer its entry hints");
    probe(pc, 1'b0);
    expect_true(
        !seen_main.hit && seen_main.hints == 4'b0110 && seen_main.pred.target == next_window_of(pc
        ) && !seen_main.pred.taken,
        "a disabled unit did not answer the next window with the window hints");
    probe(pc);
    expect_true(seen_main.hit && seen_main.pred.taken,
                "the entry was lost while the unit was disabled");
  endtask

  // Every shape of stored prediction, with the end offset, straddle and push rebuilt
  task automatic run_shapes();
    shape_t      shapes [12];
    va_t         base;
    va_t         pc;
    va_t         target;
    block_pred_t pred;
    start("shapes");
    apply_reset(2, 1'b1);
    first_cycle(random_pc(), '0);
    shapes[0] = '{0, 1, 3, CFI_JUMP, 1, 0, 0, 3, 0, 2'b00};
    shapes[1] = '{0, 1, 3, CFI_JUMP, 0, 0, 0, 4, 0, 2'b00};
    shapes[2] = '{2, 1, 15, CFI_COND, 0, 1, 0, 15, 1, 2'b01};
    shapes[3] = '{2, 1, 15, CFI_CALL, 1, 1, 0, 15, 0, 2'b00};
    shapes[4] = '{5, 1, 9, CFI_COND, 0, 2, 0, 10, 0, 2'b10};
    shapes[5] = '{5, 1, 9, CFI_RET, 1, 2, 0, 9, 0, 2'b00};
    shapes[6] = '{7, 0, 0, CFI_NONE, 0, 2, 0, 15, 0, 2'b00};
    shapes[7] = '{7, 0, 0, CFI_NONE, 0, 1, 1, 15, 1, 2'b00};
    shapes[8] = '{15, 1, 15, CFI_IND, 0, 0, 0, 15, 1, 2'b00};
    shapes[9] = '{0, 1, 14, CFI_ICALL, 0, 0, 0, 15, 0, 2'b00};
    shapes[10] = '{3, 1, 3, CFI_COND, 1, 1, 0, 3, 0, 2'b01};
    shapes[11] = '{1, 1, 12, CFI_COND, 0, 1, 0, 13, 0, 2'b01};
    base = {28'($urandom), 20'h0};
    foreach (shapes[s]) begin
      pc = base + va_t'(s * 3 * WindowBytes) + va_t'(2 * shapes[s].start);
      target = near_target(pc);
      pred = make_pred(
          pc,
          shapes[s].taken,
          offset_t'(shapes[s].cfi_off),
          shapes[s].kind,
          shapes[s].rvc,
          2'(shapes[s].count),
          shapes[s].straddle,
          target
      );
      train_block(pc, pred, 4'b1111);
      probe(pc);
      expect_true(
          seen_main.hit && seen_main.pred.end_off == offset_t'(shapes[s].end_off) &&
                  seen_main.pred.straddle == shapes[s].want_straddle &&
                  seen_main.pred.push.count == 2'(shapes[s].count) &&
                  seen_main.pred.push.bits == shapes[s].bits,
          $sformatf("shape %0d answered %s", s, describe(seen_main)));
      if (shapes[s].taken) begin
        expect_true(
            seen_main.pred.target == target && seen_main.pred.cfi_kind == shapes[s].kind &&
                    seen_main.pred.cfi_off == offset_t'(shapes[s].cfi_off) &&
                    seen_main.pred.cfi_rvc == shapes[s].rvc,
            $sformatf("shape %0d answered %s", s, describe(seen_main)));
      end else begin
        expect_true(seen_main.pred.target == next_window_of(pc) + (shapes[s].straddle ? 2 : 0),
                    $sformatf("shape %0d answered %s", s, describe(seen_main)));
      end
    end
  endtask

  // Blocks that share a tag share an entry, and a taken hit keeps the lookup's upper bits
  task automatic run_alias();
    va_t         pc;
    va_t         same_region;
    va_t         other_region;
    va_t         target;
    block_pred_t pred;
    int          entry;
    start("alias");
    apply_reset(1, 1'b0);
    first_cycle(random_pc(), '0);
    pc = {28'($urandom), 20'($urandom)} & ~va_t'(1);
    same_region = pc ^ (va_t'(8'h35) << 5) ^ (va_t'(8'h35) << 13);
    same_region[20] = pc[20];
    same_region[12] = pc[12];
    other_region = pc ^ (va_t'(8'h5a) << 21) ^ (va_t'(8'h5a) << 13);
    expect_true(tag_of(same_region) == tag_of(pc) && tag_of(other_region) == tag_of(pc),
                "alias addresses do not share the tag");
    target = near_target(pc);
    pred   = make_pred(pc, 1'b1, 4'd15, CFI_JUMP, 1'b1, 2'd0, 1'b0, target);
    train_block(pc, pred, 4'b0001);
    probe(pc);
    entry = int'(seen_main.entry);
    probe(same_region);
    expect_true(
        seen_main.hit && int'(seen_main.entry) == entry &&
                seen_main.pred.target == {same_region[47:20], target[19:0]},
        "an alias in the same region did not share the entry");
    probe(other_region);
    expect_true(seen_main.hit && seen_main.pred.target == {other_region[47:20], target[19:0]},
                "an alias in another region did not take its own upper target bits");
    pred = make_pred(other_region, 1'b0, '0, CFI_NONE, 1'b0, 2'd0, 1'b0, '0);
    train_block(other_region, pred, 4'b0000);
    expect_true(model_main.last_result == TRAIN_REWRITE && model_main.last_entry == entry,
                "a training of an alias did not rewrite the shared entry");
    probe(pc);
    expect_true(seen_main.hit && !seen_main.pred.taken && int'(seen_main.entry) == entry,
                "the shared entry was not rewritten");
  endtask

  // A taken loop held in the unit runs at one block a cycle
  task automatic run_zero_bubble();
    va_t         ring         [RingBlocks];
    va_t         fall_through;
    va_t         expected_pc;
    va_t         base;
    block_pred_t pred;
    int unsigned position;
    start("zero_bubble");
    apply_reset(3, 1'b1);
    first_cycle(random_pc(), '0);
    base = {28'($urandom), 20'h0};
    for (int k = 0; k < int'(RingBlocks); k++) begin
      ring[k] = base + va_t'(k * 37 * WindowBytes) + va_t'(2 * $urandom_range(0, 13));
    end

    // Block 2 falls through and straddles into a block that is not held
    for (int k = 0; k < int'(RingBlocks); k++) begin
      if (k == 2) begin
        pred = make_pred(ring[k], 1'b0, '0, CFI_NONE, 1'b0, 2'd1, 1'b1, '0);
      end else begin
        pred = make_pred(
            ring[k],
            1'b1,
            4'd15,
            k == 5 ? CFI_COND : CFI_JUMP,
            1'b1,
            k == 5 ? 2'd1 : 2'd0,
            1'b0,
            ring[(k+1)%RingBlocks]
        );
      end
      train_block(ring[k], pred, 4'b1000);
    end
    fall_through = next_window_of(ring[2]) + va_t'(2);
    drop_block(fall_through);

    // The S1 register loads the answer of its own cycle
    s1_pc = ring[0];
    position = 0;
    for (int unsigned n = 0; n < RingCycles; n++) begin
      idle_inputs();
      lookup.valid = 1'b1;
      lookup.pc = s1_pc;
      tick();
      if (position == 8) begin
        expect_true(!seen_main.hit && seen_main.pred.target == next_window_of(fall_through),
                    "the fall-through block did not answer the next window");
        expected_pc = next_window_of(fall_through);
      end else if (position == 2) begin
        expect_true(seen_main.hit && !seen_main.pred.taken && seen_main.pred.target == fall_through,
                    "the straddling block did not answer the next window plus 2");
        expected_pc = fall_through;
      end else begin
        expect_true(seen_main.hit && seen_main.pred.taken, $sformatf(
                    "ring block %0d did not hit taken: %s", position, describe(seen_main)));
        expected_pc = ring[(position+1)%RingBlocks];
        ring_blocks++;
      end
      expect_true(seen_main.pred.target == expected_pc, $sformatf(
                  "ring block %0d gave next PC %h, expected %h",
                  position,
                  seen_main.pred.target,
                  expected_pc
                  ));
      s1_pc = seen_main.pred.target;
      if (position == 8) begin
        // Leave the next-line path and resume the ring
        s1_pc = ring[3];
        position = 3;
      end else begin
        position = position == 2 ? 8 : (position + 1) % RingBlocks;
      end
    end
  endtask

  // Random program with S3 overrides, predecode drops, enable phases and resets
  function automatic void build_pool();
    va_t  regions[3];
    va_t  pc;
    int   source;
    int   choice;
    logic used;
    pool_index.delete();
    foreach (regions[r]) regions[r] = {28'($urandom), 20'h0};
    for (int k = 0; k < int'(PoolBlocks); k++) begin
      do begin
        source = k > 8 ? $urandom_range(0, k - 1) : 0;
        choice = $urandom_range(0, 9);
        case (choice)
          0: pc = pool[source].pc ^ va_t'(1 << 15);
          1: pc = pool[source].pc ^ va_t'(1 << 19);
          2: pc = pool[source].pc ^ (va_t'($urandom_range(1, 127)) * va_t'(32'h2020));
          3: pc = pool[source].pc ^ (va_t'($urandom_range(1, 255)) * va_t'(32'h20_2000));
          4: pc = {pool[source].pc[VaWidth-1:5], 4'($urandom), 1'b0};
          default: pc = regions[$urandom_range(0, 2)] | to_va($urandom & 32'hf_fffe);
        endcase
        if (k <= 8) pc = regions[$urandom_range(0, 2)] | to_va($urandom & 32'hf_fffe);
        used = pool_index.exists(pc);
      end while (used);
      pool[k].pc = pc;
      pool_index[pc] = k;
    end
    for (int k = 0; k < int'(PoolBlocks); k++) mutate(k);
  endfunction

  function automatic void mutate(int k);
    va_t target;
    int  pick;
    pick = $urandom_range(0, 99);
    if (pick < 3) begin
      target = far_target(pool[k].pc);
    end else if (pick < 75) begin
      target = pool[$urandom_range(0, PoolBlocks-1)].pc;
      if (target[VaWidth-1:20] != pool[k].pc[VaWidth-1:20]) target = near_target(pool[k].pc);
    end else begin
      target = near_target(pool[k].pc);
    end
    pool[k].pred    = random_pred(pool[k].pc, target);
    pool[k].hints   = hints_t'($urandom);
    pool[k].btb_hit = $urandom_range(0, 99) < 80;
  endfunction

  function automatic int pick_block();
    if ($urandom_range(0, 99) < 70) return $urandom_range(0, HotBlocks - 1);
    return $urandom_range(0, PoolBlocks - 1);
  endfunction

  function automatic logic differs(block_pred_t final_pred, block_pred_t s1_pred);
    logic [1:0] mask;
    mask = final_pred.push.count == 2'd0 ? 2'b00 : (final_pred.push.count == 2'd1 ? 2'b01 : 2'b11);
    return final_pred.end_off != s1_pred.end_off || final_pred.straddle != s1_pred.straddle ||
        final_pred.taken != s1_pred.taken || final_pred.target != s1_pred.target ||
        final_pred.push.count != s1_pred.push.count ||
        (final_pred.push.bits & mask) != (s1_pred.push.bits & mask);
  endfunction

  task automatic random_cycle(int unsigned n);
    logic   redirect;
    logic   override_s3;
    logic   btb_read;
    hints_t hints;
    stage_t old_s3;
    int     k;

    idle_inputs();
    cfg.en_ubtb = (n % 4000) < 3700;
    redirect = $urandom_range(0, 99) < 3;
    override_s3 = 1'b0;
    old_s3 = s3;

    // S3 goes and trains, or a redirect kills it
    if (redirect) begin
      if ($urandom_range(0, 1) == 1) begin
        train.drop = 1'b1;
        train.start_pc = old_s3.valid ? old_s3.pc : pool[pick_block()].pc;
        train.pred = block_pred_t'({$urandom, $urandom, $urandom});
        train.hints = hints_t'($urandom);
      end
    end else if (old_s3.valid) begin
      hints = old_s3.btb_hit ? old_s3.hints : (old_s3.s1_hit ? 4'b0000 : AllHints);
      btb_read = $urandom_range(0, 99) < 95;
      train = make_train(old_s3.pc, old_s3.pred, hints, btb_read);
      train.valid = old_s3.btb_hit || old_s3.s1_hit;
      override_s3 = differs(old_s3.pred, old_s3.s1_pred);
      if (override_s3) overrides++;
    end

    // S1 fires when the FTQ is ready and nothing kills it
    lookup.pc = s1_pc;
    lookup.valid = !redirect && !override_s3 && $urandom_range(0, 99) < 85;
    tick();

    s3.valid = s2.valid && !redirect && !override_s3;
    s3.pc = s2.pc;
    s3.pred = s2.pred;
    s3.hints = s2.hints;
    s3.btb_hit = s2.btb_hit;
    s3.s1_hit = s2.s1_hit;
    s3.s1_pred = s2.s1_pred;
    s2.valid = lookup.valid;
    if (lookup.valid) begin
      s2.pc = lookup.pc;
      s2.s1_hit = seen_main.hit;
      s2.s1_pred = seen_main.pred;
      if (pool_index.exists(lookup.pc)) begin
        k = pool_index[lookup.pc];
        s2.pred = pool[k].pred;
        s2.hints = pool[k].hints;
        s2.btb_hit = pool[k].btb_hit;
      end else begin
        s2.pred = random_pred(lookup.pc, near_target(lookup.pc));
        s2.hints = hints_t'($urandom);
        s2.btb_hit = $urandom_range(0, 99) < 50;
      end
    end

    // Next S1 PC: redirect, override, the S1 answer when the block fired, else hold
    if (redirect) begin
      s1_pc = pool[pick_block()].pc;
    end else if (override_s3) begin
      s1_pc = old_s3.pred.target;
    end else if (lookup.valid) begin
      s1_pc = seen_main.pred.target;
    end
    if (!pool_index.exists(s1_pc) && $urandom_range(0, 99) < 80) s1_pc = pool[pick_block()].pc;
    if ($urandom_range(0, 99) < 2) s1_pc = random_pc();

    // The program changes now and then, so that S3 overrides
    if ($urandom_range(0, 999) < 15) mutate(pick_block());
  endtask

  task automatic run_random();
    ubtb_train_t first_train;
    int          k;
    start("random");
    build_pool();
    s2.valid = 1'b0;
    s3.valid = 1'b0;
    s1_pc = pool[0].pc;
    for (int unsigned n = 1; n <= RandomCycles; n++) begin
      if (n % 15000 == 0) begin
        $display("unit_ubtb: reset in mid-traffic at cycle %0d", cycle);
        apply_reset($urandom_range(1, 4), 1'($urandom));
        k = pick_block();
        first_train = make_train(pool[k].pc, pool[k].pred, pool[k].hints, 1'b1);
        if (pool[k].pred.taken && pool[k].pred.target[VaWidth-1:20] != pool[k].pc[VaWidth-1:20]) begin
          first_train.valid = 1'b0;
        end
        first_cycle(s1_pc, first_train);
        if (first_train.valid) begin
          probe(pool[k].pc);
          expect_true(seen_main.hit && seen_main.entry == 0,
                      "a training in the first cycle after reset was not allocated to entry 0");
        end
      end
      random_cycle(n);
      if (n % 10000 == 0) begin
        $display(
            "unit_ubtb: random cycle %0d: %0d lookups, %0d hits, %0d replacements, %0d overrides",
            n, lookups, hits, replacements, overrides);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("unit_ubtb: seed %0d, %0d and %0d entries, %0d and %0d hint windows", seed,
             UbtbEntries, SmallEntries, MainWindows, SmallWindows);
    model_main = new(UbtbEntries, MainWindows);
    model_small = new(SmallEntries, SmallWindows);
    cycle = 0;
    rst_n = 1'b0;
    idle_inputs();

    run_power_on();
    run_fill_replace();
    run_invalidate();
    run_hint_keep();
    run_window_hints();
    run_shapes();
    run_alias();
    run_zero_bubble();
    run_random();

    // The run must have reached every case
    scenario = "end";
    expect_true(
        hits >= 10000 && taken_hits >= 3000 && replacements >= 1000 &&
                small_replacements >= 1000 && fills >= 300 && rewrites >= 5000 &&
                overrides >= 500 && drops >= 100 && drop_misses >= 100 && far_invalidates >= 10 &&
                far_skips >= 10 && window_answers >= 1000 && disabled_lookups >= 1000 &&
                resets == 12 && first_cycle_lookups == resets && ring_blocks >= 150,
        "traffic too thin");
    summary();
    $display("unit_ubtb: PASSED");
    $finish;
  end

  // Cycle watchdog, with a plusarg to lower its limit
  int unsigned watchdog;
  int unsigned watchdog_limit;
  initial begin
    watchdog = 0;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = WatchdogCycles;
  end

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > watchdog_limit) begin
      $display("unit_ubtb: ERROR cycle watchdog expired after %0d cycles in %s", watchdog,
               scenario);
      $display("unit_ubtb: FAILED");
      $fatal(1);
    end
  end

endmodule
