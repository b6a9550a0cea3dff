// Decomposition engine types, sizes and pipeline offsets
package lm_chol_pkg;

  import lm_pkg::*;

  // Lanes, contexts and slots
  localparam int CHOL_LANES = 16;
  localparam int LANE_W = 4;
  localparam int CTX_W = 2;
  localparam int KEPT_SLOTS = 2 * CONTEXTS;
  localparam int KEPT_W = 3;
  localparam int OBUF_SLOTS = 2;
  localparam int OBUF_W = 1;
  localparam int RETIRE_DEPTH = 8;
  localparam int RETIRE_W = 3;
  localparam int ATTEMPT_W = 2;
  localparam int SLOT_W = 4;
  localparam int MAC_SLOTS = 9;
  localparam int LOAD_SLOTS = 2;
  localparam int DIAG_LANES = CHOL_LANES / 2;

  // Per-lane store depths, addressed by row
  localparam int WORK_DEPTH = CONTEXTS * K_MAX;
  localparam int KEPT_DEPTH = KEPT_SLOTS * K_MAX;
  localparam int OBUF_DEPTH = OBUF_SLOTS * K_MAX;
  localparam int WORK_ADDR_W = CTX_W + KIDX_W;
  localparam int KEPT_ADDR_W = KEPT_W + KIDX_W;
  localparam int OBUF_ADDR_W = OBUF_W + KIDX_W;
  localparam int CPLX_FP_W = 2 * FP_W;

  // Pipeline offsets from the issue cycle of a group
  localparam int READ_STAGE = 1;
  localparam int OPERAND_STAGE = 2;
  localparam int FMA_STAGE = 3;
  localparam int SCALE_STAGE = FMA_STAGE + FMA_LAT;
  localparam int WRITE_STAGE = FMA_STAGE + 2 * FMA_LAT;
  localparam int PIVOT_STAGE = WRITE_STAGE + 1;

  // Issue distances: r_k read in the operand stage, B read in the read stage, rows rewritten
  localparam int SCALE_WAIT = SFU_LAT + 1 - OPERAND_STAGE;
  localparam int MAC_WAIT = SCALE_STAGE + 1 - READ_STAGE;
  localparam int RAW_WAIT = WRITE_STAGE + 1 - READ_STAGE;
  localparam int WAIT_W = 6;

  localparam logic [FP_W-1:0] FP_POS_ZERO = 32'h0000_0000;

  typedef enum logic [1:0] {
    GROUP_LOAD  = 2'd0,
    GROUP_SCALE = 2'd1,
    GROUP_MAC   = 2'd2
  } group_e;

  // One issued group: a context, a step and a slot of the schedule
  typedef struct packed {
    logic                 valid;
    logic [CTX_W-1:0]     ctx;
    logic [KEPT_W-1:0]    kept;
    logic [ATTEMPT_W-1:0] attempt;
    group_e               kind;
    logic [KIDX_W-1:0]    step;
    logic [SLOT_W-1:0]    slot;
    logic [K_W-1:0]       layers;
    logic [K_MAX-1:0]     dead_mask;
    logic                 poison;
    logic                 last_step;
    logic [OBUF_W-1:0]    obuf;
  } issue_t;

  // Matrix held in a kept slot
  typedef struct packed {
    logic [K_W-1:0]      layers;
    logic [K_MAX-1:0]    dead_mask;
    logic                poison;
    logic [RETIRE_W-1:0] retire;
  } kept_cfg_t;

  // Outcome of a computed matrix
  typedef struct packed {
    logic                valid;
    logic [RETIRE_W-1:0] retire;
    logic [1:0]          retries;
    logic                failed;
    logic [OBUF_W-1:0]   obuf;
  } outcome_t;

endpackage
