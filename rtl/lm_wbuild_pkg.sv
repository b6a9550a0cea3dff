// Types and schedule of lm_wbuild
package lm_wbuild_pkg;

  import lm_pkg::*;

  // Column banks of G^-1, one filling and one in post-processing
  localparam int COL_BANKS = 2;
  localparam int COL_BANK_W = 1;
  localparam int COL_ADDR_W = COL_BANK_W + KIDX_W;
  localparam int COL_DEPTH = COL_BANKS * K_MAX;

  // Operand store, hi and lo words per step, two blocks
  localparam int OPERAND_BANKS = 2;
  localparam int OPERAND_ADDR_W = 1 + 1 + KIDX_W;
  localparam int OPERAND_DEPTH = OPERAND_BANKS * 2 * K_MAX;
  localparam int OPERAND_W = K_MAX * CPLX_W;

  // Load to FMA result, and load to a result that the next operation can read
  localparam int WRITEBACK_LAT = FMA_LAT + 1;
  localparam int DEP = FMA_LAT + 2;
  localparam int SFU_USE = SFU_LAT + 2;
  localparam int CONV_LAT = 2;
  localparam int R_OPS = 2 * K_MAX;

  // Store word, accumulator and operand widths used by the build
  localparam int ALIGN_MAX = ACC_W;
  localparam int ALIGN_W = 6;
  localparam int WIDE_W = ACC_W + 1;

  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_DIAG  = 2'd1,
    OP_SCAN  = 2'd2,
    OP_SCALE = 2'd3
  } lane_op_e;

  // Block context carried from the first beat to the record
  typedef struct packed {
    blk_info_t             info;
    logic                  cancel;
    dir_e                  dir;
    alg_e                  alg;
    logic [M_W-1:0]        m;
    logic [K_W-1:0]        k;
    logic [FB_W-1:0]       nfb;
    logic [JOBNUM_W-1:0]   jobnum;
    logic [31:0]           noise_var;
    logic [31:0]           reg_term;
    logic [AXI_ADDR_W-1:0] rec_base;
  } wb_ctx_t;

  // Per-block results of post-processing. On the downlink spread is S_k^2 and gdiag is
  // Ginv[k][k].re, both FP32, for the test of the FP32 inverse.
  typedef struct packed {
    logic [K_MAX-1:0]            nonzero;
    logic [K_MAX-1:0][EXP_W-1:0] exp_max;
    logic [K_MAX-1:0][FP_W-1:0]  spread;
    logic [K_MAX-1:0][FP_W-1:0]  gdiag;
  } wb_post_t;

  // Post-processing program, as load cycles after the start of the block. The downlink first
  // forms the column scales through the SFU, the uplink scans at once. The scale pass follows
  // the scan pass without a gap, because the exponent scan is complete one cycle after its
  // last writeback.
  localparam int T_DIAG = 1;
  localparam int T_SFU = T_DIAG + DEP;
  localparam int T_SCAN_UL = 1;
  localparam int T_SCAN_DL = T_SFU + K_MAX - 1 + SFU_USE;
  localparam int POST_TAIL = 2 * R_OPS - 1 + DEP + CONV_LAT + 2;
  localparam int T_POST_END_UL = T_SCAN_UL + POST_TAIL;
  localparam int T_POST_END_DL = T_SCAN_DL + POST_TAIL;

  // Downlink spread chain. Each lane runs S_k = fma(w_j, |Ginv[j][k]|, S_k) over j, re before im,
  // on an FMA of its own that takes its sum straight back. Column entry j is read at T_CHAIN + j
  // CHAIN_STEP, and a scan or scale op that meets the read waits a cycle. S_k^2 follows the last
  // step.
  localparam int T_CHAIN = 1;
  localparam int CHAIN_STEP = 2 * FMA_LAT;
  localparam int T_BOUND_END = T_CHAIN + K_MAX * CHAIN_STEP + 2 + FMA_LAT + 1;
  localparam int POST_END_MAX = T_POST_END_DL + K_MAX > T_BOUND_END ? T_POST_END_DL + K_MAX
      : T_BOUND_END;
  localparam int POST_T_W = $clog2(POST_END_MAX + 2);

  // Built-column test: fewest significant bits of a live downlink column before its shift Z_k
  localparam int DL_COL_BITS = 7;

  // FP32 inverse test: largest S_k^2 against g_k times the column power, DL_SPREAD_MAX = 2^36
  localparam int DL_SPREAD_EXP = 36;

  // H store read as the stages see it, two cycles longer than the store because lm_wbuild registers
  // the merged read port and the returned data
  localparam int HRD_TRIP = HRD_LAT + 2;

  // Hold RAM: raw accumulators of both antenna halves, two blocks
  localparam int HOLD_SLOTS = 2;
  localparam int HOLD_ADDR_W = 1 + WORD_W;
  localparam int HOLD_DEPTH = HOLD_SLOTS * WORDS_PER_BLOCK;
  localparam int HOLD_W = LANES * 2 * ACC_W;

  // Row shift Z_k, measurement sums and factor exponent
  localparam int ZSHIFT_W = 5;
  localparam int DIAG_W = 40;
  localparam int INTF_W = 82;
  localparam int POW_W = 38;
  localparam int FEXP_W = 10;
  localparam int VEXP_W = 8;
  localparam int FMANT_W = 24;

  // Uplink gain of a factor significand m_k: RHU(m_k, 8), where a carry out to 2^16 gives 2^15
  // and one more in the exponent. Only the top 17 bits of m_k (its head) take part, and the carry
  // comes exactly when they are all ones. A zero head is a layer without a factor.
  localparam int HEAD_W = GAIN_W + 1;

  function automatic logic [GAIN_W-1:0] gain_of(input logic [HEAD_W-1:0] head);
    if (&head) return GAIN_W'(1) << (GAIN_W - 1);
    return head[HEAD_W-1:1] + GAIN_W'(head[0]);
  endfunction

  // Uplink base_exp = 15 - x'_k, and 15 for a layer without a factor
  function automatic logic [EXP_W-1:0] gain_base_exp(input logic [HEAD_W-1:0] head,
                                                     input logic signed [FEXP_W-1:0] exponent);
    logic [FEXP_W-1:0] base;
    base = FEXP_W'(GAIN_W - 1);
    if (head != '0) base = base - exponent - FEXP_W'(&head);
    return EXP_W'(base);
  endfunction

  // Block between the build, measurement and scaling stages
  typedef struct packed {
    wb_ctx_t                        ctx;
    logic                           built;
    logic                           hold_slot;
    logic [K_MAX-1:0]               live;
    logic [K_MAX-1:0][ZSHIFT_W-1:0] z;
    logic [K_MAX-1:0][EXP_W-1:0]    exp_max;
    logic [K_MAX-1:0]               faint;
    logic [K_MAX-1:0][FP_W-1:0]     spread;
    logic [K_MAX-1:0][FP_W-1:0]     gdiag;
  } wb_blk_t;

  // What the factor stage needs of a measured block beyond the probe's sums
  typedef struct packed {
    dir_e                         dir;
    logic [K_W-1:0]               k;
    logic [HSLOT_W-1:0]           slot;
    logic [31:0]                  noise_var;
    logic [K_MAX-1:0]             live;
    logic [K_MAX-1:0][VEXP_W-1:0] value_exp;
    logic [K_MAX-1:0][POW_W-1:0]  power;
    logic [K_MAX-1:0]             faint;
    logic [K_MAX-1:0][FP_W-1:0]   spread;
    logic [K_MAX-1:0][FP_W-1:0]   gdiag;
  } wb_feed_t;

endpackage
