// Value store and write-back buffer

`include "sbp_assert.svh"

module sbp_vp_store
  import sbp_pkg::*;
  import sbp_vp_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              enable_i,
    input  logic              s1_look_i,
    input  vp_set_idx_t       s1_set_i,
    input  logic              s2_look_i,
    input  vp_set_idx_t       s2_set_i,
    input  logic              s3_look_i,
    input  vp_set_idx_t       s3_set_i,
    output vp_row_t           s3_row_o,
    input  logic              head_valid_i,
    input  vp_train_t         head_i,
    output logic              head_pop_o,
    output logic              head_discard_o,
    input  logic              sweep_start_i,
    output logic              sweep_busy_o,
    output logic        [2:0] perf_sram_rd_o
);

  localparam int unsigned WideSlices = 2;

  // Macro ports per bank
  logic        [       VpBanks-1:0]                       bank_ce;
  logic        [       VpBanks-1:0]                       bank_we;
  logic        [       VpBanks-1:0][      VpRowWidth-1:0] bank_addr;
  vp_row_t     [       VpBanks-1:0]                       bank_wdata;
  vp_row_t     [       VpBanks-1:0]                       bank_rdata;

  // Write-back buffer
  logic        [    VpWbbSlots-1:0]                       wbb_valid_q;
  logic        [    VpWbbSlots-1:0]                       wbb_valid_d;
  logic        [    VpWbbSlots-1:0]                       wbb_dirty_q;
  logic        [    VpWbbSlots-1:0]                       wbb_dirty_d;
  logic        [    VpWbbSlots-1:0]                       wbb_used_q;
  logic        [    VpWbbSlots-1:0]                       wbb_used_d;
  vp_set_idx_t [    VpWbbSlots-1:0]                       wbb_set_q;
  vp_set_idx_t [    VpWbbSlots-1:0]                       wbb_set_d;
  logic        [    VpWbbSlots-1:0][VpNarrowPartBits-1:0] wbb_narrow_q;
  vp_wide_t    [    VpWbbSlots-1:0]                       wbb_wide_q;
  logic                                                   wbb_write;
  logic        [VpWbbSlotWidth-1:0]                       wbb_write_slot;
  vp_row_t                                                wbb_write_row;

  // Fill, sweep and confidence state
  logic                                                   fill_wait_q;
  logic                                                   fill_wait_d;
  logic        [VpWbbSlotWidth-1:0]                       fill_slot_q;
  logic        [VpWbbSlotWidth-1:0]                       fill_slot_d;
  logic                                                   sweep_busy_q;
  logic                                                   sweep_busy_d;
  logic        [    VpRowWidth-1:0]                       sweep_row_q;
  logic        [    VpRowWidth-1:0]                       sweep_row_d;
  logic        [   VpLfsrWidth-1:0]                       lfsr_q;
  logic        [   VpLfsrWidth-1:0]                       lfsr_d;

  // Lookup pipeline
  logic                                                   s3_from_wbb_q;
  logic        [VpWbbSlotWidth-1:0]                       s3_slot_q;
  vp_row_t                                                s3_macro_q;

  function automatic vp_row_t wbb_row(logic [VpWbbSlotWidth-1:0] slot);
    vp_row_t row;
    row.wide   = wbb_wide_q[slot];
    row.narrow = wbb_narrow_q[slot];
    return row;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Each helper takes the whole set index and uses its own part of it.
  function automatic logic [VpBankWidth-1:0] bank_of(vp_set_idx_t set);
    return set[VpBankWidth-1:0];
  endfunction

  function automatic logic [VpRowWidth-1:0] row_of(vp_set_idx_t set);
    return set[VpSetWidth-1:VpBankWidth];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Match the buffer against every requester
  logic [    VpWbbSlots-1:0] s1_match;
  logic [    VpWbbSlots-1:0] s2_match;
  logic [    VpWbbSlots-1:0] head_match;
  logic [    VpWbbSlots-1:0] pinned;
  logic                      s1_hit;
  logic                      s1_read;
  logic                      head_hit;
  logic [VpWbbSlotWidth-1:0] head_slot;
  logic [VpWbbSlotWidth-1:0] s2_slot;

  always_comb begin
    head_slot = '0;
    s2_slot   = '0;
    for (int i = 0; i < VpWbbSlots; i++) begin
      s1_match[i] = wbb_valid_q[i] && wbb_set_q[i] == s1_set_i;
      s2_match[i] = wbb_valid_q[i] && wbb_set_q[i] == s2_set_i;
      head_match[i] = wbb_valid_q[i] && wbb_set_q[i] == head_i.set;
      pinned[i] = (s1_look_i && wbb_set_q[i] == s1_set_i) ||
          (s2_look_i && wbb_set_q[i] == s2_set_i) || (s3_look_i && wbb_set_q[i] == s3_set_i);
      if (head_match[i]) begin
        head_slot = VpWbbSlotWidth'(i);
      end
      if (s2_match[i]) begin
        s2_slot = VpWbbSlotWidth'(i);
      end
    end
    s1_hit   = |s1_match;
    head_hit = |head_match;
  end

  // Read the macro only when the buffer does not hold the set
  assign s1_read = s1_look_i && !s1_hit && !sweep_busy_q;

  // Pick a slot for a fill and a slot to clean
  logic                      free_found;
  logic [VpWbbSlotWidth-1:0] free_slot;
  logic                      clean_found;
  logic [VpWbbSlotWidth-1:0] clean_slot;
  logic [       VpBanks-1:0] bank_taken;

  always_comb begin
    bank_taken = '0;
    if (s1_read) begin
      bank_taken[bank_of(s1_set_i)] = 1'b1;
    end

    free_found = 1'b0;
    free_slot  = '0;
    for (int i = 0; i < VpWbbSlots; i++) begin
      if (!free_found && !wbb_valid_q[i]) begin
        free_found = 1'b1;
        free_slot  = VpWbbSlotWidth'(i);
      end
    end
    for (int i = 0; i < VpWbbSlots; i++) begin
      if (!free_found && !wbb_dirty_q[i] && !pinned[i] && !wbb_used_q[i]) begin
        free_found = 1'b1;
        free_slot  = VpWbbSlotWidth'(i);
      end
    end
    for (int i = 0; i < VpWbbSlots; i++) begin
      if (!free_found && !wbb_dirty_q[i] && !pinned[i]) begin
        free_found = 1'b1;
        free_slot  = VpWbbSlotWidth'(i);
      end
    end

    clean_found = 1'b0;
    clean_slot  = '0;
    for (int i = 0; i < VpWbbSlots; i++) begin
      if (!clean_found && wbb_valid_q[i] && wbb_dirty_q[i] && !pinned[i] && !wbb_used_q[i] &&
          !bank_taken[bank_of(
              wbb_set_q[i]
          )]) begin
        clean_found = 1'b1;
        clean_slot  = VpWbbSlotWidth'(i);
      end
    end
    for (int i = 0; i < VpWbbSlots; i++) begin
      if (!clean_found && wbb_valid_q[i] && wbb_dirty_q[i] && !pinned[i] && !bank_taken[bank_of(
              wbb_set_q[i]
          )]) begin
        clean_found = 1'b1;
        clean_slot  = VpWbbSlotWidth'(i);
      end
    end
  end

  // Land the queue head
  logic    fill_read;
  logic    clean_write;
  logic    piggyback;
  logic    landing;
  vp_row_t land_row;

  always_comb begin
    wbb_valid_d = wbb_valid_q;
    wbb_dirty_d = wbb_dirty_q;
    wbb_used_d = wbb_used_q;
    wbb_set_d = wbb_set_q;
    wbb_write = 1'b0;
    wbb_write_slot = head_slot;
    wbb_write_row = '0;
    fill_wait_d = 1'b0;
    fill_slot_d = fill_slot_q;
    fill_read = 1'b0;
    clean_write = 1'b0;
    piggyback = 1'b0;
    landing = 1'b0;
    head_pop_o = 1'b0;
    head_discard_o = 1'b0;
    lfsr_d = lfsr_q;
    land_row = head_hit ? wbb_row(head_slot) : bank_rdata[bank_of(head_i.set)];

    if (sweep_busy_q || sweep_start_i) begin
      head_pop_o = head_valid_i;
      head_discard_o = head_valid_i;
      if (sweep_start_i) begin
        wbb_valid_d = '0;
        wbb_dirty_d = '0;
      end
    end else if (head_valid_i && !enable_i) begin
      head_pop_o = 1'b1;
      head_discard_o = 1'b1;
    end else if (fill_wait_q || (head_valid_i && head_hit)) begin
      landing = 1'b1;
      head_pop_o = 1'b1;
      wbb_write = 1'b1;
      wbb_write_slot = fill_wait_q ? fill_slot_q : head_slot;
      wbb_write_row = vp_apply(land_row, head_i, lfsr_q);
      wbb_valid_d[wbb_write_slot] = 1'b1;
      wbb_dirty_d[wbb_write_slot] = 1'b1;
      wbb_set_d[wbb_write_slot] = head_i.set;
      wbb_used_d[wbb_write_slot] = 1'b1;
      if (&(wbb_used_d | ~wbb_valid_d)) begin
        wbb_used_d = '0;
        wbb_used_d[wbb_write_slot] = 1'b1;
      end
      if (head_i.op == OP_TRAIN) begin
        lfsr_d = vp_lfsr_next(lfsr_q);
      end
    end else if (head_valid_i && free_found) begin
      // Ride on a lookup of the same set, else take a free bank cycle
      piggyback = s1_read && s1_set_i == head_i.set;
      if (piggyback || !bank_taken[bank_of(head_i.set)]) begin
        fill_read = !piggyback;
        fill_wait_d = 1'b1;
        fill_slot_d = free_slot;
        wbb_valid_d[free_slot] = 1'b0;
      end
    end else if (head_valid_i && clean_found) begin
      clean_write = 1'b1;
      wbb_dirty_d[clean_slot] = 1'b0;
    end
  end

  // Sweep one row of every bank per cycle
  always_comb begin
    sweep_busy_d = sweep_busy_q;
    sweep_row_d  = sweep_row_q;
    if (sweep_start_i) begin
      sweep_busy_d = 1'b1;
      sweep_row_d  = '0;
    end else if (sweep_busy_q) begin
      sweep_row_d = sweep_row_q + 1'b1;
      if (sweep_row_q == VpRowWidth'(VpRows - 1)) begin
        sweep_busy_d = 1'b0;
      end
    end
  end

  // Drive the banks
  always_comb begin
    for (int b = 0; b < VpBanks; b++) begin
      bank_ce[b] = 1'b0;
      bank_we[b] = 1'b0;
      bank_addr[b] = row_of(s1_set_i);
      bank_wdata[b] = '0;
      if (sweep_busy_q) begin
        bank_ce[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = sweep_row_q;
      end else if (s1_read && bank_of(s1_set_i) == VpBankWidth'(b)) begin
        bank_ce[b] = 1'b1;
      end else if (fill_read && bank_of(head_i.set) == VpBankWidth'(b)) begin
        bank_ce[b]   = 1'b1;
        bank_addr[b] = row_of(head_i.set);
      end else if (clean_write && bank_of(wbb_set_q[clean_slot]) == VpBankWidth'(b)) begin
        bank_ce[b] = 1'b1;
        bank_we[b] = 1'b1;
        bank_addr[b] = row_of(wbb_set_q[clean_slot]);
        bank_wdata[b] = wbb_row(clean_slot);
      end
    end
  end

  for (genvar b = 0; b < VpBanks; b++) begin : g_bank
    for (genvar m = 0; m < WideSlices; m++) begin : g_wide
      sbp_sram_sp #(
          .Depth(VpRows),
          .Width(VpWideMacroBits)
      ) u_macro (
          .clk_i  (clk_i),
          .ce_i   (bank_ce[b]),
          .we_i   (bank_we[b]),
          .addr_i (bank_addr[b]),
          .wdata_i(bank_wdata[b][m*VpWideMacroBits+:VpWideMacroBits]),
          .rdata_o(bank_rdata[b][m*VpWideMacroBits+:VpWideMacroBits])
      );
    end
    sbp_sram_sp #(
        .Depth(VpRows),
        .Width(VpNarrowMacroBits)
    ) u_macro_tail (
        .clk_i  (clk_i),
        .ce_i   (bank_ce[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b][WideSlices*VpWideMacroBits+:VpNarrowMacroBits]),
        .rdata_o(bank_rdata[b][WideSlices*VpWideMacroBits+:VpNarrowMacroBits])
    );
  end

  // Capture the lookup view at the end of S2
  logic                      s2_install;
  logic                      s3_from_wbb_d;
  logic [VpWbbSlotWidth-1:0] s3_slot_d;

  assign s2_install = landing && fill_wait_q && head_i.set == s2_set_i;
  assign s3_from_wbb_d = |s2_match || s2_install;
  assign s3_slot_d = s2_install ? fill_slot_q : s2_slot;

  always_ff @(posedge clk_i) begin
    s3_macro_q <= bank_rdata[bank_of(s2_set_i)];
    s3_slot_q  <= s3_slot_d;
    if (wbb_write) begin
      wbb_narrow_q[wbb_write_slot] <= wbb_write_row.narrow;
      wbb_wide_q[wbb_write_slot]   <= wbb_write_row.wide;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbb_valid_q <= '0;
      wbb_dirty_q <= '0;
      wbb_used_q <= '0;
      wbb_set_q <= '0;
      fill_wait_q <= 1'b0;
      fill_slot_q <= '0;
      sweep_busy_q <= 1'b1;
      sweep_row_q <= '0;
      lfsr_q <= VpLfsrSeed;
      s3_from_wbb_q <= 1'b0;
    end else begin
      wbb_valid_q <= wbb_valid_d;
      wbb_dirty_q <= wbb_dirty_d;
      wbb_used_q <= wbb_used_d;
      wbb_set_q <= wbb_set_d;
      fill_wait_q <= fill_wait_d && !sweep_start_i;
      fill_slot_q <= fill_slot_d;
      sweep_busy_q <= sweep_busy_d;
      sweep_row_q <= sweep_row_d;
      lfsr_q <= lfsr_d;
      s3_from_wbb_q <= s3_from_wbb_d;
    end
  end

  assign s3_row_o = s3_from_wbb_q ? wbb_row(s3_slot_q) : s3_macro_q;
  assign sweep_busy_o = sweep_busy_q;
  assign perf_sram_rd_o = (s1_read ? 3'd3 : 3'd0) + (fill_read ? 3'd3 : 3'd0);

  // A lookup that skipped the macro must find its set in the buffer
`ifdef SBP_ASSERT_ON
  logic s2_skipped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_skipped_q <= 1'b0;
    end else begin
      s2_skipped_q <= s1_look_i && s1_hit;
    end
  end

  `SBP_ASSERT(SkippedLookupBuffered_A, s2_skipped_q && s2_look_i |-> |s2_match)
`endif
  `SBP_ASSERT(RowFitsMacros_A, VpRowBits == WideSlices * VpWideMacroBits + VpNarrowMacroBits)
  `SBP_ASSERT_NEVER(BufferSetTwice_A, head_valid_i && !$onehot0(head_match))
  `SBP_ASSERT_NEVER(FillWithoutHead_A, fill_wait_q && !head_valid_i && !sweep_busy_q)
  `SBP_ASSERT_NEVER(FillHitsBuffer_A, fill_wait_q && head_hit && !sweep_busy_q)
  `SBP_ASSERT_KNOWN(PopKnown_A, head_pop_o)
  `SBP_ASSERT_NEVER(SweepWhileRead_A, sweep_busy_q && s1_read)

endmodule
