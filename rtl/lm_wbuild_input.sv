// Input stage of lm_wbuild post-processing
//
// The 136 beats of a block's G^-1 are written into the lanes' column stores, lane k holding
// column k of the full Hermitian matrix in one of two banks. A bank is taken with the first
// beat and given back when post-processing has read the block for the last time.
module lm_wbuild_input
  import lm_pkg::*;
  import lm_wbuild_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [JOBS-1:0] i_job_cancel,

    // G^-1 from lm_chol
    input  logic      i_inv_valid,
    output logic      o_inv_ready,
    input  logic      i_inv_first,
    input  logic      i_inv_last,
    input  blk_info_t i_inv_info,
    input  cplx_fp_t  i_inv_data,

    // Column writes
    output logic     [K_MAX-1:0]                 o_col_wen,
    output logic     [K_MAX-1:0][COL_ADDR_W-1:0] o_col_waddr,
    output cplx_fp_t [K_MAX-1:0]                 o_col_wdata,

    // Received block and bank release
    output logic                     o_blk_valid,
    input  logic                     i_blk_take,
    output wb_ctx_t                  o_blk_ctx,
    output logic    [COL_BANK_W-1:0] o_blk_bank,
    input  logic                     i_bank_free_valid,
    input  logic    [COL_BANK_W-1:0] i_bank_free
);

  localparam logic [KIDX_W-1:0] LAST_INDEX = '1;

  function automatic logic [COL_BANK_W-1:0] next_bank(input logic [COL_BANK_W-1:0] bank);
    return bank == COL_BANK_W'(COL_BANKS - 1) ? '0 : bank + 1'b1;
  endfunction

  // Beat position and block context
  logic in_recv_r, in_full_r;
  logic [COL_BANK_W-1:0] in_bank_r;
  logic [ COL_BANKS-1:0] col_busy_r;
  logic [KIDX_W-1:0] row_r, col_r;
  logic inv_ready_r;
  wb_ctx_t in_ctx_r;
  logic in_take;
  logic in_first_take;
  logic [KIDX_W-1:0] beat_row, beat_col;
  wb_ctx_t  first_ctx;
  blk_cfg_t cfg;

  assign o_inv_ready = inv_ready_r;
  assign in_take = i_inv_valid && inv_ready_r;
  assign in_first_take = in_take && !in_recv_r;
  assign beat_row = in_recv_r ? row_r : '0;
  assign beat_col = in_recv_r ? col_r : '0;
  assign cfg = i_inv_info.cfg;

  always_comb begin
    first_ctx.info = i_inv_info;
    first_ctx.cancel = i_job_cancel[i_inv_info.job];
    first_ctx.dir = cfg.dir;
    first_ctx.alg = cfg.alg;
    first_ctx.m = cfg.m;
    first_ctx.k = cfg.k;
    first_ctx.nfb = cfg.nfb;
    first_ctx.jobnum = cfg.jobnum;
    first_ctx.noise_var = cfg.load.noise_var;
    first_ctx.reg_term = cfg.load.reg_term;
    first_ctx.rec_base = cfg.rec_base;
  end

  // Next state of the receive side. The ready flop is loaded from it, so it always equals
  // what the receive side will accept in the cycle it is shown.
  logic in_recv_nxt, in_full_nxt;
  logic [COL_BANK_W-1:0] in_bank_nxt;
  logic [ COL_BANKS-1:0] col_busy_nxt;

  always_comb begin
    in_recv_nxt = in_recv_r;
    in_full_nxt = in_full_r;
    in_bank_nxt = in_bank_r;
    if (in_take) begin
      in_recv_nxt = !i_inv_last;
      in_full_nxt = i_inv_last;
    end
    if (i_blk_take) begin
      in_full_nxt = 1'b0;
      in_bank_nxt = next_bank(in_bank_r);
    end
    for (int b = 0; b < COL_BANKS; b++) begin
      col_busy_nxt[b] = col_busy_r[b];
      if (in_first_take && in_bank_r == COL_BANK_W'(b)) begin
        col_busy_nxt[b] = 1'b1;
      end else if (i_bank_free_valid && i_bank_free == COL_BANK_W'(b)) begin
        col_busy_nxt[b] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_recv_r <= 1'b0;
      in_full_r <= 1'b0;
      in_bank_r <= '0;
      col_busy_r <= '0;
      inv_ready_r <= 1'b0;
      row_r <= '0;
      col_r <= '0;
    end else begin
      in_recv_r   <= in_recv_nxt;
      in_full_r   <= in_full_nxt;
      in_bank_r   <= in_bank_nxt;
      col_busy_r  <= col_busy_nxt;
      inv_ready_r <= !in_full_nxt && (in_recv_nxt || !col_busy_nxt[in_bank_nxt]);
      if (in_take) begin
        if (beat_col == LAST_INDEX) begin
          row_r <= beat_row + 1'b1;
          col_r <= beat_row + 1'b1;
        end else begin
          row_r <= beat_row;
          col_r <= beat_col + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_first_take) begin
      in_ctx_r <= first_ctx;
    end
  end

  // Beat register, then the column writes: beat (a, b) goes to lane b at index a and, above the
  // diagonal, conjugated to lane a at index b
  logic beat_valid_r;
  logic [KIDX_W-1:0] beat_row_r, beat_col_r;
  cplx_fp_t beat_data_r;
  logic beat_masked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= in_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take) begin
      beat_row_r  <= beat_row;
      beat_col_r  <= beat_col;
      beat_data_r <= i_inv_data;
    end
  end

  assign beat_masked = K_W'(beat_col_r) >= in_ctx_r.k;

  always_comb begin
    for (int n = 0; n < K_MAX; n++) begin
      o_col_wen[n] = beat_valid_r && (beat_col_r == KIDX_W'(n) || beat_row_r == KIDX_W'(n));
      if (beat_col_r == KIDX_W'(n)) begin
        o_col_waddr[n] = {in_bank_r, beat_row_r};
        o_col_wdata[n] = beat_masked ? '0 : beat_data_r;
      end else begin
        o_col_waddr[n] = {in_bank_r, beat_col_r};
        o_col_wdata[n].re = beat_masked ? '0 : beat_data_r.re;
        o_col_wdata[n].im = beat_masked ? '0 : {!beat_data_r.im[FP_W-1], beat_data_r.im[FP_W-2:0]};
      end
    end
  end

  assign o_blk_valid = in_full_r;
  assign o_blk_ctx   = in_ctx_r;
  assign o_blk_bank  = in_bank_r;

  // Assertions
`ifndef SYNTHESIS
  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_take |-> i_inv_first == !in_recv_r)
  else $error("lm_wbuild_input: first flag out of place");

  a_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_take |-> i_inv_last == (beat_row == LAST_INDEX && beat_col == LAST_INDEX))
  else $error("lm_wbuild_input: last flag out of place");

  a_ready_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inv_ready |-> !in_full_r && (in_recv_r || !col_busy_r[in_bank_r]))
  else $error("lm_wbuild_input: ready shown while the receive side is full");

  a_inv_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inv_valid && !o_inv_ready |=> i_inv_valid)
  else $error("lm_wbuild_input: inverse beat withdrawn");

  a_bank_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bank_free_valid |-> col_busy_r[i_bank_free])
  else $error("lm_wbuild_input: release of a bank not in use");

  a_take_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_take |-> in_full_r)
  else $error("lm_wbuild_input: block taken before it is complete");
`endif

endmodule
