// FTQ retire outputs

`include "sbp_assert.svh"

module sbp_ftq_retire
  import sbp_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        meta_we_i,
    input  ftq_idx_t    meta_waddr_i,
    input  pred_meta_t  meta_wdata_i,
    input  logic        retire_i,
    // The metadata field of the incoming record is replaced by the register-file read
    /* verilator lint_off UNUSEDSIGNAL */
    input  upd_record_t record_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        upd_valid_o,
    output upd_record_t upd_record_o,
    output logic        ras_retire_valid_o,
    output ras_retire_t ras_retire_o
);

  typedef logic [VaWidth-1:1] pc_t;

  localparam int unsigned MetaBits = $bits(pred_meta_t);
  localparam int unsigned MetaWordBits = 64;
  localparam int unsigned MetaMacros = (MetaBits + MetaWordBits - 1) / MetaWordBits;

  // Keep the metadata in register files, written at S3 and read at retire
  logic [MetaMacros*MetaWordBits-1:0] meta_wdata;
  // The pad above the metadata in the last macro is written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MetaMacros*MetaWordBits-1:0] meta_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign meta_wdata = {{(MetaMacros * MetaWordBits - MetaBits) {1'b0}}, meta_wdata_i};

  for (genvar m = 0; m < MetaMacros; m++) begin : g_meta
    sbp_rf_1r1w #(
        .Depth(64),
        .Width(MetaWordBits)
    ) u_meta (
        .clk_i  (clk_i),
        .we_i   (meta_we_i),
        .waddr_i(meta_waddr_i),
        .wdata_i(meta_wdata[m*MetaWordBits+:MetaWordBits]),
        .re_i   (retire_i),
        .raddr_i(record_i.ftq_idx),
        .rdata_o(meta_rdata[m*MetaWordBits+:MetaWordBits])
    );
  end

  // Push or pop the committed return stack with the taken CFI
  ras_retire_t ras_retire_d;
  pc_t         call_pc;

  always_comb begin
    ras_retire_d = '0;
    call_pc = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (record_i.slot[s].valid && record_i.slot[s].taken) begin
        ras_retire_d.push = is_call(record_i.slot[s].kind);
        ras_retire_d.pop = record_i.slot[s].kind == CFI_RET;
        call_pc = {record_i.start_pc[VaWidth-1:WindowLsb], record_i.slot[s].offset};
        ras_retire_d.addr = {call_pc + (record_i.slot[s].rvc ? pc_t'(1) : pc_t'(2)), 1'b0};
      end
    end
  end

  // Register the record and the return-stack event
  upd_record_t record_q;
  logic        upd_valid_q;
  ras_retire_t ras_retire_q;
  logic        ras_retire_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
      ras_retire_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= retire_i;
      ras_retire_valid_q <= retire_i && (ras_retire_d.push || ras_retire_d.pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_i) begin
      record_q <= record_i;
      ras_retire_q <= ras_retire_d;
    end
  end

  // Attach the metadata, zero when the S3 write was killed
  always_comb begin
    upd_record_o = record_q;
    upd_record_o.meta = record_q.meta_valid ? pred_meta_t'(meta_rdata[MetaBits-1:0]) : '0;
  end

  assign upd_valid_o = upd_valid_q;
  assign ras_retire_valid_o = ras_retire_valid_q;
  assign ras_retire_o = ras_retire_q;

  `SBP_ASSERT_NEVER(RetirePushPop_A, ras_retire_valid_o && ras_retire_o.push && ras_retire_o.pop)
  `SBP_ASSERT(RecordKnown_A, upd_valid_o |-> !$isunknown(upd_record_o))

endmodule
