// Starboard-BPU top level

`include "sbp_assert.svh"

module sbp_top
  import sbp_pkg::*;
  import sbp_vp_pkg::*;
  import sbp_pwr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input va_t  boot_addr_i,

    // Fetch
    output logic         fetch_valid_o,
    input  logic         fetch_ready_i,
    output fetch_block_t fetch_block_o,
    output logic         fetch_flush_valid_o,
    output ftq_idx_t     fetch_flush_idx_o,

    // Predecode correction
    input logic         pd_valid_i,
    input pd_redirect_t pd_redirect_i,

    // Rename
    input  rename_req_t [RenameLanes-1:0] rename_req_i,
    output rename_rsp_t [RenameLanes-1:0] rename_rsp_o,

    // Load writeback validation
    input load_wb_t [WritebackPorts-1:0] load_wb_i,

    // Value flush request
    output logic         vflush_valid_o,
    output value_flush_t vflush_o,

    // Commit
    input  commit_lane_t [CommitLanes-1:0] commit_i,
    input  logic [CommitCountWidth-1:0]    commit_count_i,

    // Backend redirect
    input logic         be_valid_i,
    input be_redirect_t be_redirect_i,

    // Configuration
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o
);

  logic rst_n;
  logic rst_ready;

  cfg_t cfg;
  logic sweep_req;
  sweep_busy_t sweep_busy;
  perf_evt_t perf;

  lookup_req_t lookup;
  pipe_ctrl_t ctrl;
  ubtb_rsp_t ubtb_rsp;
  ubtb_train_t ubtb_train;
  tage_install_t tage_install;
  logic [TageTables-1:0] tage_present;

  tage_folds_t folds;
  path_hist_t path_hist;
  hist_ckpt_t hist_ckpt;
  logic hist_s1_push_valid;
  hist_push_t hist_s1_push;
  path_push_t hist_s1_target;
  logic hist_override;
  hist_push_t hist_override_push;
  path_push_t hist_override_target;

  btb_rsp_t btb_rsp;
  btb_meta_t btb_meta;
  tage_rsp_t tage_rsp;
  tage_meta_t tage_meta;
  itt_rsp_t itt_rsp;
  itt_meta_t itt_meta;

  logic ras_s3_push;
  logic ras_s3_pop;
  va_t ras_s3_push_addr;
  logic ras_top_valid;
  va_t ras_top;
  ras_ckpt_t ras_ckpt;
  va_t ras_redirect_top;
  logic ras_redirect_top_valid;
  logic ras_retire_valid;
  ras_retire_t ras_retire;

  logic ftq_alloc_valid;
  ftq_alloc_t ftq_alloc;
  logic ftq_alloc_ready;
  ftq_idx_t ftq_tail;
  ftq_idx_t ftq_head;
  logic ftq_s3_valid;
  logic ftq_s3_override;
  ftq_s3_write_t ftq_s3_write;
  logic redirect_valid;
  redirect_t redirect;
  logic retire_valid;
  ftq_idx_t retire_idx;
  // Read by the testbench to compare update records with its model
  logic upd_valid  /* verilator public_flat_rd */;
  upd_record_t upd_record  /* verilator public_flat_rd */;
  logic vflush_pending;
  ftq_idx_t vflush_pending_idx;

  btb_bank_req_t [BtbBanks-1:0] btb_bank_req;
  logic [BtbBanks-1:0] btb_bank_gnt;
  btb_bank_rsp_t [BtbBanks-1:0] btb_bank_rdata;
  tgt_bank_req_t [TgtBanks-1:0] tgt_bank_req;
  logic [TgtBanks-1:0] tgt_bank_gnt;
  tgt_entry_t [TgtBanks-1:0] tgt_bank_rdata;
  bim_bank_req_t [BimBanks-1:0] bim_bank_req;
  logic [BimBanks-1:0] bim_bank_gnt;
  bim_bank_rsp_t [BimBanks-1:0] bim_bank_rdata;
  tage_bank_req_t [TageTables-1:0][TageBanks-1:0] tage_bank_req;
  logic [TageTables-1:0][TageBanks-1:0] tage_bank_gnt;
  tage_bank_rsp_t [TageTables-1:0][TageBanks-1:0] tage_bank_rdata;
  itt_bank_req_t [IttTables-1:0] itt_bank_req;
  logic [IttTables-1:0] itt_bank_gnt;
  itt_bank_rsp_t [IttTables-1:0] itt_bank_rdata;
  upd_fwd_t upd_fwd;

  vp_stage_t vp_s3_block;
  va_t s1_next_pc;
  vp_release_t [VpLoadsPerBlock-1:0] vp_release;
  vp_verdict_t [WritebackPorts-1:0] vp_verdict;

  logic stall;

  pwr_work_t pwr_work;
  clock_en_t clock_en;
  logic [NumClockGroups-1:0] group_clk;
  logic upd_busy;
  logic vp_busy;
  upd_reads_t sram_rd_update;
  rd_count_t sram_rd_ftq;

  // Release reset synchronously
  sbp_reset_sync u_reset_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rst_no (rst_n),
      .ready_o(rst_ready)
  );

  sbp_pwr u_pwr (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .rst_ready_i     (rst_ready),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .perf_i          (perf),
      .sram_rd_update_i(sram_rd_update),
      .sram_rd_ftq_i   (sram_rd_ftq),
      .sweep_busy_i    (sweep_busy),
      .stall_i         (stall),
      .work_i          (pwr_work),
      .cfg_o           (cfg),
      .sweep_req_o     (sweep_req),
      .clock_en_o      (clock_en)
  );

  // Collect the activity that gives each clock group work
  always_comb begin
    pwr_work              = '0;
    pwr_work.stall        = stall;
    pwr_work.lookup       = lookup.valid;
    pwr_work.front_stages = ctrl.s2_valid || ctrl.s3_valid;
    pwr_work.value_stages = ctrl.s4_valid || ctrl.s5_valid;
    pwr_work.redirect     = redirect_valid;
    pwr_work.retire       = retire_valid || ras_retire_valid;
    pwr_work.record       = upd_valid;
    pwr_work.sweep        = sweep_req || (|sweep_busy);
    pwr_work.vflush       = vflush_pending || vflush_valid_o;
    pwr_work.upd_busy     = upd_busy;
    pwr_work.vp_busy      = vp_busy;
    for (int l = 0; l < CommitLanes; l++) begin
      pwr_work.commit = pwr_work.commit || commit_i[l].valid;
    end
    for (int b = 0; b < BtbBanks; b++) begin
      pwr_work.bank_req = pwr_work.bank_req || btb_bank_req[b].valid;
    end
    for (int b = 0; b < TgtBanks; b++) begin
      pwr_work.bank_req = pwr_work.bank_req || tgt_bank_req[b].valid;
    end
    for (int b = 0; b < BimBanks; b++) begin
      pwr_work.bank_req = pwr_work.bank_req || bim_bank_req[b].valid;
    end
    for (int t = 0; t < TageTables; t++) begin
      for (int b = 0; b < TageBanks; b++) begin
        pwr_work.bank_req = pwr_work.bank_req || tage_bank_req[t][b].valid;
      end
    end
    for (int t = 0; t < IttTables; t++) begin
      pwr_work.bank_req = pwr_work.bank_req || itt_bank_req[t].valid;
    end
    for (int l = 0; l < VpLoadsPerBlock; l++) begin
      pwr_work.release_valid = pwr_work.release_valid || vp_release[l].valid;
    end
    for (int l = 0; l < RenameLanes; l++) begin
      pwr_work.rename = pwr_work.rename || rename_req_i[l].valid;
    end
    for (int p = 0; p < WritebackPorts; p++) begin
      pwr_work.writeback = pwr_work.writeback || load_wb_i[p].valid;
    end
  end

  // Gate the clock of each unit group
  for (genvar g = 0; g < NumClockGroups; g++) begin : g_clock_gate
    sbp_clock_gate u_clock_gate (
        .clk_i    (clk_i),
        .en_i     (clock_en[g]),
        .test_en_i(1'b0),
        .clk_o    (group_clk[g])
    );
  end

  sbp_pipe u_pipe (
      .clk_i                 (group_clk[GROUP_PIPE]),
      .rst_ni                (rst_n),
      .boot_addr_i           (boot_addr_i),
      .ready_i               (rst_ready),
      .cfg_i                 (cfg),
      .ubtb_rsp_i            (ubtb_rsp),
      .tage_present_i        (tage_present),
      .btb_rsp_i             (btb_rsp),
      .btb_meta_i            (btb_meta),
      .tage_rsp_i            (tage_rsp),
      .tage_meta_i           (tage_meta),
      .itt_rsp_i             (itt_rsp),
      .itt_meta_i            (itt_meta),
      .ras_top_valid_i       (ras_top_valid),
      .ras_top_i             (ras_top),
      .ras_ckpt_i            (ras_ckpt),
      .hist_ckpt_i           (hist_ckpt),
      .redirect_valid_i      (redirect_valid),
      .redirect_i            (redirect),
      .ftq_alloc_ready_i     (ftq_alloc_ready),
      .ftq_tail_i            (ftq_tail),
      .lookup_o              (lookup),
      .s1_next_pc_o          (s1_next_pc),
      .ctrl_o                (ctrl),
      .ftq_alloc_valid_o     (ftq_alloc_valid),
      .ftq_alloc_o           (ftq_alloc),
      .ftq_s3_valid_o        (ftq_s3_valid),
      .ftq_s3_override_o     (ftq_s3_override),
      .ftq_s3_write_o        (ftq_s3_write),
      .ubtb_train_o          (ubtb_train),
      .hist_s1_push_valid_o  (hist_s1_push_valid),
      .hist_s1_push_o        (hist_s1_push),
      .hist_s1_target_o      (hist_s1_target),
      .hist_override_o       (hist_override),
      .hist_override_push_o  (hist_override_push),
      .hist_override_target_o(hist_override_target),
      .ras_s3_push_o         (ras_s3_push),
      .ras_s3_pop_o          (ras_s3_pop),
      .ras_s3_push_addr_o    (ras_s3_push_addr),
      .vp_s3_block_o         (vp_s3_block),
      .stall_o               (stall),
      .perf_lookup_o         (perf.lookup),
      .perf_override_o       (perf.override_s3)
  );

  sbp_ubtb u_ubtb (
      .clk_i   (group_clk[GROUP_PIPE]),
      .rst_ni  (rst_n),
      .cfg_i   (cfg),
      .lookup_i(lookup),
      .rsp_o   (ubtb_rsp),
      .train_i (ubtb_train)
  );

  sbp_pwr_filter u_pwr_filter (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .rst_ready_i(rst_ready),
      .lookup_i   (lookup),
      .folds_i    (folds),
      .bank_req_i (tage_bank_req),
      .bank_gnt_i (tage_bank_gnt),
      .fwd_i      (upd_fwd),
      .install_i  (tage_install),
      .sweep_req_i(sweep_req),
      .test_en_i  (1'b0),
      .present_o  (tage_present)
  );

  sbp_hist u_hist (
      .clk_i            (group_clk[GROUP_PIPE]),
      .rst_ni           (rst_n),
      .ctrl_i           (ctrl),
      .s1_push_valid_i  (hist_s1_push_valid),
      .s1_push_i        (hist_s1_push),
      .s1_target_i      (hist_s1_target),
      .override_i       (hist_override),
      .override_push_i  (hist_override_push),
      .override_target_i(hist_override_target),
      .redirect_valid_i (redirect_valid),
      .redirect_i       (redirect),
      .ckpt_o           (hist_ckpt),
      .folds_o          (folds),
      .path_hist_o      (path_hist)
  );

  sbp_ras u_ras (
      .clk_i               (group_clk[GROUP_PIPE]),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .ctrl_i              (ctrl),
      .s3_push_i           (ras_s3_push),
      .s3_pop_i            (ras_s3_pop),
      .s3_push_addr_i      (ras_s3_push_addr),
      .top_valid_o         (ras_top_valid),
      .top_o               (ras_top),
      .ckpt_o              (ras_ckpt),
      .redirect_valid_i    (redirect_valid),
      .redirect_i          (redirect),
      .redirect_top_valid_o(ras_redirect_top_valid),
      .redirect_top_o      (ras_redirect_top),
      .retire_valid_i      (ras_retire_valid),
      .retire_i            (ras_retire)
  );

  sbp_ftq u_ftq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .ctrl_i                   (ctrl),
      .alloc_valid_i            (ftq_alloc_valid),
      .alloc_i                  (ftq_alloc),
      .alloc_ready_o            (ftq_alloc_ready),
      .tail_o                   (ftq_tail),
      .head_o                   (ftq_head),
      .s3_valid_i               (ftq_s3_valid),
      .s3_override_i            (ftq_s3_override),
      .s3_write_i               (ftq_s3_write),
      .fetch_valid_o            (fetch_valid_o),
      .fetch_ready_i            (fetch_ready_i),
      .fetch_block_o            (fetch_block_o),
      .fetch_flush_valid_o      (fetch_flush_valid_o),
      .fetch_flush_idx_o        (fetch_flush_idx_o),
      .pd_valid_i               (pd_valid_i),
      .pd_redirect_i            (pd_redirect_i),
      .be_valid_i               (be_valid_i),
      .be_redirect_i            (be_redirect_i),
      .ras_redirect_top_valid_i (ras_redirect_top_valid),
      .ras_redirect_top_i       (ras_redirect_top),
      .commit_i                 (commit_i),
      .vflush_pending_i         (vflush_pending),
      .vflush_pending_idx_i     (vflush_pending_idx),
      .redirect_valid_o         (redirect_valid),
      .redirect_o               (redirect),
      .retire_valid_o           (retire_valid),
      .retire_idx_o             (retire_idx),
      .ras_retire_valid_o       (ras_retire_valid),
      .ras_retire_o             (ras_retire),
      .upd_valid_o              (upd_valid),
      .upd_record_o             (upd_record),
      .perf_redirect_backend_o  (perf.redirect_backend),
      .perf_redirect_predecode_o(perf.redirect_predecode),
      .perf_redirect_ignored_o  (perf.redirect_ignored),
      .perf_mispredict_cond_o   (perf.mispredict_cond),
      .perf_mispredict_ind_o    (perf.mispredict_ind),
      .perf_mispredict_ret_o    (perf.mispredict_ret)
  );

  sbp_btb u_btb (
      .clk_i           (group_clk[GROUP_TABLE]),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .lookup_i        (lookup),
      .ctrl_i          (ctrl),
      .fwd_i           (upd_fwd),
      .rsp_o           (btb_rsp),
      .meta_o          (btb_meta),
      .bank_req_i      (btb_bank_req),
      .bank_gnt_o      (btb_bank_gnt),
      .bank_rdata_o    (btb_bank_rdata),
      .tgt_bank_req_i  (tgt_bank_req),
      .tgt_bank_gnt_o  (tgt_bank_gnt),
      .tgt_bank_rdata_o(tgt_bank_rdata),
      .sweep_req_i     (sweep_req),
      .sweep_busy_o    (sweep_busy.btb),
      .perf_sram_rd_o  (perf.sram_rd_btb)
  );

  sbp_tage u_tage (
      .clk_i              (group_clk[GROUP_TABLE]),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .lookup_i           (lookup),
      .folds_i            (folds),
      .ctrl_i             (ctrl),
      .fwd_i              (upd_fwd),
      .btb_rsp_i          (btb_rsp),
      .rsp_o              (tage_rsp),
      .meta_o             (tage_meta),
      .bim_bank_req_i     (bim_bank_req),
      .bim_bank_gnt_o     (bim_bank_gnt),
      .bim_bank_rdata_o   (bim_bank_rdata),
      .tage_bank_req_i    (tage_bank_req),
      .tage_bank_gnt_o    (tage_bank_gnt),
      .tage_bank_rdata_o  (tage_bank_rdata),
      .sweep_req_i        (sweep_req),
      .bim_sweep_busy_o   (sweep_busy.bim),
      .tage_sweep_busy_o  (sweep_busy.tage),
      .perf_sram_rd_bim_o (perf.sram_rd_bim),
      .perf_sram_rd_tage_o(perf.sram_rd_tage)
  );

  sbp_ittage u_ittage (
      .clk_i         (group_clk[GROUP_TABLE]),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .lookup_i      (lookup),
      .path_hist_i   (path_hist),
      .ctrl_i        (ctrl),
      .fwd_i         (upd_fwd),
      .rsp_o         (itt_rsp),
      .meta_o        (itt_meta),
      .bank_req_i    (itt_bank_req),
      .bank_gnt_o    (itt_bank_gnt),
      .bank_rdata_o  (itt_bank_rdata),
      .sweep_req_i   (sweep_req),
      .sweep_busy_o  (sweep_busy.ittage),
      .perf_sram_rd_o(perf.sram_rd_ittage)
  );

  sbp_upd u_upd (
      .clk_i            (group_clk[GROUP_UPD]),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .record_valid_i   (upd_valid),
      .record_i         (upd_record),
      .sweep_busy_i     (sweep_busy),
      .btb_bank_req_o   (btb_bank_req),
      .btb_bank_gnt_i   (btb_bank_gnt),
      .btb_bank_rdata_i (btb_bank_rdata),
      .tgt_bank_req_o   (tgt_bank_req),
      .tgt_bank_gnt_i   (tgt_bank_gnt),
      .tgt_bank_rdata_i (tgt_bank_rdata),
      .bim_bank_req_o   (bim_bank_req),
      .bim_bank_gnt_i   (bim_bank_gnt),
      .bim_bank_rdata_i (bim_bank_rdata),
      .tage_bank_req_o  (tage_bank_req),
      .tage_bank_gnt_i  (tage_bank_gnt),
      .tage_bank_rdata_i(tage_bank_rdata),
      .itt_bank_req_o   (itt_bank_req),
      .itt_bank_gnt_i   (itt_bank_gnt),
      .itt_bank_rdata_i (itt_bank_rdata),
      .fwd_o            (upd_fwd),
      .tage_install_o   (tage_install),
      .busy_o           (upd_busy),
      .perf_drop_o      (perf.update_drop),
      .perf_discard_o   (perf.update_discard),
      .perf_sram_rd_o   (sram_rd_update)
  );

  // Count the reads of the FTQ's metadata register files, all read at retire
  localparam int unsigned FtqMetaMacros = ($bits(pred_meta_t) + 63) / 64;

  assign sram_rd_ftq = retire_valid ? rd_count_t'(FtqMetaMacros) : '0;

  sbp_vp u_vp (
      .clk_i            (group_clk[GROUP_VP]),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .lookup_i         (lookup),
      .s1_next_pc_i     (s1_next_pc),
      .ctrl_i           (ctrl),
      .s3_block_i       (vp_s3_block),
      .commit_i         (commit_i),
      .redirect_valid_i (redirect_valid),
      .redirect_i       (redirect),
      .retire_valid_i   (retire_valid),
      .retire_idx_i     (retire_idx),
      .ftq_head_i       (ftq_head),
      .verdict_i        (vp_verdict),
      .release_o        (vp_release),
      .sweep_req_i      (sweep_req),
      .sweep_busy_o     (sweep_busy.vp),
      .perf_sram_rd_o   (perf.sram_rd_vp),
      .perf_train_drop_o(perf.train_drop),
      .busy_o           (vp_busy)
  );

  sbp_vpv u_vpv (
      .clk_i               (group_clk[GROUP_VPV]),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .release_i           (vp_release),
      .rename_req_i        (rename_req_i),
      .rename_rsp_o        (rename_rsp_o),
      .load_wb_i           (load_wb_i),
      .vflush_valid_o      (vflush_valid_o),
      .vflush_o            (vflush_o),
      .vflush_pending_o    (vflush_pending),
      .vflush_pending_idx_o(vflush_pending_idx),
      .redirect_valid_i    (redirect_valid),
      .redirect_i          (redirect),
      .retire_valid_i      (retire_valid),
      .retire_idx_i        (retire_idx),
      .ftq_head_i          (ftq_head),
      .verdict_o           (vp_verdict),
      .perf_used_o         (perf.vp_used),
      .perf_correct_o      (perf.vp_correct),
      .perf_flush_o        (perf.vp_flush)
  );

  assign perf.committed = commit_count_i;

  // A group whose clock stops holds no work
  `SBP_ASSERT_NEVER(
      PipeStoppedBusy_A,
      !clock_en[GROUP_PIPE] && (ctrl.s1_fire || ctrl.s2_valid || ctrl.s3_valid || ctrl.s4_valid || ctrl.s5_valid || redirect_valid),
      clk_i, rst_n)
  `SBP_ASSERT_NEVER(
      TableStoppedBusy_A,
      !clock_en[GROUP_TABLE] && (lookup.valid || ctrl.s2_valid || ctrl.s3_valid || pwr_work.bank_req || (|sweep_busy)),
      clk_i, rst_n)
  `SBP_ASSERT_NEVER(UpdStoppedBusy_A,
                    !clock_en[GROUP_UPD] && (upd_valid || pwr_work.bank_req || upd_busy), clk_i,
                    rst_n)
  `SBP_ASSERT_NEVER(
      VpStoppedBusy_A,
      !clock_en[GROUP_VP] && (lookup.valid || pwr_work.commit || ctrl.s4_valid || ctrl.s5_valid || vp_busy),
      clk_i, rst_n)
  `SBP_ASSERT_NEVER(
      VpvStoppedBusy_A,
      !clock_en[GROUP_VPV] && (pwr_work.release_valid || pwr_work.writeback || pwr_work.rename || vflush_valid_o),
      clk_i, rst_n)

  // A rename hit answers a request of the cycle before
  for (genvar l = 0; l < RenameLanes; l++) begin : g_rename_check
    `SBP_ASSERT(RenameHitRequested_A, rename_rsp_o[l].hit |-> $past(rename_req_i[l].valid), clk_i,
                rst_n)
  end

  `SBP_ASSERT_KNOWN(FetchValidKnown_A, fetch_valid_o, clk_i, rst_n)
  `SBP_ASSERT_KNOWN(VflushValidKnown_A, vflush_valid_o, clk_i, rst_n)
  `SBP_ASSERT(FetchBlockKnown_A, fetch_valid_o |-> !$isunknown(fetch_block_o), clk_i, rst_n)

endmodule
