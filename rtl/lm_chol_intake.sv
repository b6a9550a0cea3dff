// Matrix intake of the decomposition engine
//
// Beats arrive in row order. At the first beat of a matrix we take K from its token and decide
// whether it is computed: a cancelled job or K = 0 gives a zero block that takes no kept slot.
// A computed matrix goes into the next of the kept slots, each beat into the lane that owns its
// position, and the slot is marked full after its last beat. Every matrix gets a retire entry at
// its first beat, and a zero block's entry is released at its last beat.
module lm_chol_intake
  import lm_pkg::*;
  import lm_chol_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job cancel bits
    input logic [JOBS-1:0] i_job_cancel,

    // Matrix in
    input  logic      i_mat_valid,
    output logic      o_mat_ready,
    input  logic      i_mat_first,
    input  logic      i_mat_last,
    input  blk_info_t i_mat_info,
    input  cplx_fp_t  i_mat_data,

    // Retire queue
    input  logic                     i_retire_room,
    input  logic      [RETIRE_W-1:0] i_retire_tail,
    output logic                     o_push_valid,
    output blk_info_t                o_push_info,
    output logic      [     K_W-1:0] o_push_layers,
    output logic                     o_push_zero,
    output logic                     o_zero_done,
    output logic      [RETIRE_W-1:0] o_zero_retire,

    // Kept slots
    input  logic      [KEPT_SLOTS-1:0] i_kept_release,
    output logic      [KEPT_SLOTS-1:0] o_kept_full,
    output kept_cfg_t                  o_kept_cfg    [KEPT_SLOTS],

    // Kept writes
    output logic     [ CHOL_LANES-1:0] o_kept_wen,
    output logic     [KEPT_ADDR_W-1:0] o_kept_waddr,
    output cplx_fp_t                   o_kept_wdata
);

  localparam logic [KIDX_W-1:0] LAST_INDEX = KIDX_W'(K_MAX - 1);

  logic                       in_matrix_r;
  logic      [    KIDX_W-1:0] row_r;
  logic      [    KIDX_W-1:0] col_r;
  logic      [    KEPT_W-1:0] current_r;
  logic                       zero_r;
  logic      [  RETIRE_W-1:0] retire_r;
  logic      [    KEPT_W-1:0] next_kept_r;
  logic      [KEPT_SLOTS-1:0] busy_r;
  logic      [KEPT_SLOTS-1:0] full_r;
  kept_cfg_t                  cfg_r       [KEPT_SLOTS];

  // Handshake
  logic                       accept;
  logic                       first;
  logic                       last;

  assign o_mat_ready = in_matrix_r || (i_retire_room && !busy_r[next_kept_r]);
  assign accept = i_mat_valid && o_mat_ready;
  assign first = accept && !in_matrix_r;
  assign last = accept && row_r == LAST_INDEX && col_r == LAST_INDEX;

  // First beat
  logic [   K_W-1:0] layers;
  logic              zero;
  logic              zero_now;
  logic [KEPT_W-1:0] kept_now;

  assign layers = i_mat_info.cfg.k;
  assign zero = i_job_cancel[i_mat_info.job] || layers == '0;
  assign zero_now = first ? zero : zero_r;
  assign kept_now = first ? next_kept_r : current_r;

  assign o_push_valid = first;
  assign o_push_info = i_mat_info;
  assign o_push_layers = layers;
  assign o_push_zero = zero;

  // Zero block release
  // A zero block could leave at once, but we hold it until its last beat has entered. Then every
  // block leaves after its whole input, and lm_wbuild never starts a block whose unloaded diagonal
  // from lm_gram is still on its way.
  assign o_zero_done = last && zero_now;
  assign o_zero_retire = retire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_matrix_r <= 1'b0;
      row_r <= '0;
      col_r <= '0;
      current_r <= '0;
      zero_r <= 1'b0;
      next_kept_r <= '0;
    end else begin
      if (accept) begin
        in_matrix_r <= !last;
        if (last) begin
          row_r <= '0;
          col_r <= '0;
        end else if (col_r == LAST_INDEX) begin
          row_r <= row_r + 1'b1;
          col_r <= row_r + 1'b1;
        end else begin
          col_r <= col_r + 1'b1;
        end
      end
      if (first) begin
        zero_r <= zero;
        retire_r <= i_retire_tail;
        current_r <= next_kept_r;
        if (!zero) begin
          next_kept_r <= next_kept_r + 1'b1;
        end
      end
    end
  end

  // Kept slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      full_r <= '0;
    end else begin
      for (int s = 0; s < KEPT_SLOTS; s++) begin
        if (i_kept_release[s]) begin
          busy_r[s] <= 1'b0;
          full_r[s] <= 1'b0;
        end
      end
      if (first && !zero) begin
        busy_r[next_kept_r] <= 1'b1;
      end
      if (last && !zero_now) begin
        full_r[kept_now] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (first && !zero) begin
      cfg_r[next_kept_r] <= '{
          layers: layers,
          dead_mask: i_mat_info.dead_mask,
          poison: i_mat_info.poison,
          retire: i_retire_tail
      };
    end
  end

  assign o_kept_full = full_r;
  assign o_kept_cfg  = cfg_r;

  // Kept writes, one lane per beat
  logic [CHOL_LANES-1:0] kept_wen_r;
  logic [KEPT_ADDR_W-1:0] kept_waddr_r;
  cplx_fp_t kept_wdata_r;
  logic [LANE_W-1:0] lane;

  assign lane = row_r + col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_wen_r <= '0;
    end else begin
      kept_wen_r <= (accept && !zero_now) ? CHOL_LANES'(1) << lane : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    kept_waddr_r <= {kept_now, row_r};
    kept_wdata_r <= i_mat_data;
  end

  assign o_kept_wen   = kept_wen_r;
  assign o_kept_waddr = kept_waddr_r;
  assign o_kept_wdata = kept_wdata_r;

  // Assertions
`ifndef SYNTHESIS
  a_first_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_mat_first == !in_matrix_r)
  else $error("i_mat_first does not mark beat 0");

  a_last_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_mat_last == last)
  else $error("i_mat_last does not mark beat %0d", TRI - 1);

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mat_valid && !o_mat_ready |=> i_mat_valid && $stable(
      i_mat_data
  ) && $stable(
      i_mat_first
  ))
  else $error("matrix beat changed while stalled");

  a_slot_free_when_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first && !zero |-> !busy_r[next_kept_r] && !full_r[next_kept_r])
  else $error("kept slot %0d taken while busy", next_kept_r);

  a_release_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_kept_release & ~full_r) == '0)
  else $error("kept slot released before it was full");
`endif

endmodule
