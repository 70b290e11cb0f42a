// Update write-back buffer

`include "sbp_assert.svh"

module sbp_upd_wbb
  import sbp_upd_pkg::*;
#(
    parameter int unsigned Entries = 4,
    parameter int unsigned Banks = 4,
    parameter int unsigned KeyWidth = 10,
    parameter int unsigned DataWidth = 256,
    parameter type req_t = logic,
    parameter type rsp_t = logic,
    localparam int unsigned BankShift = (Banks > 1) ? $clog2(Banks) : 0,
    localparam int unsigned RowWidth = KeyWidth - BankShift,
    localparam int unsigned RankWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned MaxFills = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Oldest operation of the lane
    input  logic                 op_valid_i,
    input  logic [ KeyWidth-1:0] op_key_i,
    input  logic                 op_ready_i,
    output logic                 op_hit_o,
    output logic [DataWidth-1:0] op_line_o,
    input  logic [DataWidth-1:0] op_line_i,
    output logic                 op_done_o,

    // Operation after it, whose row may be filled early
    input logic                pre_valid_i,
    input logic [KeyWidth-1:0] pre_key_i,

    // Bank ports, with the row a lookup read on each bank whose data is on rsp_i now
    output req_t [Banks-1:0] req_o,
    input  logic [Banks-1:0] gnt_i,
    input  rsp_t [Banks-1:0] rsp_i,

    // Rows that lookups take over the macro
    output logic [Entries-1:0]                fwd_valid_o,
    output logic [Entries-1:0][ KeyWidth-1:0] fwd_key_o,
    output logic [Entries-1:0][DataWidth-1:0] fwd_line_o,

    // Rows that read or wait for their data, and whether any row reads, waits or writes back
    output logic [Entries-1:0] fill_o,
    output logic               busy_o
);

  typedef logic [RankWidth-1:0] rank_t;
  typedef rank_t [Entries-1:0] rank_vec_t;

  logic [Banks-1:0]                req_valid;
  logic [Banks-1:0]                req_write;
  logic [Banks-1:0][ RowWidth-1:0] req_row;
  logic [Banks-1:0][DataWidth-1:0] req_wdata;
  logic [Banks-1:0][DataWidth-1:0] rdata;
  logic [Banks-1:0]                snoop_valid;
  logic [Banks-1:0][ RowWidth-1:0] snoop_row;

  // Map the bank ports
  for (genvar b = 0; b < Banks; b++) begin : g_port
    assign req_o[b].valid = req_valid[b];
    assign req_o[b].write = req_write[b];
    assign req_o[b].row   = req_row[b];
    assign req_o[b].wdata = req_wdata[b];
    assign rdata[b]       = rsp_i[b].data;
    assign snoop_valid[b] = rsp_i[b].lookup;
    assign snoop_row[b]   = rsp_i[b].row;
  end

  row_state_e [Entries-1:0]                state_q;
  row_state_e [Entries-1:0]                state_d;
  logic       [Entries-1:0]                dirty_q;
  logic       [Entries-1:0]                dirty_d;
  logic       [Entries-1:0]                evict_q;
  logic       [Entries-1:0]                evict_d;
  rank_vec_t                               rank_q;
  rank_vec_t                               rank_d;
  logic       [Entries-1:0][ KeyWidth-1:0] key_q;
  logic       [Entries-1:0][ KeyWidth-1:0] key_d;
  logic       [Entries-1:0][DataWidth-1:0] line_q;
  logic       [Entries-1:0][DataWidth-1:0] line_d;

  function automatic int unsigned bank_of(logic [KeyWidth-1:0] key);
    return int'(key) & (Banks - 1);
  endfunction

  function automatic logic [RowWidth-1:0] row_of(logic [KeyWidth-1:0] key);
    return RowWidth'(key >> BankShift);
  endfunction

  //--------------------------------------------------------------------------
  // Match the oldest operation
  //--------------------------------------------------------------------------

  logic [Entries-1:0] key_match;
  logic [Entries-1:0] pre_match;
  logic [Entries-1:0] row_hit;
  logic [Entries-1:0] row_empty;
  logic [Entries-1:0] row_busy;
  logic [Entries-1:0] row_spare;
  logic               fill_room;
  logic               evict_busy;

  for (genvar e = 0; e < Entries; e++) begin : g_match
    assign key_match[e] = (state_q[e] != ROW_EMPTY) && (key_q[e] == op_key_i);
    assign pre_match[e] = (state_q[e] != ROW_EMPTY) && (key_q[e] == pre_key_i);
    assign row_hit[e]   = key_match[e] && (state_q[e] == ROW_VALID);
    assign row_empty[e] = state_q[e] == ROW_EMPTY;
    assign row_busy[e]  = (state_q[e] == ROW_READ) || (state_q[e] == ROW_WAIT);
    assign row_spare[e] = (state_q[e] == ROW_VALID) && !(op_valid_i && key_match[e]);
  end

  // A reading row takes the data of a lookup that read the same row
  logic [Entries-1:0] row_snoop;

  for (genvar e = 0; e < Entries; e++) begin : g_snoop
    logic                lookup_valid;
    logic [RowWidth-1:0] lookup_row;
    logic [RowWidth-1:0] own_row;

    assign lookup_valid = snoop_valid[bank_of(key_q[e])];
    assign lookup_row = snoop_row[bank_of(key_q[e])];
    assign own_row = row_of(key_q[e]);
    assign row_snoop[e] = (state_q[e] == ROW_READ) && lookup_valid && (lookup_row == own_row);
  end

  assign fill_room  = $countones(row_busy) < MaxFills;
  assign evict_busy = |evict_q;
  assign fill_o     = row_busy;
  assign busy_o     = (|row_busy) || evict_busy;

  always_comb begin
    op_line_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (row_hit[e]) begin
        op_line_o = line_q[e];
      end
    end
  end

  assign op_hit_o  = op_valid_i && (|row_hit) && !flush_i;
  assign op_done_o = op_hit_o && op_ready_i;

  //--------------------------------------------------------------------------
  // Pick a row for a miss
  //--------------------------------------------------------------------------

  logic                 miss;
  logic                 pre_miss;
  logic [ KeyWidth-1:0] fill_key;
  logic                 any_empty;
  logic [RankWidth-1:0] first_empty;
  logic                 any_spare;
  logic [RankWidth-1:0] victim;

  // The current operation allocates first, the next one only in its place
  assign miss = op_valid_i && !(|key_match) && !flush_i && fill_room;
  assign pre_miss = pre_valid_i && !(|pre_match) && !flush_i && fill_room && !miss &&
      !(op_valid_i && pre_key_i == op_key_i);
  assign fill_key = miss ? op_key_i : pre_key_i;

  // Take an empty row, else the least recent valid row the current operation does not use
  always_comb begin
    any_empty   = 1'b0;
    first_empty = '0;
    any_spare   = 1'b0;
    victim      = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (row_empty[e]) begin
        any_empty   = 1'b1;
        first_empty = RankWidth'(e);
      end
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (row_spare[e] && (!any_spare || rank_q[e] > rank_q[victim])) begin
        any_spare = 1'b1;
        victim    = RankWidth'(e);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Bank requests, write-back ahead of the fill read
  //--------------------------------------------------------------------------

  logic [Banks-1:0]                req_is_write;
  logic [Banks-1:0][RankWidth-1:0] req_entry;

  always_comb begin
    req_valid  = '0;
    req_is_write = '0;
    req_entry    = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (state_q[e] == ROW_READ && !flush_i) begin
        req_valid[bank_of(key_q[e])] = 1'b1;
        req_entry[bank_of(key_q[e])] = RankWidth'(e);
      end
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (evict_q[e] && !flush_i) begin
        req_valid[bank_of(key_q[e])]  = 1'b1;
        req_is_write[bank_of(key_q[e])] = 1'b1;
        req_entry[bank_of(key_q[e])]    = RankWidth'(e);
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_req
    assign req_write[b] = req_is_write[b];
    assign req_row[b]   = row_of(key_q[req_entry[b]]);
    assign req_wdata[b] = line_q[req_entry[b]];
  end

  //--------------------------------------------------------------------------
  // Next state
  //--------------------------------------------------------------------------

  // Move one entry to the front of the replacement order
  function automatic rank_vec_t touch(rank_vec_t rank, int unsigned entry);
    rank_vec_t result;
    result = rank;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (rank[e] < rank[entry]) begin
        result[e] = rank[e] + 1'b1;
      end
    end
    result[entry] = '0;
    return result;
  endfunction

  always_comb begin
    state_d = state_q;
    dirty_d = dirty_q;
    evict_d = evict_q;
    rank_d  = rank_q;
    key_d   = key_q;
    line_d  = line_q;

    // Install read data a cycle after the grant or the lookup read
    for (int unsigned e = 0; e < Entries; e++) begin
      if (state_q[e] == ROW_WAIT || row_snoop[e]) begin
        state_d[e] = ROW_VALID;
        dirty_d[e] = 1'b0;
        line_d[e] = rdata[bank_of(key_q[e])];
        rank_d = touch(rank_d, e);
      end
    end

    // Grants
    for (int unsigned b = 0; b < Banks; b++) begin
      if (req_valid[b] && gnt_i[b]) begin
        if (req_is_write[b]) begin
          evict_d[req_entry[b]] = 1'b0;
          dirty_d[req_entry[b]] = 1'b0;
        end else if (!row_snoop[req_entry[b]]) begin
          state_d[req_entry[b]] = ROW_WAIT;
        end
      end
    end

    // Apply in place, and keep the row dirty when the write-back cycle changes it
    for (int unsigned e = 0; e < Entries; e++) begin
      if (op_done_o && row_hit[e]) begin
        line_d[e] = op_line_i;
        if (op_line_i != line_q[e]) begin
          dirty_d[e] = 1'b1;
        end
        rank_d = touch(rank_d, e);
      end
    end

    // Start a fill, or write back a dirty victim first
    if (miss || pre_miss) begin
      if (any_empty) begin
        state_d[first_empty] = ROW_READ;
        key_d[first_empty]   = fill_key;
      end else if (any_spare && !dirty_q[victim]) begin
        state_d[victim] = ROW_READ;
        key_d[victim]   = fill_key;
      end else if (any_spare && !evict_busy) begin
        evict_d[victim] = 1'b1;
      end
    end

    if (flush_i) begin
      state_d = {Entries{ROW_EMPTY}};
      dirty_d = '0;
      evict_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {Entries{ROW_EMPTY}};
      dirty_q <= '0;
      evict_q <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        rank_q[e] <= rank_t'(e);
      end
    end else begin
      state_q <= state_d;
      dirty_q <= dirty_d;
      evict_q <= evict_d;
      rank_q  <= rank_d;
    end
  end

  always_ff @(posedge clk_i) begin
    key_q  <= key_d;
    line_q <= line_d;
  end

  //--------------------------------------------------------------------------
  // Forwarding
  //--------------------------------------------------------------------------

  for (genvar e = 0; e < Entries; e++) begin : g_fwd
    assign fwd_valid_o[e] = state_q[e] == ROW_VALID;
    assign fwd_key_o[e]   = key_q[e];
    assign fwd_line_o[e]  = line_q[e];
  end

  //--------------------------------------------------------------------------
  // Assertions
  //--------------------------------------------------------------------------

`ifdef SBP_ASSERT_ON
  logic               keys_unique;
  logic [Entries-1:0] row_wait_snooped;

  // A granted read keeps lookups off its bank, so a waiting row never sees a lookup's data
  for (genvar e = 0; e < Entries; e++) begin : g_wait_snoop
    assign row_wait_snooped[e] = (state_q[e] == ROW_WAIT) && snoop_valid[bank_of(key_q[e])];
  end

  always_comb begin
    keys_unique = 1'b1;
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = i + 1; j < Entries; j++) begin
        if (state_q[i] != ROW_EMPTY && state_q[j] != ROW_EMPTY && key_q[i] == key_q[j]) begin
          keys_unique = 1'b0;
        end
      end
    end
  end

`endif

  `SBP_ASSERT(KeysUnique_A, keys_unique)
  `SBP_ASSERT(FillLimit_A, $countones(row_busy) <= MaxFills)
  `SBP_ASSERT(OneEvict_A, $onehot0(evict_q))
  `SBP_ASSERT(EvictOnlyDirty_A, (evict_q & ~dirty_q) == '0)
  `SBP_ASSERT(EvictValid_A, evict_q == (evict_q & fwd_valid_o))
  `SBP_ASSERT_KNOWN(ReqValidKnown_A, req_valid)
  `SBP_ASSERT(DoneNeedsHit_A, op_done_o |-> op_valid_i && (|row_hit))
  `SBP_ASSERT_NEVER(SnoopOnWaitingRow_A, |row_wait_snooped)
  `SBP_COVER(Evict_C, |(req_valid & req_write & gnt_i))
  `SBP_COVER(SnoopFill_C, |row_snoop)

endmodule
