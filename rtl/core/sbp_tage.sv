// TAGE direction predictor

`include "sbp_assert.svh"

module sbp_tage
  import sbp_pkg::*;
  import sbp_hash_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  cfg_t                                           cfg_i,
    input  lookup_req_t                                    lookup_i,
    input  tage_folds_t                                    folds_i,
    input  pipe_ctrl_t                                     ctrl_i,
    input  upd_fwd_t                                       fwd_i,
    input  btb_rsp_t                                       btb_rsp_i,
    output tage_rsp_t                                      rsp_o,
    output tage_meta_t                                     meta_o,
    input  bim_bank_req_t  [  BimBanks-1:0]                bim_bank_req_i,
    output logic           [  BimBanks-1:0]                bim_bank_gnt_o,
    output bim_bank_rsp_t  [  BimBanks-1:0]                bim_bank_rdata_o,
    input  tage_bank_req_t [TageTables-1:0][TageBanks-1:0] tage_bank_req_i,
    output logic           [TageTables-1:0][TageBanks-1:0] tage_bank_gnt_o,
    output tage_bank_rsp_t [TageTables-1:0][TageBanks-1:0] tage_bank_rdata_o,
    input  logic                                           sweep_req_i,
    output logic                                           bim_sweep_busy_o,
    output logic                                           tage_sweep_busy_o,
    output logic           [           1:0]                perf_sram_rd_bim_o,
    output logic           [           3:0]                perf_sram_rd_tage_o
);

  localparam int unsigned SweepRows = 256;
  localparam int unsigned SweepRowWidth = 8;
  localparam int unsigned UseAltWidth = 4;
  localparam int unsigned BimCtrWidth = 2;

  typedef logic [BimCtrWidth-1:0] bim_ctr_t;
  typedef logic [TageCtrWidth-1:0] tage_ctr_t;
  typedef logic [TageTableIdWidth-1:0] table_id_t;

  localparam bim_ctr_t BimWeakNotTaken = 2'b01;
  localparam logic [BimLineBits-1:0] BimSweepLine = {(BimLineBits / BimCtrWidth) {BimWeakNotTaken}};

  // Only the kill bits, the TAGE enable and the BTB slot offsets are used here
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, lookup_i.ftq_idx, cfg_i, btb_rsp_i, fwd_i.btb, fwd_i.itt};

  //--------------------------------------------------------------------------
  // Sweep
  //--------------------------------------------------------------------------

  logic                     sweep_busy_q;
  logic [SweepRowWidth-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_busy_q <= 1'b1;
      sweep_row_q  <= '0;
    end else if (sweep_req_i) begin
      sweep_busy_q <= 1'b1;
      sweep_row_q  <= '0;
    end else if (sweep_busy_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == SweepRowWidth'(SweepRows - 1)) begin
        sweep_busy_q <= 1'b0;
      end
    end
  end

  // Both table groups share one sweep
  assign bim_sweep_busy_o  = sweep_busy_q;
  assign tage_sweep_busy_o = sweep_busy_q;

  //--------------------------------------------------------------------------
  // S1 bimodal lookup and bank ports
  //--------------------------------------------------------------------------

  logic                                      bim_ce;
  bim_bank_t                                 bim_lookup_bank;
  bim_row_t                                  bim_lookup_row;
  logic      [BimBanks-1:0]                  bim_lookup_rd;
  logic      [BimBanks-1:0][BimLineBits-1:0] bim_rdata;

  assign bim_ce = lookup_i.valid && lookup_i.en.bim && !sweep_busy_q;
  assign bim_lookup_bank = bim_bank(lookup_i.pc);
  assign bim_lookup_row = bim_row(lookup_i.pc);

  for (genvar b = 0; b < BimBanks; b++) begin : g_bim_bank
    assign bim_lookup_rd[b] = bim_ce && (bim_lookup_bank == bim_bank_t'(b));

    sbp_bank_port #(
        .Depth(BimRows),
        .Width(BimLineBits)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .sweep_i      (sweep_busy_q),
        .sweep_write_i(sweep_busy_q),
        .sweep_row_i  (sweep_row_q),
        .sweep_data_i (BimSweepLine),
        .lookup_i     (bim_lookup_rd[b]),
        .lookup_row_i (bim_lookup_row),
        .req_valid_i  (bim_bank_req_i[b].valid),
        .req_write_i  (bim_bank_req_i[b].write),
        .req_row_i    (bim_bank_req_i[b].row),
        .req_wdata_i  (bim_bank_req_i[b].wdata),
        .gnt_o        (bim_bank_gnt_o[b]),
        .rdata_o      (bim_rdata[b])
    );

    assign bim_bank_rdata_o[b].data = bim_rdata[b];
  end

  // Tell the update engine which row each lookup read, in step with its data
  logic     [BimBanks-1:0] bim_snoop_valid_q;
  bim_row_t                bim_snoop_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bim_snoop_valid_q <= '0;
      bim_snoop_row_q   <= '0;
    end else begin
      bim_snoop_valid_q <= bim_lookup_rd;
      if (bim_ce) begin
        bim_snoop_row_q <= bim_lookup_row;
      end
    end
  end

  for (genvar b = 0; b < BimBanks; b++) begin : g_bim_snoop
    assign bim_bank_rdata_o[b].lookup = bim_snoop_valid_q[b];
    assign bim_bank_rdata_o[b].row    = bim_snoop_row_q;
  end

  //--------------------------------------------------------------------------
  // S1 tagged lookup and bank ports
  //--------------------------------------------------------------------------

  logic      [TageTables-1:0]                                  tage_ce;
  tage_idx_t [TageTables-1:0]                                  lookup_idx;
  tage_tag_t [TageTables-1:0]                                  lookup_tag;
  logic      [TageTables-1:0][TageBanks-1:0]                   tage_lookup_rd;
  logic      [TageTables-1:0][TageBanks-1:0][TageLineBits-1:0] tage_rdata;

  for (genvar t = 0; t < TageTables; t++) begin : g_table
    assign tage_ce[t] = lookup_i.valid && lookup_i.en.tage[t] && cfg_i.en_tage && !sweep_busy_q;
    assign lookup_idx[t] = tage_idx(t, lookup_i.pc, folds_i.idx[t]);
    assign lookup_tag[t] = tage_tag(lookup_i.pc, folds_i.tag[t]);

    for (genvar b = 0; b < TageBanks; b++) begin : g_bank
      assign tage_lookup_rd[t][b] = tage_ce[t] && (tage_bank(lookup_idx[t]) == 1'(b));

      sbp_bank_port #(
          .Depth(TageRows),
          .Width(TageLineBits)
      ) u_port (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .sweep_i      (sweep_busy_q),
          .sweep_write_i(sweep_busy_q),
          .sweep_row_i  (sweep_row_q),
          .sweep_data_i ('0),
          .lookup_i     (tage_lookup_rd[t][b]),
          .lookup_row_i (tage_row(lookup_idx[t])),
          .req_valid_i  (tage_bank_req_i[t][b].valid),
          .req_write_i  (tage_bank_req_i[t][b].write),
          .req_row_i    (tage_bank_req_i[t][b].row),
          .req_wdata_i  (tage_bank_req_i[t][b].wdata),
          .gnt_o        (tage_bank_gnt_o[t][b]),
          .rdata_o      (tage_rdata[t][b])
      );

      assign tage_bank_rdata_o[t][b].data = tage_rdata[t][b];
    end
  end

  // Tell the update engine which row each lookup read, in step with its data
  logic      [TageTables-1:0][TageBanks-1:0] tage_snoop_valid_q;
  tage_row_t [TageTables-1:0]                tage_snoop_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tage_snoop_valid_q <= '0;
      tage_snoop_row_q   <= '0;
    end else begin
      tage_snoop_valid_q <= tage_lookup_rd;
      for (int unsigned t = 0; t < TageTables; t++) begin
        if (tage_ce[t]) begin
          tage_snoop_row_q[t] <= tage_row(lookup_idx[t]);
        end
      end
    end
  end

  for (genvar t = 0; t < TageTables; t++) begin : g_tage_snoop
    for (genvar b = 0; b < TageBanks; b++) begin : g_bank
      assign tage_bank_rdata_o[t][b].lookup = tage_snoop_valid_q[t][b];
      assign tage_bank_rdata_o[t][b].row    = tage_snoop_row_q[t];
    end
  end

  // Count lookup chip enables
  always_comb begin
    perf_sram_rd_tage_o = '0;
    for (int unsigned t = 0; t < TageTables; t++) begin
      perf_sram_rd_tage_o = perf_sram_rd_tage_o + 4'(tage_ce[t]);
    end
  end

  assign perf_sram_rd_bim_o = 2'(bim_ce);

  //--------------------------------------------------------------------------
  // S2 macro access
  //--------------------------------------------------------------------------

  logic                       s2_bim_read_q;
  bim_bank_t                  s2_bim_bank_q;
  bim_row_t                   s2_bim_row_q;
  logic      [TageTables-1:0] s2_read_q;
  tage_idx_t [TageTables-1:0] s2_idx_q;
  tage_tag_t [TageTables-1:0] s2_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_bim_read_q <= 1'b0;
      s2_bim_bank_q <= '0;
      s2_bim_row_q  <= '0;
      s2_read_q     <= '0;
      s2_idx_q      <= '0;
      s2_tag_q      <= '0;
    end else begin
      s2_bim_read_q <= bim_ce && !ctrl_i.kill_s1;
      s2_read_q     <= ctrl_i.kill_s1 ? '0 : tage_ce;
      if (bim_ce) begin
        s2_bim_bank_q <= bim_lookup_bank;
        s2_bim_row_q  <= bim_lookup_row;
      end
      if (lookup_i.valid) begin
        s2_idx_q <= lookup_idx;
        s2_tag_q <= lookup_tag;
      end
    end
  end

  // Take the update engine's buffered copy of a row over the macro row
  logic        [BimLineBits-1:0]               s2_bim_line;
  tage_entry_t [ TageTables-1:0][TageWays-1:0] s2_row;

  always_comb begin
    s2_bim_line = bim_rdata[s2_bim_bank_q];
    for (int unsigned e = 0; e < UpdWbbEntries; e++) begin
      if (fwd_i.bim[e].valid && fwd_i.bim[e].key == {s2_bim_row_q, s2_bim_bank_q}) begin
        s2_bim_line = fwd_i.bim[e].line;
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TageTables; t++) begin
      s2_row[t] = tage_rdata[t][tage_bank(s2_idx_q[t])];
      for (int unsigned e = 0; e < UpdWbbEntries; e++) begin
        if (fwd_i.tage[t][e].valid && fwd_i.tage[t][e].idx == s2_idx_q[t]) begin
          s2_row[t] = fwd_i.tage[t][e].line;
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // S3 registers
  //--------------------------------------------------------------------------

  logic                                        s3_bim_read_q;
  logic        [BimLineBits-1:0]               s3_bim_line_q;
  logic        [ TageTables-1:0]               s3_read_q;
  tage_idx_t   [ TageTables-1:0]               s3_idx_q;
  tage_tag_t   [ TageTables-1:0]               s3_tag_q;
  tage_entry_t [ TageTables-1:0][TageWays-1:0] s3_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_bim_read_q <= 1'b0;
      s3_bim_line_q <= '0;
      s3_read_q     <= '0;
      s3_idx_q      <= '0;
      s3_tag_q      <= '0;
      s3_row_q      <= '0;
    end else begin
      s3_bim_read_q <= s2_bim_read_q && !ctrl_i.kill_s2;
      s3_read_q     <= ctrl_i.kill_s2 ? '0 : s2_read_q;
      s3_idx_q      <= s2_idx_q;
      s3_tag_q      <= s2_tag_q;
      if (s2_bim_read_q) begin
        s3_bim_line_q <= s2_bim_line;
      end
      for (int unsigned t = 0; t < TageTables; t++) begin
        if (s2_read_q[t]) begin
          s3_row_q[t] <= s2_row[t];
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // S3 bimodal counters
  //--------------------------------------------------------------------------

  bim_ctr_t [NumSlots-1:0] bim_ctr;

  // Read a weak not-taken counter when the row was not read or is being swept
  for (genvar s = 0; s < NumSlots; s++) begin : g_bim_slot
    assign bim_ctr[s] = (s3_bim_read_q && !sweep_busy_q) ? bim_counter(
        s3_bim_line_q, btb_rsp_i.slot[s].offset
    ) : BimWeakNotTaken;
  end

  //--------------------------------------------------------------------------
  // S3 tag match
  //--------------------------------------------------------------------------

  logic [TageTables-1:0]                                        table_hit;
  logic [TageTables-1:0]                                        table_hit_way;
  logic [TageTables-1:0][       NumSlots-1:0][TageCtrWidth-1:0] table_ctr;
  logic [TageTables-1:0][TageUsefulWidth-1:0]                   table_useful;

  for (genvar t = 0; t < TageTables; t++) begin : g_match
    logic [TageWays-1:0] way_match;

    for (genvar w = 0; w < TageWays; w++) begin : g_way
      assign way_match[w] = s3_read_q[t] && s3_row_q[t][w].valid &&
          (s3_row_q[t][w].tag == s3_tag_q[t]);
    end

    // Way 0 wins when both ways match
    assign table_hit[t] = (|way_match) && !sweep_busy_q;
    assign table_hit_way[t] = !way_match[0];
    assign table_ctr[t] = s3_row_q[t][table_hit_way[t]].ctr;
    assign table_useful[t] = s3_row_q[t][table_hit_way[t]].useful;
  end

  //--------------------------------------------------------------------------
  // S3 provider and alternate
  //--------------------------------------------------------------------------

  logic                                              provider_valid;
  logic                                              alt_valid;
  table_id_t                                         provider_id;
  table_id_t                                         alt_id;
  logic      [       NumSlots-1:0][TageCtrWidth-1:0] provider_ctrs;
  logic      [TageUsefulWidth-1:0]                   provider_useful;
  logic      [       NumSlots-1:0][TageCtrWidth-1:0] alt_ctr;
  logic      [    UseAltWidth-1:0]                   use_alt_ctr;

  // Walk from the shortest history up so the last hit is the provider
  always_comb begin
    provider_valid  = 1'b0;
    alt_valid       = 1'b0;
    provider_id     = '0;
    alt_id          = '0;
    provider_ctrs   = '0;
    provider_useful = '0;
    alt_ctr         = '0;
    use_alt_ctr     = '0;
    for (int unsigned t = 0; t < TageTables; t++) begin
      if (table_hit[t]) begin
        alt_valid       = provider_valid;
        alt_id          = provider_id;
        alt_ctr         = provider_ctrs;
        provider_valid  = 1'b1;
        provider_id     = table_id_t'(t + 1);
        provider_ctrs   = table_ctr[t];
        provider_useful = table_useful[t];
        use_alt_ctr     = s3_row_q[t][0].pad[UseAltWidth-1:0];
      end
    end
  end

  //--------------------------------------------------------------------------
  // S3 answer per slot
  //--------------------------------------------------------------------------

  logic [NumSlots-1:0] provider_new;
  logic [NumSlots-1:0] use_alt;
  logic [NumSlots-1:0] alt_taken;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    tage_ctr_t provider_ctr;
    logic      provider_taken;

    assign provider_ctr = provider_ctrs[s];
    assign provider_taken = provider_ctr[TageCtrWidth-1];

    // A weak counter with no usefulness marks a fresh allocation
    assign provider_new[s] = provider_valid && (provider_useful == '0) &&
        ((provider_ctr == tage_ctr_t'(3)) || (provider_ctr == tage_ctr_t'(4)));
    assign use_alt[s] = provider_new[s] && use_alt_ctr[UseAltWidth-1];
    assign alt_taken[s] = alt_valid ? alt_ctr[s][TageCtrWidth-1] : bim_ctr[s][BimCtrWidth-1];

    always_comb begin
      if (!provider_valid) begin
        rsp_o.taken[s] = bim_ctr[s][BimCtrWidth-1];
      end else if (use_alt[s]) begin
        rsp_o.taken[s] = alt_taken[s];
      end else begin
        rsp_o.taken[s] = provider_taken;
      end
    end

    assign rsp_o.from_tagged[s] = provider_valid && (!use_alt[s] || alt_valid);

    assign meta_o.bim_ctr[s] = bim_ctr[s];
    assign meta_o.provider[s] = provider_id;
    assign meta_o.alt[s] = alt_id;
    assign meta_o.provider_ctr[s] = provider_ctr;
    assign meta_o.provider_useful[s] = provider_useful;
    assign meta_o.provider_new[s] = provider_new[s];
    assign meta_o.use_alt[s] = use_alt[s];
    assign meta_o.alt_taken[s] = alt_taken[s];
  end

  assign meta_o.hit = table_hit;
  assign meta_o.hit_way = table_hit_way & table_hit;
  assign meta_o.idx = s3_idx_q;
  assign meta_o.tag = s3_tag_q;

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

  for (genvar t = 0; t < TageTables; t++) begin : g_assert
    `SBP_ASSERT(BankReadOneHot_A, $onehot0(tage_lookup_rd[t]))
    `SBP_ASSERT_NEVER(GrantOnLookupBank_A, |(tage_bank_gnt_o[t] & tage_lookup_rd[t]))
  end

  `SBP_ASSERT_NEVER(TaggedReadWhenDisabled_A, !cfg_i.en_tage && (|tage_ce))
  `SBP_ASSERT_NEVER(TaggedReadUnmasked_A, |(tage_ce & ~lookup_i.en.tage))
  `SBP_ASSERT_NEVER(BimGrantOnLookupBank_A, |(bim_bank_gnt_o & bim_lookup_rd))
  `SBP_ASSERT_NEVER(GrantDuringSweep_A, sweep_busy_q && ((|bim_bank_gnt_o) || (|tage_bank_gnt_o)))
  `SBP_ASSERT_NEVER(HitDuringSweep_A, sweep_busy_q && (|table_hit))
  `SBP_ASSERT(SweepProgress_A, sweep_busy_q && !sweep_req_i |=> sweep_row_q == $past(sweep_row_q)
                               + 1'b1)
  `SBP_ASSERT(SweepEnds_A, sweep_busy_q && !sweep_req_i && sweep_row_q == '1 |=> !sweep_busy_q)
  `SBP_ASSERT(AltBelowProvider_A, alt_valid |-> provider_valid && alt_id < provider_id)
  `SBP_ASSERT_KNOWN(TakenKnown_A, rsp_o.taken)
  `SBP_ASSERT_KNOWN(GntKnown_A, {bim_bank_gnt_o, tage_bank_gnt_o})

`ifdef SBP_ASSERT_ON
  // Check that the update engine offers a row in at most one buffer entry
  for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_fwd_assert
    for (genvar f = e + 1; f < UpdWbbEntries; f++) begin : g_pair
      logic                  bim_same;
      logic [TageTables-1:0] tage_same;

      assign bim_same = fwd_i.bim[e].valid && fwd_i.bim[f].valid &&
          fwd_i.bim[e].key == fwd_i.bim[f].key;
      for (genvar t = 0; t < TageTables; t++) begin : g_table
        assign tage_same[t] = fwd_i.tage[t][e].valid && fwd_i.tage[t][f].valid &&
            fwd_i.tage[t][e].idx == fwd_i.tage[t][f].idx;
      end

      `SBP_ASSERT_NEVER(BimFwdKeyUnique_A, bim_same)
      `SBP_ASSERT_NEVER(TageFwdIdxUnique_A, |tage_same)
    end
  end
`endif

  `SBP_COVER(UseAlt_C, |use_alt)
  `SBP_COVER(LongestTableHit_C, table_hit[TageTables-1])

endmodule
