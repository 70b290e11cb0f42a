// Power unit testbench

module tb_sbp_pwr;
  import sbp_pkg::*;
  import sbp_pwr_pkg::pwr_work_t;
  import sbp_pwr_pkg::rd_count_t;

  // Register map as published in the register documentation
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegCmd = 12'h018;
  localparam logic [11:0] RegCounter = 12'h100;
  localparam int Counters = 30;
  localparam logic [31:0] IdReset = 32'h5342_5055;
  localparam logic [31:0] VersionReset = 32'h0001_0000;
  localparam logic [31:0] CtrlReset = 32'h0000_013f;
  localparam logic [31:0] CtrlMask = 32'h0000_033f;

  localparam int HalfPeriod = 5;
  localparam int CycleLimit = 200000;

  logic              clk;
  // Start in reset without an edge, as a synchronized reset net can at power-on
  logic              rst_n = 1'b0;
  apb_req_t          apb_req;
  apb_rsp_t          apb_rsp;
  perf_evt_t         perf;
  upd_reads_t        sram_rd_update;
  rd_count_t         sram_rd_ftq;
  sweep_busy_t       sweep_busy;
  logic              stall;
  cfg_t              cfg;
  logic              sweep_req;
  pwr_work_t         work;
  logic        [4:0] clock_en;

  sbp_pwr dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_ready_i (rst_n),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .perf_i          (perf),
      .sram_rd_update_i(sram_rd_update),
      .sram_rd_ftq_i   (sram_rd_ftq),
      .sweep_busy_i(sweep_busy),
      .stall_i     (stall),
      .work_i      (work),
      .cfg_o       (cfg),
      .sweep_req_o (sweep_req),
      .clock_en_o  (clock_en)
  );

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  // Addresses that must answer with an error
  logic [11:0] unmapped[] = '{
      12'h008,
      12'h00c,
      12'h01c,
      12'h020,
      12'h0fc,
      12'h1f0,
      12'h1f4,
      12'h1fc,
      12'h200,
      12'h800,
      12'hffc
  };

  // Reference model state
  longint unsigned model_counter[Counters];
  logic [31:0] model_ctrl;
  logic model_sweep;
  logic model_captured;
  logic [31:0] model_rdata;
  logic model_error;
  logic [31:0] model_hi_latch;
  int model_hi_idx;
  logic model_hi_valid;
  logic [4:0] model_tail;
  int gated_cycles[5];

  int errors = 0;
  int checks = 0;
  int cycles = 0;
  int sweep_pulses = 0;
  int wait_states = 0;
  logic last_pready;
  logic last_pslverr;
  logic [31:0] last_prdata;
  bit random_events = 1'b0;

  // Report a mismatch
  task automatic expect_equal(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $display("ERROR cycle %0d: %s is %h, expected %h", cycles, what, actual, expected);
    end
  endtask

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strb);
    logic [31:0] result = old_value;
    for (int i = 0; i < 4; i++) begin
      if (strb[i]) result[i*8+:8] = data[i*8+:8];
    end
    return result;
  endfunction

  // Counter index of an address, or -1
  function automatic int counter_of(logic [11:0] addr);
    int index;
    if (addr < RegCounter) return -1;
    index = (int'(addr) - int'(RegCounter)) >> 3;
    return (index < Counters) ? index : -1;
  endfunction

  function automatic bit is_mapped(logic [11:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    return word == RegId || word == RegVersion || word == RegCtrl || word == RegStatus
        || word == RegCmd || counter_of(
        word
    ) >= 0;
  endfunction

  function automatic bit is_read_only(logic [11:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    return word == RegId || word == RegVersion || word == RegStatus;
  endfunction

  function automatic logic [31:0] status_now();
    logic [31:0] value = '0;
    value[0] = sweep_busy.btb;
    value[1] = sweep_busy.bim;
    value[2] = sweep_busy.tage;
    value[3] = sweep_busy.ittage;
    value[4] = sweep_busy.vp;
    value[8] = stall;
    value[20:16] = model_clock_en();
    return value;
  endfunction

  // Clock enables by the group table of the power chapter, PIPE in bit 0
  function automatic logic [4:0] model_work();
    logic [4:0] busy;
    busy[0] = !work.stall || work.front_stages || work.value_stages || work.redirect || work.retire;
    busy[1] = work.lookup || work.front_stages || work.bank_req || work.sweep;
    busy[2] = work.record || work.bank_req || work.sweep || work.upd_busy;
    busy[3] = work.lookup || work.front_stages || work.value_stages || work.commit ||
        work.redirect || work.retire || work.writeback || work.sweep || work.vp_busy;
    busy[4] = work.release_valid || work.rename || work.writeback || work.redirect ||
        work.retire || work.commit || work.vflush;
    return busy;
  endfunction

  function automatic logic [4:0] model_clock_en();
    logic [4:0] en;
    en = model_work();
    for (int g = 0; g < 5; g++) en[g] = en[g] || model_tail[g] || model_ctrl[9];
    return en;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    int index = counter_of(word);
    if (word == RegId) return IdReset;
    if (word == RegVersion) return VersionReset;
    if (word == RegCtrl) return model_ctrl;
    if (word == RegStatus) return status_now();
    if (index >= 0 && !word[2]) return model_counter[index][31:0];
    if (index >= 0 && model_hi_valid && model_hi_idx == index) return model_hi_latch;
    if (index >= 0) return model_counter[index][63:32];
    return '0;
  endfunction

  function automatic longint unsigned increment_of(int index);
    case (index)
      0: return 64'(perf.lookup);
      1: return 64'(perf.override_s3);
      2: return 64'(perf.redirect_backend);
      3: return 64'(perf.redirect_predecode);
      4: return 64'(perf.redirect_ignored);
      5: return 64'(perf.mispredict_cond);
      6: return 64'(perf.mispredict_ind);
      7: return 64'(perf.mispredict_ret);
      8: return 64'(perf.sram_rd_btb);
      9: return 64'(perf.sram_rd_bim);
      10: return 64'(perf.sram_rd_tage);
      11: return 64'(perf.sram_rd_ittage);
      12: return 64'(perf.sram_rd_vp);
      13:
      return 64'(perf.sram_rd_btb) + 64'(perf.sram_rd_bim) + 64'(perf.sram_rd_tage)
          + 64'(perf.sram_rd_ittage) + 64'(perf.sram_rd_vp) + 64'($countones(sram_rd_update))
          + 64'(sram_rd_ftq);
      14: return 64'(perf.update_drop);
      15: return 64'(perf.update_discard);
      16: return 64'(perf.train_drop);
      17: return 64'(perf.vp_used);
      18: return 64'(perf.vp_correct);
      19: return 64'(perf.vp_flush);
      20: return 64'(perf.committed);
      21: return 64'(stall);
      22: return 64'd1;
      23, 24, 25, 26, 27: return 64'(!model_clock_en() [index-23]);
      28: return 64'($countones(sram_rd_update));
      29: return 64'(sram_rd_ftq);
      default: return 64'd0;
    endcase
  endfunction

  function automatic void model_reset();
    foreach (model_counter[i]) model_counter[i] = 0;
    model_ctrl = CtrlReset;
    model_sweep = 1'b0;
    model_captured = 1'b0;
    model_rdata = '0;
    model_error = 1'b0;
    model_hi_latch = '0;
    model_hi_idx = 0;
    model_hi_valid = 1'b0;
    model_tail = '0;
  endfunction

  // Check the outputs just pulses_before a rising edge, then advance the model over it
  task automatic check_and_advance();
    logic expected_ready;
    logic write_done;
    logic [31:0] cmd;
    int index;
    longint unsigned base;

    if (!rst_n) begin
      model_reset();
      expect_equal("pready in reset", 64'(apb_rsp.pready), 64'd0);
      expect_equal("cfg in reset", 64'(cfg), 64'(7'b111_1111));
      expect_equal("sweep_req in reset", 64'(sweep_req), 64'd0);
      expect_equal("clock enables in reset", 64'(clock_en), 64'(5'b1_1111));
      last_pready = 1'b0;
      return;
    end

    // Outputs
    expected_ready = apb_req.psel && apb_req.penable && model_captured;
    expect_equal("pready", 64'(apb_rsp.pready), 64'(expected_ready));
    expect_equal("cfg", 64'(cfg), 64'({
                 model_ctrl[0],
                 model_ctrl[1],
                 model_ctrl[2],
                 model_ctrl[3],
                 model_ctrl[4],
                 model_ctrl[5],
                 model_ctrl[8]
                 }));
    expect_equal("sweep_req", 64'(sweep_req), 64'(model_sweep));
    expect_equal("clock enables", 64'(clock_en), 64'(model_clock_en()));
    for (int g = 0; g < 5; g++) gated_cycles[g] += clock_en[g] ? 0 : 1;
    if (expected_ready) begin
      expect_equal("pslverr", 64'(apb_rsp.pslverr), 64'(model_error));
      if (!apb_req.pwrite) expect_equal("prdata", 64'(apb_rsp.prdata), 64'(model_rdata));
    end else begin
      expect_equal("pslverr outside completion", 64'(apb_rsp.pslverr), 64'd0);
    end
    if (apb_req.psel && apb_req.penable && !model_captured) wait_states++;
    last_pready  = apb_rsp.pready;
    last_pslverr = apb_rsp.pslverr;
    last_prdata  = apb_rsp.prdata;
    if (sweep_req) sweep_pulses++;

    // Rising edge: transfer, command and counters
    write_done = expected_ready && apb_req.pwrite && !model_error;
    cmd = merge('0, apb_req.pwdata, apb_req.pstrb);
    model_sweep = write_done && {apb_req.paddr[11:2], 2'b00} == RegCmd && cmd[0];
    index = counter_of({apb_req.paddr[11:2], 2'b00});

    // The capture sees the registers as they were pulses_before the edge
    if (apb_req.psel && !model_captured) begin
      model_rdata = apb_req.pwrite ? '0 : model_read(apb_req.paddr);
      model_error = !is_mapped(apb_req.paddr) || (apb_req.pwrite && is_read_only(apb_req.paddr));
      if (!apb_req.pwrite && index >= 0 && !apb_req.paddr[2]) begin
        model_hi_latch = model_counter[index][63:32];
        model_hi_idx   = index;
        model_hi_valid = 1'b1;
      end
    end

    for (int n = 0; n < Counters; n++) begin
      base = model_counter[n];
      if (write_done && {apb_req.paddr[11:2], 2'b00} == RegCmd && cmd[1]) base = 0;
      if (write_done && index == n && !apb_req.paddr[2]) begin
        base[31:0] = merge(base[31:0], apb_req.pwdata, apb_req.pstrb);
      end
      if (write_done && index == n && apb_req.paddr[2]) begin
        base[63:32] = merge(base[63:32], apb_req.pwdata, apb_req.pstrb);
      end
      model_counter[n] = base + increment_of(n);
    end

    if (write_done && {apb_req.paddr[11:2], 2'b00} == RegCtrl) begin
      model_ctrl = merge(model_ctrl, apb_req.pwdata, apb_req.pstrb) & CtrlMask;
    end
    if (write_done && (index >= 0 || ({apb_req.paddr[11:2], 2'b00} == RegCmd && cmd[1]))) begin
      model_hi_valid = 1'b0;
    end

    // Remember the work of this cycle for the one-cycle tail
    model_tail = model_work();

    model_captured = apb_req.psel && !expected_ready;
  endtask

  // Check and advance the model just before every rising edge
  initial begin
    forever begin
      @(negedge clk);
      if (random_events) drive_random_events();
      #(HalfPeriod - 1);
      check_and_advance();
      cycles++;
      if (cycles > CycleLimit) $fatal(1, "cycle limit of %0d reached", CycleLimit);
    end
  end

  // Advance one cycle
  task automatic tick();
    @(negedge clk);
  endtask

  task automatic drive_random_events();
    perf.lookup = 1'($urandom);
    perf.override_s3 = ($urandom_range(7) == 0);
    perf.redirect_backend = ($urandom_range(7) == 0);
    perf.redirect_predecode = ($urandom_range(7) == 0);
    perf.redirect_ignored = ($urandom_range(15) == 0);
    perf.mispredict_cond = ($urandom_range(7) == 0);
    perf.mispredict_ind = ($urandom_range(15) == 0);
    perf.mispredict_ret = ($urandom_range(15) == 0);
    perf.sram_rd_btb = 3'($urandom_range(7));
    perf.sram_rd_bim = 2'($urandom);
    perf.sram_rd_tage = 4'($urandom);
    perf.sram_rd_ittage = 2'($urandom);
    perf.sram_rd_vp = 3'($urandom);
    perf.update_drop = ($urandom_range(15) == 0);
    perf.update_discard = ($urandom_range(15) == 0);
    perf.train_drop = ($urandom_range(15) == 0);
    perf.vp_used = 2'($urandom);
    perf.vp_correct = 2'($urandom);
    perf.vp_flush = ($urandom_range(15) == 0);
    perf.committed = 4'($urandom_range(8));
    sram_rd_update = ($urandom_range(3) == 0) ? upd_reads_t'({$urandom, $urandom})
                                              : upd_reads_t'($urandom) & upd_reads_t'($urandom);
    sram_rd_ftq = ($urandom_range(3) == 0) ? rd_count_t'($urandom) : rd_count_t'(5 * $urandom_range(1));
    stall = ($urandom_range(3) == 0);
    sweep_busy = 5'($urandom);
    drive_random_work(8);
  endtask

  // Sparse activity, so that every group also sees long quiet stretches
  task automatic drive_random_work(int sparse);
    work = '0;
    work.stall = ($urandom_range(3) != 0);
    if ($urandom_range(sparse - 1) == 0) begin
      work = pwr_work_t'($urandom);
      work.stall = 1'b1;
    end
  endtask

  task automatic idle_inputs();
    perf = '0;
    sram_rd_update = '0;
    sram_rd_ftq = '0;
    stall = 1'b0;
    sweep_busy = '0;
    work = '0;
  endtask

  // One APB transfer, with an optional number of idle cycles first
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output logic error);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = data;
    apb_req.pstrb = write ? strb : 4'b0000;
    apb_req.pprot = 3'($urandom);
    tick();
    apb_req.penable = 1'b1;
    do begin
      tick();
    end while (!last_pready);
    rdata = last_prdata;
    error = last_pslverr;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] rdata, output logic error);
    apb(1'b0, addr, '0, 4'b0000, rdata, error);
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                           output logic error);
    logic [31:0] unused;
    apb(1'b1, addr, data, strb, unused, error);
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, logic expected_error);
    logic [31:0] rdata;
    logic error;
    read_reg(addr, rdata, error);
    expect_equal($sformatf("read %03h error", addr), 64'(error), 64'(expected_error));
    if (!expected_error) expect_equal($sformatf("read %03h", addr), 64'(rdata), 64'(expected));
  endtask

  task automatic expect_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                              logic expected_error);
    logic error;
    write_reg(addr, data, strb, error);
    expect_equal($sformatf("write %03h error", addr), 64'(error), 64'(expected_error));
  endtask

  task automatic idle(int count);
    repeat (count) tick();
  endtask

  // Reset asynchronously in the middle of a cycle and release at a falling edge
  task automatic reset_for(int count);
    #2;
    rst_n = 1'b0;
    @(negedge clk);
    repeat (count) tick();
    rst_n = 1'b1;
  endtask

  // Directed tests
  task automatic test_reset_values();
    $display("test: reset values");
    expect_read(RegId, IdReset, 1'b0);
    expect_read(RegVersion, VersionReset, 1'b0);
    expect_read(RegCtrl, CtrlReset, 1'b0);
    expect_read(RegStatus, 32'h0001_0000, 1'b0);
    expect_read(RegCmd, 32'h0, 1'b0);
    for (int n = 0; n < Counters; n++) begin
      logic [31:0] rdata;
      logic error;
      read_reg(RegCounter + 12'(8 * n), rdata, error);
      read_reg(RegCounter + 12'(8 * n + 4), rdata, error);
      if (n < 22 || n == 23 || n >= 28) begin
        expect_equal($sformatf("counter %0d after reset", n), 64'(rdata), 64'd0);
      end
    end
  endtask

  task automatic test_access_types();
    $display("test: access types and errors");
    expect_write(RegId, 32'hffff_ffff, 4'hf, 1'b1);
    expect_write(RegVersion, 32'h0, 4'hf, 1'b1);
    expect_write(RegStatus, 32'hffff_ffff, 4'hf, 1'b1);
    expect_read(RegId, IdReset, 1'b0);
    expect_read(RegVersion, VersionReset, 1'b0);
    expect_write(RegCtrl, 32'hffff_fcc0, 4'hf, 1'b0);
    expect_read(RegCtrl, 32'h0, 1'b0);
    expect_write(RegCtrl, 32'hffff_ffff, 4'hf, 1'b0);
    expect_read(RegCtrl, CtrlMask, 1'b0);
    foreach (unmapped[i]) begin
      expect_read(unmapped[i], 32'h0, 1'b1);
      expect_write(unmapped[i], 32'h0, 4'hf, 1'b1);
    end
    expect_read(RegCtrl, CtrlMask, 1'b0);
    expect_read(RegId | 12'h3, IdReset, 1'b0);
  endtask

  task automatic test_strobes();
    $display("test: write strobes");
    expect_write(RegCtrl, 32'h0, 4'h0, 1'b0);
    expect_read(RegCtrl, CtrlMask, 1'b0);
    expect_write(RegCtrl, 32'h0, 4'h2, 1'b0);
    expect_read(RegCtrl, 32'h0000_003f, 1'b0);
    expect_write(RegCtrl, 32'h0000_0100, 4'h1, 1'b0);
    expect_read(RegCtrl, 32'h0, 1'b0);
    expect_write(RegCtrl, 32'h0000_0115, 4'h3, 1'b0);
    expect_read(RegCtrl, 32'h0000_0115, 1'b0);
    expect_write(RegCtrl, CtrlReset, 4'hf, 1'b0);
    expect_write(RegCmd, 32'h0000_0003, 4'he, 1'b0);
    expect_write(RegCounter + 12'h8, 32'haabb_ccdd, 4'h5, 1'b0);
    expect_write(RegCounter + 12'hc, 32'h1122_3344, 4'ha, 1'b0);
  endtask

  task automatic test_sweep_command();
    int pulses_before;
    $display("test: sweep command");
    pulses_before = sweep_pulses;
    expect_write(RegCmd, 32'h1, 4'h1, 1'b0);
    idle(2);
    expect_equal("sweep pulses", 64'(sweep_pulses - pulses_before), 64'd1);
    expect_write(RegCmd, 32'h1, 4'h0, 1'b0);
    expect_write(RegCmd, 32'h0, 4'hf, 1'b0);
    expect_write(RegCmd, 32'hffff_fffc, 4'hf, 1'b0);
    idle(2);
    expect_equal("sweep pulses", 64'(sweep_pulses - pulses_before), 64'd1);
    sweep_busy = 5'b10101;
    stall = 1'b1;
    expect_read(RegStatus, 32'h0001_0115, 1'b0);
    idle_inputs();
  endtask

  // Quiet stall, tails after records, busy flags and writebacks, and the force bit
  task automatic test_clock_groups();
    logic [31:0] rdata;
    logic error;
    logic [31:0] start_count[5];
    $display("test: clock groups");
    expect_write(RegCmd, 32'h2, 4'h1, 1'b0);
    work = '0;
    work.stall = 1'b1;
    idle(10);
    expect_read(RegStatus, 32'h0, 1'b0);
    for (int g = 0; g < 5; g++) begin
      read_reg(RegCounter + 12'(8 * (23 + g)), start_count[g], error);
    end
    idle(1000);
    for (int g = 0; g < 5; g++) begin
      read_reg(RegCounter + 12'(8 * (23 + g)), rdata, error);
      if (rdata - start_count[g] < 1000) begin
        errors++;
        $display("ERROR: group %0d gated for %0d of 1000 stalled cycles", g,
                 rdata - start_count[g]);
      end
    end

    // Clock the update group for a record and one cycle after it
    work.record = 1'b1;
    tick();
    work.record = 1'b0;
    #1;
    expect_equal("update clock in the tail", 64'(clock_en[2]), 64'd1);
    tick();
    #1;
    expect_equal("update clock after the tail", 64'(clock_en[2]), 64'd0);

    // Clock the update and value groups while they report busy
    work.upd_busy = 1'b1;
    work.vp_busy  = 1'b1;
    repeat (50) begin
      #1;
      expect_equal("update clock while busy", 64'(clock_en[2]), 64'd1);
      expect_equal("value clock while busy", 64'(clock_en[3]), 64'd1);
      tick();
    end
    work.upd_busy = 1'b0;
    tick();
    work.vp_busy = 1'b0;
    #1;
    expect_equal("update clock after busy", 64'(clock_en[2]), 64'd0);
    expect_equal("value clock in the tail", 64'(clock_en[3]), 64'd1);
    tick();
    #1;
    expect_equal("value clock after the tail", 64'(clock_en[3]), 64'd0);

    // Wake the tracker at once on a rename and keep it for the answer
    work.rename = 1'b1;
    #1;
    expect_equal("tracker clock on a rename", 64'(clock_en[4]), 64'd1);
    tick();
    work.rename = 1'b0;
    #1;
    expect_equal("tracker clock for the rename answer", 64'(clock_en[4]), 64'd1);
    tick();
    #1;
    expect_equal("tracker clock after the answer", 64'(clock_en[4]), 64'd0);

    // A writeback keeps the value group clocked and wakes the tracker at once
    work.writeback = 1'b1;
    #1;
    expect_equal("tracker clock on a writeback", 64'(clock_en[4]), 64'd1);
    tick();
    work.writeback = 1'b0;
    idle(2);
    expect_equal("value clock after the tail", 64'(clock_en[3]), 64'd0);

    // Force every clock on
    expect_write(RegCtrl, CtrlReset | 32'h200, 4'hf, 1'b0);
    expect_read(RegStatus, 32'h001f_0000, 1'b0);
    for (int g = 0; g < 5; g++) begin
      read_reg(RegCounter + 12'(8 * (23 + g)), start_count[g], error);
    end
    idle(100);
    for (int g = 0; g < 5; g++) begin
      read_reg(RegCounter + 12'(8 * (23 + g)), rdata, error);
      expect_equal($sformatf("group %0d gated cycles under force", g), 64'(rdata - start_count[g]),
                   64'd0);
    end
    expect_write(RegCtrl, CtrlReset, 4'hf, 1'b0);
    idle_inputs();
  endtask

  task automatic test_counters();
    logic [31:0] rdata;
    logic error;
    $display("test: counters count, clear and roll over");
    random_events = 1'b1;
    idle(200);
    for (int n = 0; n < Counters; n++) begin
      read_reg(RegCounter + 12'(8 * n), rdata, error);
      idle($urandom_range(3));
      read_reg(RegCounter + 12'(8 * n + 4), rdata, error);
    end
    // Roll the low half over and read the high half through the latch
    for (int n = 0; n < Counters; n++) begin
      write_reg(RegCounter + 12'(8 * n), 32'hffff_ff80, 4'hf, error);
      write_reg(RegCounter + 12'(8 * n + 4), 32'h7fff_ffff, 4'hf, error);
    end
    idle(100);
    for (int n = 0; n < Counters; n++) begin
      read_reg(RegCounter + 12'(8 * n), rdata, error);
      idle(40);
      read_reg(RegCounter + 12'(8 * n + 4), rdata, error);
      read_reg(RegCounter + 12'(8 * ((n + 1) % Counters) + 4), rdata, error);
    end
    // Clear one counter, then all of them
    write_reg(RegCounter + 12'h28, 32'h0, 4'hf, error);
    write_reg(RegCounter + 12'h2c, 32'h0, 4'hf, error);
    read_reg(RegCounter + 12'h28, rdata, error);
    random_events = 1'b0;
    idle_inputs();
    expect_write(RegCmd, 32'h2, 4'h1, 1'b0);
    for (int n = 0; n < Counters; n++) begin
      if (n < 22 || n == 23 || n >= 28) begin
        expect_read(RegCounter + 12'(8 * n), 32'h0, 1'b0);
        expect_read(RegCounter + 12'(8 * n + 4), 32'h0, 1'b0);
      end
    end
  endtask

  task automatic test_reset_mid_transfer();
    logic [31:0] rdata;
    logic error;
    $display("test: reset in mid-transfer and access right after reset");
    expect_write(RegCtrl, 32'h0000_0001, 4'hf, 1'b0);

    // Reset in the access phase of a write, then finish it in the first cycle
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = RegCtrl;
    apb_req.pwdata = 32'h0000_0002;
    apb_req.pstrb = 4'hf;
    tick();
    apb_req.penable = 1'b1;
    reset_for(3);
    do begin
      tick();
    end while (!last_pready);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    expect_read(RegCtrl, 32'h0000_0002, 1'b0);

    // Setup in the first cycle after reset
    reset_for(2);
    expect_read(RegCtrl, CtrlReset, 1'b0);
    expect_read(RegCounter + 12'(8 * 22), 32'h2, 1'b0);

    // Reset during a setup phase with counters running
    random_events = 1'b1;
    idle(50);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b0;
    apb_req.paddr = RegCounter;
    reset_for(1);
    apb_req.psel = 1'b0;
    idle(20);
    read_reg(RegCounter, rdata, error);
    random_events = 1'b0;
    idle_inputs();
  endtask

  // Random traffic against the model
  task automatic test_random(int transfers);
    logic [31:0] rdata;
    logic error;
    logic [11:0] addr;
    $display("test: %0d random transfers", transfers);
    random_events = 1'b1;
    for (int i = 0; i < transfers; i++) begin
      case ($urandom_range(
          9
      ))
        0: addr = unmapped[$urandom_range(unmapped.size()-1)];
        1: addr = RegCtrl;
        2: addr = RegCmd;
        3: addr = RegStatus;
        4: addr = 12'($urandom) & 12'hffc;
        default: addr = RegCounter + 12'(4 * $urandom_range(2 * Counters - 1));
      endcase
      if ($urandom_range(3) == 0) begin
        write_reg(addr, $urandom, 4'($urandom), error);
      end else begin
        read_reg(addr, rdata, error);
      end
      idle($urandom_range(2));
      if ((i + 1) % 1000 == 0) $display("  %0d transfers, %0d checks", i + 1, checks);
    end
    random_events = 1'b0;
    idle_inputs();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("sbp_pwr testbench, seed %0d", seed);

    apb_req = '0;
    idle_inputs();

    // Hold the power-on reset, which has no edge, so only clocked flops clear
    model_reset();
    @(negedge clk);
    repeat (3) tick();
    rst_n = 1'b1;

    test_reset_values();
    test_access_types();
    test_strobes();
    test_sweep_command();
    test_clock_groups();
    test_counters();
    test_reset_mid_transfer();
    test_random(4000);

    $display("%0d cycles, %0d checks, %0d sweep pulses, %0d wait states, %0d errors", cycles,
             checks, sweep_pulses, wait_states, errors);
    if (wait_states == 0) begin
      $display("ERROR: the wait-state path was never exercised");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
