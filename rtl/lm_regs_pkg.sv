// Register map of lm_regs_jobq: offsets, fields and reset values
package lm_regs_pkg;

  localparam int REG_ADDR_W = 12;

  // Offsets
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_BASE_LO = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_BASE_HI = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_SIZE = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_HEAD = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_TAIL = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_BASE_LO = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_BASE_HI = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_SIZE = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_HEAD = 12'h03C;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_TAIL = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h054;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_COAL_COUNT = 12'h058;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_COAL_TIMER = 12'h05C;
  localparam logic [REG_ADDR_W-1:0] REG_ABORT = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_WDOG_LIMIT = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_PROGRESS = 12'h070;
  localparam logic [REG_ADDR_W-1:0] REG_SAT_COUNT0 = 12'h080;
  localparam logic [REG_ADDR_W-1:0] REG_CLIP_COUNT = 12'h0C0;
  localparam logic [REG_ADDR_W-1:0] REG_DROP_COUNT = 12'h0C4;
  localparam logic [REG_ADDR_W-1:0] REG_RETRY_COUNT = 12'h0C8;
  localparam logic [REG_ADDR_W-1:0] REG_FAIL_COUNT = 12'h0CC;
  localparam logic [REG_ADDR_W-1:0] REG_DL_SAT_COUNT = 12'h0D0;
  localparam logic [REG_ADDR_W-1:0] REG_COUNTER_CLEAR = 12'h0FC;

  // Reset values of the read-only identification registers
  localparam logic [31:0] ID_VALUE = 32'h4C4D_0100;
  localparam logic [31:0] CONFIG_VALUE = 32'hCF20_1040;

  // CTRL
  localparam int CTRL_ENABLE = 0;

  // STATUS
  localparam int STATUS_JOBS_LSB = 0;
  localparam int STATUS_JOBS_W = 6;
  localparam int STATUS_IDLE = 8;

  // Ring registers
  localparam int DESC_BASE_LSB = 6;
  localparam int CPL_BASE_LSB = 5;
  localparam int BASE_HI_W = 8;
  localparam int RING_SIZE_W = 4;
  localparam int RING_PTR_W = 16;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int IRQ_BITS = 3;
  localparam int IRQ_COMPLETE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_TB_READY = 2;
  localparam int COAL_COUNT_W = 8;
  localparam int COAL_TIMER_W = 24;

  // ABORT
  localparam int ABORT_JOB_LSB = 0;
  localparam int ABORT_GO = 31;

  // WDOG_LIMIT
  localparam int WDOG_W = 32;

  // PROGRESS
  localparam int PROGRESS_JOB_LSB = 0;
  localparam int PROGRESS_VALID = 8;
  localparam int PROGRESS_FIRST_TB = 9;
  localparam int PROGRESS_TBS_LSB = 16;
  localparam int PROGRESS_TBS_W = 4;

  // Counters: SAT_COUNT0..15 then CLIP, DROP, RETRY, FAIL and DL_SAT, one word apart
  localparam int COUNTERS = 21;
  localparam int COUNTER_W = 32;
  localparam int CNT_SAT0 = 0;
  localparam int CNT_CLIP = 16;
  localparam int CNT_DROP = 17;
  localparam int CNT_RETRY = 18;
  localparam int CNT_FAIL = 19;
  localparam int CNT_DL_SAT = 20;

  // Descriptor words and fields
  localparam int DESC_BYTES = 64;
  localparam int DESC_DIR = 0;
  localparam int DESC_ALG_LSB = 1;
  localparam int DESC_M_LSB = 8;
  localparam int DESC_K_LSB = 16;
  localparam int DESC_NB_LSB = 24;
  localparam int DESC_NSC_LSB = 0;
  localparam int DESC_NSYM_LSB = 16;
  localparam int DESC_NT_LSB = 24;
  localparam int DESC_WORD_CFG = 0;
  localparam int DESC_WORD_SHAPE = 1;
  localparam int DESC_WORD_NOISE = 2;
  localparam int DESC_WORD_REG = 3;
  localparam int DESC_WORD_SHIFT = 4;
  localparam int DESC_WORD_H_LO = 6;
  localparam int DESC_WORD_H_HI = 7;
  localparam int DESC_WORD_STRIDE = 8;
  localparam int DESC_WORD_REC_LO = 10;
  localparam int DESC_WORD_REC_HI = 11;
  localparam int DESC_WORD_COOKIE = 12;
  localparam int STRIDE_W = 24;

  // Completion record
  localparam int CPL_BYTES = 32;
  localparam int CPL_JOBNUM_LSB = 0;
  localparam int CPL_CODE_LSB = 8;
  localparam int CPL_FLAGS_LSB = 16;
  localparam int CPL_WORD_INDEX = 1;
  localparam int CPL_WORD_COOKIE = 2;

endpackage
