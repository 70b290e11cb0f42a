// FTQ entry types

package sbp_ftq_pkg;

  import sbp_pkg::*;

  typedef logic [VaWidth-1:1] ftq_pc_t;

  // Fetch range of the current prediction
  typedef struct packed {
    offset_t   end_off;
    logic      straddle;
    logic      taken;
    offset_t   cfi_off;
    cfi_kind_e cfi_kind;
  } ftq_entry_pred_t;

  // Slots and return-stack pointers seen at S3
  typedef struct packed {
    slot_pred_t [NumSlots-1:0] slot;
    ras_ckpt_t                 ras;
  } ftq_entry_s3_t;

endpackage
