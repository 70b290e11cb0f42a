// Main BTB and far-target table

`include "sbp_assert.svh"

module sbp_btb
  import sbp_pkg::*;
  import sbp_hash_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cfg_t                         cfg_i,
    input  lookup_req_t                  lookup_i,
    input  pipe_ctrl_t                   ctrl_i,
    input  upd_fwd_t                     fwd_i,
    output btb_rsp_t                     rsp_o,
    output btb_meta_t                    meta_o,
    input  btb_bank_req_t [BtbBanks-1:0] bank_req_i,
    output logic          [BtbBanks-1:0] bank_gnt_o,
    output btb_bank_rsp_t [BtbBanks-1:0] bank_rdata_o,
    input  tgt_bank_req_t [TgtBanks-1:0] tgt_bank_req_i,
    output logic          [TgtBanks-1:0] tgt_bank_gnt_o,
    output tgt_entry_t    [TgtBanks-1:0] tgt_bank_rdata_o,
    input  logic                         sweep_req_i,
    output logic                         sweep_busy_o,
    output logic          [         2:0] perf_sram_rd_o
);

  localparam int unsigned UpperLsb = BtbNearWidth + 1;
  localparam int unsigned UpperWidth = VaWidth - UpperLsb;
  localparam int unsigned LowWidth = BtbNearWidth;
  localparam int unsigned TgtMacroBits = 64;
  localparam int unsigned TgtEntryBits = $bits(tgt_entry_t);
  localparam int unsigned WayIdxWidth = $clog2(BtbWays);

  typedef logic [UpperWidth-1:0] upper_t;
  typedef logic [LowWidth-1:0] low_t;

  // Upper-bit choice of a near target
  typedef enum logic [1:0] {
    UPPER_SAME = 2'd0,
    UPPER_INC  = 2'd1,
    UPPER_DEC  = 2'd2
  } upper_sel_e;

  // Only the kill bits of the stage control and the BTB enable matter here
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, lookup_i.ftq_idx, cfg_i, fwd_i.bim, fwd_i.tage, fwd_i.itt};

  //--------------------------------------------------------------------------
  // Sweep
  //--------------------------------------------------------------------------

  logic                   sweep_busy_q;
  logic [BtbRowWidth-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_busy_q <= 1'b1;
      sweep_row_q  <= '0;
    end else if (sweep_req_i) begin
      sweep_busy_q <= 1'b1;
      sweep_row_q  <= '0;
    end else if (sweep_busy_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == '1) begin
        sweep_busy_q <= 1'b0;
      end
    end
  end

  assign sweep_busy_o = sweep_busy_q;

  //--------------------------------------------------------------------------
  // S1 lookup and bank ports
  //--------------------------------------------------------------------------

  logic                                      lookup_ce;
  logic                                      tgt_lookup_ce;
  btb_bank_t                                 lookup_bank;
  btb_row_t                                  lookup_row;
  tgt_row_t                                  lookup_tgt_row;
  logic      [BtbBanks-1:0]                  lookup_rd;
  logic      [BtbBanks-1:0][BtbLineBits-1:0] btb_rdata;

  assign lookup_ce = lookup_i.valid && lookup_i.en.btb && cfg_i.en_btb && !sweep_busy_q;
  assign tgt_lookup_ce = lookup_i.valid && lookup_i.en.tgt && cfg_i.en_btb && !sweep_busy_q;
  assign lookup_bank = btb_bank(lookup_i.pc);
  assign lookup_row = btb_row(lookup_i.pc);
  assign lookup_tgt_row = tgt_row(lookup_i.pc);

  for (genvar b = 0; b < BtbBanks; b++) begin : g_btb_bank
    assign lookup_rd[b] = lookup_ce && (lookup_bank == btb_bank_t'(b));

    sbp_bank_port #(
        .Depth(BtbRows),
        .Width(BtbLineBits)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .sweep_i      (sweep_busy_q),
        .sweep_write_i(sweep_busy_q),
        .sweep_row_i  (sweep_row_q),
        .sweep_data_i ('0),
        .lookup_i     (lookup_rd[b]),
        .lookup_row_i (lookup_row),
        .req_valid_i  (bank_req_i[b].valid),
        .req_write_i  (bank_req_i[b].write),
        .req_row_i    (bank_req_i[b].row),
        .req_wdata_i  (bank_req_i[b].wdata),
        .gnt_o        (bank_gnt_o[b]),
        .rdata_o      (btb_rdata[b])
    );

    assign bank_rdata_o[b].data = btb_rdata[b];
  end

  // Tell the update engine which row each lookup read, in step with its data
  logic     [BtbBanks-1:0] snoop_valid_q;
  btb_row_t                snoop_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_q <= '0;
      snoop_row_q   <= '0;
    end else begin
      snoop_valid_q <= lookup_rd;
      if (lookup_ce) begin
        snoop_row_q <= lookup_row;
      end
    end
  end

  for (genvar b = 0; b < BtbBanks; b++) begin : g_btb_snoop
    assign bank_rdata_o[b].lookup = snoop_valid_q[b];
    assign bank_rdata_o[b].row    = snoop_row_q;
  end

  tgt_entry_t [TgtBanks-1:0] tgt_rdata;

  for (genvar s = 0; s < TgtBanks; s++) begin : g_tgt_bank
    logic                    sweep_row_live;
    logic [TgtMacroBits-1:0] rdata;
    logic                    unused_rdata;

    assign sweep_row_live = sweep_busy_q && (sweep_row_q < BtbRowWidth'(TgtRows));

    sbp_bank_port #(
        .Depth(TgtRows),
        .Width(TgtMacroBits)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .sweep_i      (sweep_busy_q),
        .sweep_write_i(sweep_row_live),
        .sweep_row_i  (sweep_row_q[TgtRowWidth-1:0]),
        .sweep_data_i ('0),
        .lookup_i     (tgt_lookup_ce),
        .lookup_row_i (lookup_tgt_row),
        .req_valid_i  (tgt_bank_req_i[s].valid),
        .req_write_i  (tgt_bank_req_i[s].write),
        .req_row_i    (tgt_bank_req_i[s].row),
        .req_wdata_i  (TgtMacroBits'(tgt_bank_req_i[s].wdata)),
        .gnt_o        (tgt_bank_gnt_o[s]),
        .rdata_o      (rdata)
    );

    // The top macro bit is spare
    assign tgt_rdata[s] = rdata[TgtEntryBits-1:0];
    assign unused_rdata = ^rdata[TgtMacroBits-1:TgtEntryBits];
    assign tgt_bank_rdata_o[s] = tgt_rdata[s];
  end

  // Count lookup chip enables
  assign perf_sram_rd_o = 3'(lookup_ce) + (tgt_lookup_ce ? 3'(TgtBanks) : 3'd0);

  //--------------------------------------------------------------------------
  // S2 macro access
  //--------------------------------------------------------------------------

  logic      s2_read_q;
  logic      s2_tgt_read_q;
  va_t       s2_pc_q;
  btb_bank_t s2_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_read_q     <= 1'b0;
      s2_tgt_read_q <= 1'b0;
      s2_pc_q       <= '0;
      s2_bank_q     <= '0;
    end else begin
      s2_read_q     <= lookup_ce && !ctrl_i.kill_s1;
      s2_tgt_read_q <= tgt_lookup_ce && !ctrl_i.kill_s1;
      if (lookup_ce || tgt_lookup_ce) begin
        s2_pc_q   <= lookup_i.pc;
        s2_bank_q <= lookup_bank;
      end
    end
  end

  // Take the update engine's buffered copy of the set over the macro row
  logic [BtbLineBits-1:0] s2_line;

  always_comb begin
    s2_line = btb_rdata[s2_bank_q];
    for (int unsigned e = 0; e < UpdWbbEntries; e++) begin
      if (fwd_i.btb[e].valid && fwd_i.btb[e].set == btb_set(s2_pc_q)) begin
        s2_line = fwd_i.btb[e].line;
      end
    end
  end

  // Prepare the upper target bits for every near offset
  upper_t s2_upper;
  upper_t s2_upper_inc;
  upper_t s2_upper_dec;

  assign s2_upper = s2_pc_q[VaWidth-1:UpperLsb];
  assign s2_upper_inc = s2_upper + 1'b1;
  assign s2_upper_dec = s2_upper - 1'b1;

  //--------------------------------------------------------------------------
  // S3 registers
  //--------------------------------------------------------------------------

  logic                      s3_read_q;
  logic                      s3_tgt_read_q;
  btb_way_t   [ BtbWays-1:0] s3_line_q;
  tgt_entry_t [TgtBanks-1:0] s3_tgt_q;
  va_t                       s3_pc_q;
  btb_tag_t                  s3_tag_q;
  tgt_tag_t                  s3_tgt_tag_q;
  upper_t                    s3_upper_q;
  upper_t                    s3_upper_inc_q;
  upper_t                    s3_upper_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_read_q      <= 1'b0;
      s3_tgt_read_q  <= 1'b0;
      s3_line_q      <= '0;
      s3_tgt_q       <= '0;
      s3_pc_q        <= '0;
      s3_tag_q       <= '0;
      s3_tgt_tag_q   <= '0;
      s3_upper_q     <= '0;
      s3_upper_inc_q <= '0;
      s3_upper_dec_q <= '0;
    end else begin
      s3_read_q     <= s2_read_q && !ctrl_i.kill_s2;
      s3_tgt_read_q <= s2_tgt_read_q && !ctrl_i.kill_s2;
      if (s2_read_q) begin
        s3_line_q <= s2_line;
      end
      if (s2_tgt_read_q) begin
        s3_tgt_q <= tgt_rdata;
      end
      if (s2_read_q || s2_tgt_read_q) begin
        s3_pc_q        <= s2_pc_q;
        s3_tag_q       <= btb_tag(s2_pc_q);
        s3_tgt_tag_q   <= tgt_tag(s2_pc_q);
        s3_upper_q     <= s2_upper;
        s3_upper_inc_q <= s2_upper_inc;
        s3_upper_dec_q <= s2_upper_dec;
      end
    end
  end

  //--------------------------------------------------------------------------
  // S3 tag match and target formation
  //--------------------------------------------------------------------------

  logic       [             BtbWays-1:0]               way_match;
  logic       [             BtbWays-1:0]               way_first;
  low_t       [             BtbWays-1:0][NumSlots-1:0] way_low;
  logic       [             BtbWays-1:0][NumSlots-1:0] way_near_set;
  upper_sel_e [             BtbWays-1:0][NumSlots-1:0] way_upper_sel;
  logic       [LowWidth-OffsetWidth-1:0]               window_low;

  assign window_low = s3_pc_q[UpperLsb-1:WindowLsb];

  // Match tags and add the low target bits in every way. A sweep masks the
  // match itself, so a block read before the sweep answers an all-zero miss.
  for (genvar w = 0; w < BtbWays; w++) begin : g_way
    assign way_match[w] = s3_read_q && !sweep_busy_q && s3_line_q[w].valid &&
        (s3_line_q[w].tag == s3_tag_q);

    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      btb_near_t              near;
      logic      [LowWidth:0] sum;

      assign near = s3_line_q[w].slot[s].near;
      assign sum = {1'b0, window_low, s3_line_q[w].slot[s].offset} + {1'b0, near};
      assign way_low[w][s] = sum[LowWidth-1:0];

      // A near distance of zero marks a slot stored without a target
      assign way_near_set[w][s] = near != '0;

      always_comb begin
        way_upper_sel[w][s] = UPPER_SAME;
        if (near[BtbNearWidth-1] && !sum[LowWidth]) begin
          way_upper_sel[w][s] = UPPER_DEC;
        end else if (!near[BtbNearWidth-1] && sum[LowWidth]) begin
          way_upper_sel[w][s] = UPPER_INC;
        end
      end
    end
  end

  // Keep the lowest matching way
  assign way_first = way_match & ~(way_match - 1'b1);

  btb_slot_t  [   NumSlots-1:0] hit_slot;
  hints_t                       hit_hints;
  low_t       [   NumSlots-1:0] hit_low;
  logic       [   NumSlots-1:0] hit_near_set;
  upper_sel_e [   NumSlots-1:0] hit_upper_sel;
  logic       [WayIdxWidth-1:0] hit_way_idx;
  logic                         hit;

  assign hit = |way_match;

  // Mux the matching way
  always_comb begin
    hit_slot      = '0;
    hit_hints     = '0;
    hit_low       = '0;
    hit_near_set  = '0;
    hit_upper_sel = {NumSlots{UPPER_SAME}};
    hit_way_idx   = '0;
    for (int unsigned w = 0; w < BtbWays; w++) begin
      if (way_first[w]) begin
        hit_slot      = s3_line_q[w].slot;
        hit_hints     = s3_line_q[w].hints;
        hit_low       = way_low[w];
        hit_near_set  = way_near_set[w];
        hit_upper_sel = way_upper_sel[w];
        hit_way_idx   = WayIdxWidth'(w);
      end
    end
  end

  // Form the answer
  offset_t start_off;
  assign start_off = offset_of(s3_pc_q);

  always_comb begin
    rsp_o.read         = s3_read_q && !sweep_busy_q;
    rsp_o.hit          = hit;
    rsp_o.way          = hit_way_idx;
    rsp_o.hints        = hit ? hit_hints : '0;
    rsp_o.slot         = hit_slot;
    rsp_o.target       = '0;
    rsp_o.target_valid = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic   far_hit;
      upper_t upper;

      rsp_o.slot[s].valid = hit && hit_slot[s].valid && (hit_slot[s].offset >= start_off);

      far_hit = s3_tgt_read_q && s3_tgt_q[s].valid && (s3_tgt_q[s].tag == s3_tgt_tag_q);

      unique case (hit_upper_sel[s])
        UPPER_INC: upper = s3_upper_inc_q;
        UPPER_DEC: upper = s3_upper_dec_q;
        default:   upper = s3_upper_q;
      endcase

      if (hit_slot[s].far) begin
        rsp_o.target[s]       = {s3_tgt_q[s].target, 1'b0};
        rsp_o.target_valid[s] = rsp_o.slot[s].valid && far_hit;
      end else begin
        rsp_o.target[s]       = {upper, hit_low[s], 1'b0};
        rsp_o.target_valid[s] = rsp_o.slot[s].valid && hit_near_set[s];
      end
    end
  end

  assign meta_o.hit = hit;
  assign meta_o.way = hit_way_idx;

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

  `SBP_ASSERT(WayMatchOneHot_A, $onehot0(way_match))
  `SBP_ASSERT_NEVER(ReadWhenDisabled_A, !cfg_i.en_btb && ((|lookup_rd) || tgt_lookup_ce))
  `SBP_ASSERT_NEVER(GrantOnLookupBank_A, |(bank_gnt_o & lookup_rd))
  `SBP_ASSERT_NEVER(TgtGrantOnLookup_A, tgt_lookup_ce && (|tgt_bank_gnt_o))
  `SBP_ASSERT(SnoopOneBank_A, $onehot0(snoop_valid_q))
  `SBP_ASSERT_NEVER(GrantDuringSweep_A, sweep_busy_q && ((|bank_gnt_o) || (|tgt_bank_gnt_o)))
  `SBP_ASSERT_NEVER(HitDuringSweep_A, sweep_busy_q && rsp_o.hit)
  `SBP_ASSERT_NEVER(ReadDuringSweep_A, sweep_busy_q && rsp_o.read)
  `SBP_ASSERT_NEVER(HitWithoutRead_A, rsp_o.hit && !rsp_o.read)
  `SBP_ASSERT(SweepProgress_A, sweep_busy_q && !sweep_req_i |=> sweep_row_q == $past(sweep_row_q)
                               + 1'b1)
  `SBP_ASSERT(SweepEnds_A, sweep_busy_q && !sweep_req_i && sweep_row_q == '1 |=> !sweep_busy_q)
  `SBP_ASSERT_KNOWN(RspHitKnown_A, rsp_o.hit)
  `SBP_ASSERT_KNOWN(GntKnown_A, {bank_gnt_o, tgt_bank_gnt_o})
  `SBP_ASSERT(TargetKnown_A, rsp_o.target_valid[0] |-> !$isunknown(rsp_o.target[0]))
  `SBP_ASSERT(MissAnswersZero_A, !rsp_o.hit |-> rsp_o.way == '0 && rsp_o.slot == '0)

`ifdef SBP_ASSERT_ON
  // Check that the update engine offers a set in at most one buffer entry
  for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_fwd_assert
    for (genvar f = e + 1; f < UpdWbbEntries; f++) begin : g_pair
      logic same;

      assign same = fwd_i.btb[e].valid && fwd_i.btb[f].valid &&
          fwd_i.btb[e].set == fwd_i.btb[f].set;

      `SBP_ASSERT_NEVER(FwdSetUnique_A, same)
    end
  end
`endif

`ifdef SBP_ASSERT_ON
  // Check that no near slot answers its own address as a target
  for (genvar s = 0; s < NumSlots; s++) begin : g_self_assert
    logic self_target;

    assign self_target = rsp_o.target_valid[s] && !rsp_o.slot[s].far &&
        rsp_o.target[s] == {s3_pc_q[VaWidth-1:WindowLsb], rsp_o.slot[s].offset, 1'b0};

    `SBP_ASSERT_NEVER(NearTargetNotSelf_A, self_target)
  end
`endif

  `SBP_COVER(FarTargetHit_C, rsp_o.target_valid[0] && rsp_o.slot[0].far)
  `SBP_COVER(NearNoTarget_C, rsp_o.slot[0].valid && !rsp_o.slot[0].far && !rsp_o.target_valid[0])
  `SBP_COVER(SweepRestart_C, sweep_busy_q && sweep_req_i)

endmodule
