// Update engine types and row functions

// The row functions take whole operations and widened counters, so parts of
// their arguments and locals are left unused on purpose.
/* verilator lint_off UNUSEDSIGNAL */
package sbp_upd_pkg;

  import sbp_pkg::*;

  // Per-table lanes of the update queue
  localparam int unsigned LaneBtb = 0;
  localparam int unsigned LaneBim = 1;
  localparam int unsigned LaneTage = 2;
  localparam int unsigned LaneItt = LaneTage + TageTables;
  localparam int unsigned NumLanes = LaneItt + IttTables;

  // Far-target write queue per target-table bank
  localparam int unsigned TgtFifoDepth = 4;

  // TAGE counters and usefulness ageing
  localparam int unsigned UseAltWidth = 4;
  localparam int unsigned AgeThreshold = 256;
  localparam int unsigned AgeCountWidth = $clog2(AgeThreshold) + 1;
  localparam logic [TageCtrWidth-1:0] CtrWeakTaken = TageCtrWidth'(4);
  localparam logic [TageCtrWidth-1:0] CtrWeakNotTaken = TageCtrWidth'(3);

  // ITTAGE row index, the 128-entry tables use the low seven bits
  localparam int unsigned IttKeyWidth = 8;
  localparam int unsigned IttRows[IttTables] = '{128, 128, 256};

  // Write-back buffer row states
  typedef enum logic [1:0] {
    ROW_EMPTY = 2'd0,
    ROW_READ  = 2'd1,
    ROW_WAIT  = 2'd2,
    ROW_VALID = 2'd3
  } row_state_e;

  typedef enum logic [1:0] {
    STEP_KEEP = 2'd0,
    STEP_UP   = 2'd1,
    STEP_DOWN = 2'd2
  } step_e;

  //--------------------------------------------------------------------------
  // Operations stored per queue slot
  //--------------------------------------------------------------------------

  // Committed CFI as the BTB stores it
  typedef struct packed {
    logic                    valid;
    offset_t                 offset;
    cfi_kind_e               kind;
    logic                    rvc;
    logic                    has_target;
    logic                    is_far;
    logic [BtbNearWidth-1:0] distance;
    logic [VaWidth-2:0]      target;
  } btb_cfi_t;

  typedef struct packed {
    logic [BtbSetWidth-1:0]  set;
    logic [BtbTagWidth-1:0]  tag;
    btb_cfi_t [NumSlots-1:0] cfi;
    logic [NumSlots-1:0]     stale;
    offset_t [NumSlots-1:0]  stale_off;
    logic                    has_load;
    logic [TgtRowWidth-1:0]  tgt_row;
    logic [TgtTagWidth-1:0]  tgt_tag;
  } btb_op_t;

  typedef struct packed {
    logic    valid;
    offset_t offset;
    logic    taken;
  } bim_cond_t;

  typedef struct packed {
    logic [BimKeyWidth-1:0]   key;
    bim_cond_t [NumSlots-1:0] cond;
  } bim_op_t;

  typedef struct packed {
    logic [TageIdxWidth-1:0]               idx;
    logic [TageTagWidth-1:0]               tag;
    logic                                  way;
    step_e [NumSlots-1:0]                  ctr_step;
    step_e [NumSlots-1:0]                  useful_step;
    step_e                                 use_alt_step;
    logic                                  alloc;
    logic [NumSlots-1:0][TageCtrWidth-1:0] alloc_ctr;
  } tage_op_t;

  typedef struct packed {
    logic [IttKeyWidth-1:0] idx;
    logic [IttTagWidth-1:0] tag;
    logic                   alloc;
    logic [VaWidth-2:0]     target;
  } itt_op_t;

  typedef struct packed {
    logic [TgtRowWidth-1:0] row;
    tgt_entry_t             entry;
  } tgt_write_t;

  typedef struct packed {
    logic [BtbLineBits-1:0] line;
    logic [TgtBanks-1:0]    tgt_valid;
    tgt_write_t [TgtBanks-1:0] tgt;
  } btb_result_t;

  typedef struct packed {
    logic [TageLineBits-1:0] line;
    logic                    installed;
    logic                    failed;
  } tage_result_t;

  //--------------------------------------------------------------------------
  // Counters
  //--------------------------------------------------------------------------

  function automatic logic [3:0] sat_step(logic [3:0] value, step_e step, logic [3:0] max);
    logic [3:0] result;
    result = value;
    if (step == STEP_UP && value != max) begin
      result = value + 1'b1;
    end else if (step == STEP_DOWN && value != '0) begin
      result = value - 1'b1;
    end
    return result;
  endfunction

  function automatic step_e step_toward(logic taken);
    return taken ? STEP_UP : STEP_DOWN;
  endfunction

  //--------------------------------------------------------------------------
  // BTB row
  //--------------------------------------------------------------------------

  // Tree PLRU in way 0's pad: bit 0 picks the pair, bits 1 and 2 the way in it
  function automatic logic [1:0] plru_victim(logic [2:0] plru);
    logic [1:0] way;
    if (!plru[0]) begin
      way = plru[1] ? 2'd1 : 2'd0;
    end else begin
      way = plru[2] ? 2'd3 : 2'd2;
    end
    return way;
  endfunction

  function automatic logic [2:0] plru_touch(logic [2:0] plru, logic [1:0] way);
    logic [2:0] result;
    result    = plru;
    result[0] = !way[1];
    if (!way[1]) begin
      result[1] = !way[0];
    end else begin
      result[2] = !way[0];
    end
    return result;
  endfunction

  function automatic btb_result_t btb_apply(logic [BtbLineBits-1:0] line, btb_op_t op);
    btb_way_t [BtbWays-1:0] ways;
    btb_way_t entry;
    logic [2:0] plru;
    logic hit;
    logic any_free;
    logic [1:0] way;
    logic [1:0] free_way;
    btb_slot_t [2*NumSlots-1:0] cand;
    logic [2*NumSlots-1:0] cand_tgt;
    btb_slot_t [NumSlots-1:0] pick;
    logic [NumSlots-1:0] pick_tgt;
    logic [NumSlots-1:0][0:0] pick_src;
    logic [NumSlots-1:0] taken_slots;
    btb_slot_t swap_slot;
    logic swap_tgt;
    logic [0:0] swap_src;
    int unsigned count;
    btb_result_t result;

    ways = line;
    plru = ways[0].pad;
    result.line = line;
    result.tgt_valid = '0;
    result.tgt = '0;

    // Find the tag or choose a way
    hit = 1'b0;
    way = '0;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (ways[w].valid && ways[w].tag == op.tag) begin
        hit = 1'b1;
        way = 2'(w);
      end
    end
    any_free = 1'b0;
    free_way = '0;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (!ways[w].valid) begin
        any_free = 1'b1;
        free_way = 2'(w);
      end
    end
    if (!hit) begin
      way = any_free ? free_way : plru_victim(plru);
    end

    // A block with nothing to hold takes no way
    if (!hit && !(op.cfi[0].valid || op.cfi[1].valid || op.has_load)) begin
      return result;
    end

    entry = ways[way];
    if (!hit) begin
      entry.valid = 1'b1;
      entry.tag   = op.tag;
      entry.slot  = '0;
      entry.hints = '0;
    end

    // Drop slots the block ran past without committing
    for (int s = 0; s < NumSlots; s++) begin
      for (int j = 0; j < NumSlots; j++) begin
        if (op.stale[j] && entry.slot[s].offset == op.stale_off[j]) begin
          entry.slot[s].valid = 1'b0;
        end
      end
    end

    // Committed CFIs first, then the surviving slots
    for (int i = 0; i < NumSlots; i++) begin
      cand[i].valid        = op.cfi[i].valid;
      cand[i].offset       = op.cfi[i].offset;
      cand[i].kind         = op.cfi[i].kind;
      cand[i].rvc          = op.cfi[i].rvc;
      cand[i].far          = op.cfi[i].is_far;
      cand[i].near         = op.cfi[i].distance;
      cand_tgt[i]          = op.cfi[i].has_target && op.cfi[i].is_far;
      cand[NumSlots+i]     = entry.slot[i];
      cand_tgt[NumSlots+i] = 1'b0;
    end

    // A refreshed slot keeps its target when the CFI was not taken
    for (int i = 0; i < NumSlots; i++) begin
      for (int j = 0; j < NumSlots; j++) begin
        if (op.cfi[j].valid && entry.slot[i].valid && entry.slot[i].offset == op.cfi[j].offset) begin
          cand[NumSlots+i].valid = 1'b0;
          if (!op.cfi[j].has_target) begin
            cand[j].far  = entry.slot[i].far;
            cand[j].near = entry.slot[i].near;
          end
        end
      end
    end

    pick     = '0;
    pick_tgt = '0;
    pick_src = '0;
    count    = 0;
    for (int c = 0; c < 2 * NumSlots; c++) begin
      if (cand[c].valid && count < NumSlots) begin
        pick[count]     = cand[c];
        pick_tgt[count] = cand_tgt[c];
        pick_src[count] = (c == 1) ? 1'b1 : 1'b0;
        count           = count + 1;
      end
    end

    // Keep the slots in offset order
    if (pick[0].valid && pick[1].valid && pick[0].offset > pick[1].offset) begin
      swap_slot   = pick[0];
      swap_tgt    = pick_tgt[0];
      swap_src    = pick_src[0];
      pick[0]     = pick[1];
      pick_tgt[0] = pick_tgt[1];
      pick_src[0] = pick_src[1];
      pick[1]     = swap_slot;
      pick_tgt[1] = swap_tgt;
      pick_src[1] = swap_src;
    end
    entry.slot = pick;

    // Hints follow the slots, the load hint is sticky
    entry.hints.has_cond = 1'b0;
    entry.hints.has_ind = 1'b0;
    entry.hints.has_far = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (pick[s].valid) begin
        entry.hints.has_cond = entry.hints.has_cond | (pick[s].kind == CFI_COND);
        entry.hints.has_ind  = entry.hints.has_ind | is_indirect(pick[s].kind);
        entry.hints.has_far  = entry.hints.has_far | pick[s].far;
      end
      taken_slots[s] = pick[s].valid && pick_tgt[s];
    end
    entry.hints.has_load = entry.hints.has_load | op.has_load;

    ways[way] = entry;
    ways[0].pad = plru_touch(plru, way);

    result.line = ways;
    for (int s = 0; s < NumSlots; s++) begin
      result.tgt_valid[s]        = taken_slots[s];
      result.tgt[s].row          = op.tgt_row;
      result.tgt[s].entry.valid  = 1'b1;
      result.tgt[s].entry.tag    = op.tgt_tag;
      result.tgt[s].entry.target = op.cfi[pick_src[s]].target;
    end
    return result;
  endfunction

  //--------------------------------------------------------------------------
  // Bimodal row
  //--------------------------------------------------------------------------

  function automatic logic [BimLineBits-1:0] bim_apply(logic [BimLineBits-1:0] line, bim_op_t op);
    logic [BimLineBits-1:0] result;
    logic [3:0] counter;
    result = line;
    for (int s = 0; s < NumSlots; s++) begin
      if (op.cond[s].valid) begin
        counter =
            sat_step({2'b00, result[2*op.cond[s].offset+:2]}, step_toward(op.cond[s].taken), 4'd3);
        result[2*op.cond[s].offset+:2] = counter[1:0];
      end
    end
    return result;
  endfunction

  //--------------------------------------------------------------------------
  // Tagged TAGE row
  //--------------------------------------------------------------------------

  function automatic tage_result_t tage_apply(logic [TageLineBits-1:0] line, tage_op_t op,
                                              logic age);
    tage_entry_t [TageWays-1:0] ways;
    logic [3:0] value;
    logic present;
    logic [TageWays-1:0] empty;
    logic [TageWays-1:0] idle;
    logic victim;
    tage_result_t result;

    ways             = line;
    result.installed = 1'b0;
    result.failed    = 1'b0;

    if (age) begin
      for (int w = 0; w < TageWays; w++) begin
        ways[w].useful = ways[w].useful >> 1;
      end
    end else begin
      // Counters and usefulness of the way that hit at prediction
      if (ways[op.way].valid && ways[op.way].tag == op.tag) begin
        for (int s = 0; s < NumSlots; s++) begin
          value = sat_step({1'b0, ways[op.way].ctr[s]}, op.ctr_step[s], 4'd7);
          ways[op.way].ctr[s] = value[TageCtrWidth-1:0];
        end
        for (int s = 0; s < NumSlots; s++) begin
          value = sat_step({2'b00, ways[op.way].useful}, op.useful_step[s], 4'd3);
          ways[op.way].useful = value[TageUsefulWidth-1:0];
        end
      end

      // Use-alt-on-new-allocation counter of the row
      value = sat_step(ways[0].pad[UseAltWidth-1:0], op.use_alt_step, 4'd15);
      ways[0].pad[UseAltWidth-1:0] = value;

      // Allocate in a free way, or decay both when neither is free
      if (op.alloc) begin
        present = 1'b0;
        for (int w = 0; w < TageWays; w++) begin
          empty[w] = !ways[w].valid;
          idle[w]  = ways[w].useful == '0;
          present  = present | (ways[w].valid && ways[w].tag == op.tag);
        end
        if (present) begin
          result.installed = 1'b1;
        end else if ((|empty) || (|idle)) begin
          victim = (|empty) ? !empty[0] : !idle[0];
          ways[victim].valid  = 1'b1;
          ways[victim].tag    = op.tag;
          ways[victim].ctr    = op.alloc_ctr;
          ways[victim].useful = '0;
          result.installed    = 1'b1;
        end else begin
          for (int w = 0; w < TageWays; w++) begin
            ways[w].useful = ways[w].useful - 1'b1;
          end
          result.failed = 1'b1;
        end
      end
    end

    result.line = ways;
    return result;
  endfunction

  //--------------------------------------------------------------------------
  // ITTAGE entry
  //--------------------------------------------------------------------------

  function automatic itt_entry_t itt_apply(itt_entry_t entry, itt_op_t op);
    itt_entry_t result;
    logic [3:0] value;
    result = entry;
    if (op.alloc) begin
      if (!entry.valid || !entry.useful || entry.tag == op.tag) begin
        result.valid  = 1'b1;
        result.tag    = op.tag;
        result.target = op.target;
        result.conf   = '0;
        result.useful = 1'b0;
        result.pad    = '0;
      end else begin
        result.useful = 1'b0;
      end
    end else if (entry.valid && entry.tag == op.tag) begin
      if (entry.target == op.target) begin
        value         = sat_step({2'b00, entry.conf}, STEP_UP, 4'd3);
        result.conf   = value[1:0];
        result.useful = 1'b1;
      end else if (entry.conf == '0) begin
        result.target = op.target;
      end else begin
        result.conf = entry.conf - 1'b1;
      end
    end
    return result;
  endfunction

endpackage
/* verilator lint_on UNUSEDSIGNAL */
