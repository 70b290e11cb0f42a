// Value predictor definitions

package sbp_vp_pkg;
  import sbp_pkg::*;

  // Entry fields
  localparam int unsigned VpStrideWidth = 16;
  localparam int unsigned VpRunWidth = 9;
  localparam int unsigned VpHistValues = 4;
  localparam int unsigned VpRankWidth = 2;
  localparam int unsigned VpPatternWidth = 6;
  // verilator lint_off UNUSEDPARAM
  // The pattern table is not built yet. Its size is counted by the storage script.
  localparam int unsigned VpPatternEntries = 64;
  localparam int unsigned VpPatternCtrWidth = 3;
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned VpChooserWidth = 2;
  localparam logic [VpConfWidth-1:0] VpConfMax = '1;

  // Storage: a set per row, set low bits pick the bank
  localparam int unsigned VpBanks = 4;
  localparam int unsigned VpBankWidth = 2;
  localparam int unsigned VpRows = 256;
  localparam int unsigned VpRowWidth = 8;
  localparam int unsigned VpMacroBits = 256;
  localparam int unsigned VpMacrosPerBank = 3;
  localparam int unsigned VpLineBits = VpMacrosPerBank * VpMacroBits;
  localparam int unsigned VpTagLsb = VpSetWidth;

  // Buffers and queues
  localparam int unsigned VpWbbSlots = 8;
  localparam int unsigned VpWbbSlotWidth = 3;
  localparam int unsigned VpTrainDepth = 16;
  localparam int unsigned VpTrainPtrWidth = 4;
  localparam int unsigned VpDropMarks = 4;
  localparam int unsigned VpResetPorts = WritebackPorts;
  localparam int unsigned VpEnqueuePorts = CommitLanes + VpResetPorts;
  localparam int unsigned VpCountWidth = 7;
  localparam int unsigned VpDropCountWidth = 8;

  // Confidence steps
  localparam int unsigned VpLfsrWidth = 16;
  localparam logic [VpLfsrWidth-1:0] VpLfsrSeed = 16'hACE1;
  localparam logic [VpLfsrWidth-1:0] VpLfsrTaps = 16'hB400;

  typedef struct packed {
    logic [VpSetWidth-1:0] set;
    logic [VpWayWidth-1:0] way;
  } vp_entry_id_t;

  // Released prediction inserted into the tracker at S5
  typedef struct packed {
    logic         valid;
    ftq_idx_t     ftq_idx;
    offset_t      offset;
    value_t       value;
    vp_entry_id_t entry;
  } vp_release_t;

  // Validation outcome returned to the predictor
  typedef struct packed {
    logic         valid;
    logic         correct;
    vp_entry_id_t entry;
  } vp_verdict_t;

  typedef logic [VpSetWidth-1:0] vp_set_idx_t;
  typedef logic [VpTagWidth-1:0] vp_tag_t;
  typedef logic [VpCountWidth-1:0] vp_count_t;

  typedef enum logic [1:0] {
    STRIDE_INIT      = 2'd0,
    STRIDE_TRANSIENT = 2'd1,
    STRIDE_STEADY    = 2'd2
  } stride_state_e;

  // Fields shared by narrow and wide ways
  typedef struct packed {
    logic                                     valid;
    vp_tag_t                                  tag;
    offset_t                                  offset;
    logic [VpConfWidth-1:0]                   conf;
    logic [VpChooserWidth-1:0]                chooser;
    stride_state_e                            state;
    logic [VpStrideWidth-1:0]                 stride;
    logic [VpRunWidth-1:0]                    run;
    logic [VpRunWidth-1:0]                    run_limit;
    logic [VpHistValues-1:0][VpRankWidth-1:0] rank;
    logic [VpPatternWidth-1:0]                pattern;
  } vp_meta_t;

  typedef struct packed {
    vp_meta_t                                  meta;
    logic [VpHistValues-1:0][VpNarrowBits-1:0] values;
  } vp_narrow_t;

  typedef struct packed {
    vp_meta_t                      meta;
    logic [VpHistValues-1:0][63:0] values;
  } vp_wide_t;

  // One set as stored in a macro row
  typedef struct packed {
    vp_wide_t                      wide;
    vp_narrow_t [VpNarrowWays-1:0] narrow;
  } vp_row_t;

  // verilator lint_off UNUSEDPARAM
  // Checked against the macro tiling by an assertion in the store.
  localparam int unsigned VpRowBits = $bits(vp_row_t);
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned VpNarrowPartBits = VpNarrowWays * $bits(vp_narrow_t);

  // A way widened to full values for training and prediction
  typedef struct packed {
    vp_meta_t                      meta;
    logic [VpHistValues-1:0][63:0] values;
  } vp_entry_t;

  typedef enum logic {
    OP_TRAIN = 1'b0,
    OP_RESET = 1'b1
  } vp_op_e;

  // Training queue entry
  typedef struct packed {
    vp_op_e                op;
    vp_set_idx_t           set;
    vp_tag_t               tag;
    offset_t               offset;
    logic [VpWayWidth-1:0] way;
    value_t                value;
    logic                  owned;
    logic                  mark;
  } vp_train_t;

  // In-flight record of one FTQ entry
  typedef struct packed {
    logic                          valid;
    vp_set_idx_t                   set;
    vp_tag_t                       tag;
    offset_t                       start_off;
    offset_t                       end_off;
    logic [VpLoadsPerBlock-1:0]    slot_valid;
    offset_t [VpLoadsPerBlock-1:0] slot_off;
  } vp_record_t;

  // Helpers
  // verilator lint_off UNUSEDSIGNAL
  // Helpers take whole addresses, values and rows and use only the bits they need.
  function automatic vp_set_idx_t vp_set_of(va_t pc);
    return pc[WindowLsb+:VpSetWidth];
  endfunction

  function automatic vp_tag_t vp_tag_of(va_t pc);
    return pc[WindowLsb+VpTagLsb+:VpTagWidth];
  endfunction

  function automatic logic vp_is_narrow(value_t value);
    return (&value[63:VpNarrowBits-1]) || !(|value[63:VpNarrowBits-1]);
  endfunction

  function automatic value_t vp_sext_narrow(logic [VpNarrowBits-1:0] value);
    return {{(64 - VpNarrowBits) {value[VpNarrowBits-1]}}, value};
  endfunction

  function automatic vp_entry_t vp_widen(vp_narrow_t narrow);
    vp_entry_t entry;
    entry.meta = narrow.meta;
    for (int i = 0; i < VpHistValues; i++) begin
      entry.values[i] = vp_sext_narrow(narrow.values[i]);
    end
    return entry;
  endfunction

  // Values that do not fit a narrow way are replaced by the newest value
  function automatic vp_narrow_t vp_narrow_from(vp_entry_t entry, value_t newest);
    vp_narrow_t narrow;
    narrow.meta = entry.meta;
    for (int i = 0; i < VpHistValues; i++) begin
      if (vp_is_narrow(entry.values[i])) begin
        narrow.values[i] = entry.values[i][VpNarrowBits-1:0];
      end else begin
        narrow.values[i] = newest[VpNarrowBits-1:0];
      end
    end
    return narrow;
  endfunction

  function automatic value_t vp_last_value(vp_entry_t entry);
    value_t last;
    last = entry.values[0];
    for (int i = 0; i < VpHistValues; i++) begin
      if (entry.meta.rank[i] == '0) begin
        last = entry.values[i];
      end
    end
    return last;
  endfunction

  function automatic value_t vp_sext_stride(logic [VpStrideWidth-1:0] stride);
    return {{(64 - VpStrideWidth) {stride[VpStrideWidth-1]}}, stride};
  endfunction

  // Low LFSR bits that must be zero for a confidence step from each level
  function automatic logic vp_conf_step(logic [VpConfWidth-1:0] conf, logic [VpLfsrWidth-1:0] lfsr);
    logic step;
    unique case (conf)
      3'd0: step = 1'b1;
      3'd1: step = lfsr[0] == 1'b0;
      3'd2, 3'd3: step = lfsr[1:0] == 2'b00;
      3'd4, 3'd5: step = lfsr[2:0] == 3'b000;
      3'd6: step = lfsr[3:0] == 4'b0000;
      default: step = 1'b0;
    endcase
    return step;
  endfunction

  function automatic logic [VpLfsrWidth-1:0] vp_lfsr_next(logic [VpLfsrWidth-1:0] lfsr);
    return (lfsr >> 1) ^ (lfsr[0] ? VpLfsrTaps : '0);
  endfunction

  // Stride component training of one way
  function automatic vp_entry_t vp_train_entry(vp_entry_t entry, logic hit, vp_tag_t tag,
                                               offset_t offset, value_t value,
                                               logic [VpLfsrWidth-1:0] lfsr);
    vp_entry_t                    next;
    value_t                       last;
    value_t                       delta;
    logic                         delta_fits;
    logic                         correct;
    logic      [VpHistValues-1:0] same;
    logic      [ VpRankWidth-1:0] slot;
    logic                         found;
    logic      [ VpRankWidth-1:0] promoted;

    next = entry;
    if (!hit) begin
      next.meta.valid = 1'b1;
      next.meta.tag = tag;
      next.meta.offset = offset;
      next.meta.conf = '0;
      next.meta.chooser = '0;
      next.meta.state = STRIDE_INIT;
      next.meta.stride = '0;
      next.meta.run = '0;
      next.meta.run_limit = '1;
      next.meta.pattern = '0;
      for (int i = 0; i < VpHistValues; i++) begin
        next.meta.rank[i] = VpRankWidth'(i);
        next.values[i] = value;
      end
      return next;
    end

    // Compare with the stride prediction
    last = vp_last_value(entry);
    delta = value - last;
    delta_fits = (&delta[63:VpStrideWidth-1]) || !(|delta[63:VpStrideWidth-1]);
    correct = entry.meta.state != STRIDE_INIT && delta == vp_sext_stride(entry.meta.stride);

    // A break of a steady stride ends the run, and its length limits the next run's releases
    if (correct) begin
      next.meta.state = STRIDE_STEADY;
      if (entry.meta.run != '1) begin
        next.meta.run = entry.meta.run + 1'b1;
      end
      if (entry.meta.conf != VpConfMax && vp_conf_step(entry.meta.conf, lfsr)) begin
        next.meta.conf = entry.meta.conf + 1'b1;
      end
    end else begin
      next.meta.conf = '0;
      next.meta.run  = '0;
      if (entry.meta.state == STRIDE_STEADY) begin
        next.meta.run_limit = entry.meta.run;
      end
      if (delta_fits) begin
        next.meta.stride = delta[VpStrideWidth-1:0];
        next.meta.state  = STRIDE_TRANSIENT;
      end else begin
        next.meta.stride = '0;
        next.meta.state  = STRIDE_INIT;
      end
    end

    // Keep the last four distinct values
    found = 1'b0;
    slot  = '0;
    for (int i = 0; i < VpHistValues; i++) begin
      same[i] = entry.values[i] == value;
    end
    for (int i = VpHistValues - 1; i >= 0; i--) begin
      if (same[i]) begin
        found = 1'b1;
        slot  = VpRankWidth'(i);
      end
    end
    if (!found) begin
      for (int i = 0; i < VpHistValues; i++) begin
        if (entry.meta.rank[i] == VpRankWidth'(VpHistValues - 1)) begin
          slot = VpRankWidth'(i);
        end
      end
    end
    next.values[slot] = value;
    promoted = entry.meta.rank[slot];
    for (int i = 0; i < VpHistValues; i++) begin
      if (entry.meta.rank[i] < promoted) begin
        next.meta.rank[i] = entry.meta.rank[i] + 1'b1;
      end
    end
    next.meta.rank[slot] = '0;
    return next;
  endfunction

  // Widen one way of a row
  function automatic vp_entry_t vp_way_entry(vp_row_t row, logic [VpWayWidth-1:0] way);
    if (way == VpWayWidth'(VpWideWay)) begin
      return vp_entry_t'(row.wide);
    end
    return vp_widen(row.narrow[way]);
  endfunction

  // Narrow victim: first invalid way, else the lowest confidence, lowest way on a tie
  function automatic logic [VpWayWidth-1:0] vp_narrow_victim(vp_row_t row);
    logic [ VpWayWidth-1:0] victim;
    logic [VpConfWidth-1:0] lowest;
    logic                   found;
    victim = '0;
    lowest = VpConfMax;
    found  = 1'b0;
    for (int i = 0; i < VpNarrowWays; i++) begin
      if (!found && !row.narrow[i].meta.valid) begin
        victim = VpWayWidth'(i);
        found  = 1'b1;
      end
    end
    if (!found) begin
      victim = '0;
      lowest = row.narrow[0].meta.conf;
      for (int i = 1; i < VpNarrowWays; i++) begin
        if (row.narrow[i].meta.conf < lowest) begin
          victim = VpWayWidth'(i);
          lowest = row.narrow[i].meta.conf;
        end
      end
    end
    return victim;
  endfunction

  // Apply one queued operation to a row
  function automatic vp_row_t vp_apply(vp_row_t row, vp_train_t op, logic [VpLfsrWidth-1:0] lfsr);
    vp_row_t                      next;
    logic      [VpNarrowWays-1:0] narrow_hit;
    logic                         wide_hit;
    logic      [  VpWayWidth-1:0] hit_way;
    logic      [  VpWayWidth-1:0] dest;
    vp_entry_t                    trained;

    next = row;
    if (op.op == OP_RESET) begin
      if (op.way == VpWayWidth'(VpWideWay)) begin
        next.wide.meta.conf = '0;
      end else begin
        next.narrow[op.way].meta.conf = '0;
      end
      return next;
    end

    // Find the entry of this load in either table
    hit_way = '0;
    for (int i = 0; i < VpNarrowWays; i++) begin
      narrow_hit[i] = row.narrow[i].meta.valid && row.narrow[i].meta.tag == op.tag &&
          row.narrow[i].meta.offset == op.offset;
      if (narrow_hit[i]) begin
        hit_way = VpWayWidth'(i);
      end
    end
    wide_hit = row.wide.meta.valid && row.wide.meta.tag == op.tag &&
        row.wide.meta.offset == op.offset;
    if (wide_hit) begin
      hit_way = VpWayWidth'(VpWideWay);
    end

    trained = vp_train_entry(vp_way_entry(row, hit_way), |narrow_hit || wide_hit, op.tag, op.offset,
                             op.value, lfsr);

    // Write the table that fits the value and invalidate the other copy
    if (vp_is_narrow(op.value)) begin
      dest = |narrow_hit ? hit_way : vp_narrow_victim(row);
      next.narrow[dest] = vp_narrow_from(trained, op.value);
      if (wide_hit) begin
        next.wide.meta.valid = 1'b0;
      end
    end else begin
      next.wide = vp_wide_t'(trained);
      for (int i = 0; i < VpNarrowWays; i++) begin
        if (narrow_hit[i]) begin
          next.narrow[i].meta.valid = 1'b0;
        end
      end
    end
    return next;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
