// Power unit register map

package sbp_pwr_pkg;

  import sbp_pkg::*;

  typedef logic [ApbAddrWidth-1:0] reg_addr_t;
  typedef logic [ApbDataWidth-1:0] reg_data_t;
  typedef logic [ApbDataWidth/8-1:0] reg_strb_t;

  // Identification
  localparam reg_data_t IdValue = 32'h5342_5055;
  localparam reg_data_t VersionValue = 32'h0001_0000;

  // Register addresses
  localparam reg_addr_t AddrId = 12'h000;
  localparam reg_addr_t AddrVersion = 12'h004;
  localparam reg_addr_t AddrCtrl = 12'h010;
  localparam reg_addr_t AddrStatus = 12'h014;
  localparam reg_addr_t AddrCmd = 12'h018;
  localparam reg_addr_t AddrCounterBase = 12'h100;

  // CTRL fields
  localparam int unsigned CtrlUbtbBit = 0;
  localparam int unsigned CtrlBtbBit = 1;
  localparam int unsigned CtrlTageBit = 2;
  localparam int unsigned CtrlIttageBit = 3;
  localparam int unsigned CtrlRasBit = 4;
  localparam int unsigned CtrlVpBit = 5;
  localparam int unsigned CtrlGateBit = 8;
  localparam int unsigned CtrlClockForceBit = 9;
  localparam reg_data_t CtrlResetValue = 32'h0000_013f;

  // STATUS fields
  localparam int unsigned StatusBtbBit = 0;
  localparam int unsigned StatusBimBit = 1;
  localparam int unsigned StatusTageBit = 2;
  localparam int unsigned StatusIttageBit = 3;
  localparam int unsigned StatusVpBit = 4;
  localparam int unsigned StatusIdleBit = 8;
  localparam int unsigned StatusClockPipeBit = 16;
  localparam int unsigned StatusClockTableBit = 17;
  localparam int unsigned StatusClockUpdBit = 18;
  localparam int unsigned StatusClockVpBit = 19;
  localparam int unsigned StatusClockVpvBit = 20;

  // CMD fields
  localparam int unsigned CmdSweepBit = 0;
  localparam int unsigned CmdClearBit = 1;

  // Performance counters, two words each from AddrCounterBase
  typedef enum logic [4:0] {
    CNT_LOOKUP             = 5'd0,
    CNT_OVERRIDE           = 5'd1,
    CNT_REDIRECT_BACKEND   = 5'd2,
    CNT_REDIRECT_PREDECODE = 5'd3,
    CNT_REDIRECT_IGNORED   = 5'd4,
    CNT_MISPREDICT_COND    = 5'd5,
    CNT_MISPREDICT_IND     = 5'd6,
    CNT_MISPREDICT_RET     = 5'd7,
    CNT_SRAM_RD_BTB        = 5'd8,
    CNT_SRAM_RD_BIM        = 5'd9,
    CNT_SRAM_RD_TAGE       = 5'd10,
    CNT_SRAM_RD_ITTAGE     = 5'd11,
    CNT_SRAM_RD_VP         = 5'd12,
    CNT_SRAM_RD_TOTAL      = 5'd13,
    CNT_UPDATE_DROP        = 5'd14,
    CNT_UPDATE_DISCARD     = 5'd15,
    CNT_TRAIN_DROP         = 5'd16,
    CNT_VP_USED            = 5'd17,
    CNT_VP_CORRECT         = 5'd18,
    CNT_VP_FLUSH           = 5'd19,
    CNT_COMMITTED          = 5'd20,
    CNT_IDLE               = 5'd21,
    CNT_CYCLE              = 5'd22,
    CNT_GATED_PIPE         = 5'd23,
    CNT_GATED_TABLE        = 5'd24,
    CNT_GATED_UPD          = 5'd25,
    CNT_GATED_VP           = 5'd26,
    CNT_GATED_VPV          = 5'd27,
    CNT_SRAM_RD_UPDATE     = 5'd28,
    CNT_SRAM_RD_FTQ        = 5'd29
  } counter_e;

  localparam int unsigned NumCounters = 30;
  localparam int unsigned CounterIdxWidth = 5;
  localparam int unsigned CounterWidth = 64;
  localparam int unsigned IncrementWidth = 7;

  // Read enables of the update engine or of the FTQ in one cycle
  localparam int unsigned ReadCountWidth = 5;

  // Clock groups, in STATUS and counter order
  typedef enum logic [2:0] {
    GROUP_PIPE  = 3'd0,
    GROUP_TABLE = 3'd1,
    GROUP_UPD   = 3'd2,
    GROUP_VP    = 3'd3,
    GROUP_VPV   = 3'd4
  } clock_group_e;

  localparam int unsigned NumClockGroups = 5;

  // Activity that gives a clock group work
  typedef struct packed {
    logic stall;
    logic lookup;
    logic front_stages;
    logic value_stages;
    logic redirect;
    logic retire;
    logic commit;
    logic record;
    logic bank_req;
    logic sweep;
    logic release_valid;
    logic rename;
    logic writeback;
    logic vflush;
    logic upd_busy;
    logic vp_busy;
  } pwr_work_t;

  typedef logic [NumClockGroups-1:0] clock_en_t;

  typedef logic [CounterWidth-1:0] counter_t;
  typedef logic [IncrementWidth-1:0] increment_t;
  typedef logic [ReadCountWidth-1:0] rd_count_t;

  // Apply a write to the byte lanes selected by the strobe
  function automatic reg_data_t apply_strobe(reg_data_t old_value, reg_data_t wdata,
                                             reg_strb_t strb);
    reg_data_t result;
    result = old_value;
    for (int i = 0; i < ApbDataWidth / 8; i++) begin
      if (strb[i]) begin
        result[i*8+:8] = wdata[i*8+:8];
      end
    end
    return result;
  endfunction

endpackage
