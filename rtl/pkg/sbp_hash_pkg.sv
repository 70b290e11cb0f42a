// Table index and tag functions

// Every function slices fields out of whole addresses and rows, so most of
// their arguments are only partly used.
/* verilator lint_off UNUSEDSIGNAL */
package sbp_hash_pkg;

  import sbp_pkg::*;

  localparam int unsigned BimBankWidth = 2;
  localparam int unsigned IttIdxWidth = 8;
  localparam int unsigned IttRowWidth[IttTables] = '{7, 7, 8};

  typedef logic [BtbSetWidth-1:0] btb_set_t;
  typedef logic [BtbBankWidth-1:0] btb_bank_t;
  typedef logic [BtbRowWidth-1:0] btb_row_t;
  typedef logic [BtbTagWidth-1:0] btb_tag_t;
  typedef logic [BtbNearWidth-1:0] btb_near_t;
  typedef logic [TgtRowWidth-1:0] tgt_row_t;
  typedef logic [TgtTagWidth-1:0] tgt_tag_t;
  typedef logic [BimBankWidth-1:0] bim_bank_t;
  typedef logic [BimRowWidth-1:0] bim_row_t;
  typedef logic [TageIdxWidth-1:0] tage_idx_t;
  typedef logic [TageTagWidth-1:0] tage_tag_t;
  typedef logic [TageRowWidth-1:0] tage_row_t;
  typedef logic [IttIdxWidth-1:0] itt_idx_t;
  typedef logic [IttTagWidth-1:0] itt_tag_t;

  //--------------------------------------------------------------------------
  // Generic fold
  //--------------------------------------------------------------------------

  // XOR the low length bits of value into width-bit chunks, bit i to bit i mod width
  function automatic logic [15:0] fold_bits(logic [63:0] value, int unsigned length,
                                            int unsigned width);
    logic [15:0] result;
    result = '0;
    for (int unsigned i = 0; i < 64; i++) begin
      if (i < length) begin
        result[i%width] = result[i%width] ^ value[i];
      end
    end
    return result;
  endfunction

  //--------------------------------------------------------------------------
  // BTB
  //--------------------------------------------------------------------------

  function automatic btb_set_t btb_set(va_t pc);
    window_t window;
    window = window_of(pc);
    return window[BtbSetWidth-1:0];
  endfunction

  function automatic btb_bank_t btb_bank(va_t pc);
    btb_set_t set;
    set = btb_set(pc);
    return set[BtbBankWidth-1:0];
  endfunction

  function automatic btb_row_t btb_row(va_t pc);
    btb_set_t set;
    set = btb_set(pc);
    return set[BtbSetWidth-1:BtbBankWidth];
  endfunction

  // Fold the 33 window bits above the set index into 12 bits
  function automatic btb_tag_t btb_tag(va_t pc);
    window_t window;
    logic [63:0] upper;
    window = window_of(pc);
    upper  = 64'(window[WindowWidth-1:BtbSetWidth]);
    return btb_tag_t'(fold_bits(upper, WindowWidth - BtbSetWidth, BtbTagWidth));
  endfunction

  // Address of the instruction at a halfword offset of the window
  function automatic va_t branch_pc(va_t pc, offset_t offset);
    return {pc[VaWidth-1:WindowLsb], offset, 1'b0};
  endfunction

  // Near target: branch PC plus twice the signed halfword offset
  function automatic va_t near_target(va_t branch, btb_near_t near);
    va_t distance;
    distance = {{(VaWidth - BtbNearWidth - 1) {near[BtbNearWidth-1]}}, near, 1'b0};
    return branch + distance;
  endfunction

  // Signed halfword distance from branch to target, valid when near_fits
  function automatic btb_near_t near_offset(va_t branch, va_t target);
    va_t distance;
    distance = target - branch;
    return distance[BtbNearWidth:1];
  endfunction

  function automatic logic near_fits(va_t branch, va_t target);
    va_t distance;
    distance = target - branch;
    return (distance[VaWidth-1:BtbNearWidth] == '0) || (distance[VaWidth-1:BtbNearWidth] == '1);
  endfunction

  //--------------------------------------------------------------------------
  // Shared far-target table, bank = slot index
  //--------------------------------------------------------------------------

  function automatic tgt_row_t tgt_row(va_t pc);
    return tgt_row_t'(fold_bits(64'(window_of(pc)), WindowWidth, TgtRowWidth));
  endfunction

  function automatic tgt_tag_t tgt_tag(va_t pc);
    return tgt_tag_t'(fold_bits(64'(window_of(pc)), WindowWidth, TgtTagWidth));
  endfunction

  //--------------------------------------------------------------------------
  // Bimodal base
  //--------------------------------------------------------------------------

  function automatic bim_bank_t bim_bank(va_t pc);
    window_t window;
    window = window_of(pc);
    return window[BimBankWidth-1:0];
  endfunction

  function automatic bim_row_t bim_row(va_t pc);
    window_t window;
    window = window_of(pc);
    return window[BimBankWidth+:BimRowWidth];
  endfunction

  // Counter of the instruction at a halfword offset
  function automatic logic [1:0] bim_counter(logic [BimLineBits-1:0] line, offset_t offset);
    return line[2*offset+:2];
  endfunction

  //--------------------------------------------------------------------------
  // Tagged TAGE tables
  //--------------------------------------------------------------------------

  // Window bits rotated by the table number keep equal PCs apart across tables
  function automatic tage_idx_t tage_idx(int unsigned table_id, va_t pc, tage_idx_t fold);
    window_t   window;
    tage_idx_t high;
    window = window_of(pc);
    high   = window[2*TageIdxWidth-1:TageIdxWidth];
    high   = tage_idx_t'({high, high} >> (table_id % TageIdxWidth));
    return window[TageIdxWidth-1:0] ^ high ^ fold;
  endfunction

  function automatic tage_tag_t tage_tag(va_t pc, tage_tag_t fold);
    window_t window;
    window = window_of(pc);
    return window[TageIdxWidth+:TageTagWidth] ^
        window[TageIdxWidth+TageTagWidth+:TageTagWidth] ^ fold;
  endfunction

  function automatic logic tage_bank(tage_idx_t idx);
    return idx[0];
  endfunction

  function automatic tage_row_t tage_row(tage_idx_t idx);
    return idx[TageIdxWidth-1:1];
  endfunction

  //--------------------------------------------------------------------------
  // ITTAGE, path_hist bit 0 is the newest
  //--------------------------------------------------------------------------

  function automatic itt_idx_t itt_idx(int unsigned table_id, va_t pc, path_hist_t path);
    window_t window;
    int unsigned width;
    logic [15:0] result;
    width = IttRowWidth[table_id];
    window = window_of(pc);
    result = fold_bits(64'(window[2*IttIdxWidth-1:0]), 2 * width, width) ^
        fold_bits(path, IttPathLen[table_id], width);
    return itt_idx_t'(result);
  endfunction

  function automatic itt_tag_t itt_tag(int unsigned table_id, va_t pc, path_hist_t path);
    window_t window;
    logic [15:0] first;
    logic [15:0] second;
    window = window_of(pc);
    first  = fold_bits(path, IttPathLen[table_id], IttTagWidth);
    second = fold_bits(path, IttPathLen[table_id], IttTagWidth - 1);
    return window[IttIdxWidth+:IttTagWidth] ^ first[IttTagWidth-1:0] ^
        {second[IttTagWidth-2:0], 1'b0};
  endfunction

endpackage
/* verilator lint_on UNUSEDSIGNAL */
