// ITTAGE indirect target predictor

`include "sbp_assert.svh"

module sbp_ittage
  import sbp_pkg::*;
  import sbp_hash_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfg_t                          cfg_i,
    input  lookup_req_t                   lookup_i,
    input  path_hist_t                    path_hist_i,
    input  pipe_ctrl_t                    ctrl_i,
    input  upd_fwd_t                      fwd_i,
    output itt_rsp_t                      rsp_o,
    output itt_meta_t                     meta_o,
    input  itt_bank_req_t [IttTables-1:0] bank_req_i,
    output logic          [IttTables-1:0] bank_gnt_o,
    output itt_bank_rsp_t [IttTables-1:0] bank_rdata_o,
    input  logic                          sweep_req_i,
    output logic                          sweep_busy_o,
    output logic          [          1:0] perf_sram_rd_o
);

  localparam int unsigned SweepRows = 256;
  localparam int unsigned SweepRowWidth = 8;
  localparam int unsigned IttRows[IttTables] = '{128, 128, 256};
  localparam int unsigned TableIdWidth = $clog2(IttTables + 1);

  typedef logic [TableIdWidth-1:0] table_id_t;

  // Only the kill bits of the stage control and the ITTAGE enable matter here
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, lookup_i.ftq_idx, cfg_i, fwd_i.btb, fwd_i.bim, fwd_i.tage};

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

  assign sweep_busy_o = sweep_busy_q;

  //--------------------------------------------------------------------------
  // S1 lookup and bank ports
  //--------------------------------------------------------------------------

  logic                       lookup_ce;
  itt_idx_t   [IttTables-1:0] lookup_idx;
  itt_tag_t   [IttTables-1:0] lookup_tag;
  itt_idx_t   [IttTables-1:0] lookup_addr;
  itt_entry_t [IttTables-1:0] itt_rdata;

  assign lookup_ce = lookup_i.valid && lookup_i.en.ittage && cfg_i.en_ittage && !sweep_busy_q;

  for (genvar t = 0; t < IttTables; t++) begin : g_table
    localparam int unsigned RowWidth = IttRowWidth[t];

    logic sweep_row_live;

    assign lookup_idx[t]  = itt_idx(t, lookup_i.pc, path_hist_i);
    assign lookup_tag[t]  = itt_tag(t, lookup_i.pc, path_hist_i);
    assign lookup_addr[t] = itt_idx_t'(lookup_idx[t][RowWidth-1:0]);

    // Sweep the smaller macros only once
    if (IttRows[t] < SweepRows) begin : g_short_sweep
      assign sweep_row_live = sweep_busy_q && (sweep_row_q < SweepRowWidth'(IttRows[t]));
    end else begin : g_full_sweep
      assign sweep_row_live = sweep_busy_q;
    end

    sbp_bank_port #(
        .Depth(IttRows[t]),
        .Width(IttLineBits)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .sweep_i      (sweep_busy_q),
        .sweep_write_i(sweep_row_live),
        .sweep_row_i  (sweep_row_q[RowWidth-1:0]),
        .sweep_data_i ('0),
        .lookup_i     (lookup_ce),
        .lookup_row_i (lookup_idx[t][RowWidth-1:0]),
        .req_valid_i  (bank_req_i[t].valid),
        .req_write_i  (bank_req_i[t].write),
        .req_row_i    (bank_req_i[t].row[RowWidth-1:0]),
        .req_wdata_i  (bank_req_i[t].wdata),
        .gnt_o        (bank_gnt_o[t]),
        .rdata_o      (itt_rdata[t])
    );

    assign bank_rdata_o[t].data = itt_rdata[t];
  end

  // Tell the update engine which entry each lookup read, in step with its data
  logic                     snoop_valid_q;
  itt_idx_t [IttTables-1:0] snoop_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_q <= 1'b0;
      snoop_row_q   <= '0;
    end else begin
      snoop_valid_q <= lookup_ce;
      if (lookup_ce) begin
        snoop_row_q <= lookup_addr;
      end
    end
  end

  for (genvar t = 0; t < IttTables; t++) begin : g_snoop
    assign bank_rdata_o[t].lookup = snoop_valid_q;
    assign bank_rdata_o[t].row    = snoop_row_q[t];
  end

  // Count lookup chip enables
  assign perf_sram_rd_o = lookup_ce ? 2'(IttTables) : 2'd0;

  //--------------------------------------------------------------------------
  // S2 macro access
  //--------------------------------------------------------------------------

  logic                     s2_read_q;
  itt_idx_t [IttTables-1:0] s2_idx_q;
  itt_tag_t [IttTables-1:0] s2_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_read_q <= 1'b0;
      s2_idx_q  <= '0;
      s2_tag_q  <= '0;
    end else begin
      s2_read_q <= lookup_ce && !ctrl_i.kill_s1;
      if (lookup_i.valid) begin
        s2_idx_q <= lookup_idx;
        s2_tag_q <= lookup_tag;
      end
    end
  end

  // Take the update engine's buffered copy of an entry over the macro entry
  itt_entry_t [IttTables-1:0] s2_entry;

  always_comb begin
    for (int unsigned t = 0; t < IttTables; t++) begin
      s2_entry[t] = itt_rdata[t];
      for (int unsigned e = 0; e < UpdWbbEntries; e++) begin
        if (fwd_i.itt[t][e].valid && fwd_i.itt[t][e].idx == s2_idx_q[t]) begin
          s2_entry[t] = fwd_i.itt[t][e].entry;
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // S3 registers
  //--------------------------------------------------------------------------

  logic                       s3_read_q;
  itt_idx_t   [IttTables-1:0] s3_idx_q;
  itt_tag_t   [IttTables-1:0] s3_tag_q;
  itt_entry_t [IttTables-1:0] s3_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_read_q  <= 1'b0;
      s3_idx_q   <= '0;
      s3_tag_q   <= '0;
      s3_entry_q <= '0;
    end else begin
      s3_read_q <= s2_read_q && !ctrl_i.kill_s2;
      s3_idx_q  <= s2_idx_q;
      s3_tag_q  <= s2_tag_q;
      if (s2_read_q) begin
        s3_entry_q <= s2_entry;
      end
    end
  end

  //--------------------------------------------------------------------------
  // S3 provider and alternate
  //--------------------------------------------------------------------------

  logic [IttTables-1:0] table_hit;

  for (genvar t = 0; t < IttTables; t++) begin : g_match
    assign table_hit[t] = s3_read_q && !sweep_busy_q && s3_entry_q[t].valid &&
        (s3_entry_q[t].tag == s3_tag_q[t]);
  end

  logic            provider_valid;
  logic            alt_valid;
  table_id_t       provider_id;
  table_id_t       alt_id;
  logic      [1:0] provider_conf;
  logic            provider_useful;
  va_t             provider_target;
  va_t             alt_target;

  // Walk from the shortest path up so the last hit is the provider
  always_comb begin
    provider_valid  = 1'b0;
    alt_valid       = 1'b0;
    provider_id     = '0;
    alt_id          = '0;
    provider_conf   = '0;
    provider_useful = 1'b0;
    provider_target = '0;
    alt_target      = '0;
    for (int unsigned t = 0; t < IttTables; t++) begin
      if (table_hit[t]) begin
        alt_valid       = provider_valid;
        alt_id          = provider_id;
        alt_target      = provider_target;
        provider_valid  = 1'b1;
        provider_id     = table_id_t'(t + 1);
        provider_conf   = s3_entry_q[t].conf;
        provider_useful = s3_entry_q[t].useful;
        provider_target = {s3_entry_q[t].target, 1'b0};
      end
    end
  end

  // Fall back to the alternate while the provider has no confidence
  assign rsp_o.hit = provider_valid;
  assign rsp_o.target = (alt_valid && provider_conf == '0) ? alt_target : provider_target;

  assign meta_o.provider = provider_id;
  assign meta_o.alt = alt_id;
  assign meta_o.hit = table_hit;
  assign meta_o.provider_conf = provider_conf;
  assign meta_o.provider_useful = provider_useful;
  assign meta_o.idx = s3_idx_q;
  assign meta_o.tag = s3_tag_q;

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

  `SBP_ASSERT_NEVER(ReadWhenDisabled_A, !cfg_i.en_ittage && lookup_ce)
  `SBP_ASSERT_NEVER(GrantOnLookup_A, lookup_ce && (|bank_gnt_o))
  `SBP_ASSERT_NEVER(GrantDuringSweep_A, sweep_busy_q && (|bank_gnt_o))
  `SBP_ASSERT_NEVER(HitDuringSweep_A, sweep_busy_q && rsp_o.hit)
  `SBP_ASSERT(SweepProgress_A, sweep_busy_q && !sweep_req_i |=> sweep_row_q == $past(sweep_row_q)
                               + 1'b1)
  `SBP_ASSERT(SweepEnds_A, sweep_busy_q && !sweep_req_i && sweep_row_q == '1 |=> !sweep_busy_q)
  `SBP_ASSERT(AltBelowProvider_A, alt_valid |-> provider_valid && alt_id < provider_id)
  `SBP_ASSERT_KNOWN(HitKnown_A, rsp_o.hit)
  `SBP_ASSERT(TargetKnown_A, rsp_o.hit |-> !$isunknown(rsp_o.target))

`ifdef SBP_ASSERT_ON
  // Check that the update engine offers an entry in at most one buffer entry
  for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_fwd_assert
    for (genvar f = e + 1; f < UpdWbbEntries; f++) begin : g_pair
      logic [IttTables-1:0] same;

      for (genvar t = 0; t < IttTables; t++) begin : g_table
        assign same[t] = fwd_i.itt[t][e].valid && fwd_i.itt[t][f].valid &&
            fwd_i.itt[t][e].idx == fwd_i.itt[t][f].idx;
      end

      `SBP_ASSERT_NEVER(FwdIdxUnique_A, |same)
    end
  end
`endif

  `SBP_COVER(AltTarget_C, rsp_o.hit && alt_valid && provider_conf == '0)

endmodule
