// TAGE buffered row testbench

module tb_sbp_tage_fwd;
  import sbp_pkg::*;
  import sbp_hash_pkg::*;

  localparam int unsigned Trials = 400;
  localparam int unsigned WatchdogCycles = 20000;
  localparam logic [TageCtrWidth-1:0] CtrStrongTaken = '1;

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
  logic                                           bim_sweep_busy;
  logic                                           tage_sweep_busy;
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
      .bim_sweep_busy_o   (bim_sweep_busy),
      .tage_sweep_busy_o  (tage_sweep_busy),
      .perf_sram_rd_bim_o (perf_bim),
      .perf_sram_rd_tage_o(perf_tage)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned used_trials;
  int unsigned ignored_trials;

  // Build a row whose ways both match the block and predict taken
  function automatic logic [TageLineBits-1:0] taken_row(va_t pc);
    tage_entry_t [TageWays-1:0] row;
    row = '0;
    for (int w = 0; w < TageWays; w++) begin
      row[w].valid  = 1'b1;
      row[w].tag    = tage_tag(pc, '0);
      row[w].ctr    = {NumSlots{CtrStrongTaken}};
      row[w].useful = 2'd1;
    end
    return row;
  endfunction

  task automatic check(string name, logic [NumSlots-1:0] actual, logic [NumSlots-1:0] expected,
                       int unsigned trial);
    if (actual !== expected) begin
      $display("ERROR trial %0d: %s is %b, expected %b", trial, name, actual, expected);
      errors++;
    end
  endtask

  // Look up one block, offering its row from the buffer while it is in S2
  task automatic trial(int unsigned number, va_t pc, logic row_valid);
    lookup         <= '0;
    lookup.valid   <= 1'b1;
    lookup.pc      <= pc;
    lookup.en.bim  <= 1'b1;
    lookup.en.tage <= '1;
    @(posedge clk);
    lookup <= '0;
    for (int t = 0; t < TageTables; t++) begin
      for (int e = 0; e < UpdWbbEntries; e++) begin
        fwd.tage[t][e].valid <= row_valid && e == int'(number % UpdWbbEntries);
        fwd.tage[t][e].idx   <= tage_idx(t, pc, '0);
        fwd.tage[t][e].line  <= taken_row(pc);
      end
    end
    @(posedge clk);
    fwd <= '0;
    #1;
    if (row_valid) begin
      check("rsp.taken", rsp.taken, '1, number);
      check("rsp.from_tagged", rsp.from_tagged, '1, number);
      used_trials++;
    end else begin
      // The swept bimodal counter is weakly not taken and no tagged row is valid
      check("rsp.taken", rsp.taken, '0, number);
      check("rsp.from_tagged", rsp.from_tagged, '0, number);
      ignored_trials++;
    end
    @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    va_t         pc;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sbp_tage_fwd: seed %0d", seed);
    errors = 0;
    used_trials = 0;
    ignored_trials = 0;

    cfg = '0;
    cfg.en_tage = 1'b1;
    lookup = '0;
    folds = '0;
    ctrl = '0;
    fwd = '0;
    btb_rsp = '0;
    bim_req = '0;
    tage_req = '0;
    sweep_req = 1'b0;

    // Reset and wait for the sweep
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (tage_sweep_busy) @(posedge clk);
    @(posedge clk);
    $display("test: valid and invalid buffered rows over a swept table");

    for (int unsigned n = 0; n < Trials; n++) begin
      pc = va_t'({$urandom(), $urandom()});
      trial(n, pc, 1'($urandom_range(0, 1)));
    end

    $display("tb_sbp_tage_fwd: %0d rows used, %0d rows ignored, %0d errors", used_trials,
             ignored_trials, errors);
    if (used_trials == 0 || ignored_trials == 0) begin
      $display("ERROR: a kind of trial never ran");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_sbp_tage_fwd: FAILED");
    $display("tb_sbp_tage_fwd: PASSED");
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles);
    $fatal(1, "tb_sbp_tage_fwd: FAIL, cycle watchdog expired");
  end

endmodule
