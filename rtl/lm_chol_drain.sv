// Retire queue and output of the decomposition engine
//
// Every matrix holds a retire entry from its first beat until it leaves, in entry order. Computed
// matrices fill in their outcome when their last step is written, and zero blocks are done after
// their last beat. The head leaves once it is done: 136 beats in row order, read from the output
// buffer lane by lane, with zeros for a zero or failed block and for positions at or beyond K. A
// small FIFO takes the back-pressure.
module lm_chol_drain
  import lm_pkg::*;
  import lm_chol_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pushes from the intake
    input  logic                     i_push_valid,
    input  blk_info_t                i_push_info,
    input  logic      [     K_W-1:0] i_push_layers,
    input  logic                     i_push_zero,
    input  logic                     i_zero_done,
    input  logic      [RETIRE_W-1:0] i_zero_retire,
    output logic                     o_room,
    output logic      [RETIRE_W-1:0] o_tail,

    // Outcomes
    input outcome_t i_done,
    input outcome_t i_fail,

    // Output buffer reads
    output logic     [ CHOL_LANES-1:0] o_obuf_ren,
    output logic     [OBUF_ADDR_W-1:0] o_obuf_raddr,
    input  cplx_fp_t                   i_obuf_rdata  [CHOL_LANES],
    output logic                       o_obuf_release,

    // G^-1 out
    output logic      o_inv_valid,
    input  logic      i_inv_ready,
    output logic      o_inv_first,
    output logic      o_inv_last,
    output blk_info_t o_inv_info,
    output cplx_fp_t  o_inv_data,

    // Status
    output logic                    o_stat_valid,
    output logic        [JOB_W-1:0] o_stat_job,
    output stat_flags_t             o_stat_flags
);

  localparam logic [KIDX_W-1:0] LAST_INDEX = KIDX_W'(K_MAX - 1);
  localparam logic [RETIRE_W:0] RETIRE_COUNT = (RETIRE_W + 1)'(RETIRE_DEPTH);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int BEAT_W = 2 + $bits(blk_info_t) + CPLX_FP_W;

  // Retire queue
  blk_info_t                    info_r         [RETIRE_DEPTH];
  logic      [         K_W-1:0] layers_r       [RETIRE_DEPTH];
  logic      [RETIRE_DEPTH-1:0] zero_r;
  logic      [RETIRE_DEPTH-1:0] done_r;
  logic      [             1:0] retries_r      [RETIRE_DEPTH];
  logic      [RETIRE_DEPTH-1:0] failed_r;
  logic      [      OBUF_W-1:0] obuf_r         [RETIRE_DEPTH];
  logic      [    RETIRE_W-1:0] head_r;
  logic      [    RETIRE_W-1:0] tail_r;
  logic      [      RETIRE_W:0] count_r;
  logic                         pop;

  // The done path never fails and the failure path writes no buffer
  logic                         unused_outcome;

  assign unused_outcome = ^{i_done.failed, i_fail.failed, i_fail.obuf};
  assign o_room = count_r != RETIRE_COUNT;
  assign o_tail = tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      done_r  <= '0;
    end else begin
      if (i_push_valid) begin
        tail_r <= tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= head_r + 1'b1;
        done_r[head_r] <= 1'b0;
      end
      if (i_push_valid && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !i_push_valid) begin
        count_r <= count_r - 1'b1;
      end
      if (i_done.valid) begin
        done_r[i_done.retire] <= 1'b1;
      end
      if (i_fail.valid) begin
        done_r[i_fail.retire] <= 1'b1;
      end
      if (i_zero_done) begin
        done_r[i_zero_retire] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_valid) begin
      info_r[tail_r] <= i_push_info;
      layers_r[tail_r] <= i_push_layers;
      zero_r[tail_r] <= i_push_zero;
      retries_r[tail_r] <= '0;
      failed_r[tail_r] <= 1'b0;
    end
    if (i_done.valid) begin
      retries_r[i_done.retire] <= i_done.retries;
      obuf_r[i_done.retire] <= i_done.obuf;
    end
    if (i_fail.valid) begin
      retries_r[i_fail.retire] <= i_fail.retries;
      failed_r[i_fail.retire]  <= 1'b1;
    end
  end

  // Drain of the head
  logic                         active_r;
  logic      [      KIDX_W-1:0] row_r;
  logic      [      KIDX_W-1:0] col_r;
  blk_info_t                    cur_info_r;
  logic      [         K_W-1:0] cur_layers_r;
  logic                         cur_zero_r;
  logic      [      OBUF_W-1:0] cur_obuf_r;
  logic                         start;
  logic                         credit;
  logic                         beat;
  logic                         beat_last;
  logic      [FIFO_COUNT_W-1:0] fifo_count;
  logic                         read_valid_r;

  assign start = !active_r && count_r != '0 && done_r[head_r];
  assign pop = start;
  assign credit = 32'(fifo_count) + 32'(read_valid_r) < FIFO_DEPTH;
  assign beat = active_r && credit;
  assign beat_last = row_r == LAST_INDEX && col_r == LAST_INDEX;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      row_r <= '0;
      col_r <= '0;
    end else begin
      if (start) begin
        active_r <= 1'b1;
      end else if (beat && beat_last) begin
        active_r <= 1'b0;
      end
      if (beat) begin
        if (beat_last) begin
          row_r <= '0;
          col_r <= '0;
        end else if (col_r == LAST_INDEX) begin
          row_r <= row_r + 1'b1;
          col_r <= row_r + 1'b1;
        end else begin
          col_r <= col_r + 1'b1;
        end
      end
    end
  end

  blk_info_t head_info;

  always_comb begin
    head_info = info_r[head_r];
    head_info.retries = retries_r[head_r];
    head_info.failed = failed_r[head_r];
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      cur_info_r   <= head_info;
      cur_layers_r <= layers_r[head_r];
      cur_zero_r   <= zero_r[head_r] || failed_r[head_r];
      cur_obuf_r   <= obuf_r[head_r];
    end
  end

  assign o_obuf_release = beat && beat_last && !cur_zero_r;

  // Buffer read, one lane per beat
  logic              masked;
  logic [LANE_W-1:0] lane;
  logic              read_first_r;
  logic              read_last_r;
  logic              read_masked_r;
  logic [LANE_W-1:0] read_lane_r;

  assign masked = cur_zero_r || K_W'(col_r) >= cur_layers_r;
  assign lane = row_r + col_r;
  assign o_obuf_ren = beat && !masked ? CHOL_LANES'(1) << lane : '0;
  assign o_obuf_raddr = {cur_obuf_r, row_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= beat;
    end
  end

  always_ff @(posedge i_clk) begin
    read_first_r  <= row_r == '0 && col_r == '0;
    read_last_r   <= beat_last;
    read_masked_r <= masked;
    read_lane_r   <= lane;
  end

  // Output FIFO
  cplx_fp_t              read_data;
  logic     [BEAT_W-1:0] fifo_in;
  logic     [BEAT_W-1:0] fifo_out;
  logic                  fifo_ready;
  logic                  fifo_valid;
  logic                  slice_ready;

  assign read_data = read_masked_r ? '0 : i_obuf_rdata[read_lane_r];
  assign fifo_in   = {read_first_r, read_last_r, cur_info_r, read_data};

  lm_fifo #(
      .WIDTH  (BEAT_W),
      .DEPTH  (FIFO_DEPTH),
      .USE_RAM(1'b0)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_r),
      .o_ready(fifo_ready),
      .i_data (fifo_in),
      .o_valid(fifo_valid),
      .i_ready(slice_ready),
      .o_data (fifo_out),
      .o_count(fifo_count)
  );

  // Output register slice, so that valid and the beat leave flops
  logic [BEAT_W-1:0] slice_out;

  lm_skid #(
      .WIDTH(BEAT_W)
  ) u_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_valid),
      .o_ready(slice_ready),
      .i_data (fifo_out),
      .o_valid(o_inv_valid),
      .i_ready(i_inv_ready),
      .o_data (slice_out)
  );

  assign {o_inv_first, o_inv_last, o_inv_info, o_inv_data} = slice_out;

  // Status of a retried or failed block as it leaves
  logic                    stat_valid_r;
  logic        [JOB_W-1:0] stat_job_r;
  stat_flags_t             stat_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_valid_r <= 1'b0;
    end else begin
      stat_valid_r <= start && (retries_r[head_r] != '0 || failed_r[head_r]);
    end
  end

  stat_flags_t stat_flags_nxt;

  always_comb begin
    stat_flags_nxt = '0;
    stat_flags_nxt.retried = retries_r[head_r] != '0;
    stat_flags_nxt.pivot_fail = failed_r[head_r];
  end

  always_ff @(posedge i_clk) begin
    stat_job_r   <= info_r[head_r].job;
    stat_flags_r <= stat_flags_nxt;
  end

  assign o_stat_valid = stat_valid_r;
  assign o_stat_job   = stat_job_r;
  assign o_stat_flags = stat_flags_r;

  // Assertions
`ifndef SYNTHESIS
  a_fifo_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r |-> fifo_ready)
  else $error("output FIFO overflow");

  a_push_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> o_room)
  else $error("retire queue push while full");

  a_outcome_for_waiting_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done.valid |-> !done_r[i_done.retire] && !zero_r[i_done.retire])
  else $error("outcome for retire entry %0d that is not waiting", i_done.retire);

  a_zero_for_waiting_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zero_done |-> count_r != '0 && !done_r[i_zero_retire] && zero_r[i_zero_retire])
  else $error("zero release for retire entry %0d that is not a waiting zero block", i_zero_retire);

  a_failure_for_waiting_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fail.valid |-> !done_r[i_fail.retire] && !zero_r[i_fail.retire])
  else $error("failure for retire entry %0d that is not waiting", i_fail.retire);

  // Entries leave in the order they came
  logic [7:0] entry_seq_r[RETIRE_DEPTH];
  logic [7:0] pushed_r;
  logic [7:0] left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
      left_r   <= '0;
    end else begin
      if (i_push_valid) begin
        entry_seq_r[tail_r] <= pushed_r;
        pushed_r <= pushed_r + 1'b1;
      end
      if (start) begin
        left_r <= left_r + 1'b1;
      end
    end
  end

  a_retire_in_entry_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> entry_seq_r[head_r] == left_r)
  else $error("retire entry %0d leaves out of order", head_r);
`endif

endmodule
