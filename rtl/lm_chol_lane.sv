// One complex lane of the decomposition engine
//
// The lane owns the positions (a, b) with (a + b) mod 16 = LANE and keeps them by row a, one
// word per context, next to its share of the kept inputs and of the output buffer. For every
// issued group it decodes its own position, reads the word, forms the operands from the
// context's broadcast vector and runs them through two chained FMAs per component. Scale
// products leave after the first FMA, updates are written back after the second.
module lm_chol_lane
  import lm_pkg::*;
  import lm_chol_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Group in its read stage, operands of its context in the operand stage
    input issue_t                    i_issue,
    input cplx_fp_t [CHOL_LANES-1:0] i_broadcast,
    input logic     [      FP_W-1:0] i_rsqrt,

    // Kept input writes
    input logic                       i_kept_wen,
    input logic     [KEPT_ADDR_W-1:0] i_kept_waddr,
    input cplx_fp_t                   i_kept_wdata,

    // Output buffer reads
    input  logic                       i_obuf_ren,
    input  logic     [OBUF_ADDR_W-1:0] i_obuf_raddr,
    output cplx_fp_t                   o_obuf_rdata,

    // Scale products in the scale stage, updates in the write stage
    output logic                o_scale_valid,
    output cplx_fp_t            o_scale,
    output logic                o_update_valid,
    output logic     [FP_W-1:0] o_update_re
);

  localparam int HALF = LANE / 2;
  localparam int COUNT = LANE % 2 == 0 ? 9 : 8;
  localparam logic [KIDX_W-1:0] LANE_ROW = KIDX_W'(LANE);
  localparam logic [KIDX_W-1:0] HALF_ROW = KIDX_W'(HALF);
  localparam logic [KIDX_W-1:0] SECOND_OFFSET = KIDX_W'(LANE - HALF);
  localparam logic [SLOT_W-1:0] COUNT_SLOTS = SLOT_W'(COUNT);
  localparam logic [SLOT_W-1:0] WALK_SLOT = SLOT_W'(2);
  localparam logic [KIDX_W-1:0] LOAD_ROW_STEP = KIDX_W'(DIAG_LANES);
  localparam logic IS_DIAG_LANE = LANE % 2 == 0;

  typedef struct packed {
    logic                   valid;
    group_e                 kind;
    logic                   inject;
    logic                   negate;
    logic                   zero_c;
    logic                   use_kept;
    logic                   chol;
    logic                   ginv;
    logic                   diag;
    logic [KIDX_W-1:0]      u_src;
    logic [KIDX_W-1:0]      v_src;
    logic [FP_W-1:0]        delta;
    logic                   write;
    logic                   to_obuf;
    logic [WORK_ADDR_W-1:0] waddr;
  } op_t;

  typedef struct packed {
    logic                   write;
    logic                   to_obuf;
    logic                   diag;
    logic [WORK_ADDR_W-1:0] waddr;
  } ctl_t;

  typedef struct packed {
    logic [FP_W-1:0] re_a;
    logic [FP_W-1:0] re_b;
    logic [FP_W-1:0] im_a;
    logic [FP_W-1:0] im_b;
  } second_t;

  // Position of this lane in the group
  logic [KIDX_W-1:0] step;
  logic [KIDX_W-1:0] step_next;
  logic [KIDX_W-1:0] focus;
  logic [KIDX_W-1:0] focus_other;
  logic [KIDX_W-1:0] focus_row;
  logic [SLOT_W-1:0] first_index;
  logic [SLOT_W-1:0] mac_index;
  logic [SLOT_W-1:0] lane_index;
  logic [KIDX_W-1:0] row;
  logic [KIDX_W-1:0] col;
  logic              in_lane;
  logic              pos_valid;
  op_t               op_nxt;

  // Poisoned blocks only matter to the pivot check
  logic              unused_poison;

  assign unused_poison = i_issue.poison;
  assign step = i_issue.step;
  assign step_next = step + 1'b1;
  assign focus = i_issue.kind == GROUP_MAC ? step_next : step;
  assign focus_other = LANE_ROW - focus;
  assign focus_row = focus < focus_other ? focus : focus_other;

  // The first update group takes row and column k + 1, the others walk the lane by row
  assign first_index = focus_row <= HALF_ROW ? SLOT_W'(focus_row) :
      SLOT_W'(focus_row - SECOND_OFFSET);
  assign mac_index = i_issue.slot - WALK_SLOT;
  assign lane_index = mac_index >= first_index ? mac_index + 1'b1 : mac_index;

  always_comb begin
    row = focus_row;
    in_lane = 1'b1;
    unique case (i_issue.kind)
      GROUP_LOAD: begin
        row = i_issue.slot[0] ? HALF_ROW + LOAD_ROW_STEP : HALF_ROW;
        in_lane = IS_DIAG_LANE;
      end
      GROUP_SCALE: begin
        row = focus_row;
      end
      default: begin
        if (i_issue.slot >= WALK_SLOT) begin
          row = lane_index <= SLOT_W'(HALF_ROW) ? KIDX_W'(lane_index) :
              KIDX_W'(lane_index) + SECOND_OFFSET;
          in_lane = lane_index < COUNT_SLOTS;
        end
      end
    endcase
  end

  assign col = LANE_ROW - row;
  assign pos_valid = i_issue.valid && in_lane && K_W'(col) < i_issue.layers;

  // Operation of the position
  always_comb begin
    op_nxt = '0;
    op_nxt.valid = pos_valid;
    op_nxt.kind = i_issue.kind;
    op_nxt.diag = row == col;
    op_nxt.inject = i_issue.kind == GROUP_SCALE && row == col;
    op_nxt.negate = i_issue.kind == GROUP_SCALE && col == step && row != col;
    op_nxt.zero_c = i_issue.kind == GROUP_MAC && (row == step || col == step);
    op_nxt.chol = step < row;
    op_nxt.ginv = col <= step;
    op_nxt.u_src = step + row;
    op_nxt.v_src = step + col;
    unique case (i_issue.kind)
      GROUP_LOAD:  op_nxt.use_kept = 1'b1;
      GROUP_SCALE: op_nxt.use_kept = step == '0 && row != col;
      default:     op_nxt.use_kept = step == '0 && row != col && !op_nxt.zero_c;
    endcase
    if (i_issue.attempt == '0 || i_issue.dead_mask[row]) begin
      op_nxt.delta = FP_NEG_ZERO;
    end else if (i_issue.attempt == 2'd1) begin
      op_nxt.delta = RETRY1_LOADING;
    end else begin
      op_nxt.delta = RETRY2_LOADING;
    end
    op_nxt.write   = pos_valid && i_issue.kind != GROUP_SCALE;
    op_nxt.to_obuf = i_issue.kind == GROUP_MAC && i_issue.last_step;
    op_nxt.waddr   = op_nxt.to_obuf ? WORK_ADDR_W'({i_issue.obuf, row}) : {i_issue.ctx, row};
  end

  // Stores
  logic                       kept_ren;
  logic                       work_ren;
  logic                       work_wen;
  logic                       obuf_wen;
  logic     [WORK_ADDR_W-1:0] write_addr;
  cplx_fp_t                   kept_q;
  cplx_fp_t                   work_q;
  cplx_fp_t                   write_data;

  assign kept_ren = pos_valid && op_nxt.use_kept;
  assign work_ren = pos_valid && !op_nxt.use_kept && !op_nxt.zero_c && !op_nxt.inject;

  lm_ram_1r1w #(
      .DEPTH(KEPT_DEPTH),
      .WIDTH(CPLX_FP_W)
  ) u_kept (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (i_kept_wen),
      .i_waddr(i_kept_waddr),
      .i_wdata(i_kept_wdata),
      .i_ren  (kept_ren),
      .i_raddr({i_issue.kept, row}),
      .o_rdata(kept_q)
  );

  lm_ram_1r1w #(
      .DEPTH(WORK_DEPTH),
      .WIDTH(CPLX_FP_W)
  ) u_work (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (work_wen),
      .i_waddr(write_addr),
      .i_wdata(write_data),
      .i_ren  (work_ren),
      .i_raddr({i_issue.ctx, row}),
      .o_rdata(work_q)
  );

  lm_ram_1r1w #(
      .DEPTH(OBUF_DEPTH),
      .WIDTH(CPLX_FP_W)
  ) u_obuf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (obuf_wen),
      .i_waddr(write_addr[OBUF_ADDR_W-1:0]),
      .i_wdata(write_data),
      .i_ren  (i_obuf_ren),
      .i_raddr(i_obuf_raddr),
      .o_rdata(o_obuf_rdata)
  );

  // Operand stage
  op_t op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r.valid <= 1'b0;
    end else begin
      op_r.valid <= op_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    op_r.kind <= op_nxt.kind;
    op_r.inject <= op_nxt.inject;
    op_r.negate <= op_nxt.negate;
    op_r.zero_c <= op_nxt.zero_c;
    op_r.use_kept <= op_nxt.use_kept;
    op_r.chol <= op_nxt.chol;
    op_r.ginv <= op_nxt.ginv;
    op_r.diag <= op_nxt.diag;
    op_r.u_src <= op_nxt.u_src;
    op_r.v_src <= op_nxt.v_src;
    op_r.delta <= op_nxt.delta;
    op_r.write <= op_nxt.write;
    op_r.to_obuf <= op_nxt.to_obuf;
    op_r.waddr <= op_nxt.waddr;
  end

  cplx_fp_t            word;
  cplx_fp_t            u;
  cplx_fp_t            v;
  logic     [FP_W-1:0] r_signed;
  logic     [FP_W-1:0] neg_u_re;
  logic     [FP_W-1:0] neg_u_im;
  logic     [FP_W-1:0] re_a_nxt;
  logic     [FP_W-1:0] re_b_nxt;
  logic     [FP_W-1:0] re_c_nxt;
  logic     [FP_W-1:0] im_a_nxt;
  logic     [FP_W-1:0] im_b_nxt;
  logic     [FP_W-1:0] im_c_nxt;
  second_t             second_nxt;

  assign word = op_r.zero_c ? '0 : (op_r.use_kept ? kept_q : work_q);
  assign u = i_broadcast[op_r.u_src];
  assign v = i_broadcast[op_r.v_src];
  assign r_signed = {i_rsqrt[FP_W-1] ^ op_r.negate, i_rsqrt[FP_W-2:0]};
  assign neg_u_re = {~u.re[FP_W-1], u.re[FP_W-2:0]};
  assign neg_u_im = {~u.im[FP_W-1], u.im[FP_W-2:0]};

  // Operands of the four FMAs
  always_comb begin
    re_a_nxt   = FP_POS_ZERO;
    re_b_nxt   = FP_POS_ZERO;
    re_c_nxt   = FP_POS_ZERO;
    im_a_nxt   = FP_POS_ZERO;
    im_b_nxt   = FP_POS_ZERO;
    im_c_nxt   = FP_POS_ZERO;
    second_nxt = '{FP_NEG_ZERO, FP_POS_ZERO, FP_NEG_ZERO, FP_POS_ZERO};
    unique case (op_r.kind)
      GROUP_LOAD: begin
        re_a_nxt = word.re;
        re_b_nxt = FP_ONE;
        re_c_nxt = op_r.delta;
      end
      GROUP_SCALE: begin
        if (op_r.inject) begin
          re_a_nxt = FP_ONE;
          re_b_nxt = i_rsqrt;
          re_c_nxt = FP_NEG_ZERO;
        end else begin
          re_a_nxt = word.re;
          re_b_nxt = r_signed;
          re_c_nxt = FP_NEG_ZERO;
          im_a_nxt = word.im;
          im_b_nxt = r_signed;
          im_c_nxt = FP_NEG_ZERO;
        end
      end
      default: begin
        re_a_nxt = op_r.chol ? neg_u_re : u.re;
        re_b_nxt = v.re;
        re_c_nxt = word.re;
        im_c_nxt = word.im;
        second_nxt.re_a = op_r.chol ? neg_u_im : u.im;
        second_nxt.re_b = v.im;
        if (op_r.chol) begin
          im_a_nxt = neg_u_re;
          im_b_nxt = v.im;
          second_nxt.im_a = u.im;
          second_nxt.im_b = v.re;
        end else if (op_r.ginv) begin
          im_a_nxt = u.re;
          im_b_nxt = v.im;
          second_nxt.im_a = neg_u_im;
          second_nxt.im_b = v.re;
        end else begin
          im_a_nxt = u.im;
          im_b_nxt = v.re;
          second_nxt.im_a = neg_u_re;
          second_nxt.im_b = v.im;
        end
      end
    endcase
  end

  // FMA stage
  logic               fma_valid_r;
  logic               scale_r;
  ctl_t               ctl_r;
  logic    [FP_W-1:0] re_a_r;
  logic    [FP_W-1:0] re_b_r;
  logic    [FP_W-1:0] re_c_r;
  logic    [FP_W-1:0] im_a_r;
  logic    [FP_W-1:0] im_b_r;
  logic    [FP_W-1:0] im_c_r;
  second_t            second_r    [FMA_LAT+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fma_valid_r <= 1'b0;
    end else begin
      fma_valid_r <= op_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    scale_r <= op_r.kind == GROUP_SCALE;
    ctl_r.write <= op_r.write;
    ctl_r.to_obuf <= op_r.to_obuf;
    ctl_r.diag <= op_r.diag;
    ctl_r.waddr <= op_r.waddr;
    re_a_r <= re_a_nxt;
    re_b_r <= re_b_nxt;
    re_c_r <= re_c_nxt;
    im_a_r <= im_a_nxt;
    im_b_r <= im_b_nxt;
    im_c_r <= im_c_nxt;
    second_r[0] <= second_nxt;
    for (int i = 1; i <= FMA_LAT; i++) begin
      second_r[i] <= second_r[i-1];
    end
  end

  // Control alongside the FMAs
  logic [2*FMA_LAT-1:0] valid_pipe_r;
  logic [  FMA_LAT-1:0] scale_pipe_r;
  ctl_t                 ctl_pipe_r   [2*FMA_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[2*FMA_LAT-2:0], fma_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    scale_pipe_r  <= {scale_pipe_r[FMA_LAT-2:0], scale_r};
    ctl_pipe_r[0] <= ctl_r;
    for (int i = 1; i < 2 * FMA_LAT; i++) begin
      ctl_pipe_r[i] <= ctl_pipe_r[i-1];
    end
  end

  // Two chained FMAs per component
  logic               first_re_valid;
  logic               first_im_valid;
  logic               second_re_valid;
  logic               second_im_valid;
  logic    [FP_W-1:0] first_re;
  logic    [FP_W-1:0] first_im;
  logic    [FP_W-1:0] second_re;
  logic    [FP_W-1:0] second_im;
  logic               second_go;
  second_t            second_in;

  assign second_go = valid_pipe_r[FMA_LAT-1] && !scale_pipe_r[FMA_LAT-1];
  assign second_in = second_r[FMA_LAT];

  lm_fp32_fma u_first_re (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (fma_valid_r),
      .i_a     (re_a_r),
      .i_b     (re_b_r),
      .i_c     (re_c_r),
      .o_valid (first_re_valid),
      .o_result(first_re)
  );

  lm_fp32_fma u_first_im (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (fma_valid_r),
      .i_a     (im_a_r),
      .i_b     (im_b_r),
      .i_c     (im_c_r),
      .o_valid (first_im_valid),
      .o_result(first_im)
  );

  lm_fp32_fma u_second_re (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (second_go),
      .i_a     (second_in.re_a),
      .i_b     (second_in.re_b),
      .i_c     (first_re),
      .o_valid (second_re_valid),
      .o_result(second_re)
  );

  lm_fp32_fma u_second_im (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (second_go),
      .i_a     (second_in.im_a),
      .i_b     (second_in.im_b),
      .i_c     (first_im),
      .o_valid (second_im_valid),
      .o_result(second_im)
  );

  // Scale products
  ctl_t ctl_write;

  assign ctl_write = ctl_pipe_r[2*FMA_LAT-1];
  assign o_scale_valid = valid_pipe_r[FMA_LAT-1] && scale_pipe_r[FMA_LAT-1];
  assign o_scale = '{im: first_im, re: first_re};

  // Write-back, diagonals keep +0 in the imaginary part
  logic write_valid;

  assign write_valid = valid_pipe_r[2*FMA_LAT-1] && ctl_write.write;
  assign work_wen = write_valid && !ctl_write.to_obuf;
  assign obuf_wen = write_valid && ctl_write.to_obuf;
  assign write_addr = ctl_write.waddr;
  assign write_data = '{im: ctl_write.diag ? FP_POS_ZERO : second_im, re: second_re};
  assign o_update_valid = write_valid;
  assign o_update_re = second_re;

  // Assertions
`ifndef SYNTHESIS
  a_first_results_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_pipe_r[FMA_LAT-1] |-> first_re_valid && first_im_valid)
  else $error("lane %0d: first FMA result missing", LANE);

  a_second_results_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid |-> second_re_valid && second_im_valid)
  else $error("lane %0d: second FMA result missing", LANE);

  a_no_kept_and_work_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(kept_ren && work_ren))
  else $error("lane %0d: kept and working read together", LANE);
`endif

endmodule
