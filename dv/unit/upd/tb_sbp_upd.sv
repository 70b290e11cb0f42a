// Update engine testbench

module tb_sbp_upd #(
    // A queue or buffer smaller than the package's, as the proofs and the
    // reduced layout use, may drop records in the hot and hotrow phases,
    // which then only compare the tables
    parameter int unsigned QueueDepth = 16,
    parameter int unsigned BufferRows = 4,
    parameter int unsigned TageLanes  = sbp_pkg::TageTables
);
  import sbp_pkg::*;
  import sbp_hash_pkg::*;

  // Tables with a lane, and the one the ageing phase fills
  localparam logic [TageTables-1:0] TageBuilt = TageTables'((1 << TageLanes) - 1);
  localparam int unsigned AgeingTable = (TageLanes > 3) ? 3 : TageLanes - 1;

  localparam int unsigned AgeThreshold = 256;
  localparam int unsigned DrainCycles = 3000;
  localparam int unsigned AgeDrainCycles = 8000;
  localparam int unsigned WatchdogCycles = 400000;
  localparam logic [TageCtrWidth-1:0] WeakTaken = 3'd4;
  localparam logic [TageCtrWidth-1:0] WeakNotTaken = 3'd3;
  localparam int unsigned IttRowsOf[IttTables] = '{128, 128, 256};

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  //--------------------------------------------------------------------------
  // Device under test
  //--------------------------------------------------------------------------

  cfg_t                                           cfg;
  logic                                           record_valid;
  upd_record_t                                    record;
  sweep_busy_t                                    sweep_busy;
  btb_bank_req_t  [  BtbBanks-1:0]                btb_req;
  logic           [  BtbBanks-1:0]                btb_gnt;
  btb_bank_rsp_t  [  BtbBanks-1:0]                btb_rdata;
  tgt_bank_req_t  [  TgtBanks-1:0]                tgt_req;
  logic           [  TgtBanks-1:0]                tgt_gnt;
  tgt_entry_t     [  TgtBanks-1:0]                tgt_rdata;
  bim_bank_req_t  [  BimBanks-1:0]                bim_req;
  logic           [  BimBanks-1:0]                bim_gnt;
  bim_bank_rsp_t  [  BimBanks-1:0]                bim_rdata;
  tage_bank_req_t [TageTables-1:0][TageBanks-1:0] tage_req;
  logic           [TageTables-1:0][TageBanks-1:0] tage_gnt;
  tage_bank_rsp_t [TageTables-1:0][TageBanks-1:0] tage_rdata;
  itt_bank_req_t  [ IttTables-1:0]                itt_req;
  logic           [ IttTables-1:0]                itt_gnt;
  itt_bank_rsp_t  [ IttTables-1:0]                itt_rdata;
  upd_fwd_t                                       fwd;
  tage_install_t                                  install;
  logic                                           perf_drop;
  logic                                           perf_discard;
  upd_reads_t                                     perf_sram_rd;
  logic                                           busy;

  // Clock the engine only in reset and in cycles with a record, a sweep or
  // busy_o. The power unit also clocks it for bank requests and one cycle
  // past its work, and leaving those out checks busy_o alone. Work that
  // busy_o fails to cover is then never done, and the table comparison finds it.
  logic                                           gate_en;
  logic                                           upd_clk;
  int unsigned                                    gated_cycles;

  assign gate_en = record_valid || (|sweep_busy) || busy || !rst_n;

  sbp_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (upd_clk)
  );

  // Count the stopped cycles, and fail on a bank request the stopped engine
  // could not see granted
  logic any_request;

  always_comb begin
    any_request = 1'b0;
    for (int b = 0; b < BtbBanks; b++) any_request |= btb_req[b].valid;
    for (int b = 0; b < TgtBanks; b++) any_request |= tgt_req[b].valid;
    for (int b = 0; b < BimBanks; b++) any_request |= bim_req[b].valid;
    for (int t = 0; t < TageTables; t++)
    for (int b = 0; b < TageBanks; b++) any_request |= tage_req[t][b].valid;
    for (int t = 0; t < IttTables; t++) any_request |= itt_req[t].valid;
  end

  always @(posedge clk) begin
    if (rst_n && !gate_en) begin
      gated_cycles++;
      if (any_request) fail("bank request while busy_o is low and the engine clock is stopped");
    end
  end

  sbp_upd #(
      .QueueDepth(QueueDepth),
      .BufferRows(BufferRows),
      .TageLanes (TageLanes)
  ) u_dut (
      .clk_i            (upd_clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .record_valid_i   (record_valid),
      .record_i         (record),
      .sweep_busy_i     (sweep_busy),
      .btb_bank_req_o   (btb_req),
      .btb_bank_gnt_i   (btb_gnt),
      .btb_bank_rdata_i (btb_rdata),
      .tgt_bank_req_o   (tgt_req),
      .tgt_bank_gnt_i   (tgt_gnt),
      .tgt_bank_rdata_i (tgt_rdata),
      .bim_bank_req_o   (bim_req),
      .bim_bank_gnt_i   (bim_gnt),
      .bim_bank_rdata_i (bim_rdata),
      .tage_bank_req_o  (tage_req),
      .tage_bank_gnt_i  (tage_gnt),
      .tage_bank_rdata_i(tage_rdata),
      .itt_bank_req_o   (itt_req),
      .itt_bank_gnt_i   (itt_gnt),
      .itt_bank_rdata_i (itt_rdata),
      .fwd_o            (fwd),
      .tage_install_o   (install),
      .busy_o           (busy),
      .perf_drop_o      (perf_drop),
      .perf_discard_o   (perf_discard),
      .perf_sram_rd_o   (perf_sram_rd)
  );

  //--------------------------------------------------------------------------
  // Bank models with a lookup generator
  //--------------------------------------------------------------------------

  logic [BtbLineBits-1:0] btb_mem[BtbBanks][BtbRows];
  tgt_entry_t tgt_mem[TgtBanks][TgtRows];
  logic [BimLineBits-1:0] bim_mem[BimBanks][BimRows];
  logic [TageLineBits-1:0] tage_mem[TageTables][TageBanks][TageRows];
  itt_entry_t itt_mem[IttTables][256];

  // Percent of cycles in which a lookup owns each bank
  int unsigned btb_busy_pct;
  int unsigned tgt_busy_pct;
  int unsigned bim_busy_pct;
  int unsigned tage_busy_pct;
  int unsigned itt_busy_pct;

  logic [BtbBanks-1:0] btb_busy;
  logic [TgtBanks-1:0] tgt_busy;
  logic [BimBanks-1:0] bim_busy;
  logic [TageTables-1:0][TageBanks-1:0] tage_busy;
  logic [IttTables-1:0] itt_busy;

  // Row each lookup reads: random, or one fixed row per bank in hot-row mode
  bit hot_rows;
  logic [BtbBanks-1:0][BtbRowWidth-1:0] btb_hot_row;
  logic [BimBanks-1:0][BimRowWidth-1:0] bim_hot_row;
  logic [TageTables-1:0][TageBanks-1:0][TageRowWidth-1:0] tage_hot_row;
  logic [IttTables-1:0][7:0] itt_hot_row;
  logic [BtbBanks-1:0][BtbRowWidth-1:0] btb_look_row;
  logic [BimBanks-1:0][BimRowWidth-1:0] bim_look_row;
  logic [TageTables-1:0][TageBanks-1:0][TageRowWidth-1:0] tage_look_row;
  logic [IttTables-1:0][7:0] itt_look_row;

  // Lookups of one fixed row that hold one bank of TAGE table 0 from the
  // cycle a row of that table is marked for eviction, while armed
  bit mark_armed;
  logic mark_hold;
  logic mark_hold_now;
  logic mark_seen;
  int unsigned mark_bank;
  logic [TageRowWidth-1:0] mark_look_row;

  assign mark_seen = u_dut.g_tage[0].g_lane.u_tage_wbb.evict_q != '0;
  assign mark_hold_now = mark_armed && (mark_hold || mark_seen);

  function automatic logic roll(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Draw the lookups of the coming cycle
  always @(negedge clk) begin
    for (int b = 0; b < BtbBanks; b++) begin
      btb_busy[b] <= roll(btb_busy_pct);
      btb_look_row[b] <= hot_rows ? btb_hot_row[b] : BtbRowWidth'($urandom());
    end
    for (int b = 0; b < TgtBanks; b++) tgt_busy[b] <= roll(tgt_busy_pct);
    for (int b = 0; b < BimBanks; b++) begin
      bim_busy[b] <= roll(bim_busy_pct);
      bim_look_row[b] <= hot_rows ? bim_hot_row[b] : BimRowWidth'($urandom());
    end
    mark_hold <= mark_hold_now;
    for (int t = 0; t < TageTables; t++)
    for (int b = 0; b < TageBanks; b++) begin
      if (mark_hold_now && t == 0 && b == mark_bank) begin
        tage_busy[t][b] <= 1'b1;
        tage_look_row[t][b] <= mark_look_row;
      end else begin
        tage_busy[t][b] <= roll(tage_busy_pct);
        tage_look_row[t][b] <= hot_rows ? tage_hot_row[t][b] : TageRowWidth'($urandom());
      end
    end
    for (int t = 0; t < IttTables; t++) begin
      itt_busy[t] <= roll(itt_busy_pct);
      itt_look_row[t] <= hot_rows ? itt_hot_row[t] : 8'($urandom_range(IttRowsOf[t] - 1));
    end
  end

  // Tables grant nothing while the engine is in reset or its clock is stopped
  // A grant that the stopped engine never sees would write a marked row to
  // its macro and hide a lost write-back from the table comparison.
  always_comb begin
    for (int b = 0; b < BtbBanks; b++) btb_gnt[b] = btb_req[b].valid && !btb_busy[b];
    for (int b = 0; b < TgtBanks; b++) tgt_gnt[b] = tgt_req[b].valid && !tgt_busy[b];
    for (int b = 0; b < BimBanks; b++)
    bim_gnt[b] = bim_req[b].valid && !bim_busy[b] && !sweep_busy.bim;
    for (int t = 0; t < TageTables; t++)
    for (int b = 0; b < TageBanks; b++)
    tage_gnt[t][b] = tage_req[t][b].valid && !tage_busy[t][b] && !sweep_busy.tage;
    for (int t = 0; t < IttTables; t++) itt_gnt[t] = itt_req[t].valid && !itt_busy[t];
    if (rst_n !== 1'b1 || !gate_en) begin
      btb_gnt  = '0;
      tgt_gnt  = '0;
      bim_gnt  = '0;
      tage_gnt = '0;
      itt_gnt  = '0;
    end
  end

  // Check the read count against the reads the bank models serve
  int unsigned served_reads;
  int unsigned reads_total;

  always_comb begin
    served_reads = 0;
    for (int b = 0; b < BtbBanks; b++) served_reads += int'(btb_gnt[b] && !btb_req[b].write);
    for (int b = 0; b < BimBanks; b++) served_reads += int'(bim_gnt[b] && !bim_req[b].write);
    for (int t = 0; t < TageTables; t++)
    for (int b = 0; b < TageBanks; b++)
    served_reads += int'(tage_gnt[t][b] && !tage_req[t][b].write);
    for (int t = 0; t < IttTables; t++) served_reads += int'(itt_gnt[t] && !itt_req[t].write);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      reads_total += served_reads;
      if ($countones(perf_sram_rd) != served_reads) begin
        fail($sformatf(
             "perf_sram_rd_o %0d, %0d reads granted", $countones(perf_sram_rd), served_reads));
      end
    end
  end

  // Check the drain bound: with no record, lookup or sweep from cycle c on,
  // the queue is empty at the start of cycle c + DrainBound
  localparam int unsigned DrainBound = 12 * QueueDepth + 2;

  int unsigned quiet_cycles;
  int unsigned longest_drain;
  logic        any_lookup;

  assign any_lookup = (|btb_busy) || (|tgt_busy) || (|bim_busy) || (|tage_busy) || (|itt_busy);

  always @(posedge clk) begin
    if (!rst_n || record_valid || any_lookup || (|sweep_busy) || !u_dut.occupied) begin
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
      if (quiet_cycles + 1 > longest_drain) longest_drain <= quiet_cycles + 1;
      if (quiet_cycles == DrainBound) begin
        fail($sformatf(
             "queue still occupied %0d cycles after records and lookups stopped", DrainBound));
      end
    end
  end

  // A lookup reads its own row and reports it with the data, as the table units do.
  // A lookup while the table sweeps reads nothing, because the units block lookups then.
  always @(posedge clk) begin
    for (int b = 0; b < BtbBanks; b++) begin
      btb_rdata[b].lookup <= 1'b0;
      if (btb_busy[b]) begin
        if (!sweep_busy.btb) begin
          btb_rdata[b] <= '{
              lookup: 1'b1,
              row: btb_look_row[b],
              data: btb_mem[b][btb_look_row[b]]
          };
        end
      end else if (btb_gnt[b] && btb_req[b].write) begin
        btb_mem[b][btb_req[b].row] <= btb_req[b].wdata;
      end else if (btb_gnt[b]) begin
        btb_rdata[b].data <= btb_mem[b][btb_req[b].row];
      end
    end
    for (int b = 0; b < TgtBanks; b++) begin
      if (tgt_busy[b]) tgt_rdata[b] <= {$urandom(), $urandom()};
      else if (tgt_gnt[b] && tgt_req[b].write) tgt_mem[b][tgt_req[b].row] <= tgt_req[b].wdata;
      else if (tgt_gnt[b]) tgt_rdata[b] <= tgt_mem[b][tgt_req[b].row];
    end
    for (int b = 0; b < BimBanks; b++) begin
      bim_rdata[b].lookup <= 1'b0;
      if (bim_busy[b]) begin
        if (!sweep_busy.bim) begin
          bim_rdata[b] <= '{
              lookup: 1'b1,
              row: bim_look_row[b],
              data: bim_mem[b][bim_look_row[b]]
          };
        end
      end else if (bim_gnt[b] && bim_req[b].write) begin
        bim_mem[b][bim_req[b].row] <= bim_req[b].wdata;
      end else if (bim_gnt[b]) begin
        bim_rdata[b].data <= bim_mem[b][bim_req[b].row];
      end
    end
    for (int t = 0; t < TageTables; t++) begin
      for (int b = 0; b < TageBanks; b++) begin
        tage_rdata[t][b].lookup <= 1'b0;
        if (tage_busy[t][b]) begin
          if (!sweep_busy.tage) begin
            tage_rdata[t][b] <= '{
                lookup: 1'b1,
                row: tage_look_row[t][b],
                data: tage_mem[t][b][tage_look_row[t][b]]
            };
          end
        end else if (tage_gnt[t][b] && tage_req[t][b].write) begin
          tage_mem[t][b][tage_req[t][b].row] <= tage_req[t][b].wdata;
        end else if (tage_gnt[t][b]) begin
          tage_rdata[t][b].data <= tage_mem[t][b][tage_req[t][b].row];
        end
      end
    end
    for (int t = 0; t < IttTables; t++) begin
      itt_rdata[t].lookup <= 1'b0;
      if (itt_busy[t]) begin
        if (!sweep_busy.ittage) begin
          itt_rdata[t] <= '{
              lookup: 1'b1,
              row: itt_look_row[t],
              data: itt_mem[t][itt_look_row[t]]
          };
        end
      end else if (itt_gnt[t] && itt_req[t].write) begin
        itt_mem[t][itt_req[t].row] <= itt_req[t].wdata;
      end else if (itt_gnt[t]) begin
        itt_rdata[t].data <= itt_mem[t][itt_req[t].row];
      end
    end
  end

  //--------------------------------------------------------------------------
  // Reference contents, computed from the records alone
  //--------------------------------------------------------------------------

  logic        [ BtbLineBits-1:0] btb_ref           [  BtbBanks] [  BtbRows];
  tgt_entry_t                     tgt_ref           [  TgtBanks] [  TgtRows];
  logic        [ BimLineBits-1:0] bim_ref           [  BimBanks] [  BimRows];
  logic        [TageLineBits-1:0] tage_ref          [TageTables] [TageBanks] [TageRows];
  itt_entry_t                     itt_ref           [ IttTables] [      256];

  int unsigned                    errors;
  int unsigned                    records_sent;
  int unsigned                    records_dropped;
  int unsigned                    records_discarded;
  int unsigned                    expected_discards;
  int unsigned                    ref_failures;
  int unsigned                    ref_ageings;
  int unsigned                    drop_index        [         $];
  int unsigned                    install_expected  [TageTables];
  int unsigned                    install_seen      [TageTables];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0t: %s", $time, msg);
  endfunction

  function automatic logic [3:0] bump(logic [3:0] value, logic up, logic [3:0] max);
    if (up) return (value == max) ? value : value + 1;
    return (value == 0) ? value : value - 1;
  endfunction

  // Decoded work of one record
  typedef struct {
    bit btb;
    bit bim;
    bit [TageTables-1:0] tage;
    bit [IttTables-1:0] itt;
  } work_t;

  // Map each committed conditional to the predicted slot at its offset
  function automatic int known_slot(upd_record_t r, int i);
    if (!r.meta_valid || !r.slot[i].valid || r.slot[i].kind != CFI_COND) return -1;
    for (int j = 0; j < NumSlots; j++) begin
      if (r.pred_slot[j].valid && r.pred_slot[j].offset == r.slot[i].offset &&
          r.pred_slot[j].kind == CFI_COND)
        return j;
    end
    return -1;
  endfunction

  function automatic bit is_cfi(upd_record_t r, int i);
    return r.slot[i].valid && r.slot[i].kind != CFI_NONE;
  endfunction

  function automatic bit slot_stale(upd_record_t r, int j);
    if (!r.btb_hit || !r.pred_slot[j].valid) return 0;
    for (int i = 0; i < NumSlots; i++) begin
      if (is_cfi(r, i) && r.slot[i].offset == r.pred_slot[j].offset) return 0;
      if (is_cfi(r, i) && r.slot[i].taken && r.slot[i].offset < r.pred_slot[j].offset) return 0;
    end
    return 1;
  endfunction

  function automatic bit btb_work(upd_record_t r);
    bit any_cfi = 0;
    bit all_known = 1;
    bit stale = 0;
    for (int j = 0; j < NumSlots; j++) stale |= slot_stale(r, j);
    for (int i = 0; i < NumSlots; i++) begin
      bit found = 0;
      if (!is_cfi(r, i)) continue;
      any_cfi = 1;
      for (int j = 0; j < NumSlots; j++)
      if (r.pred_slot[j].valid && r.pred_slot[j].offset == r.slot[i].offset &&
          r.pred_slot[j].kind == r.slot[i].kind && r.pred_slot[j].rvc == r.slot[i].rvc)
        found = 1;
      all_known &= found;
    end
    if (r.meta_valid && r.btb_hit && !r.mispredict && !stale && all_known &&
        (!r.has_value_load || r.hints.has_load))
      return 0;
    return any_cfi || r.has_value_load || stale;
  endfunction

  function automatic bit bim_work(upd_record_t r);
    for (int i = 0; i < NumSlots; i++) begin
      int j = known_slot(r, i);
      if (!r.slot[i].valid || r.slot[i].kind != CFI_COND) continue;
      if (j < 0) return 1;
      if (r.slot[i].taken && r.meta.tage.bim_ctr[j] != 2'd3) return 1;
      if (!r.slot[i].taken && r.meta.tage.bim_ctr[j] != 2'd0) return 1;
    end
    return 0;
  endfunction

  // TAGE steps per table: counters per slot, usefulness per slot, use-alt, allocation
  typedef struct {
    int ctr[NumSlots];
    int useful[NumSlots];
    int use_alt;
    bit alloc;
    logic [TageCtrWidth-1:0] alloc_ctr[NumSlots];
  } tage_plan_t;

  function automatic void tage_plan(upd_record_t r, output tage_plan_t plan[TageTables]);
    bit missed = 0;
    bit use_alt_done = 0;
    int allocated = 0;
    for (int t = 0; t < TageTables; t++) begin
      plan[t].use_alt = 0;
      plan[t].alloc   = 0;
      for (int s = 0; s < NumSlots; s++) begin
        plan[t].ctr[s] = 0;
        plan[t].useful[s] = 0;
        plan[t].alloc_ctr[s] = WeakNotTaken;
      end
    end
    for (int i = 0; i < NumSlots; i++) begin
      int j = known_slot(r, i);
      if (j < 0) continue;
      for (int t = 0; t < TageTables; t++)
      plan[t].alloc_ctr[j] = r.slot[i].taken ? WeakTaken : WeakNotTaken;
    end
    for (int i = 0; i < NumSlots; i++) begin
      int j = known_slot(r, i);
      int p;
      int a;
      bit taken;
      bit p_taken;
      bit predicted;
      if (j < 0) continue;
      p = r.meta.tage.provider[j];
      a = r.meta.tage.alt[j];
      taken = r.slot[i].taken;
      p_taken = r.meta.tage.provider_ctr[j][2];
      predicted = r.meta.tage.use_alt[j] ? r.meta.tage.alt_taken[j] :
          (p != 0) ? p_taken : r.meta.tage.bim_ctr[j][1];
      if (p != 0) begin
        int ctr = r.meta.tage.provider_ctr[j];
        int u = r.meta.tage.provider_useful[j];
        if (!(taken && ctr == 7) && !(!taken && ctr == 0)) plan[p-1].ctr[j] = taken ? 1 : -1;
        if (r.meta.tage.provider_new[j] && a != 0) plan[a-1].ctr[j] = taken ? 1 : -1;
        if (p_taken != r.meta.tage.alt_taken[j]) begin
          bit up = (p_taken == taken);
          if (!(up && u == 3) && !(!up && u == 0)) plan[p-1].useful[j] = up ? 1 : -1;
          if (r.meta.tage.provider_new[j] && !use_alt_done) begin
            plan[p-1].use_alt = (r.meta.tage.alt_taken[j] == taken) ? 1 : -1;
            use_alt_done = 1;
          end
        end
      end
      if (predicted != taken && !missed) begin
        missed = 1;
        for (int t = p; t < TageTables; t++) begin
          if (!r.meta.tage.hit[t] && allocated < 2) begin
            plan[t].alloc = 1;
            allocated++;
          end
        end
      end
    end
  endfunction

  function automatic bit tage_planned(tage_plan_t plan);
    if (plan.alloc || plan.use_alt != 0) return 1;
    for (int s = 0; s < NumSlots; s++) if (plan.ctr[s] != 0 || plan.useful[s] != 0) return 1;
    return 0;
  endfunction

  function automatic int itt_indirect(upd_record_t r);
    for (int i = 0; i < NumSlots; i++)
    if (is_cfi(r, i) && r.slot[i].taken && is_indirect(r.slot[i].kind)) return i;
    return -1;
  endfunction

  function automatic work_t decode(upd_record_t r);
    work_t w;
    tage_plan_t plan[TageTables];
    int p;
    w.btb = btb_work(r);
    w.bim = bim_work(r);
    tage_plan(r, plan);
    for (int t = 0; t < TageTables; t++) w.tage[t] = r.meta_valid && tage_planned(plan[t]);
    w.itt = '0;
    p = r.meta.itt.provider;
    if (r.meta_valid && itt_indirect(r) >= 0) begin
      for (int t = 0; t < IttTables; t++) begin
        bit settled = r.meta.itt.provider_conf == 3 && r.meta.itt.provider_useful && !r.mispredict;
        if (r.mispredict && p == t) w.itt[t] = 1;
        if (p == t + 1 && !settled) w.itt[t] = 1;
      end
    end
    return w;
  endfunction

  // BTB row update
  function automatic void ref_btb(upd_record_t r);
    btb_way_t ways[BtbWays];
    logic [BtbLineBits-1:0] line;
    int bank = btb_bank(r.start_pc);
    int row = btb_row(r.start_pc);
    int way = -1;
    logic [2:0] plru;
    btb_way_t entry;
    btb_slot_t list[$];
    int src[$];
    btb_slot_t kept[NumSlots];
    int kept_src[NumSlots];
    bit any = r.has_value_load;

    line = btb_ref[bank][row];
    for (int w = 0; w < BtbWays; w++) ways[w] = line[w*BtbWayBits+:BtbWayBits];
    plru = ways[0].pad;
    for (int w = 0; w < BtbWays; w++) begin
      if (way < 0 && ways[w].valid && ways[w].tag == btb_tag(r.start_pc)) way = w;
    end
    for (int i = 0; i < NumSlots; i++) any |= is_cfi(r, i);
    if (way < 0) begin
      if (!any) return;
      for (int w = 0; w < BtbWays; w++) if (way < 0 && !ways[w].valid) way = w;
      if (way < 0) way = !plru[0] ? (plru[1] ? 1 : 0) : (plru[2] ? 3 : 2);
      entry = ways[way];
      entry.valid = 1;
      entry.tag = btb_tag(r.start_pc);
      entry.slot = '0;
      entry.hints = '0;
    end else begin
      entry = ways[way];
    end

    // Remove stale slots
    for (int s = 0; s < NumSlots; s++)
    for (int j = 0; j < NumSlots; j++)
    if (slot_stale(r, j) && entry.slot[s].offset == r.pred_slot[j].offset) entry.slot[s].valid = 0;

    // Committed CFIs, then surviving slots
    for (int i = 0; i < NumSlots; i++) begin
      btb_slot_t c;
      va_t branch;
      if (!is_cfi(r, i)) continue;
      branch = {r.start_pc[VaWidth-1:WindowLsb], r.slot[i].offset, 1'b0};
      c.valid = 1;
      c.offset = r.slot[i].offset;
      c.kind = r.slot[i].kind;
      c.rvc = r.slot[i].rvc;
      c.far = 0;
      c.near = '0;
      if (r.slot[i].taken && r.slot[i].kind != CFI_RET) begin
        longint distance = longint'(r.target[i]) - longint'(branch);
        if (distance >= -4096 && distance < 4096) c.near = BtbNearWidth'(distance >>> 1);
        else c.far = 1;
      end else begin
        for (int s = 0; s < NumSlots; s++)
        if (entry.slot[s].valid && entry.slot[s].offset == c.offset) begin
          c.far  = entry.slot[s].far;
          c.near = entry.slot[s].near;
        end
      end
      list.push_back(c);
      src.push_back((r.slot[i].taken && r.slot[i].kind != CFI_RET && c.far) ? i : -1);
    end
    for (int s = 0; s < NumSlots; s++) begin
      bit refreshed = 0;
      for (int i = 0; i < NumSlots; i++)
      if (is_cfi(r, i) && r.slot[i].offset == entry.slot[s].offset) refreshed = 1;
      if (entry.slot[s].valid && !refreshed) begin
        list.push_back(entry.slot[s]);
        src.push_back(-1);
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      kept[s] = '0;
      kept_src[s] = -1;
      if (s < list.size()) begin
        kept[s] = list[s];
        kept_src[s] = src[s];
      end
    end
    if (kept[0].valid && kept[1].valid && kept[0].offset > kept[1].offset) begin
      btb_slot_t ts = kept[0];
      int tsrc = kept_src[0];
      kept[0] = kept[1];
      kept_src[0] = kept_src[1];
      kept[1] = ts;
      kept_src[1] = tsrc;
    end
    entry.hints.has_cond = 0;
    entry.hints.has_ind  = 0;
    entry.hints.has_far  = 0;
    for (int s = 0; s < NumSlots; s++) begin
      entry.slot[s] = kept[s];
      if (kept[s].valid) begin
        entry.hints.has_cond |= kept[s].kind == CFI_COND;
        entry.hints.has_ind |= is_indirect(kept[s].kind);
        entry.hints.has_far |= kept[s].far;
      end
      if (kept[s].valid && kept_src[s] >= 0) begin
        tgt_ref[s][tgt_row(r.start_pc)].valid = 1;
        tgt_ref[s][tgt_row(r.start_pc)].tag = tgt_tag(r.start_pc);
        tgt_ref[s][tgt_row(r.start_pc)].target = r.target[kept_src[s]][VaWidth-1:1];
      end
    end
    entry.hints.has_load |= r.has_value_load;

    ways[way] = entry;
    ways[0].pad[0] = (way < 2);
    if (way < 2) ways[0].pad[1] = (way == 0);
    else ways[0].pad[2] = (way == 2);
    for (int w = 0; w < BtbWays; w++) line[w*BtbWayBits+:BtbWayBits] = ways[w];
    btb_ref[bank][row] = line;
  endfunction

  function automatic void ref_bim(upd_record_t r);
    int bank = bim_bank(r.start_pc);
    int row = bim_row(r.start_pc);
    for (int i = 0; i < NumSlots; i++) begin
      int o = r.slot[i].offset;
      if (!r.slot[i].valid || r.slot[i].kind != CFI_COND) continue;
      bim_ref[bank][row][2*o+:2] = 2'(bump({2'b0, bim_ref[bank][row][2*o+:2]}, r.slot[i].taken, 3));
    end
  endfunction

  function automatic void ref_tage_row(int t, logic [TageIdxWidth-1:0] idx, tage_plan_t plan,
                                       upd_record_t r);
    tage_entry_t ways[TageWays];
    int bank = idx[0];
    int row = idx[TageIdxWidth-1:1];
    int w = r.meta.tage.hit_way[t];
    for (int v = 0; v < TageWays; v++)
    ways[v] = tage_ref[t][bank][row][v*TageEntryBits+:TageEntryBits];
    if (ways[w].valid && ways[w].tag == r.meta.tage.tag[t]) begin
      for (int s = 0; s < NumSlots; s++)
      if (plan.ctr[s] != 0) ways[w].ctr[s] = 3'(bump({1'b0, ways[w].ctr[s]}, plan.ctr[s] > 0, 7));
      for (int s = 0; s < NumSlots; s++)
      if (plan.useful[s] != 0)
        ways[w].useful = 2'(bump({2'b0, ways[w].useful}, plan.useful[s] > 0, 3));
    end
    if (plan.use_alt != 0) ways[0].pad[3:0] = bump(ways[0].pad[3:0], plan.use_alt > 0, 15);
    if (plan.alloc) begin
      int victim = -1;
      bit present = 0;
      for (int v = 0; v < TageWays; v++)
      present |= ways[v].valid && ways[v].tag == r.meta.tage.tag[t];
      for (int v = 0; v < TageWays; v++) if (victim < 0 && !ways[v].valid) victim = v;
      for (int v = 0; v < TageWays; v++) if (victim < 0 && ways[v].useful == 0) victim = v;
      if (present) begin
        install_expected[t]++;
      end else if (victim >= 0) begin
        ways[victim].valid = 1;
        ways[victim].tag   = r.meta.tage.tag[t];
        for (int s = 0; s < NumSlots; s++) ways[victim].ctr[s] = plan.alloc_ctr[s];
        ways[victim].useful = 0;
        install_expected[t]++;
      end else begin
        for (int v = 0; v < TageWays; v++) ways[v].useful--;
        ref_failures++;
      end
    end
    for (int v = 0; v < TageWays; v++)
    tage_ref[t][bank][row][v*TageEntryBits+:TageEntryBits] = ways[v];
  endfunction

  function automatic void ref_age_all();
    for (int t = 0; t < TageLanes; t++)
    for (int b = 0; b < TageBanks; b++)
    for (int row = 0; row < TageRows; row++) begin
      tage_entry_t ways[TageWays];
      for (int v = 0; v < TageWays; v++) begin
        ways[v] = tage_ref[t][b][row][v*TageEntryBits+:TageEntryBits];
        ways[v].useful = ways[v].useful >> 1;
        tage_ref[t][b][row][v*TageEntryBits+:TageEntryBits] = ways[v];
      end
    end
    ref_ageings++;
  endfunction

  function automatic void ref_itt(upd_record_t r, int t);
    int i = itt_indirect(r);
    int p = r.meta.itt.provider;
    int row = r.meta.itt.idx[t] % IttRowsOf[t];
    itt_entry_t e = itt_ref[t][row];
    logic [VaWidth-2:0] target = r.target[i][VaWidth-1:1];
    if (r.mispredict && p == t) begin
      if (!e.valid || !e.useful || e.tag == r.meta.itt.tag[t]) begin
        e.valid = 1;
        e.tag = r.meta.itt.tag[t];
        e.target = target;
        e.conf = 0;
        e.useful = 0;
        e.pad = 0;
      end else begin
        e.useful = 0;
      end
    end else if (e.valid && e.tag == r.meta.itt.tag[t]) begin
      if (e.target == target) begin
        if (e.conf != 3) e.conf++;
        e.useful = 1;
      end else if (e.conf == 0) begin
        e.target = target;
      end else begin
        e.conf--;
      end
    end
    itt_ref[t][row] = e;
  endfunction

  // Apply one accepted record in queue order
  function automatic void ref_apply(upd_record_t r, work_t w);
    tage_plan_t plan[TageTables];
    int failures_before;
    if (w.btb) ref_btb(r);
    if (w.bim) ref_bim(r);
    tage_plan(r, plan);
    failures_before = ref_failures;
    for (int t = 0; t < TageTables; t++)
    if (w.tage[t]) ref_tage_row(t, r.meta.tage.idx[t], plan[t], r);
    if (failures_before < AgeThreshold && ref_failures >= AgeThreshold) begin
      if (!allow_ageing) fail("usefulness ageing triggered outside the ageing phase");
      ref_age_all();
      ref_failures = 0;
    end
    for (int t = 0; t < IttTables; t++) if (w.itt[t]) ref_itt(r, t);
  endfunction

  //--------------------------------------------------------------------------
  // Monitors
  //--------------------------------------------------------------------------

  bit allow_ageing;
  bit cfg_btb_on;
  bit cfg_tage_on;
  bit cfg_itt_on;

  always @(posedge clk) begin
    if (rst_n && record_valid) begin
      work_t w;
      bit btb_on;
      bit bim_on;
      bit tage_on;
      bit itt_on;
      bit has_work;
      bit discard;
      w = decode(record);
      btb_on = cfg.en_btb && !sweep_busy.btb;
      bim_on = !sweep_busy.bim;
      tage_on = cfg.en_tage && !sweep_busy.tage;
      itt_on = cfg.en_ittage && !sweep_busy.ittage;
      discard = (w.btb && !btb_on) || (w.bim && !bim_on) || (|w.tage && !tage_on) || (|w.itt && !itt_on);

      // Tables without a lane discard their work
      discard |= (w.tage & ~TageBuilt) != '0;
      w.tage &= TageBuilt;
      w.btb &= btb_on;
      w.bim &= bim_on;
      if (!tage_on) w.tage = '0;
      if (!itt_on) w.itt = '0;
      has_work = w.btb || w.bim || (|w.tage) || (|w.itt);
      records_sent++;
      if (perf_drop && !has_work) fail("record without work counted as dropped");
      if (perf_discard != (discard && !perf_drop)) begin
        fail($sformatf("discard pulse %0b, expected %0b", perf_discard, discard && !perf_drop));
      end
      if (discard && !perf_drop) expected_discards++;
      if (perf_discard) records_discarded++;
      if (perf_drop) begin
        records_dropped++;
        drop_index.push_back(records_sent);
      end else if (has_work) ref_apply(record, w);
    end
    if (rst_n) begin
      if (install.valid != (|install.set_mask)) begin
        fail($sformatf("install valid %0b with tables %b", install.valid, install.set_mask));
      end
      for (int t = 0; t < TageTables; t++)
      if (install.valid && install.set_mask[t]) install_seen[t]++;
    end
  end

  //--------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------

  va_t window_pool[$];
  logic [TageIdxWidth-1:0] tage_idx_pool[TageTables][$];
  logic [TageTagWidth-1:0] tage_tag_pool[$];

  function automatic va_t random_pc(va_t window);
    return {window[VaWidth-1:WindowLsb], 4'($urandom_range(15)), 1'b0};
  endfunction

  function automatic cfi_kind_e random_kind();
    int unsigned n = $urandom_range(99);
    if (n < 55) return CFI_COND;
    if (n < 65) return CFI_JUMP;
    if (n < 75) return CFI_CALL;
    if (n < 85) return CFI_RET;
    if (n < 93) return CFI_IND;
    return CFI_ICALL;
  endfunction

  // A block outcome with prediction-time metadata drawn at random
  function automatic upd_record_t random_record(va_t window, bit hot);
    upd_record_t r;
    int n;
    offset_t first;
    r = '0;
    r.ftq_idx = ftq_idx_t'($urandom_range(FtqDepth - 1));
    r.start_pc = {window[VaWidth-1:WindowLsb], 4'($urandom_range(hot ? 0 : 7)), 1'b0};
    n = $urandom_range(2);
    first = offset_t'($urandom_range(8, 11));
    for (int i = 0; i < n; i++) begin
      r.slot[i].valid = 1;
      r.slot[i].offset = (i == 0) ? first : offset_t'($urandom_range(first + 1, 15));
      r.slot[i].kind = random_kind();
      r.slot[i].rvc = $urandom_range(1);
      r.slot[i].taken = (r.slot[i].kind == CFI_COND) ? $urandom_range(1) : 1;
      if (i == 0 && r.slot[0].taken) break;
    end
    for (int i = 0; i < NumSlots; i++) begin
      va_t branch = {window[VaWidth-1:WindowLsb], r.slot[i].offset, 1'b0};
      if (r.slot[i].valid && r.slot[i].taken && r.slot[i].kind != CFI_RET) begin
        if (!hot && $urandom_range(3) == 0) begin
          r.target[i] = {16'($urandom()), $urandom()} & ~48'h1;
        end else begin
          longint distance = (longint'($urandom_range(4095)) - 2048) * 2;
          r.target[i] = branch + va_t'(distance);
        end
      end
    end
    // Predicted slots agree most of the time
    for (int j = 0; j < NumSlots; j++) begin
      if ($urandom_range(3) != 0) begin
        r.pred_slot[j].valid = r.slot[j].valid;
        r.pred_slot[j].offset = r.slot[j].offset;
        r.pred_slot[j].kind = r.slot[j].kind;
        r.pred_slot[j].rvc = r.slot[j].rvc;
        r.pred_slot[j].taken = r.slot[j].taken;
      end else begin
        r.pred_slot[j].valid  = $urandom_range(1);
        r.pred_slot[j].offset = offset_t'($urandom_range(15));
        r.pred_slot[j].kind   = random_kind();
      end
    end
    r.mispredict = hot ? ($urandom_range(9) == 0) : $urandom_range(1);
    r.btb_hit = hot ? 1'b1 : $urandom_range(1);
    r.hints = 4'($urandom());
    r.has_value_load = $urandom_range(3) == 0;
    r.meta_valid = $urandom_range(15) != 0;
    r.meta.btb.hit = r.btb_hit;
    r.meta.btb.way = 2'($urandom());
    // TAGE metadata
    for (int t = 0; t < TageTables; t++) begin
      r.meta.tage.idx[t] = hot ? tage_idx_pool[t][0] :
          tage_idx_pool[t][$urandom_range(tage_idx_pool[t].size()-1)];
      r.meta.tage.tag[t] = hot ? tage_tag_pool[0] :
          tage_tag_pool[$urandom_range(tage_tag_pool.size()-1)];
      r.meta.tage.hit_way[t] = $urandom_range(1);
      r.meta.tage.hit[t] = $urandom_range(3) == 0;
    end
    for (int s = 0; s < NumSlots; s++) begin
      int p = $urandom_range(TageTables);
      r.meta.tage.provider[s] = TageTableIdWidth'(p);
      r.meta.tage.alt[s] = TageTableIdWidth'((p > 1) ? $urandom_range(p - 1) : 0);
      if (p > 0) r.meta.tage.hit[p-1] = 1;
      r.meta.tage.provider_ctr[s] = 3'($urandom());
      r.meta.tage.provider_useful[s] = 2'($urandom());
      r.meta.tage.provider_new[s] = $urandom_range(1);
      r.meta.tage.use_alt[s] = $urandom_range(1);
      r.meta.tage.alt_taken[s] = $urandom_range(1);
      r.meta.tage.bim_ctr[s] = 2'($urandom());
    end
    // ITTAGE metadata
    r.meta.itt.provider = 2'($urandom_range(3));
    r.meta.itt.alt = '0;
    r.meta.itt.hit = 3'($urandom());
    r.meta.itt.provider_conf = 2'($urandom());
    r.meta.itt.provider_useful = $urandom_range(1);
    for (int t = 0; t < IttTables; t++) begin
      r.meta.itt.idx[t] = hot ? 8'(t) : 8'($urandom_range(IttRowsOf[t] - 1) % 16);
      r.meta.itt.tag[t] = IttTagWidth'($urandom_range(3));
    end
    return r;
  endfunction

  task automatic send(upd_record_t r);
    @(negedge clk);
    record_valid = 1'b1;
    record = r;
    @(negedge clk);
    record_valid = 1'b0;
    record = '0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic set_busy(int unsigned btb_pct, int unsigned tgt_pct, int unsigned bim_pct,
                          int unsigned tage_pct, int unsigned itt_pct);
    btb_busy_pct  = btb_pct;
    tgt_busy_pct  = tgt_pct;
    bim_busy_pct  = bim_pct;
    tage_busy_pct = tage_pct;
    itt_busy_pct  = itt_pct;
  endtask

  // Send a stream of records back to back with a given gap
  task automatic stream(int unsigned count, int unsigned gap, bit hot);
    for (int unsigned n = 0; n < count; n++) begin
      va_t window = hot ? window_pool[0] : window_pool[$urandom_range(window_pool.size()-1)];
      @(negedge clk);
      record_valid = 1'b1;
      record = random_record(window, hot);
      if (gap > 0) begin
        @(negedge clk);
        record_valid = 1'b0;
        repeat (gap - 1) @(negedge clk);
      end
    end
    @(negedge clk);
    record_valid = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Final comparison of lookup-visible contents
  //--------------------------------------------------------------------------

  // Check that busy_o has fallen once the engine has drained
  task automatic expect_quiet(string phase);
    if (busy) fail($sformatf("%s: busy_o still set after the drain", phase));
  endtask

  task automatic compare_tables(string phase);
    logic [BtbLineBits-1:0] btb_view[BtbBanks][BtbRows];
    logic [BimLineBits-1:0] bim_view[BimBanks][BimRows];
    logic [TageLineBits-1:0] tage_view[TageTables][TageBanks][TageRows];
    itt_entry_t itt_view[IttTables][256];
    int unsigned mismatches = 0;
    btb_view  = btb_mem;
    bim_view  = bim_mem;
    tage_view = tage_mem;
    itt_view  = itt_mem;
    // Buffered rows hide the macro rows
    for (int e = 0; e < UpdWbbEntries; e++) begin
      if (fwd.btb[e].valid) btb_view[fwd.btb[e].set[1:0]][fwd.btb[e].set[9:2]] = fwd.btb[e].line;
      if (fwd.bim[e].valid) bim_view[fwd.bim[e].key[1:0]][fwd.bim[e].key[9:2]] = fwd.bim[e].line;
      for (int t = 0; t < TageTables; t++)
      if (fwd.tage[t][e].valid)
        tage_view[t][fwd.tage[t][e].idx[0]][fwd.tage[t][e].idx[8:1]] = fwd.tage[t][e].line;
      for (int t = 0; t < IttTables; t++)
      if (fwd.itt[t][e].valid) itt_view[t][fwd.itt[t][e].idx] = fwd.itt[t][e].entry;
    end
    for (int b = 0; b < BtbBanks; b++)
      for (int row = 0; row < BtbRows; row++)
        if (btb_view[b][row] !== btb_ref[b][row]) begin
          mismatches++;
          if (mismatches <= 5) fail($sformatf("%s: BTB bank %0d row %0d differs", phase, b, row));
        end
    for (int b = 0; b < TgtBanks; b++)
      for (int row = 0; row < TgtRows; row++)
        if (tgt_mem[b][row] !== tgt_ref[b][row]) begin
          mismatches++;
          if (mismatches <= 5)
            fail($sformatf("%s: target bank %0d row %0d differs", phase, b, row));
        end
    for (int b = 0; b < BimBanks; b++)
      for (int row = 0; row < BimRows; row++)
        if (bim_view[b][row] !== bim_ref[b][row]) begin
          mismatches++;
          if (mismatches <= 5)
            fail($sformatf(
                 "%s: bimodal bank %0d row %0d is %h, expected %h",
                 phase,
                 b,
                 row,
                 bim_view[b][row],
                 bim_ref[b][row]
                 ));
        end
    for (int t = 0; t < TageTables; t++)
      for (int b = 0; b < TageBanks; b++)
        for (int row = 0; row < TageRows; row++)
          if (tage_view[t][b][row] !== tage_ref[t][b][row]) begin
            mismatches++;
            if (mismatches <= 5)
              fail($sformatf(
                   "%s: TAGE %0d bank %0d row %0d is %h, expected %h",
                   phase,
                   t,
                   b,
                   row,
                   tage_view[t][b][row],
                   tage_ref[t][b][row]
                   ));
          end
    for (int t = 0; t < IttTables; t++)
      for (int row = 0; row < IttRowsOf[t]; row++)
        if (itt_view[t][row] !== itt_ref[t][row]) begin
          mismatches++;
          if (mismatches <= 5) fail($sformatf("%s: ITTAGE %0d row %0d differs", phase, t, row));
        end
    $display("%s: %0d rows differ, %0d records sent, %0d dropped, %0d discarded", phase,
             mismatches, records_sent, records_dropped, records_discarded);
  endtask

  task automatic compare_installs(string phase);
    string counts = "";
    for (int t = 0; t < TageTables; t++) begin
      if (install_seen[t] != install_expected[t]) begin
        fail($sformatf(
             "%s: table %0d installed %0d times, expected %0d",
             phase,
             t,
             install_seen[t],
             install_expected[t]
             ));
      end
      counts = {counts, $sformatf(" %0d", install_seen[t])};
    end
    $display("%s: installs per table:%s", phase, counts);
  endtask

  //--------------------------------------------------------------------------
  // Directed phases
  //--------------------------------------------------------------------------

  // Random table contents, shared by the memories and the reference
  task automatic load_tables();
    for (int b = 0; b < BtbBanks; b++)
      for (int row = 0; row < BtbRows; row++) begin
        logic [BtbLineBits-1:0] line;
        for (int k = 0; k < BtbLineBits / 32; k++) line[k*32+:32] = $urandom();
        btb_mem[b][row] = line;
      end
    for (int b = 0; b < TgtBanks; b++)
      for (int row = 0; row < TgtRows; row++) tgt_mem[b][row] = {$urandom(), $urandom()};
    for (int b = 0; b < BimBanks; b++)
      for (int row = 0; row < BimRows; row++) bim_mem[b][row] = $urandom();
    load_tage();
    for (int t = 0; t < IttTables; t++)
      for (int row = 0; row < 256; row++) begin
        itt_mem[t][row] = {$urandom(), $urandom()};
        itt_mem[t][row].tag = IttTagWidth'($urandom_range(3));
      end
    btb_ref  = btb_mem;
    tgt_ref  = tgt_mem;
    bim_ref  = bim_mem;
    tage_ref = tage_mem;
    itt_ref  = itt_mem;
  endtask

  // Random TAGE rows with few useful entries
  task automatic load_tage();
    for (int t = 0; t < TageTables; t++)
      for (int b = 0; b < TageBanks; b++)
        for (int row = 0; row < TageRows; row++) begin
          tage_entry_t ways[TageWays];
          for (int v = 0; v < TageWays; v++) begin
            ways[v] = $urandom();
            ways[v].tag = TageTagWidth'($urandom_range(3));
            ways[v].useful = ($urandom_range(7) == 0) ? 2'd1 : 2'd0;
            tage_mem[t][b][row][v*TageEntryBits+:TageEntryBits] = ways[v];
          end
        end
  endtask

  // With every bank taken by lookups and the buffers emptied by a sweep, no
  // operation can finish, so exactly 16 records fit before the first drop
  function automatic va_t capacity_pc(int unsigned n);
    return {16'h5a00 + 16'(n), 32'h0100_0000 + (32'(n) << 12)};
  endfunction

  task automatic capacity_phase();
    int unsigned first;
    va_t quiet_window;
    $display("capacity: sweep every table, then 24 records with every bank busy");
    sweep_busy = '1;
    idle(4);
    load_tables();
    ref_failures = 0;
    sweep_busy   = '0;

    // Aim the lookups at rows that no record of the phase uses, so that no
    // fill can come from a lookup read
    for (int unsigned c = 0; c < 4096; c++) begin
      bit clash = 0;
      quiet_window = {16'h7100, 32'(c) << WindowLsb};
      for (int unsigned n = 0; n < QueueDepth + 8; n++) begin
        if (btb_row(quiet_window) == btb_row(capacity_pc(n))) clash = 1;
        if (bim_row(quiet_window) == bim_row(capacity_pc(n))) clash = 1;
      end
      if (!clash) break;
    end
    aim_lookups(quiet_window);
    set_busy(100, 100, 100, 100, 100);
    idle(2);
    drop_index.delete();
    first = records_sent;
    for (int unsigned n = 0; n < QueueDepth + 8; n++) begin
      upd_record_t r = '0;
      r.start_pc = capacity_pc(n);
      r.slot[0]  = '{valid: 1, offset: 4'd9, kind: CFI_COND, rvc: 0, taken: 0};
      send(r);
    end
    idle(2);
    if (drop_index.size() != 8)
      fail($sformatf("capacity: %0d records dropped, expected 8", drop_index.size()));
    else if (drop_index[0] != first + QueueDepth + 1)
      fail($sformatf(
           "capacity: first drop at record %0d, expected %0d", drop_index[0] - first, QueueDepth + 1
           ));
    hot_rows = 0;
    set_busy(0, 0, 0, 0, 0);
    idle(DrainCycles);
  endtask

  // Point every lookup at one fixed row per bank, the window's own row where the bank holds it
  task automatic aim_lookups(va_t window);
    for (int b = 0; b < BtbBanks; b++) btb_hot_row[b] = btb_row(window);
    for (int b = 0; b < BimBanks; b++) bim_hot_row[b] = bim_row(window);
    for (int t = 0; t < TageTables; t++)
      for (int b = 0; b < TageBanks; b++) tage_hot_row[t][b] = tage_row(tage_idx_pool[t][0]);
    for (int t = 0; t < IttTables; t++) itt_hot_row[t] = 8'(t);
    hot_rows = 1;
  endtask

  // Lookups read the rows of the hot window in every cycle, and the buffers
  // start empty, so a lane can fill its row only from a lookup's own read
  task automatic hot_row_phase();
    int unsigned drops_before;
    $display(
        "phase hotrow: sweep every table, then 1000 records of one window, lookups on its rows every cycle");
    sweep_busy = '1;
    idle(4);
    load_tables();
    ref_failures = 0;
    sweep_busy   = '0;
    aim_lookups(window_pool[0]);
    set_busy(100, 20, 100, 100, 100);
    idle(2);
    drops_before = records_dropped;
    stream(1000, 0, 1);
    idle(200);
    if (records_dropped != drops_before && QueueDepth >= UpdQueueDepth && BufferRows >= UpdWbbEntries)
      fail($sformatf("hotrow: %0d records dropped", records_dropped - drops_before));
    compare_tables("hotrow");
    hot_rows = 0;
    set_busy(0, 0, 0, 0, 0);
    idle(DrainCycles);
  endtask

  // Make every entry of one table valid and useful, so that every allocation in it fails
  task automatic fill_useful(int unsigned table_id);
    for (int b = 0; b < TageBanks; b++)
      for (int row = 0; row < TageRows; row++) begin
        tage_entry_t ways[TageWays];
        for (int v = 0; v < TageWays; v++) begin
          ways[v] = tage_mem[table_id][b][row][v*TageEntryBits+:TageEntryBits];
          ways[v].valid = 1;
          ways[v].useful = 2'd3;
          ways[v].tag = TageTagWidth'(12'hf00 + v);
          tage_mem[table_id][b][row][v*TageEntryBits+:TageEntryBits] = ways[v];
        end
      end
  endtask

  // Allocation records aimed at one table, whose rows are all useful
  task automatic ageing_phase(int unsigned table_id);
    // A TAGE sweep empties the buffers and clears the failure count, and the
    // tables are then reloaded with fresh contents
    $display("ageing: sweep the TAGE tables and fill table %0d with useful entries", table_id);
    sweep_busy.tage = 1;
    idle(4);
    load_tage();
    fill_useful(table_id);
    tage_ref = tage_mem;
    ref_failures = 0;
    sweep_busy.tage = 0;
    idle(2);
    allow_ageing = 1;
    fail_allocations(table_id);
    idle(AgeDrainCycles);
    allow_ageing = 0;
    if (ref_ageings == 0) fail("ageing phase did not reach the failure threshold in the reference");
  endtask

  // Send the failing allocations that start a usefulness ageing pass
  task automatic fail_allocations(int unsigned table_id);
    int unsigned needed = AgeThreshold;
    $display("ageing: %0d failing allocations in TAGE table %0d", needed, table_id);
    for (int unsigned n = 0; n < needed; n++) begin
      upd_record_t r = '0;
      r.start_pc = {window_pool[n%window_pool.size()][VaWidth-1:WindowLsb], 5'd0};
      r.slot[0] = '{valid: 1, offset: 4'd9, kind: CFI_COND, rvc: 0, taken: 1};
      r.pred_slot[0] = r.slot[0];
      r.btb_hit = 1;
      r.meta_valid = 1;
      r.meta.tage.bim_ctr[0] = 2'd0;
      r.meta.tage.hit = ~(TageTables'(1) << table_id);
      r.meta.tage.idx[table_id] = TageIdxWidth'(TageSets - needed + n);
      r.meta.tage.tag[table_id] = 12'h0aa;
      send(r);
      idle(6);
    end
  endtask

  // An ageing pass that ends with a row of TAGE table 0 marked for eviction.
  // Only the set BufferRows below the last is useful, so its row is the one
  // dirty row when the last set misses and is marked as the victim. Lookups
  // then hold its bank, a record for the marked set applies to the marked row
  // and moves it to the front, and the last set takes a clean row instead,
  // filled from the lookups' own reads. The pass ends with the mark set, and
  // the row must still reach its bank once the lookups stop.
  task automatic age_mark_phase();
    logic [TageIdxWidth-1:0] marked_set;
    int unsigned bank;
    int unsigned row;
    int unsigned waited;
    int unsigned ageings_before;
    tage_entry_t ways[TageWays];
    upd_record_t r;

    marked_set = TageIdxWidth'(TageSets - 1 - BufferRows);
    bank = int'(marked_set[0]);
    row = int'(marked_set[TageIdxWidth-1:1]);
    $display("agemark: sweep the TAGE tables, set %0d the only useful set of table 0", marked_set);
    sweep_busy.tage = 1;
    idle(4);
    load_tage();
    fill_useful(AgeingTable);
    for (int b = 0; b < TageBanks; b++)
      for (int k = 0; k < TageRows; k++)
        for (int v = 0; v < TageWays; v++) begin
          tage_entry_t entry = tage_mem[0][b][k][v*TageEntryBits+:TageEntryBits];
          entry.useful = (b == bank && k == row) ? 2'd3 : 2'd0;
          entry.valid = entry.valid || (b == bank && k == row);
          tage_mem[0][b][k][v*TageEntryBits+:TageEntryBits] = entry;
        end
    tage_ref = tage_mem;
    ref_failures = 0;
    sweep_busy.tage = 0;
    idle(2);

    // Start the pass with the hold armed on the marked row's bank
    mark_bank = bank;
    mark_look_row = TageRowWidth'((TageSets - 1) >> 1);
    mark_armed = 1;
    allow_ageing = 1;
    ageings_before = ref_ageings;
    fail_allocations(AgeingTable);
    if (ref_ageings == ageings_before)
      fail("agemark: the failing allocations did not start ageing");

    // Wait for the mark of the last set
    waited = 0;
    while (!mark_hold && waited < AgeDrainCycles) begin
      @(negedge clk);
      waited++;
    end
    if (!mark_hold) fail("agemark: no row of table 0 was marked during the pass");
    $display("agemark: row marked at age set %0d, record for set %0d", u_dut.age_set_q[0],
             marked_set);

    // Step the counter of way 0 in the marked row
    for (int v = 0; v < TageWays; v++)
      ways[v] = tage_ref[0][bank][row][v*TageEntryBits+:TageEntryBits];
    r = '0;
    r.start_pc = {window_pool[0][VaWidth-1:WindowLsb], 5'd0};
    r.slot[0] = '{valid: 1, offset: 4'd9, kind: CFI_COND, rvc: 0, taken: 1};
    r.pred_slot[0] = r.slot[0];
    r.btb_hit = 1;
    r.meta_valid = 1;
    r.meta.btb.hit = 1;
    r.meta.tage.bim_ctr[0] = 2'd3;
    r.meta.tage.provider[0] = TageTableIdWidth'(1);
    r.meta.tage.provider_ctr[0] = WeakTaken;
    r.meta.tage.alt_taken[0] = 1'b1;
    r.meta.tage.hit = TageTables'(1);
    r.meta.tage.idx[0] = marked_set;
    r.meta.tage.tag[0] = ways[0].tag;
    send(r);

    // Wait for every pass to end, then check that the mark outlived them
    waited = 0;
    while (u_dut.age_active_q != '0 && waited < AgeDrainCycles) begin
      @(negedge clk);
      waited++;
    end
    if (u_dut.age_active_q != '0) fail("agemark: ageing did not end");
    if (!mark_seen) fail("agemark: the pass ended without a marked row in table 0");
    $display("agemark: every pass ended, row of set %0d still marked: %0b, busy_o %0b", marked_set,
             mark_seen, busy);

    // Release the bank and check that the write-back reached the macro
    idle(20);
    mark_armed = 0;
    idle(DrainCycles);
    allow_ageing = 0;
    $display("agemark: row of set %0d written back %0b, macro row as expected %0b", marked_set,
             !mark_seen, tage_mem[0][bank][row] === tage_ref[0][bank][row]);
    if (mark_seen) fail("agemark: the marked row was never written back");
    if (tage_mem[0][bank][row] !== tage_ref[0][bank][row]) begin
      fail($sformatf(
           "agemark: TAGE 0 bank %0d row %0d in the macro is %h, expected %h",
           bank,
           row,
           tage_mem[0][bank][row],
           tage_ref[0][bank][row]
           ));
    end
  endtask

  //--------------------------------------------------------------------------
  // Main sequence
  //--------------------------------------------------------------------------

  int unsigned watchdog;

  always @(posedge clk) begin
    watchdog++;
    if (watchdog > WatchdogCycles) begin
      $fatal(1, "tb_sbp_upd: FAIL, cycle watchdog expired");
    end
  end

  initial begin
    int unsigned seed;
    int unsigned drops_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sbp_upd: seed %0d", seed);

    rst_n = 1'b0;
    errors = 0;
    install_expected = '{default: 0};
    install_seen = '{default: 0};
    gated_cycles = 0;
    allow_ageing = 0;
    hot_rows = 0;
    mark_armed = 0;
    mark_bank = 0;
    mark_look_row = '0;
    record_valid = 1'b0;
    record = '0;
    sweep_busy = '0;
    cfg = '0;
    cfg.en_btb = 1;
    cfg.en_tage = 1;
    cfg.en_ittage = 1;
    set_busy(0, 0, 0, 0, 0);

    load_tables();

    for (int n = 0; n < 24; n++) window_pool.push_back({16'($urandom()), 32'($urandom())});
    for (int n = 0; n < 4; n++) tage_tag_pool.push_back(TageTagWidth'(n));
    for (int t = 0; t < TageTables; t++)
    for (int n = 0; n < 24; n++) tage_idx_pool[t].push_back(TageIdxWidth'($urandom()));

    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    idle(2);

    // Sparse records with free banks must never drop
    $display("phase sparse: 300 records, one every 12 cycles, banks free");
    stream(300, 12, 0);
    idle(DrainCycles);
    if (records_dropped != 0) fail("records dropped while the banks were free");
    expect_quiet("sparse");
    compare_tables("sparse");

    // Random lookups and a record every other cycle
    $display("phase mixed: 1500 records, one every 2 cycles, banks 50%% busy");
    set_busy(50, 30, 50, 50, 50);
    stream(1500, 2, 0);

    set_busy(0, 0, 0, 0, 0);
    idle(DrainCycles);

    // Send a far jump while the target banks are taken, so that its write
    // outlives the record
    begin
      upd_record_t r = '0;
      r.start_pc  = {window_pool[1][VaWidth-1:WindowLsb], 5'd0};
      r.slot[0]   = '{valid: 1, offset: 4'd9, kind: CFI_JUMP, rvc: 0, taken: 1};
      r.target[0] = {16'h3a5c, 32'h0040_0000};
      set_busy(0, 100, 0, 0, 0);
      send(r);
      idle(100);
      set_busy(0, 0, 0, 0, 0);
    end
    idle(DrainCycles);
    expect_quiet("mixed");
    compare_tables("mixed");

    // Flood with misses while lookups take most bank cycles
    $display("phase flood: 600 records back to back, banks 90%% busy");
    drops_before = records_dropped;
    set_busy(90, 90, 90, 90, 90);
    stream(600, 0, 0);
    set_busy(0, 0, 0, 0, 0);
    idle(DrainCycles);
    if (records_dropped == drops_before) fail("a full queue never dropped a record");
    $display("flood: %0d records dropped", records_dropped - drops_before);
    expect_quiet("flood");
    compare_tables("flood");

    // One hot window with lookups on its banks almost every cycle
    $display("phase hot: 300 records to warm up, then 2000 records of one window, banks 95%% busy");
    stream(300, 2, 1);
    idle(200);
    drops_before = records_dropped;
    set_busy(95, 20, 95, 95, 95);
    stream(2000, 0, 1);
    set_busy(0, 0, 0, 0, 0);
    if (records_dropped != drops_before && QueueDepth >= UpdQueueDepth && BufferRows >= UpdWbbEntries)
      fail($sformatf("hot window dropped %0d records", records_dropped - drops_before));
    idle(DrainCycles);
    expect_quiet("hot");
    compare_tables("hot");

    hot_row_phase();
    expect_quiet("hotrow drained");
    compare_tables("hotrow drained");

    // Disabled and sweeping tables discard their part of each record
    $display("phase discard: TAGE disabled, bimodal sweeping");
    cfg.en_tage = 0;
    sweep_busy.bim = 1;
    for (int b = 0; b < BimBanks; b++)
    for (int row = 0; row < BimRows; row++) bim_mem[b][row] = {(BimLineBits / 2) {2'b01}};
    bim_ref = bim_mem;
    stream(200, 4, 0);
    cfg.en_tage = 1;
    sweep_busy.bim = 0;
    idle(DrainCycles);
    if (records_discarded == 0) fail("no record was discarded");
    expect_quiet("discard");
    compare_tables("discard");

    capacity_phase();
    expect_quiet("capacity");
    compare_tables("capacity");

    // Failed allocations start the usefulness sweep
    ageing_phase(AgeingTable);
    expect_quiet("ageing");
    compare_tables("ageing");

    // An ageing pass that ends before its mark is written back
    age_mark_phase();
    expect_quiet("agemark");
    compare_tables("agemark");

    $display("phase final: 1000 mixed records");
    set_busy(30, 30, 30, 30, 30);
    stream(1000, 1, 0);
    set_busy(0, 0, 0, 0, 0);
    idle(DrainCycles);
    expect_quiet("final");
    compare_tables("final");
    compare_installs("final");

    // Reset in mid-traffic. The tables are swept after a reset, and the
    // testbench stands in for the sweep by loading fresh contents in reset.
    $display("phase reset: reset after 300 of 600 records, records continue through reset");
    set_busy(50, 30, 50, 50, 50);
    fork
      stream(600, 0, 0);
      begin
        idle(300);
        rst_n = 1'b0;
        idle(2);
        load_tables();
        install_expected = '{default: 0};
        install_seen = '{default: 0};
        ref_failures = 0;
        idle(1);
        rst_n = 1'b1;
        $display("reset: released, records continue in the next cycle");
      end
    join
    set_busy(0, 0, 0, 0, 0);
    idle(DrainCycles);
    expect_quiet("reset");
    compare_tables("reset");
    compare_installs("reset");

    $display("summary: %0d records, %0d dropped, %0d discarded, %0d ageing sweeps", records_sent,
             records_dropped, records_discarded, ref_ageings);
    $display("summary: engine clock stopped in %0d cycles", gated_cycles);
    $display("summary: %0d granted reads counted, longest drain %0d cycles (bound %0d)",
             reads_total, longest_drain, DrainBound);
    if (reads_total == 0) fail("no granted read was counted");
    if (gated_cycles == 0) fail("the engine clock never stopped, so busy_o was not exercised");
    if (errors == 0) $display("PASS: tb_sbp_upd");
    else $display("FAIL: tb_sbp_upd (%0d errors)", errors);
    if (errors != 0) $fatal(1, "tb_sbp_upd failed");
    $finish;
  end

endmodule
