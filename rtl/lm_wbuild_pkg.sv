// Types and schedule of lm_wbuild
package lm_wbuild_pkg;

  import lm_pkg::*;

  // Column banks of G^-1 (input, chain and post-processing each hold one)
  localparam int COL_BANKS = 3;
  localparam int COL_BANK_W = 2;
  localparam int COL_ADDR_W = COL_BANK_W + KIDX_W;
  localparam int COL_DEPTH = COL_BANKS * K_MAX;

  // Operand store, hi and lo words per step, two blocks
  localparam int OPERAND_BANKS = 2;
  localparam int OPERAND_ADDR_W = 1 + 1 + KIDX_W;
  localparam int OPERAND_DEPTH = OPERAND_BANKS * 2 * K_MAX;
  localparam int OPERAND_W = K_MAX * CPLX_W;

  // Each lane FMA runs in frames: the sum-of-squares chain issues in slot 0, one step per frame,
  // and the post-processing program uses the other slots.
  localparam int FRAME = FMA_LAT + 1;
  localparam int FRAME_W = $clog2(FRAME);
  localparam int CHAIN_OPS = 2 * K_MAX;

  // A post-processing result can be read DEP cycles after its operands are loaded
  localparam int DEP = FMA_LAT + 2;
  localparam int SFU_USE = SFU_LAT + 2;
  localparam int CONV_LAT = 2;
  localparam int R_OPS = 2 * K_MAX;

  // Store word, accumulator and operand widths used by the build
  localparam int ALIGN_MAX = ACC_W;
  localparam int ALIGN_W = 6;
  localparam int WIDE_W = ACC_W + 1;

  typedef enum logic [3:0] {
    OP_NONE = 4'd0,
    OP_CHAIN = 4'd1,
    OP_LAM = 4'd2,
    OP_MU = 4'd3,
    OP_P = 4'd4,
    OP_DN = 4'd5,
    OP_M2 = 4'd6,
    OP_MM = 4'd7,
    OP_DEN = 4'd8,
    OP_PP = 4'd9,
    OP_SINR = 4'd10,
    OP_SCAN = 4'd11,
    OP_SCALE = 4'd12
  } lane_op_e;

  typedef enum logic [1:0] {
    SFU_DST_NONE  = 2'd0,
    SFU_DST_SCALE = 2'd1,
    SFU_DST_RDEN  = 2'd2
  } sfu_dst_e;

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

  // Per-block results of post-processing
  typedef struct packed {
    logic [K_MAX-1:0][FP_W-1:0]  value;
    logic [K_MAX-1:0]            weak_mask;
    logic [K_MAX-1:0]            nonzero;
    logic [K_MAX-1:0][EXP_W-1:0] exp_max;
  } wb_post_t;

  // Load time of the count-th operation issued in a post slot at or after start
  function automatic int post_slot_after(input int start, input int count);
    int issued;
    issued = 0;
    for (int t = start; t < start + FRAME * count; t++) begin
      if (t % FRAME != 0) begin
        issued++;
        if (issued == count) return t;
      end
    end
    return -1;
  endfunction

  function automatic int max2(input int a, input int b);
    return a > b ? a : b;
  endfunction

  // Post-processing program, as load cycles after the start of the block
  localparam int T_LAM = 1;
  localparam int T_MU = T_LAM + DEP;
  localparam int T_P = T_MU + 1;
  localparam int T_DN = T_MU + 2;
  localparam int T_M2 = T_MU + DEP;
  localparam int T_MM = T_M2 + 1;
  localparam int T_PP = T_P + DEP;
  localparam int T_DEN = max2(T_MM, T_DN) + DEP;
  localparam int T_WEAK = max2(T_MU, T_P) + DEP;
  localparam int T_SFU_UL1 = T_MU + DEP;
  localparam int T_SFU_UL2 = max2(T_DEN + DEP, T_SFU_UL1 + K_MAX);
  localparam int T_SFU_DL = T_PP + DEP;
  localparam int T_SCAN = max2(T_SFU_UL1, T_SFU_DL) + K_MAX - 1 + SFU_USE;
  localparam int T_SCAN_LAST = post_slot_after(T_SCAN, R_OPS);
  localparam int T_SINR = post_slot_after(
      max2(T_SCAN_LAST + 1, T_SFU_UL2 + K_MAX - 1 + SFU_USE), 1
  );
  localparam int T_SCALE = max2(T_SCAN_LAST + DEP, T_SINR + 1);
  localparam int T_SCALE_LAST = post_slot_after(T_SCALE, R_OPS);
  localparam int T_POST_END = T_SCALE_LAST + DEP + CONV_LAT + 2;
  localparam int POST_T_W = $clog2(T_POST_END + 2);

endpackage
