// Value store landing proof harness

module sbp_vp_landing_formal
  import sbp_pkg::*;
  import sbp_vp_pkg::*;
(
    input logic                         clk_i,
    input vp_row_t                      row_i,
    input vp_train_t                    head_i,
    input vp_train_t                    second_i,
    input logic       [VpLfsrWidth-1:0] lfsr_i,
    input vp_pt_entry_t                 head_pt_i,
    input vp_pt_entry_t                 second_pt_i
);

  // Find two valid ways of a row that hold one load
  function automatic logic row_unique(vp_row_t row);
    vp_meta_t meta[VpWays];
    for (int w = 0; w < VpNarrowWays; w++) begin
      meta[w] = row.narrow[w].meta;
    end
    meta[VpWideWay] = row.wide.meta;
    for (int a = 0; a < VpWays; a++) begin
      for (int b = a + 1; b < VpWays; b++) begin
        if (meta[a].valid && meta[b].valid && meta[a].tag == meta[b].tag &&
            meta[a].offset == meta[b].offset) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Take one way of another row, with the wide way's keep field
  function automatic vp_row_t merge_way(vp_row_t row, vp_row_t other, logic [VpWayWidth-1:0] way);
    vp_row_t merged;
    merged = row;
    if (way == VpWayWidth'(VpWideWay)) begin
      merged.keep = other.keep;
      merged.wide = other.wide;
    end else begin
      merged.narrow[way] = other.narrow[way];
    end
    return merged;
  endfunction

  // Land the head alone, or the head and the second of one set when both keep their own ways or
  // the second loses the wide way
  vp_landing_t land_head;
  vp_landing_t land_second;
  logic        pair_keep;
  logic        pair_lose;
  logic        pair;
  vp_row_t     pair_row;

  always_comb begin
    land_head = vp_apply(row_i, head_i, lfsr_i, head_pt_i);
    land_second = vp_apply(row_i, second_i, vp_lfsr_next(lfsr_i), second_pt_i);
    pair_keep = land_second.keeps && land_head.way != land_second.way;
    pair_lose = land_second.wants && (land_head.wide || land_second.loses) &&
        (second_i.tag != head_i.tag || second_i.offset != head_i.offset);
    pair = land_head.train && land_second.train && second_i.set == head_i.set &&
        land_head.keeps && (pair_keep || pair_lose);
  end

  // Merge the pair as the store does
  always_comb begin
    pair_row = merge_way(land_head.row, land_second.row, land_second.way);
    if (pair_lose) begin
      pair_row = land_head.row;
      if (land_second.hit) begin
        pair_row = merge_way(land_head.row, land_second.row, land_second.way);
      end
      if (land_head.wide) begin
        pair_row.keep = VpKeepMax - 1'b1;
      end else begin
        pair_row.keep = land_second.row.keep;
        pair_row.wide = land_second.row.wide;
      end
    end
  end

  // Check that a row with one entry per load keeps it after every landing
  always_comb begin
    assume (row_unique(row_i));
  end

  LandingUnique_A :
  assert property (@(posedge clk_i) row_unique(land_head.row));
  PairUnique_A :
  assert property (@(posedge clk_i) !pair || row_unique(pair_row));

endmodule
