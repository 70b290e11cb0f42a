// Tagged-table presence filter

`include "sbp_assert.svh"

module sbp_pwr_filter
  import sbp_pkg::*;
  import sbp_hash_pkg::*;
#(
    parameter int unsigned Tables  = TageTables,
    parameter int unsigned TagBits = 1
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       rst_ready_i,
    // Only the PC is used, because the read enable is formed in S1
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_req_t                                lookup_i,
    // The folds of tables past Tables are left unused at reduced size
    input  tage_folds_t                                folds_i,
    // Row, write flag and the valid and tag fields of each way are used
    input  tage_bank_req_t [Tables-1:0][TageBanks-1:0] bank_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [Tables-1:0][TageBanks-1:0] bank_gnt_i,
    // Only the tagged-table rows of the write-back buffer are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  upd_fwd_t                                   fwd_i,
    // A reduced filter leaves the bits of the other tables unused
    input  tage_install_t                              install_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       sweep_req_i,
    input  logic                                       test_en_i,
    output logic           [Tables-1:0]                present_o
);

  typedef logic [TagBits-1:0] short_tag_t;

  typedef struct packed {
    logic       valid;
    short_tag_t tag;
  } way_t;

  typedef way_t [TageWays-1:0] set_t;

  tage_entry_t [Tables-1:0][TageBanks-1:0][TageWays-1:0] write_ways;
  logic        [Tables-1:0][TageBanks-1:0]               write_en;
  logic        [Tables-1:0]                              table_clk_en;
  logic        [Tables-1:0]                              table_clk;
  tage_idx_t   [Tables-1:0]                              lookup_idx;
  tage_tag_t   [Tables-1:0]                              lookup_tag;
  logic        [Tables-1:0]                              set_may_hit;
  logic        [Tables-1:0]                              buffer_may_hit;

  // Decode the macro writes of the update engine
  for (genvar t = 0; t < Tables; t++) begin : g_write
    for (genvar b = 0; b < TageBanks; b++) begin : g_bank
      assign write_en[t][b] = bank_req_i[t][b].valid && bank_req_i[t][b].write && bank_gnt_i[t][b];
      assign write_ways[t][b] = bank_req_i[t][b].wdata;
    end
    assign table_clk_en[t] = (|write_en[t]) || sweep_req_i || !rst_ready_i;
  end

  // Keep a copy of the valid bit and low tag bits of every macro way
  for (genvar t = 0; t < Tables; t++) begin : g_table
    set_t [TageSets-1:0] set_q;

    // Clock the copy only in reset and in cycles that write it
    sbp_clock_gate u_clock_gate (
        .clk_i    (clk_i),
        .en_i     (table_clk_en[t]),
        .test_en_i(test_en_i),
        .clk_o    (table_clk[t])
    );

    always_ff @(posedge table_clk[t] or negedge rst_ni) begin
      if (!rst_ni) begin
        set_q <= '0;
      end else if (sweep_req_i) begin
        set_q <= '0;
      end else begin
        for (int unsigned b = 0; b < TageBanks; b++) begin
          if (write_en[t][b]) begin
            for (int unsigned w = 0; w < TageWays; w++) begin
              set_q[{
                bank_req_i[t][b].row, 1'(b)
              }][w] <=
              '{valid: write_ways[t][b][w].valid, tag: write_ways[t][b][w].tag[TagBits-1:0]};
            end
          end
        end
      end
    end

    // Look up the set of the S1 block
    assign lookup_idx[t] = tage_idx(t, lookup_i.pc, folds_i.idx[t]);
    assign lookup_tag[t] = tage_tag(lookup_i.pc, folds_i.tag[t]);

    always_comb begin
      set_t entry;
      entry = set_q[lookup_idx[t]];
      set_may_hit[t] = 1'b0;
      for (int unsigned w = 0; w < TageWays; w++) begin
        if (entry[w].valid && entry[w].tag == lookup_tag[t][TagBits-1:0]) begin
          set_may_hit[t] = 1'b1;
        end
      end
    end

    // A buffered row is what the lookup sees in S2, so match it in full
    always_comb begin
      buffer_may_hit[t] = 1'b0;
      for (int unsigned e = 0; e < UpdWbbEntries; e++) begin
        tage_entry_t [TageWays-1:0] line;
        line = fwd_i.tage[t][e].line;
        for (int unsigned w = 0; w < TageWays; w++) begin
          if (fwd_i.tage[t][e].valid && fwd_i.tage[t][e].idx == lookup_idx[t] && line[w].valid &&
              line[w].tag == lookup_tag[t]) begin
            buffer_may_hit[t] = 1'b1;
          end
        end
      end
    end
  end

  // An allocation reaches the buffer at the end of its cycle, after this
  // lookup's check, so its table is read in that cycle
  assign present_o = set_may_hit | buffer_may_hit | (install_i.valid ? install_i.set_mask[Tables-1:0] : '0);

  // Check the write decode
  for (genvar t = 0; t < Tables; t++) begin : g_assert
    for (genvar b = 0; b < TageBanks; b++) begin : g_bank
      `SBP_ASSERT_KNOWN(WriteKnown_A, write_en[t][b])
    end
  end
  `SBP_ASSERT(PresentKnown_A, lookup_i.valid |-> !$isunknown(present_o))

`ifdef SBP_ASSERT_ON
  // A table skipped in S1 finds no buffered row with the tag in S2, where the
  // lookup would have taken that row over the macro row
  logic      [Tables-1:0] skipped_q;
  tage_idx_t [Tables-1:0] skipped_idx_q;
  tage_tag_t [Tables-1:0] skipped_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skipped_q     <= '0;
      skipped_idx_q <= '0;
      skipped_tag_q <= '0;
    end else begin
      skipped_q     <= lookup_i.valid ? ~present_o : '0;
      skipped_idx_q <= lookup_idx;
      skipped_tag_q <= lookup_tag;
    end
  end

  for (genvar t = 0; t < Tables; t++) begin : g_skip_check
    for (genvar e = 0; e < UpdWbbEntries; e++) begin : g_entry
      tage_entry_t [TageWays-1:0] line;
      assign line = fwd_i.tage[t][e].line;
      `SBP_ASSERT_NEVER(SkippedTableHits_A,
                        skipped_q[t] && fwd_i.tage[t][e].valid &&
                        fwd_i.tage[t][e].idx == skipped_idx_q[t] &&
                        ((line[0].valid && line[0].tag == skipped_tag_q[t]) ||
                         (line[1].valid && line[1].tag == skipped_tag_q[t])))
    end
  end
`endif

  // Take at most the tables of the predictor
  if (Tables < 1 || Tables > TageTables) begin : g_bad_tables
    $error("presence filter needs 1 to %0d tables", TageTables);
  end

  // Every table must fit the flop array limit
  if (TageSets * TageWays * (TagBits + 1) > 4096) begin : g_too_large
    $error("presence filter table exceeds 4,096 flops");
  end

endmodule
