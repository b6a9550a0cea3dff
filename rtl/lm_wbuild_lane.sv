// One layer of lm_wbuild post-processing
//
// Lane k holds column k of G^-1 for two blocks and owns one FMA for the passes. The controller
// drives every lane with the same operation each cycle, so the lanes run in lockstep and only
// their data differ. Each component of row k of R (uplink) or column k of C (downlink) is formed
// twice, once to find its largest exponent and once more to convert it to the hi and lo
// components of the block floating-point operand in two stages. A second FMA forms the spread
// S_k of a downlink column.
module lm_wbuild_lane
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Column store
    input logic                      i_col_wen,
    input logic     [COL_ADDR_W-1:0] i_col_waddr,
    input cplx_fp_t                  i_col_wdata,
    input logic                      i_col_ren,
    input logic     [COL_BANK_W-1:0] i_col_rbank,
    input logic     [    KIDX_W-1:0] i_col_rindex,
    input logic                      i_col_rdiag,

    // Operation loaded this cycle
    input lane_op_e i_op,
    input logic     i_part,

    // Block constants
    input dir_e i_dir,
    input logic i_live,
    input logic i_s_odd,

    // Writeback, aligned with the FMA result
    input lane_op_e i_writeback_op,
    input logic     i_post_start,

    // Column scale from the SFU
    input logic            i_sfu_wen,
    input logic [FP_W-1:0] i_sfu_y,

    // Downlink spread chain
    input logic            i_chain_load,
    input logic            i_chain_op,
    input logic            i_chain_first,
    input logic            i_chain_im,
    input logic [FP_W-1:0] i_chain_w,
    input logic            i_spread_op,
    input logic            i_spread_wen,

    output logic [    FP_W-1:0] o_diag,
    output logic [    FP_W-1:0] o_gdiag,
    output logic [    FP_W-1:0] o_spread,
    output logic                o_nonzero,
    output logic [   EXP_W-1:0] o_exp_max,
    output logic [SAMPLE_W-1:0] o_hi,
    output logic [SAMPLE_W-1:0] o_lo
);

  localparam int FRAC_W = 23;
  localparam int MAN_W = FRAC_W + 1;
  localparam int V_W = 31;
  localparam int EXT_W = 2 * V_W - 1;
  localparam int RS_MAX = V_W;
  localparam logic [FP_W-1:0] FP_TWO = 32'h4000_0000;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic signed [V_W-1:0] V_LIMIT = V_W'((1 << 30) - 1);

  function automatic logic [FP_W-1:0] negate(input logic [FP_W-1:0] value);
    return {!value[FP_W-1], value[FP_W-2:0]};
  endfunction

  // Column store
  logic [COL_ADDR_W-1:0] col_raddr;
  logic [2*FP_W-1:0] col_rdata_raw;
  cplx_fp_t col_rdata;

  assign col_raddr = {i_col_rbank, i_col_rdiag ? KIDX_W'(LANE) : i_col_rindex};
  assign col_rdata = col_rdata_raw;

  lm_ram_1r1w #(
      .DEPTH(COL_DEPTH),
      .WIDTH(2 * FP_W)
  ) u_col (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (i_col_wen),
      .i_waddr(i_col_waddr),
      .i_wdata(i_col_wdata),
      .i_ren  (i_col_ren),
      .i_raddr(col_raddr),
      .o_rdata(col_rdata_raw)
  );

  // Lane registers
  logic [FP_W-1:0] diag_r, scale_r;
  logic nonzero_r;
  logic [EXP_W-1:0] exp_max_r;
  logic fma_valid;
  logic [FP_W-1:0] fma_result;

  // Operand select
  logic [FP_W-1:0] element;
  logic [FP_W-1:0] element_signed;
  logic op_valid;
  logic [FP_W-1:0] a_nxt, b_nxt;

  assign element = i_part ? col_rdata.im : col_rdata.re;
  assign element_signed = i_part && i_dir == DIR_UL ? negate(col_rdata.im) : element;

  always_comb begin
    op_valid = 1'b1;
    a_nxt = '0;
    b_nxt = '0;
    unique case (i_op)
      OP_DIAG: begin
        a_nxt = col_rdata.re;
        b_nxt = i_s_odd ? FP_TWO : FP_ONE;
      end
      OP_SCAN, OP_SCALE: begin
        a_nxt = scale_r;
        b_nxt = element_signed;
      end
      default: op_valid = 1'b0;
    endcase
  end

  // FMA, used as a multiply
  logic [FP_W-1:0] a_r, b_r;
  logic valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid) begin
      a_r <= a_nxt;
      b_r <= b_nxt;
    end
  end

  lm_fp32_fma u_fma (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_r),
      .i_a     (a_r),
      .i_b     (b_r),
      .i_c     (FP_NEG_ZERO),
      .o_valid (fma_valid),
      .o_result(fma_result)
  );

  // Writeback. The uplink row is G^-1 itself, so its scale is 1.0 and mul(1.0, x) passes x
  // through unchanged.
  always_ff @(posedge i_clk) begin
    if (i_writeback_op == OP_DIAG) begin
      diag_r <= fma_result;
    end
    if (i_post_start) begin
      scale_r <= FP_ONE;
    end else if (i_sfu_wen) begin
      scale_r <= i_sfu_y;
    end
  end

  // Largest exponent of the scaled row or column
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonzero_r <= 1'b0;
      exp_max_r <= '0;
    end else if (i_post_start) begin
      nonzero_r <= 1'b0;
      exp_max_r <= '0;
    end else if (i_writeback_op == OP_SCAN && i_live && fma_result[FP_W-2-:EXP_W] != '0) begin
      nonzero_r <= 1'b1;
      if (fma_result[FP_W-2-:EXP_W] > exp_max_r) begin
        exp_max_r <= fma_result[FP_W-2-:EXP_W];
      end
    end
  end

  // Conversion stage 1: align to 2^(29 - E)
  logic convert;
  logic [EXP_W:0] right_shift_full;
  logic [$clog2(RS_MAX+1)-1:0] right_shift;
  logic [EXT_W-1:0] aligned;
  logic conv_sign_r, conv_zero_r, conv_limit_r, conv_guard_r, conv_sticky_r;
  logic [V_W-2:0] conv_kept_r;

  assign convert = i_writeback_op == OP_SCALE;
  assign right_shift_full = {1'b0, exp_max_r} - {1'b0, fma_result[FP_W-2-:EXP_W]};
  assign right_shift = right_shift_full[EXP_W] ? '0
      : right_shift_full > (EXP_W + 1)'(RS_MAX) ? ($clog2(
      RS_MAX + 1
  ))'(RS_MAX) : right_shift_full[$clog2(
      RS_MAX+1
  )-1:0];
  assign aligned = {1'b1, fma_result[FRAC_W-1:0], {(EXT_W - MAN_W) {1'b0}}} >> right_shift;

  always_ff @(posedge i_clk) begin
    if (convert) begin
      conv_sign_r   <= fma_result[FP_W-1];
      conv_zero_r   <= !i_live || fma_result[FP_W-2-:EXP_W] == '0;
      conv_limit_r  <= fma_result[FP_W-2-:EXP_W] == EXP_MAX || right_shift_full[EXP_W];
      conv_kept_r   <= aligned[EXT_W-1-:V_W-1];
      conv_guard_r  <= aligned[EXT_W-V_W];
      conv_sticky_r <= aligned[EXT_W-V_W-1:0] != '0;
    end
  end

  // Conversion stage 2: round to nearest even, sign, split
  logic [V_W-1:0] magnitude;
  logic signed [V_W-1:0] scaled;
  logic [SAMPLE_W-1:0] hi_r, lo_r;
  logic convert_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      convert_r <= 1'b0;
    end else begin
      convert_r <= convert;
    end
  end

  assign magnitude = {1'b0, conv_kept_r} + V_W'(conv_guard_r && (conv_sticky_r || conv_kept_r[0]));

  always_comb begin
    if (conv_zero_r) begin
      scaled = '0;
    end else if (conv_limit_r) begin
      scaled = conv_sign_r ? -V_LIMIT : V_LIMIT;
    end else begin
      scaled = conv_sign_r ? -$signed(magnitude) : $signed(magnitude);
    end
  end

  always_ff @(posedge i_clk) begin
    if (convert_r) begin
      hi_r <= scaled[V_W-1-:SAMPLE_W];
      lo_r <= {1'b0, scaled[SAMPLE_W-2:0]};
    end
  end

  // Spread chain: S_k = fma(w_j, |Ginv[j][k].re|, S_k), then the same with .im, and S_k^2 at the
  // end. The FMA result goes straight back to the addend, so one step takes FMA_LAT cycles.
  logic [FP_W-2:0] chain_re_r, chain_im_r;
  logic [FP_W-1:0] gdiag_r, spread_r;
  logic chain_valid;
  logic [FP_W-1:0] chain_a, chain_b, chain_c;
  logic chain_out_valid;
  logic [FP_W-1:0] chain_result;

  always_ff @(posedge i_clk) begin
    if (i_chain_load) begin
      chain_re_r <= col_rdata.re[FP_W-2:0];
      chain_im_r <= col_rdata.im[FP_W-2:0];
    end
    if (i_op == OP_DIAG) begin
      gdiag_r <= col_rdata.re;
    end
    if (i_spread_wen) begin
      spread_r <= chain_result;
    end
  end

  assign chain_valid = i_chain_op || i_spread_op;

  always_comb begin
    if (i_spread_op) begin
      chain_a = chain_result;
      chain_b = chain_result;
      chain_c = FP_NEG_ZERO;
    end else begin
      chain_a = i_chain_w;
      chain_b = {1'b0, i_chain_im ? chain_im_r : chain_re_r};
      chain_c = i_chain_first ? '0 : chain_result;
    end
  end

  lm_fp32_fma u_chain_fma (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (chain_valid),
      .i_a     (chain_a),
      .i_b     (chain_b),
      .i_c     (chain_c),
      .o_valid (chain_out_valid),
      .o_result(chain_result)
  );

  // Outputs
  assign o_diag = diag_r;
  assign o_gdiag = gdiag_r;
  assign o_spread = spread_r;
  assign o_nonzero = nonzero_r;
  assign o_exp_max = exp_max_r;
  assign o_hi = hi_r;
  assign o_lo = lo_r;

  // Assertions
`ifndef SYNTHESIS
  a_result_with_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_writeback_op != OP_NONE |-> fma_valid)
  else $error("lm_wbuild_lane %0d: writeback without an FMA result", LANE);

  a_chain_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_chain_op && !i_chain_first) || i_spread_op || i_spread_wen |-> chain_out_valid)
  else $error("lm_wbuild_lane %0d: spread step without the previous result", LANE);
`endif

endmodule
