// Presence filter testbench

module tb_sbp_pwr_filter;
  import sbp_pkg::*;
  import sbp_hash_pkg::*;

  localparam int unsigned TagBits = 1;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned TagPool = 12;

  typedef struct packed {
    logic      valid;
    tage_tag_t tag;
  } way_model_t;

  logic                                           clk;
  // Start in reset without an edge, as a synchronized reset net can at power-on
  logic                                           rst_n = 1'b0;
  lookup_req_t                                    lookup;
  tage_folds_t                                    folds;
  tage_bank_req_t [TageTables-1:0][TageBanks-1:0] bank_req;
  logic           [TageTables-1:0][TageBanks-1:0] bank_gnt;
  upd_fwd_t                                       fwd;
  tage_install_t                                  install;
  logic                                           sweep_req;
  logic           [TageTables-1:0]                present;

  sbp_pwr_filter #(
      .TagBits(TagBits)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_ready_i(rst_n),
      .lookup_i   (lookup),
      .folds_i    (folds),
      .bank_req_i (bank_req),
      .bank_gnt_i (bank_gnt),
      .fwd_i      (fwd),
      .install_i  (install),
      .sweep_req_i(sweep_req),
      .test_en_i  (1'b0),
      .present_o  (present)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Valid bit and full tag of every macro way
  way_model_t model[TageTables][TageSets][TageWays];
  upd_fwd_t fwd_next;
  tage_tag_t pool[TagPool];

  int unsigned errors = 0;
  int unsigned lookups = 0;
  int unsigned hits = 0;
  int unsigned skipped = 0;
  int unsigned false_present = 0;
  int unsigned buffer_hits = 0;
  int unsigned writes = 0;
  int unsigned sweeps = 0;

  function automatic tage_tag_t pick_tag();
    return pool[$urandom_range(0, TagPool-1)];
  endfunction

  function automatic logic [TageLineBits-1:0] random_line();
    tage_entry_t [TageWays-1:0] line;
    line = TageLineBits'({$urandom, $urandom});
    for (int w = 0; w < TageWays; w++) begin
      line[w].valid = $urandom_range(0, 3) != 0;
      line[w].tag   = pick_tag();
    end
    return line;
  endfunction

  function automatic logic line_holds(logic [TageLineBits-1:0] bits, tage_tag_t tag);
    tage_entry_t [TageWays-1:0] line;
    line = bits;
    return (line[0].valid && line[0].tag == tag) || (line[1].valid && line[1].tag == tag);
  endfunction

  // Drive one cycle of lookups, writes, buffered rows and installs
  task automatic drive();
    lookup = '0;
    lookup.valid = $urandom_range(0, 3) != 0;
    lookup.pc = VaWidth'({$urandom, $urandom});
    for (int t = 0; t < TageTables; t++) begin
      tage_idx_t want_idx;
      want_idx = TageIdxWidth'($urandom_range(0, 63));
      folds.idx[t] = tage_idx(t, lookup.pc, '0) ^ want_idx;
      folds.tag[t] = tage_tag(lookup.pc, '0) ^ pick_tag();
    end

    bank_req = '0;
    bank_gnt = '0;
    for (int t = 0; t < TageTables; t++) begin
      for (int b = 0; b < TageBanks; b++) begin
        if ($urandom_range(0, 9) == 0) begin
          bank_req[t][b].valid = 1'b1;
          bank_req[t][b].write = $urandom_range(0, 3) != 0;
          bank_req[t][b].row   = TageRowWidth'($urandom_range(0, 31));
          bank_req[t][b].wdata = random_line();
          bank_gnt[t][b]       = $urandom_range(0, 3) != 0;
        end
      end
    end

    // The buffer fills from the macro row, installs with a pulse in the cycle
    // before the row shows the new tag, and empties after a write-back
    install = '0;
    fwd = fwd_next;
    for (int t = 0; t < TageTables; t++) begin
      for (int e = 0; e < UpdWbbEntries; e++) begin
        tage_entry_t [TageWays-1:0] line;
        line = fwd.tage[t][e].line;
        if (!fwd.tage[t][e].valid && $urandom_range(0, 3) == 0) begin
          fwd_next.tage[t][e].valid = 1'b1;
          fwd_next.tage[t][e].idx   = TageIdxWidth'($urandom_range(0, 63));
          for (int w = 0; w < TageWays; w++) begin
            line[w].valid = model[t][fwd_next.tage[t][e].idx][w].valid;
            line[w].tag   = model[t][fwd_next.tage[t][e].idx][w].tag;
          end
          fwd_next.tage[t][e].line = line;
        end else if (fwd.tage[t][e].valid && $urandom_range(0, 5) == 0) begin
          int unsigned way;
          way = $urandom_range(0, TageWays - 1);
          line[way].valid = 1'b1;
          line[way].tag = pick_tag();
          fwd_next.tage[t][e].line = line;
          install.valid = 1'b1;
          install.set_mask[t] = 1'b1;
        end else if (fwd.tage[t][e].valid && $urandom_range(0, 7) == 0) begin
          logic bank;
          bank = fwd.tage[t][e].idx[0];
          if (!bank_req[t][bank].valid) begin
            bank_req[t][bank].valid   = 1'b1;
            bank_req[t][bank].write   = 1'b1;
            bank_req[t][bank].row     = fwd.tage[t][e].idx[TageIdxWidth-1:1];
            bank_req[t][bank].wdata   = fwd.tage[t][e].line;
            bank_gnt[t][bank]         = 1'b1;
            fwd_next.tage[t][e].valid = 1'b0;
          end
        end
      end
    end
    if ($urandom_range(0, 15) == 0) begin
      install.valid    = 1'b1;
      install.set_mask = install.set_mask | TageTables'($urandom);
    end
    sweep_req = $urandom_range(0, 4999) == 0;
    if (sweep_req) fwd_next = '0;
  endtask

  // Compare with the rules of the power chapter, then apply the cycle's writes
  task automatic check_and_update();
    for (int t = 0; t < TageTables; t++) begin
      tage_idx_t idx;
      tage_tag_t tag;
      logic      partial;
      logic      full;
      logic      buffered;
      logic      expected;
      idx      = tage_idx(t, lookup.pc, folds.idx[t]);
      tag      = tage_tag(lookup.pc, folds.tag[t]);
      partial  = 1'b0;
      full     = 1'b0;
      buffered = 1'b0;
      for (int w = 0; w < TageWays; w++) begin
        if (model[t][idx][w].valid && model[t][idx][w].tag[TagBits-1:0] == tag[TagBits-1:0]) begin
          partial = 1'b1;
        end
        if (model[t][idx][w].valid && model[t][idx][w].tag == tag) full = 1'b1;
      end
      for (int e = 0; e < UpdWbbEntries; e++) begin
        if (fwd.tage[t][e].valid && fwd.tage[t][e].idx == idx && line_holds(
                fwd.tage[t][e].line, tag
            )) begin
          buffered = 1'b1;
        end
      end
      expected = partial || buffered || (install.valid && install.set_mask[t]);
      if (present[t] !== expected) begin
        errors++;
        if (errors <= 20) begin
          $display("unit_pwr_filter: ERROR table %0d set %0d tag %h: present %b, expected %b", t,
                   idx, tag, present[t], expected);
        end
      end
      if ((full || buffered) && !present[t]) begin
        errors++;
        if (errors <= 20) $display("unit_pwr_filter: ERROR table %0d skipped a hit", t);
      end
      if (lookup.valid) begin
        lookups++;
        hits += (full || buffered) ? 1 : 0;
        buffer_hits += buffered ? 1 : 0;
        skipped += present[t] ? 0 : 1;
        false_present += (present[t] && !full && !buffered) ? 1 : 0;
      end
    end

    if (sweep_req) begin
      sweeps++;
      foreach (model[t, s, w]) model[t][s][w] = '0;
    end else begin
      for (int t = 0; t < TageTables; t++) begin
        for (int b = 0; b < TageBanks; b++) begin
          if (bank_req[t][b].valid && bank_req[t][b].write && bank_gnt[t][b]) begin
            tage_entry_t [TageWays-1:0] line;
            line = bank_req[t][b].wdata;
            writes++;
            for (int w = 0; w < TageWays; w++) begin
              model[t][{
                bank_req[t][b].row, 1'(b)
              }][w] =
              '{valid: line[w].valid, tag: line[w].tag};
            end
          end
        end
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("unit_pwr_filter: seed %0d", seed);
    foreach (pool[i]) pool[i] = TageTagWidth'($urandom);
    foreach (model[t, s, w]) model[t][s][w] = '0;
    lookup = '0;
    folds = '0;
    bank_req = '0;
    bank_gnt = '0;
    fwd = '0;
    fwd_next = '0;
    install = '0;
    sweep_req = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int c = 0; c < Cycles; c++) begin
      drive();
      @(negedge clk);
      check_and_update();
      @(posedge clk);
      #1;
      if ((c + 1) % 10000 == 0) $display("unit_pwr_filter: %0d cycles, %0d errors", c + 1, errors);
    end

    $display(
        "unit_pwr_filter: %0d table lookups, %0d would hit (%0d in the buffer), %0d skipped, %0d read without a hit",
        lookups, hits, buffer_hits, skipped, false_present);
    $display("unit_pwr_filter: %0d macro writes, %0d sweeps", writes, sweeps);
    if (hits < 1000 || skipped < 1000 || buffer_hits < 100 || writes < 1000 || sweeps == 0) begin
      errors++;
      $display("unit_pwr_filter: ERROR too few hits, skips, writes or sweeps to judge");
    end
    if (errors != 0) $fatal(1, "unit_pwr_filter: FAIL with %0d errors", errors);
    $display("unit_pwr_filter: PASS");
    $finish;
  end

endmodule
