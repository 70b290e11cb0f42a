/* Starboard-BPU registers */

#ifndef SBP_REGS_H
#define SBP_REGS_H

/* Identification */
#define SBP_ID              0x000u
#define SBP_ID_VALUE        0x53425055u
#define SBP_VERSION         0x004u
#define SBP_VERSION_VALUE   0x00010000u

/* Control */
#define SBP_CTRL            0x010u
#define SBP_CTRL_UBTB_EN    (1u << 0)
#define SBP_CTRL_BTB_EN     (1u << 1)
#define SBP_CTRL_TAGE_EN    (1u << 2)
#define SBP_CTRL_ITTAGE_EN  (1u << 3)
#define SBP_CTRL_RAS_EN     (1u << 4)
#define SBP_CTRL_VP_EN      (1u << 5)
#define SBP_CTRL_GATE_EN    (1u << 8)
#define SBP_CTRL_CLK_FORCE  (1u << 9)
#define SBP_CTRL_RESET      0x0000013fu

/* Status */
#define SBP_STATUS                 0x014u
#define SBP_STATUS_BTB_SWEEP       (1u << 0)
#define SBP_STATUS_BIM_SWEEP       (1u << 1)
#define SBP_STATUS_TAGE_SWEEP      (1u << 2)
#define SBP_STATUS_ITTAGE_SWEEP    (1u << 3)
#define SBP_STATUS_VP_SWEEP        (1u << 4)
#define SBP_STATUS_SWEEP_MASK      0x0000001fu
#define SBP_STATUS_IDLE            (1u << 8)
#define SBP_STATUS_CLK_PIPE        (1u << 16)
#define SBP_STATUS_CLK_TABLE       (1u << 17)
#define SBP_STATUS_CLK_UPD         (1u << 18)
#define SBP_STATUS_CLK_VP          (1u << 19)
#define SBP_STATUS_CLK_VPV         (1u << 20)
#define SBP_STATUS_CLK_MASK        0x001f0000u

/* Command */
#define SBP_CMD             0x018u
#define SBP_CMD_SWEEP       (1u << 0)
#define SBP_CMD_CLEAR       (1u << 1)

/* Performance counters, 64 bits each: low word at the offset, high word at +4 */
#define SBP_COUNTER_BASE    0x100u
#define SBP_COUNTER_LO(n)   (SBP_COUNTER_BASE + 8u * (n))
#define SBP_COUNTER_HI(n)   (SBP_COUNTER_BASE + 8u * (n) + 4u)

enum sbp_counter {
  SBP_CNT_LOOKUP = 0,
  SBP_CNT_OVERRIDE = 1,
  SBP_CNT_REDIRECT_BACKEND = 2,
  SBP_CNT_REDIRECT_PREDECODE = 3,
  SBP_CNT_REDIRECT_IGNORED = 4,
  SBP_CNT_MISPREDICT_COND = 5,
  SBP_CNT_MISPREDICT_IND = 6,
  SBP_CNT_MISPREDICT_RET = 7,
  SBP_CNT_SRAM_RD_BTB = 8,
  SBP_CNT_SRAM_RD_BIM = 9,
  SBP_CNT_SRAM_RD_TAGE = 10,
  SBP_CNT_SRAM_RD_ITTAGE = 11,
  SBP_CNT_SRAM_RD_VP = 12,
  SBP_CNT_SRAM_RD_TOTAL = 13,
  SBP_CNT_UPDATE_DROP = 14,
  SBP_CNT_UPDATE_DISCARD = 15,
  SBP_CNT_TRAIN_DROP = 16,
  SBP_CNT_VP_USED = 17,
  SBP_CNT_VP_CORRECT = 18,
  SBP_CNT_VP_FLUSH = 19,
  SBP_CNT_COMMITTED = 20,
  SBP_CNT_IDLE = 21,
  SBP_CNT_CYCLE = 22,
  SBP_CNT_GATED_PIPE = 23,
  SBP_CNT_GATED_TABLE = 24,
  SBP_CNT_GATED_UPD = 25,
  SBP_CNT_GATED_VP = 26,
  SBP_CNT_GATED_VPV = 27,
  SBP_CNT_SRAM_RD_UPDATE = 28,
  SBP_CNT_SRAM_RD_FTQ = 29,
  SBP_NUM_COUNTERS = 30
};

#endif /* SBP_REGS_H */
