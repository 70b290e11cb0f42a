// Starboard-BPU shared definitions

package sbp_pkg;

  // Addresses and windows
  localparam int unsigned VaWidth = 48;
  localparam int unsigned WindowBytes = 32;
  localparam int unsigned WindowLsb = 5;
  localparam int unsigned WindowWidth = VaWidth - WindowLsb;
  localparam int unsigned HalfwordsPerWindow = 16;
  localparam int unsigned OffsetWidth = 4;
  localparam int unsigned NumSlots = 2;

  typedef logic [VaWidth-1:0] va_t;
  typedef logic [WindowWidth-1:0] window_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [63:0] value_t;

  // Fetch target queue
  localparam int unsigned FtqDepth = 48;
  localparam int unsigned FtqIdxWidth = 6;
  localparam int unsigned FtqAllocLimit = FtqDepth - 1;
  typedef logic [FtqIdxWidth-1:0] ftq_idx_t;

  // Micro-BTB
  localparam int unsigned UbtbEntries = 64;
  localparam int unsigned UbtbIdxWidth = 6;

  // Main BTB: 1,024 sets of 4 ways in four banks, a set per 256-bit row
  localparam int unsigned BtbWays = 4;
  localparam int unsigned BtbSets = 1024;
  localparam int unsigned BtbSetWidth = 10;
  localparam int unsigned BtbBanks = 4;
  localparam int unsigned BtbBankWidth = 2;
  localparam int unsigned BtbRows = 256;
  localparam int unsigned BtbRowWidth = 8;
  localparam int unsigned BtbTagWidth = 12;
  localparam int unsigned BtbNearWidth = 12;
  localparam int unsigned BtbWayBits = 64;
  localparam int unsigned BtbLineBits = BtbWays * BtbWayBits;

  // Shared far-target table: one 128-entry bank per slot
  localparam int unsigned TgtBanks = 2;
  localparam int unsigned TgtRows = 128;
  localparam int unsigned TgtRowWidth = 7;
  localparam int unsigned TgtTagWidth = 15;

  // Bimodal base: a row of 16 two-bit counters per window
  localparam int unsigned BimEntries = 16384;
  localparam int unsigned BimBanks = 4;
  localparam int unsigned BimRows = 256;
  localparam int unsigned BimRowWidth = 8;
  localparam int unsigned BimLineBits = 32;

  // Tagged TAGE tables: 512 sets of 2 ways, two banks of 256 rows each
  localparam int unsigned TageTables = 8;
  localparam int unsigned TageWays = 2;
  localparam int unsigned TageSets = 512;
  localparam int unsigned TageIdxWidth = 9;
  localparam int unsigned TageBanks = 2;
  localparam int unsigned TageRows = 256;
  localparam int unsigned TageRowWidth = 8;
  localparam int unsigned TageTagWidth = 12;
  localparam int unsigned TageCtrWidth = 3;
  localparam int unsigned TageUsefulWidth = 2;
  localparam int unsigned TageEntryBits = 32;
  localparam int unsigned TageLineBits = TageWays * TageEntryBits;
  localparam int unsigned TageTableIdWidth = 4;
  localparam int unsigned TageHistLen[TageTables] = '{5, 10, 20, 40, 80, 160, 320, 640};

  // Global and path history
  localparam int unsigned GhistBits = 1024;
  localparam int unsigned GhistPtrWidth = 10;
  localparam int unsigned PhistBits = 256;
  localparam int unsigned PhistPtrWidth = 8;
  localparam int unsigned PhistPerCfi = 2;
  localparam int unsigned NumFolds = 2 * TageTables;

  // ITTAGE: three tables of 128, 128 and 256 entries on path history
  localparam int unsigned IttTables = 3;
  localparam int unsigned IttTagWidth = 9;
  localparam int unsigned IttLineBits = 64;
  localparam int unsigned IttPathLen[IttTables] = '{8, 32, 64};

  // Table bank ports of the update engine, one possible read each per cycle
  localparam int unsigned UpdReadPorts = BtbBanks + BimBanks + TageTables * TageBanks + IttTables;
  typedef logic [UpdReadPorts-1:0] upd_reads_t;

  // Return stack
  localparam int unsigned RasCommitDepth = 32;
  localparam int unsigned RasCommitPtrWidth = 5;
  localparam int unsigned RasSpecDepth = 48;
  localparam int unsigned RasSpecPtrWidth = 6;

  // Value predictor: 1,024 sets of three narrow ways and one wide way
  localparam int unsigned VpSets = 1024;
  localparam int unsigned VpSetWidth = 10;
  localparam int unsigned VpNarrowWays = 3;
  localparam int unsigned VpWays = VpNarrowWays + 1;
  localparam int unsigned VpWayWidth = 2;
  localparam int unsigned VpWideWay = 3;
  localparam int unsigned VpTagWidth = 6;
  localparam int unsigned VpNarrowBits = 16;
  localparam int unsigned VpConfWidth = 3;
  localparam int unsigned VpLoadsPerBlock = 2;
  localparam int unsigned VpTrackerDepth = 64;
  localparam int unsigned VpTrackerTagWidth = 6;

  // Update and training queues
  localparam int unsigned UpdQueueDepth = 16;

  // Ports
  localparam int unsigned CommitLanes = 4;
  localparam int unsigned CommitCountWidth = 4;
  localparam int unsigned RenameLanes = 2;
  localparam int unsigned WritebackPorts = 3;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // Control-flow instruction kinds
  typedef enum logic [2:0] {
    CFI_NONE  = 3'd0,
    CFI_COND  = 3'd1,
    CFI_JUMP  = 3'd2,
    CFI_CALL  = 3'd3,
    CFI_RET   = 3'd4,
    CFI_IND   = 3'd5,
    CFI_ICALL = 3'd6
  } cfi_kind_e;

  // Redirect sources, lowest value has highest priority
  typedef enum logic [1:0] {
    SRC_BACKEND   = 2'd0,
    SRC_PREDECODE = 2'd1,
    SRC_OVERRIDE  = 2'd2
  } redirect_src_e;

  //--------------------------------------------------------------------------
  // External port payloads
  //--------------------------------------------------------------------------

  // Fetch port: one block per transfer
  typedef struct packed {
    ftq_idx_t  ftq_idx;
    va_t       start_pc;
    offset_t   end_off;
    logic      straddle;
    logic      taken;
    offset_t   cfi_off;
    cfi_kind_e cfi_kind;
  } fetch_block_t;

  // Predecode correction
  typedef struct packed {
    ftq_idx_t  ftq_idx;
    logic      cfi_valid;
    offset_t   offset;
    cfi_kind_e kind;
    logic      rvc;
    va_t       target;
  } pd_redirect_t;

  // Backend redirect
  typedef struct packed {
    ftq_idx_t  ftq_idx;
    offset_t   offset;
    cfi_kind_e kind;
    logic      rvc;
    logic      taken;
    logic      replay;
    va_t       target;
  } be_redirect_t;

  // Rename lane request and answer
  typedef struct packed {
    logic     valid;
    ftq_idx_t ftq_idx;
    offset_t  offset;
  } rename_req_t;

  typedef struct packed {
    logic                         hit;
    value_t                       value;
    logic [VpTrackerTagWidth-1:0] tag;
  } rename_rsp_t;

  // Load writeback validation
  typedef struct packed {
    logic                         valid;
    logic [VpTrackerTagWidth-1:0] tag;
    value_t                       value;
  } load_wb_t;

  // Value flush request
  typedef struct packed {
    ftq_idx_t ftq_idx;
    offset_t  offset;
    value_t   value;
  } value_flush_t;

  // Commit lane, in program order
  typedef struct packed {
    logic      valid;
    ftq_idx_t  ftq_idx;
    offset_t   offset;
    cfi_kind_e kind;
    logic      rvc;
    logic      taken;
    va_t       target;
    logic      is_load;
    value_t    value;
    logic      last;
  } commit_lane_t;

  // APB4
  typedef struct packed {
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [ApbAddrWidth-1:0]   paddr;
    logic [ApbDataWidth-1:0]   pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
    logic [2:0]                pprot;
  } apb_req_t;

  typedef struct packed {
    logic [ApbDataWidth-1:0] prdata;
    logic                    pready;
    logic                    pslverr;
  } apb_rsp_t;

  //--------------------------------------------------------------------------
  // Configuration and power
  //--------------------------------------------------------------------------

  typedef struct packed {
    logic en_ubtb;
    logic en_btb;
    logic en_tage;
    logic en_ittage;
    logic en_ras;
    logic en_vp;
    logic gate_en;
  } cfg_t;

  // Per-block kind hints carried by BTB and micro-BTB entries
  typedef struct packed {
    logic has_cond;
    logic has_ind;
    logic has_far;
    logic has_load;
  } hints_t;

  // Macro read enables formed in S1
  typedef struct packed {
    logic                  btb;
    logic                  tgt;
    logic                  bim;
    logic [TageTables-1:0] tage;
    logic                  ittage;
    logic                  vp;
  } lookup_en_t;

  // Table sweep status
  typedef struct packed {
    logic btb;
    logic bim;
    logic tage;
    logic ittage;
    logic vp;
  } sweep_busy_t;

  // Counter events, each a pulse or a small count per cycle
  typedef struct packed {
    logic                        lookup;
    logic                        override_s3;
    logic                        redirect_backend;
    logic                        redirect_predecode;
    logic                        redirect_ignored;
    logic                        mispredict_cond;
    logic                        mispredict_ind;
    logic                        mispredict_ret;
    logic [2:0]                  sram_rd_btb;
    logic [1:0]                  sram_rd_bim;
    logic [3:0]                  sram_rd_tage;
    logic [1:0]                  sram_rd_ittage;
    logic [2:0]                  sram_rd_vp;
    logic                        update_drop;
    logic                        update_discard;
    logic                        train_drop;
    logic [1:0]                  vp_used;
    logic [1:0]                  vp_correct;
    logic                        vp_flush;
    logic [CommitCountWidth-1:0] committed;
  } perf_evt_t;

  //--------------------------------------------------------------------------
  // Prediction pipeline
  //--------------------------------------------------------------------------

  // Up to two history bits a block: count and values in slot order
  typedef struct packed {
    logic [1:0] count;
    logic [1:0] bits;
  } hist_push_t;

  // History positions checkpointed per FTQ entry
  typedef struct packed {
    logic [GhistPtrWidth-1:0] ghist_ptr;
    logic [PhistPtrWidth-1:0] phist_ptr;
  } hist_ckpt_t;

  // Return-stack pointers checkpointed per FTQ entry
  typedef struct packed {
    logic [RasSpecPtrWidth-1:0]   tosr;
    logic                         tosr_spec;
    logic [RasSpecPtrWidth-1:0]   tosw;
    logic [RasCommitPtrWidth-1:0] commit_ptr;
    logic [RasCommitPtrWidth:0]   commit_depth;
  } ras_ckpt_t;

  // A block prediction as the next-PC logic sees it
  typedef struct packed {
    offset_t    end_off;
    logic       straddle;
    logic       taken;
    offset_t    cfi_off;
    cfi_kind_e  cfi_kind;
    logic       cfi_rvc;
    va_t        target;
    hist_push_t push;
  } block_pred_t;

  // Folded histories, one index and one tag fold per tagged table
  typedef struct packed {
    logic [TageTables-1:0][TageIdxWidth-1:0] idx;
    logic [TageTables-1:0][TageTagWidth-1:0] tag;
  } tage_folds_t;

  typedef logic [63:0] path_hist_t;

  // Path-history entry of a block, pushed only when it ends in a taken CFI
  typedef struct packed {
    logic taken;
    va_t  target;
  } path_push_t;

  // Stage control from the pipeline to every unit that keeps stage state
  typedef struct packed {
    logic     s1_valid;
    logic     s1_fire;
    ftq_idx_t s1_idx;
    logic     s2_valid;
    logic     s2_fire;
    ftq_idx_t s2_idx;
    logic     s3_valid;
    logic     s3_fire;
    ftq_idx_t s3_idx;
    logic     s4_valid;
    ftq_idx_t s4_idx;
    logic     s5_valid;
    ftq_idx_t s5_idx;
    logic     kill_s1;
    logic     kill_s2;
    logic     kill_s3;
    logic     kill_s4;
    logic     kill_s5;
  } pipe_ctrl_t;

  // Micro-BTB answer in S1
  typedef struct packed {
    logic                    hit;
    logic [UbtbIdxWidth-1:0] entry;
    block_pred_t             pred;
    hints_t                  hints;
  } ubtb_rsp_t;

  // Micro-BTB training from S3. hint_valid writes the window hints from an S3
  // BTB answer, drop (redirect cycle only) invalidates the entry of start_pc.
  typedef struct packed {
    logic                    valid;
    va_t                     start_pc;
    logic                    hit;
    logic [UbtbIdxWidth-1:0] entry;
    block_pred_t             pred;
    hints_t                  hints;
    logic                    hint_valid;
    logic                    drop;
  } ubtb_train_t;

  // Tagged tables in which the update engine installed an entry this cycle
  typedef struct packed {
    logic                  valid;
    logic [TageTables-1:0] set_mask;
  } tage_install_t;

  // Lookup request presented by S1 to every table unit
  typedef struct packed {
    logic       valid;
    va_t        pc;
    ftq_idx_t   ftq_idx;
    lookup_en_t en;
  } lookup_req_t;

  //--------------------------------------------------------------------------
  // BTB
  //--------------------------------------------------------------------------

  typedef struct packed {
    logic                    valid;
    offset_t                 offset;
    cfi_kind_e               kind;
    logic                    rvc;
    logic                    far;
    logic [BtbNearWidth-1:0] near;
  } btb_slot_t;

  typedef struct packed {
    logic [2:0]               pad;
    logic                     valid;
    logic [BtbTagWidth-1:0]   tag;
    btb_slot_t [NumSlots-1:0] slot;
    hints_t                   hints;
  } btb_way_t;

  typedef struct packed {
    logic                   valid;
    logic [TgtTagWidth-1:0] tag;
    logic [VaWidth-2:0]     target;
  } tgt_entry_t;

  // BTB answer in S3 with targets formed. read is clear when the block read
  // no macro or a sweep forced the answer to a miss.
  typedef struct packed {
    logic                     read;
    logic                     hit;
    logic [1:0]               way;
    hints_t                   hints;
    btb_slot_t [NumSlots-1:0] slot;
    va_t [NumSlots-1:0]       target;
    logic [NumSlots-1:0]      target_valid;
  } btb_rsp_t;

  typedef struct packed {
    logic       hit;
    logic [1:0] way;
  } btb_meta_t;

  //--------------------------------------------------------------------------
  // TAGE
  //--------------------------------------------------------------------------

  typedef struct packed {
    logic [10:0]                           pad;
    logic                                  valid;
    logic [TageTagWidth-1:0]               tag;
    logic [NumSlots-1:0][TageCtrWidth-1:0] ctr;
    logic [TageUsefulWidth-1:0]            useful;
  } tage_entry_t;

  typedef struct packed {
    logic [NumSlots-1:0] taken;
    logic [NumSlots-1:0] from_tagged;
  } tage_rsp_t;

  // Prediction-time state the update engine needs at retire
  typedef struct packed {
    logic [NumSlots-1:0][1:0]                  bim_ctr;
    logic [TageTables-1:0]                     hit;
    logic [TageTables-1:0]                     hit_way;
    logic [NumSlots-1:0][TageTableIdWidth-1:0] provider;
    logic [NumSlots-1:0][TageTableIdWidth-1:0] alt;
    logic [NumSlots-1:0][TageCtrWidth-1:0]     provider_ctr;
    logic [NumSlots-1:0][TageUsefulWidth-1:0]  provider_useful;
    logic [NumSlots-1:0]                       provider_new;
    logic [NumSlots-1:0]                       use_alt;
    logic [NumSlots-1:0]                       alt_taken;
    logic [TageTables-1:0][TageIdxWidth-1:0]   idx;
    logic [TageTables-1:0][TageTagWidth-1:0]   tag;
  } tage_meta_t;

  //--------------------------------------------------------------------------
  // ITTAGE
  //--------------------------------------------------------------------------

  typedef struct packed {
    logic                   valid;
    logic [IttTagWidth-1:0] tag;
    logic [VaWidth-2:0]     target;
    logic [1:0]             conf;
    logic                   useful;
    logic [3:0]             pad;
  } itt_entry_t;

  typedef struct packed {
    logic hit;
    va_t  target;
  } itt_rsp_t;

  typedef struct packed {
    logic [1:0]                            provider;
    logic [1:0]                            alt;
    logic [IttTables-1:0]                  hit;
    logic [1:0]                            provider_conf;
    logic                                  provider_useful;
    logic [IttTables-1:0][7:0]             idx;
    logic [IttTables-1:0][IttTagWidth-1:0] tag;
  } itt_meta_t;

  // Retire-time metadata kept in the FTQ's register-file macros
  typedef struct packed {
    btb_meta_t  btb;
    tage_meta_t tage;
    itt_meta_t  itt;
  } pred_meta_t;

  //--------------------------------------------------------------------------
  // FTQ, redirect and retire
  //--------------------------------------------------------------------------

  // Branch slots of a block as predicted at S3
  typedef struct packed {
    logic      valid;
    offset_t   offset;
    cfi_kind_e kind;
    logic      rvc;
    logic      taken;
  } slot_pred_t;

  // S1 allocation
  typedef struct packed {
    va_t         start_pc;
    block_pred_t pred;
    hist_ckpt_t  hist;
  } ftq_alloc_t;

  // S3 write of the final prediction
  typedef struct packed {
    ftq_idx_t                  ftq_idx;
    block_pred_t               pred;
    slot_pred_t [NumSlots-1:0] slot;
    hints_t                    hints;
    logic                      btb_hit;
    ras_ckpt_t                 ras;
    pred_meta_t                meta;
  } ftq_s3_write_t;

  // Internal redirect after index check and priority
  typedef struct packed {
    redirect_src_e src;
    ftq_idx_t      ftq_idx;
    va_t           start_pc;
    offset_t       offset;
    cfi_kind_e     kind;
    logic          rvc;
    logic          taken;
    logic          replay;
    va_t           target;
    hist_ckpt_t    hist;
    hist_push_t    push;
    ras_ckpt_t     ras;
  } redirect_t;

  // Outcome of one retired block, sent to the update engine
  typedef struct packed {
    ftq_idx_t                  ftq_idx;
    va_t                       start_pc;
    slot_pred_t [NumSlots-1:0] pred_slot;
    slot_pred_t [NumSlots-1:0] slot;
    va_t [NumSlots-1:0]        target;
    logic                      mispredict;
    logic                      btb_hit;
    hints_t                    hints;
    logic                      has_value_load;
    logic                      meta_valid;
    pred_meta_t                meta;
  } upd_record_t;

  // Return-stack event at retire
  typedef struct packed {
    logic push;
    logic pop;
    va_t  addr;
  } ras_retire_t;

  //--------------------------------------------------------------------------
  // Bank ports between the update engine and the table units
  //--------------------------------------------------------------------------

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [BtbRowWidth-1:0] row;
    logic [BtbLineBits-1:0] wdata;
  } btb_bank_req_t;

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [TgtRowWidth-1:0] row;
    tgt_entry_t             wdata;
  } tgt_bank_req_t;

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [BimRowWidth-1:0] row;
    logic [BimLineBits-1:0] wdata;
  } bim_bank_req_t;

  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [TageRowWidth-1:0] row;
    logic [TageLineBits-1:0] wdata;
  } tage_bank_req_t;

  typedef struct packed {
    logic       valid;
    logic       write;
    logic [7:0] row;
    itt_entry_t wdata;
  } itt_bank_req_t;

  // Macro read data of a bank, and the row when a lookup read it a cycle earlier
  typedef struct packed {
    logic                   lookup;
    logic [BtbRowWidth-1:0] row;
    logic [BtbLineBits-1:0] data;
  } btb_bank_rsp_t;

  typedef struct packed {
    logic                   lookup;
    logic [BimRowWidth-1:0] row;
    logic [BimLineBits-1:0] data;
  } bim_bank_rsp_t;

  typedef struct packed {
    logic                    lookup;
    logic [TageRowWidth-1:0] row;
    logic [TageLineBits-1:0] data;
  } tage_bank_rsp_t;

  typedef struct packed {
    logic       lookup;
    logic [7:0] row;
    itt_entry_t data;
  } itt_bank_rsp_t;

  // Write-back buffer rows of the update engine, which lookups take over the macro
  localparam int unsigned UpdWbbEntries = 4;
  localparam int unsigned BimKeyWidth = BimRowWidth + $clog2(BimBanks);

  typedef struct packed {
    logic                   valid;
    logic [BtbSetWidth-1:0] set;
    logic [BtbLineBits-1:0] line;
  } btb_fwd_t;

  typedef struct packed {
    logic                   valid;
    logic [BimKeyWidth-1:0] key;
    logic [BimLineBits-1:0] line;
  } bim_fwd_t;

  typedef struct packed {
    logic                    valid;
    logic [TageIdxWidth-1:0] idx;
    logic [TageLineBits-1:0] line;
  } tage_fwd_t;

  typedef struct packed {
    logic       valid;
    logic [7:0] idx;
    itt_entry_t entry;
  } itt_fwd_t;

  typedef struct packed {
    btb_fwd_t [UpdWbbEntries-1:0]                  btb;
    bim_fwd_t [UpdWbbEntries-1:0]                  bim;
    tage_fwd_t [TageTables-1:0][UpdWbbEntries-1:0] tage;
    itt_fwd_t [IttTables-1:0][UpdWbbEntries-1:0]   itt;
  } upd_fwd_t;

  //--------------------------------------------------------------------------
  // Value prediction
  //--------------------------------------------------------------------------

  // Block-level pipeline control for the value stages
  typedef struct packed {
    logic     valid;
    ftq_idx_t ftq_idx;
    va_t      start_pc;
    offset_t  end_off;
    logic     taken;
  } vp_stage_t;

  //--------------------------------------------------------------------------
  // Helpers
  //--------------------------------------------------------------------------

  function automatic window_t window_of(va_t pc);
    return pc[VaWidth-1:WindowLsb];
  endfunction

  function automatic offset_t offset_of(va_t pc);
    return pc[WindowLsb-1:1];
  endfunction

  function automatic va_t next_window(va_t pc);
    return {pc[VaWidth-1:WindowLsb] + 1'b1, {WindowLsb{1'b0}}};
  endfunction

  function automatic logic is_call(cfi_kind_e kind);
    return kind == CFI_CALL || kind == CFI_ICALL;
  endfunction

  function automatic logic is_indirect(cfi_kind_e kind);
    return kind == CFI_IND || kind == CFI_ICALL;
  endfunction

  function automatic logic is_uncond(cfi_kind_e kind);
    return kind != CFI_NONE && kind != CFI_COND;
  endfunction

  // Age of an FTQ index relative to the head, wrapping at the depth
  function automatic ftq_idx_t ftq_age(ftq_idx_t idx, ftq_idx_t head);
    logic [FtqIdxWidth:0] diff;
    diff = {1'b0, idx} - {1'b0, head};
    if (idx < head) begin
      diff = diff + (FtqIdxWidth + 1)'(FtqDepth);
    end
    return diff[FtqIdxWidth-1:0];
  endfunction

  function automatic ftq_idx_t ftq_inc(ftq_idx_t idx);
    return (idx == ftq_idx_t'(FtqDepth - 1)) ? '0 : idx + 1'b1;
  endfunction

endpackage
