// Registers, counters and power control

`include "sbp_assert.svh"

module sbp_pwr
  import sbp_pkg::*;
  import sbp_pwr_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        rst_ready_i,
    input  apb_req_t    apb_req_i,
    output apb_rsp_t    apb_rsp_o,
    input  perf_evt_t   perf_i,
    input  upd_reads_t  sram_rd_update_i,
    input  rd_count_t   sram_rd_ftq_i,
    input  sweep_busy_t sweep_busy_i,
    input  logic        stall_i,
    input  pwr_work_t   work_i,
    output cfg_t        cfg_o,
    output logic        sweep_req_o,
    output clock_en_t   clock_en_o
);

  // APB transfer state
  logic                             captured_q;
  reg_data_t                        rdata_q;
  logic                             error_q;
  logic                             capture;
  logic                             complete;
  logic                             write_done;

  // Decode of the current address
  logic                             is_id;
  logic                             is_version;
  logic                             is_ctrl;
  logic                             is_status;
  logic                             is_cmd;
  logic                             is_counter;
  logic                             counter_hi;
  logic       [CounterIdxWidth-1:0] counter_idx;
  logic                             mapped;
  logic                             read_only;

  // Register state
  cfg_t                             ctrl_q;
  logic                             clock_force_q;
  clock_en_t                        group_work;
  clock_en_t                        tail_q;
  logic                             in_reset;
  clock_en_t                        clock_en;
  logic                             sweep_req_q;
  counter_t                         counter_q       [NumCounters];
  counter_t                         counter_d       [NumCounters];
  counter_t                         counter_value   [NumCounters];
  increment_t                       increment       [NumCounters];
  perf_evt_t                        perf_q;
  upd_reads_t                       rd_update_q;
  rd_count_t                        rd_update_count;
  rd_count_t                        rd_ftq_q;
  logic                             idle_q;
  logic                             cycle_q;
  clock_en_t                        gated_q;
  logic       [    NumCounters-1:0] counter_en;
  logic       [    NumCounters-1:0] counter_clk;
  logic                             clear_all;
  reg_data_t                        hi_latch_q;
  logic       [CounterIdxWidth-1:0] hi_idx_q;
  logic                             hi_valid_q;
  reg_data_t                        ctrl_word;
  reg_data_t                        ctrl_merged;
  reg_data_t                        status_word;
  reg_data_t                        read_word;
  reg_data_t                        cmd_word;

  // Protection and the byte offset are not used
  logic                             unused_apb;
  assign unused_apb = ^{apb_req_i.pprot, apb_req_i.paddr[1:0]};

  // Decode the address
  always_comb begin
    is_id = apb_req_i.paddr[ApbAddrWidth-1:2] == AddrId[ApbAddrWidth-1:2];
    is_version = apb_req_i.paddr[ApbAddrWidth-1:2] == AddrVersion[ApbAddrWidth-1:2];
    is_ctrl = apb_req_i.paddr[ApbAddrWidth-1:2] == AddrCtrl[ApbAddrWidth-1:2];
    is_status = apb_req_i.paddr[ApbAddrWidth-1:2] == AddrStatus[ApbAddrWidth-1:2];
    is_cmd = apb_req_i.paddr[ApbAddrWidth-1:2] == AddrCmd[ApbAddrWidth-1:2];
    counter_idx = apb_req_i.paddr[CounterIdxWidth+2:3];
    counter_hi = apb_req_i.paddr[2];
    is_counter =
        apb_req_i.paddr[ApbAddrWidth-1:CounterIdxWidth+3] ==
        AddrCounterBase[ApbAddrWidth-1:CounterIdxWidth+3] &&
        counter_idx < CounterIdxWidth'(NumCounters);
    mapped = is_id | is_version | is_ctrl | is_status | is_cmd | is_counter;
    read_only = is_id | is_version | is_status;
  end

  // Pack the control and status words
  always_comb begin
    ctrl_word                        = '0;
    ctrl_word[CtrlUbtbBit]           = ctrl_q.en_ubtb;
    ctrl_word[CtrlBtbBit]            = ctrl_q.en_btb;
    ctrl_word[CtrlTageBit]           = ctrl_q.en_tage;
    ctrl_word[CtrlIttageBit]         = ctrl_q.en_ittage;
    ctrl_word[CtrlRasBit]            = ctrl_q.en_ras;
    ctrl_word[CtrlVpBit]             = ctrl_q.en_vp;
    ctrl_word[CtrlGateBit]           = ctrl_q.gate_en;
    ctrl_word[CtrlClockForceBit]     = clock_force_q;

    status_word                      = '0;
    status_word[StatusBtbBit]        = sweep_busy_i.btb;
    status_word[StatusBimBit]        = sweep_busy_i.bim;
    status_word[StatusTageBit]       = sweep_busy_i.tage;
    status_word[StatusIttageBit]     = sweep_busy_i.ittage;
    status_word[StatusVpBit]         = sweep_busy_i.vp;
    status_word[StatusIdleBit]       = stall_i;
    status_word[StatusClockPipeBit]  = clock_en[GROUP_PIPE];
    status_word[StatusClockTableBit] = clock_en[GROUP_TABLE];
    status_word[StatusClockUpdBit]   = clock_en[GROUP_UPD];
    status_word[StatusClockVpBit]    = clock_en[GROUP_VP];
    status_word[StatusClockVpvBit]   = clock_en[GROUP_VPV];
  end

  // Select the read data
  always_comb begin
    read_word = '0;
    if (is_id) begin
      read_word = IdValue;
    end else if (is_version) begin
      read_word = VersionValue;
    end else if (is_ctrl) begin
      read_word = ctrl_word;
    end else if (is_status) begin
      read_word = status_word;
    end else if (is_counter && !counter_hi) begin
      read_word = counter_value[counter_idx][ApbDataWidth-1:0];
    end else if (is_counter && hi_valid_q && hi_idx_q == counter_idx) begin
      read_word = hi_latch_q;
    end else if (is_counter) begin
      read_word = counter_value[counter_idx][CounterWidth-1:ApbDataWidth];
    end
  end

  // Sequence the transfer
  // Read data and the error are captured in the first cycle of a transfer, so
  // a normal setup phase gives no wait state. An access phase that arrives
  // without a captured setup (the setup fell into reset) takes one wait state.
  assign capture    = apb_req_i.psel && !captured_q;
  assign complete   = apb_req_i.psel && apb_req_i.penable && captured_q;
  assign write_done = complete && apb_req_i.pwrite && !error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
      rdata_q    <= '0;
      error_q    <= 1'b0;
    end else begin
      captured_q <= apb_req_i.psel && !complete;
      if (capture) begin
        rdata_q <= apb_req_i.pwrite ? '0 : read_word;
        error_q <= !mapped || (apb_req_i.pwrite && read_only);
      end
    end
  end

  assign apb_rsp_o.pready  = complete;
  assign apb_rsp_o.pslverr = complete && error_q;
  assign apb_rsp_o.prdata  = rdata_q;

  // Latch the high half on a low-half read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_latch_q <= '0;
      hi_idx_q   <= '0;
      hi_valid_q <= 1'b0;
    end else if (capture && !apb_req_i.pwrite && is_counter && !counter_hi) begin
      hi_latch_q <= counter_value[counter_idx][CounterWidth-1:ApbDataWidth];
      hi_idx_q   <= counter_idx;
      hi_valid_q <= 1'b1;
    end else if (write_done && (is_counter || (is_cmd && cmd_word[CmdClearBit]))) begin
      hi_valid_q <= 1'b0;
    end
  end

  // Write the control register
  assign ctrl_merged = apply_strobe(ctrl_word, apb_req_i.pwdata, apb_req_i.pstrb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q.en_ubtb   <= CtrlResetValue[CtrlUbtbBit];
      ctrl_q.en_btb    <= CtrlResetValue[CtrlBtbBit];
      ctrl_q.en_tage   <= CtrlResetValue[CtrlTageBit];
      ctrl_q.en_ittage <= CtrlResetValue[CtrlIttageBit];
      ctrl_q.en_ras    <= CtrlResetValue[CtrlRasBit];
      ctrl_q.en_vp     <= CtrlResetValue[CtrlVpBit];
      ctrl_q.gate_en   <= CtrlResetValue[CtrlGateBit];
      clock_force_q    <= CtrlResetValue[CtrlClockForceBit];
    end else if (write_done && is_ctrl) begin
      ctrl_q.en_ubtb   <= ctrl_merged[CtrlUbtbBit];
      ctrl_q.en_btb    <= ctrl_merged[CtrlBtbBit];
      ctrl_q.en_tage   <= ctrl_merged[CtrlTageBit];
      ctrl_q.en_ittage <= ctrl_merged[CtrlIttageBit];
      ctrl_q.en_ras    <= ctrl_merged[CtrlRasBit];
      ctrl_q.en_vp     <= ctrl_merged[CtrlVpBit];
      ctrl_q.gate_en   <= ctrl_merged[CtrlGateBit];
      clock_force_q    <= ctrl_merged[CtrlClockForceBit];
    end
  end

  assign cfg_o = ctrl_q;

  // Collect the work of each clock group
  always_comb begin
    group_work[GROUP_PIPE] = !work_i.stall || work_i.front_stages || work_i.value_stages ||
        work_i.redirect || work_i.retire;
    group_work[GROUP_TABLE] = work_i.lookup || work_i.front_stages || work_i.bank_req ||
        work_i.sweep;
    group_work[GROUP_UPD] = work_i.record || work_i.bank_req || work_i.sweep || work_i.upd_busy;
    group_work[GROUP_VP] = work_i.lookup || work_i.front_stages || work_i.value_stages ||
        work_i.commit || work_i.redirect || work_i.retire || work_i.writeback || work_i.sweep ||
        work_i.vp_busy;
    group_work[GROUP_VPV] = work_i.release_valid || work_i.rename || work_i.writeback ||
        work_i.redirect || work_i.retire || work_i.commit || work_i.vflush;
  end

  // Clock each group one cycle past its work
  // A registered answer (a rename hit, a writeback verdict, a buffer row that
  // waits for its read data) is set at the end of a cycle with work and must be
  // cleared at the end of the next one, so that cycle keeps the clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else begin
      tail_q <= group_work;
    end
  end

  // Open every gate while the synchronized reset is asserted
  // Gated flops then see clock edges in reset and never depend on the reset
  // edge alone. A simulator that applies an asynchronous reset only on its
  // edge would otherwise leave them at their power-on value.
  assign in_reset   = !rst_ready_i;

  assign clock_en   = {NumClockGroups{clock_force_q || in_reset}} | group_work | tail_q;

  assign clock_en_o = clock_en;

  // Decode the command register
  assign cmd_word   = apply_strobe('0, apb_req_i.pwdata, apb_req_i.pstrb);
  assign clear_all  = write_done && is_cmd && cmd_word[CmdClearBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_req_q <= 1'b0;
    end else begin
      sweep_req_q <= write_done && is_cmd && cmd_word[CmdSweepBit];
    end
  end

  assign sweep_req_o = sweep_req_q;

  // Register the events of the cycle
  // The events arrive late in the cycle (the SRAM read enables settle only
  // after the chip-enable logic), so they are added one cycle later. Every
  // visible value is the counter plus this pending increment.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q      <= '0;
      rd_update_q <= '0;
      rd_ftq_q    <= '0;
      idle_q      <= 1'b0;
      cycle_q     <= 1'b0;
      gated_q     <= '0;
    end else begin
      perf_q      <= perf_i;
      rd_update_q <= sram_rd_update_i;
      rd_ftq_q    <= sram_rd_ftq_i;
      idle_q      <= stall_i;
      cycle_q     <= 1'b1;
      gated_q     <= ~clock_en;
    end
  end

  // Count the update engine's granted reads in a tree of pairs
  localparam int unsigned ReadLeaves = 1 << $clog2(UpdReadPorts);
  rd_count_t read_sum[2*ReadLeaves-1];

  always_comb begin
    for (int unsigned i = 0; i < ReadLeaves; i++) begin
      read_sum[ReadLeaves-1+i] = i < UpdReadPorts ? rd_count_t'(rd_update_q[i]) : '0;
    end
    for (int i = ReadLeaves - 2; i >= 0; i--) begin
      read_sum[i] = read_sum[2*i+1] + read_sum[2*i+2];
    end
  end

  assign rd_update_count = read_sum[0];

  // Collect the pending increments
  always_comb begin
    increment[CNT_LOOKUP] = increment_t'(perf_q.lookup);
    increment[CNT_OVERRIDE] = increment_t'(perf_q.override_s3);
    increment[CNT_REDIRECT_BACKEND] = increment_t'(perf_q.redirect_backend);
    increment[CNT_REDIRECT_PREDECODE] = increment_t'(perf_q.redirect_predecode);
    increment[CNT_REDIRECT_IGNORED] = increment_t'(perf_q.redirect_ignored);
    increment[CNT_MISPREDICT_COND] = increment_t'(perf_q.mispredict_cond);
    increment[CNT_MISPREDICT_IND] = increment_t'(perf_q.mispredict_ind);
    increment[CNT_MISPREDICT_RET] = increment_t'(perf_q.mispredict_ret);
    increment[CNT_SRAM_RD_BTB] = increment_t'(perf_q.sram_rd_btb);
    increment[CNT_SRAM_RD_BIM] = increment_t'(perf_q.sram_rd_bim);
    increment[CNT_SRAM_RD_TAGE] = increment_t'(perf_q.sram_rd_tage);
    increment[CNT_SRAM_RD_ITTAGE] = increment_t'(perf_q.sram_rd_ittage);
    increment[CNT_SRAM_RD_VP] = increment_t'(perf_q.sram_rd_vp);
    increment[CNT_SRAM_RD_TOTAL] =
        increment_t'(perf_q.sram_rd_btb) + increment_t'(perf_q.sram_rd_bim) +
        increment_t'(perf_q.sram_rd_tage) + increment_t'(perf_q.sram_rd_ittage) +
        increment_t'(perf_q.sram_rd_vp) + increment_t'(rd_update_count) + increment_t'(rd_ftq_q);
    increment[CNT_UPDATE_DROP] = increment_t'(perf_q.update_drop);
    increment[CNT_UPDATE_DISCARD] = increment_t'(perf_q.update_discard);
    increment[CNT_TRAIN_DROP] = increment_t'(perf_q.train_drop);
    increment[CNT_VP_USED] = increment_t'(perf_q.vp_used);
    increment[CNT_VP_CORRECT] = increment_t'(perf_q.vp_correct);
    increment[CNT_VP_FLUSH] = increment_t'(perf_q.vp_flush);
    increment[CNT_COMMITTED] = increment_t'(perf_q.committed);
    increment[CNT_IDLE] = increment_t'(idle_q);
    increment[CNT_CYCLE] = increment_t'(cycle_q);
    increment[CNT_GATED_PIPE] = increment_t'(gated_q[GROUP_PIPE]);
    increment[CNT_GATED_TABLE] = increment_t'(gated_q[GROUP_TABLE]);
    increment[CNT_GATED_UPD] = increment_t'(gated_q[GROUP_UPD]);
    increment[CNT_GATED_VP] = increment_t'(gated_q[GROUP_VP]);
    increment[CNT_GATED_VPV] = increment_t'(gated_q[GROUP_VPV]);
    increment[CNT_SRAM_RD_UPDATE] = increment_t'(rd_update_count);
    increment[CNT_SRAM_RD_FTQ] = increment_t'(rd_ftq_q);
  end

  // Update the counters
  // A write or a clear replaces the visible value, and the events of the write
  // cycle are registered as the next pending increment, so no event is lost.
  for (genvar n = 0; n < NumCounters; n++) begin : g_counter
    logic     write_lo;
    logic     write_hi;
    counter_t base;
    counter_t value_q;

    assign write_lo = write_done && is_counter && counter_idx == n && !counter_hi;
    assign write_hi = write_done && is_counter && counter_idx == n && counter_hi;

    assign counter_value[n] = counter_q[n] + CounterWidth'(increment[n]);

    always_comb begin
      base = counter_value[n];
      if (clear_all) begin
        base = '0;
      end
      if (write_lo) begin
        base[ApbDataWidth-1:0] =
            apply_strobe(counter_value[n][ApbDataWidth-1:0], apb_req_i.pwdata, apb_req_i.pstrb);
      end
      if (write_hi) begin
        base[CounterWidth-1:ApbDataWidth] = apply_strobe(
            counter_value[n][CounterWidth-1:ApbDataWidth], apb_req_i.pwdata, apb_req_i.pstrb);
      end
      counter_d[n] = base;
    end

    assign counter_en[n] = (increment[n] != '0) || write_lo || write_hi || clear_all || in_reset;

    // Clock each counter only in reset and in cycles in which it changes
    sbp_clock_gate u_clock_gate (
        .clk_i    (clk_i),
        .en_i     (counter_en[n]),
        .test_en_i(1'b0),
        .clk_o    (counter_clk[n])
    );

    always_ff @(posedge counter_clk[n] or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= '0;
      end else begin
        value_q <= counter_d[n];
      end
    end

    assign counter_q[n] = value_q;
  end

  // APB protocol
  `SBP_ASSERT(ApbEnableWithSelect_A, apb_req_i.penable |-> apb_req_i.psel)
  `SBP_ASSERT(ApbStableAddr_A, apb_req_i.psel && !complete |=> apb_req_i.psel && $stable
                               (apb_req_i.paddr))
  `SBP_ASSERT(ApbStableWrite_A, apb_req_i.psel && !complete |=> $stable(apb_req_i.pwrite)
                                && $stable(apb_req_i.pwdata) && $stable(apb_req_i.pstrb))
  `SBP_ASSERT(ApbOneWaitState_A, apb_req_i.psel && apb_req_i.penable && !complete |=> complete)
  `SBP_ASSERT_KNOWN(ApbRspKnown_A, apb_rsp_o)
  `SBP_ASSERT_KNOWN(PerfKnown_A, perf_i)
  `SBP_ASSERT_KNOWN(ReadCountKnown_A, {sram_rd_update_i, sram_rd_ftq_i})
  `SBP_ASSERT_KNOWN(StallKnown_A, stall_i)
  `SBP_ASSERT_KNOWN(WorkKnown_A, work_i)

  // Outputs
  `SBP_ASSERT_KNOWN(CfgKnown_A, cfg_o)
  `SBP_ASSERT_KNOWN(ClockEnKnown_A, clock_en_o)
  `SBP_ASSERT(ClockForce_A, clock_force_q |-> &clock_en_o)
  for (genvar g = 0; g < NumClockGroups; g++) begin : g_clock_check
    `SBP_ASSERT(WorkClocked_A, group_work[g] |-> clock_en_o[g])
    `SBP_ASSERT(TailClocked_A, group_work[g] |=> clock_en_o[g])
    `SBP_ASSERT(QuietStopped_A,
                !in_reset && !clock_force_q && !group_work[g] && !tail_q[g] |-> !clock_en_o[g])
  end
  `SBP_COVER(PipeGated_C, !clock_en_o[GROUP_PIPE])
  `SBP_COVER(UpdGated_C, !clock_en_o[GROUP_UPD])
  `SBP_ASSERT_NEVER(SweepReqTwice_A, sweep_req_q && $past(sweep_req_q))
  `SBP_ASSERT(SweepReqFromCmd_A, sweep_req_q |-> $past(write_done && is_cmd))
  `SBP_COVER(HiLatchUsed_C,
             capture && is_counter && counter_hi && hi_valid_q && hi_idx_q == counter_idx)
  `SBP_COVER(WaitState_C, apb_req_i.psel && apb_req_i.penable && !captured_q)

endmodule
