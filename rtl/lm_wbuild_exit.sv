// Records and completion bookkeeping of lm_wbuild
//
// A block leaves through one exit register: its record is handed to lm_dma (cancelled blocks
// have none) and the block is reported done. Record acknowledgements return in order, so a small
// queue of the blocks that wait for one, or that end their job, tells when a job's weight path is
// done. A block enters the exit register only while that queue has room for it, so the record
// write can be offered straight from a flop.
module lm_wbuild_exit
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Block from the build stage
    input  logic                       i_exit_valid,
    output logic                       o_exit_ready,
    input  blk_info_t                  i_exit_info,
    input  logic                       i_exit_record,
    input  logic                       i_exit_weak,
    input  logic                       i_exit_dead,
    input  logic      [AXI_ADDR_W-1:0] i_exit_addr,
    input  logic      [  RECORD_W-1:0] i_exit_data,

    // Record writes
    output logic                  o_rwr_valid,
    input  logic                  i_rwr_ready,
    output logic [AXI_ADDR_W-1:0] o_rwr_addr,
    output logic [     JOB_W-1:0] o_rwr_job,
    output logic [  RECORD_W-1:0] o_rwr_data,
    input  logic                  i_rwr_done_valid,
    input  logic [     JOB_W-1:0] i_rwr_done_job,
    input  logic                  i_rwr_done_err,

    // Bookkeeping
    output logic                    o_blk_done_valid,
    output blk_info_t               o_blk_done_info,
    output logic                    o_wpath_done_valid,
    output logic        [JOB_W-1:0] o_wpath_done_job,
    output logic                    o_stat_valid,
    output logic        [JOB_W-1:0] o_stat_job,
    output stat_flags_t             o_stat_flags
);

  localparam int QUEUE_DEPTH = 8;
  localparam int ENTRY_W = JOB_W + 2;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int ACK_W = $clog2(QUEUE_DEPTH + 2);

  // Exit register
  logic exit_valid_r;
  logic rwr_valid_r;
  blk_info_t exit_info_r;
  logic exit_record_r;
  logic exit_weak_r;
  logic exit_dead_r;
  logic [AXI_ADDR_W-1:0] exit_addr_r;
  logic [RECORD_W-1:0] exit_data_r;
  logic exit_tracked;
  logic exit_take;
  logic exit_leave;
  logic queue_ready;

  assign exit_tracked = exit_record_r || exit_info_r.last_in_job;
  assign exit_take = i_exit_valid && o_exit_ready;
  assign exit_leave = exit_valid_r && (!exit_record_r || i_rwr_ready);
  assign o_exit_ready = !exit_valid_r && queue_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exit_valid_r <= 1'b0;
      rwr_valid_r  <= 1'b0;
    end else if (exit_take) begin
      exit_valid_r <= 1'b1;
      rwr_valid_r  <= i_exit_record;
    end else if (exit_leave) begin
      exit_valid_r <= 1'b0;
      rwr_valid_r  <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (exit_take) begin
      exit_info_r   <= i_exit_info;
      exit_record_r <= i_exit_record;
      exit_weak_r   <= i_exit_weak;
      exit_dead_r   <= i_exit_dead;
      exit_addr_r   <= i_exit_addr;
      exit_data_r   <= i_exit_data;
    end
  end

  assign o_rwr_valid = rwr_valid_r;
  assign o_rwr_addr  = exit_addr_r;
  assign o_rwr_job   = exit_info_r.job;
  assign o_rwr_data  = exit_data_r;

  // Block done
  logic blk_done_r;
  blk_info_t blk_done_info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_done_r <= 1'b0;
    end else begin
      blk_done_r <= exit_leave;
    end
  end

  always_ff @(posedge i_clk) begin
    if (exit_leave) begin
      blk_done_info_r <= exit_info_r;
    end
  end

  assign o_blk_done_valid = blk_done_r;
  assign o_blk_done_info  = blk_done_info_r;

  // Blocks waiting for an acknowledgement or ending their job, in order
  logic [ENTRY_W-1:0] head;
  logic head_valid;
  logic head_pop;
  logic [ACK_W-1:0] acks_r;
  logic [JOB_W-1:0] head_job;
  logic head_last;
  logic head_record;
  logic [COUNT_W-1:0] queue_count;

  lm_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (QUEUE_DEPTH),
      .USE_RAM(1'b0)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(exit_leave && exit_tracked),
      .o_ready(queue_ready),
      .i_data ({exit_info_r.job, exit_info_r.last_in_job, exit_record_r}),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(queue_count)
  );

  assign {head_job, head_last, head_record} = head;
  assign head_pop = head_valid && (!head_record || acks_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acks_r <= '0;
    end else begin
      acks_r <= acks_r + ACK_W'(i_rwr_done_valid) - ACK_W'(head_pop && head_record);
    end
  end

  logic wpath_done_r;
  logic [JOB_W-1:0] wpath_done_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wpath_done_r <= 1'b0;
    end else begin
      wpath_done_r <= head_pop && head_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      wpath_done_job_r <= head_job;
    end
  end

  assign o_wpath_done_valid = wpath_done_r;
  assign o_wpath_done_job   = wpath_done_job_r;

  // Status: a record error goes out at once, a weak or dead layer waits a cycle if both meet.
  // A downlink block can have both, and one event carries both flags.
  logic layer_pending_r;
  logic layer_weak_r;
  logic layer_dead_r;
  logic [JOB_W-1:0] layer_job_r;
  logic stat_valid_r;
  logic [JOB_W-1:0] stat_job_r;
  stat_flags_t stat_flags_r;
  logic record_error;
  logic weak_new;
  logic dead_new;

  assign record_error = i_rwr_done_valid && i_rwr_done_err;
  assign weak_new = exit_leave && exit_weak_r;
  assign dead_new = exit_leave && exit_dead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_pending_r <= 1'b0;
      stat_valid_r    <= 1'b0;
    end else begin
      stat_valid_r <= record_error || layer_pending_r;
      if (weak_new || dead_new) begin
        layer_pending_r <= 1'b1;
      end else if (!record_error) begin
        layer_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (weak_new || dead_new) begin
      layer_job_r  <= exit_info_r.job;
      layer_weak_r <= weak_new;
      layer_dead_r <= dead_new;
    end
    stat_flags_r <= '0;
    if (record_error) begin
      stat_job_r <= i_rwr_done_job;
      stat_flags_r.rec_err <= 1'b1;
    end else begin
      stat_job_r <= layer_job_r;
      stat_flags_r.weak_layer <= layer_weak_r;
      stat_flags_r.dead_layer <= layer_dead_r;
    end
  end

  assign o_stat_valid = stat_valid_r;
  assign o_stat_job   = stat_job_r;
  assign o_stat_flags = stat_flags_r;

  logic unused_count;
  assign unused_count = ^queue_count;

  // Assertions
`ifndef SYNTHESIS
  logic [ACK_W+2:0] records_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      records_out_r <= '0;
    end else begin
      records_out_r <= records_out_r + (ACK_W + 3)'(o_rwr_valid && i_rwr_ready)
          - (ACK_W + 3)'(i_rwr_done_valid);
    end
  end

  a_record_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rwr_valid == (exit_valid_r && exit_record_r))
  else $error("lm_wbuild_exit: record write out of step with the exit register");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_leave && exit_tracked |-> queue_ready)
  else $error("lm_wbuild_exit: block leaves with no room in the acknowledgement queue");

  a_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rwr_done_valid |-> records_out_r != '0)
  else $error("lm_wbuild_exit: record acknowledgement without a record");

  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rwr_valid && !i_rwr_ready |=> o_rwr_valid && $stable(
      o_rwr_addr
  ) && $stable(
      o_rwr_data
  ))
  else $error("lm_wbuild_exit: record write withdrawn");

  a_weak_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) weak_new |-> !layer_pending_r)
  else $error("lm_wbuild_exit: weak-layer status overrun");

  a_dead_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dead_new |-> !layer_pending_r)
  else $error("lm_wbuild_exit: dead-layer status overrun");

  a_ack_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(acks_r == '1 && i_rwr_done_valid))
  else $error("lm_wbuild_exit: acknowledgement counter overflow");
`endif

endmodule
