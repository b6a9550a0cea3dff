// Ingress beat FIFO with tags sent ahead and the data issued behind them
//
// Every pushed beat goes into a two-port data RAM and its tag into a second, narrow one. Tags leave
// in FIFO order while we hold a credit, and every issue with pop returns one. The data RAM is read
// at the head address in every cycle that it holds a beat, so the read in the cycle of an issue
// returns exactly the issued beat, and one more register puts it on the filter outputs ISSUE_LAT
// cycles after the issue.
module lm_ingress_fifo
  import lm_pkg::*;
#(
    parameter int DEPTH = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // Push
    input  logic                       i_push,
    output logic                       o_ready,
    input  logic      [ANT_DATA_W-1:0] i_push_data,
    input  beat_tag_t                  i_push_tag,

    // Tags ahead
    output logic      o_tag_valid,
    output beat_tag_t o_tag,

    // Issue in, filter beat out
    input  logic                         i_issue_valid,
    input  filt_issue_t                  i_issue,
    output logic                         o_filt_valid,
    output dir_e                         o_filt_dir,
    output logic                         o_filt_half,
    output logic                         o_filt_first,
    output logic                         o_filt_last,
    output logic                         o_filt_swap,
    output re_tag_t                      o_filt_tag,
    output logic        [ANT_DATA_W-1:0] o_filt_data,

    // Whole REs held
    output logic [FIFO_LEVEL_W-1:0] o_level
);

  localparam int TAG_W = $bits(beat_tag_t);
  localparam int ENTRY_W = ANT_DATA_W + TAG_W;
  localparam int POINTER_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int CREDIT_W = $clog2(TAGQ_DEPTH + 1);
  localparam logic [POINTER_W-1:0] LAST = POINTER_W'(DEPTH - 1);

  typedef struct packed {
    logic [ANT_DATA_W-1:0] data;
    beat_tag_t             tag;
  } entry_t;

  // The two stages from issue to output are written out below, so a package with another
  // ISSUE_LAT stops the build here instead of skewing data against control.
  if (ISSUE_LAT != 2) begin : g_issue_lat_check
    $error("lm_ingress_fifo: the issue path has two register stages");
  end

  logic push;
  logic pop;
  logic send;
  logic credit_back;
  logic [POINTER_W-1:0] write_pointer_r;
  logic [POINTER_W-1:0] read_pointer_r;
  logic [POINTER_W-1:0] send_pointer_r;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] unsent_r;
  logic [CREDIT_W-1:0] credits_r;
  logic head_read;
  entry_t push_entry;
  entry_t head_entry;
  beat_tag_t send_tag;
  logic send_r;
  logic issue_valid_r;
  filt_issue_t issue_r;
  logic issue_pop_r;
  logic [FIFO_LEVEL_W-1:0] level_r;

  function automatic logic [POINTER_W-1:0] advance(input logic [POINTER_W-1:0] pointer);
    return pointer == LAST ? '0 : pointer + 1'b1;
  endfunction

  // Handshakes
  assign o_ready = stored_r != COUNT_W'(DEPTH);
  assign push = i_push && o_ready;
  assign pop = i_issue_valid && i_issue.pop;
  assign send = unsent_r != '0 && credits_r != '0;
  assign credit_back = pop;

  // Pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      send_pointer_r <= '0;
      stored_r <= '0;
      unsent_r <= '0;
      credits_r <= CREDIT_W'(TAGQ_DEPTH);
    end else begin
      if (push) begin
        write_pointer_r <= advance(write_pointer_r);
      end
      if (pop) begin
        read_pointer_r <= advance(read_pointer_r);
      end
      if (send) begin
        send_pointer_r <= advance(send_pointer_r);
      end
      stored_r  <= stored_r + COUNT_W'(push) - COUNT_W'(pop);
      unsent_r  <= unsent_r + COUNT_W'(push) - COUNT_W'(send);
      credits_r <= credits_r - CREDIT_W'(send) + CREDIT_W'(credit_back);
    end
  end

  // Data RAM
  // The head is read in every cycle that the FIFO holds a beat. The pointer only moves on a pop, so
  // the read data of cycle n is the beat that an issue seen in cycle n names, popped or not. A read
  // never meets a write of its own address, because the two pointers are equal only when the FIFO
  // is empty (no read) or full (no push).
  assign push_entry.data = i_push_data;
  assign push_entry.tag = i_push_tag;
  assign head_read = stored_r != '0;

  lm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (push),
      .i_waddr(write_pointer_r),
      .i_wdata(push_entry),
      .i_ren  (head_read),
      .i_raddr(read_pointer_r),
      .o_rdata(head_entry)
  );

  // Tag RAM
  lm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(TAG_W)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (push),
      .i_waddr(write_pointer_r),
      .i_wdata(i_push_tag),
      .i_ren  (send),
      .i_raddr(send_pointer_r),
      .o_rdata(send_tag)
  );

  // Tags out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_r <= 1'b0;
      o_tag_valid <= 1'b0;
    end else begin
      send_r <= send;
      o_tag_valid <= send_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_r) begin
      o_tag <= send_tag;
    end
  end

  // Issue stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= i_issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) begin
      issue_r <= i_issue;
    end
  end

  assign issue_pop_r = issue_valid_r && issue_r.pop;

  // Filter beat out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_filt_valid <= 1'b0;
      o_filt_swap  <= 1'b0;
    end else begin
      o_filt_valid <= issue_valid_r;
      o_filt_swap  <= issue_valid_r && issue_r.swap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_valid_r) begin
      o_filt_dir <= issue_r.dir;
      o_filt_half <= issue_r.half;
      o_filt_first <= issue_r.first;
      o_filt_last <= issue_r.last;
      o_filt_tag <= head_entry.tag.tag;
      o_filt_tag.zero <= issue_r.zero;
      o_filt_tag.zero_block <= issue_r.zero_block;
      o_filt_data <= head_entry.data;
    end
  end

  // Whole REs held, counted at their last beat
  // The popped beat's last bit comes from the RAM one cycle after the pop, so the level drops one
  // cycle after the space is freed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
    end else begin
      level_r <= level_r + FIFO_LEVEL_W'(push && i_push_tag.last)
          - FIFO_LEVEL_W'(issue_pop_r && head_entry.tag.last);
    end
  end

  assign o_level = level_r;

  // Assertions
`ifndef SYNTHESIS
  a_credits_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(TAGQ_DEPTH));

  a_outstanding_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(stored_r) - 32'(unsent_r) == TAGQ_DEPTH - 32'(credits_r));

  a_issue_has_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> stored_r != unsent_r);

  a_stored_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stored_r <= COUNT_W'(DEPTH) && unsent_r <= stored_r);

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(level_r) <= 32'(stored_r) + 32'(issue_pop_r));

  // An issue comes out ISSUE_LAT cycles later if no reset came in between. A reset may last a
  // single edge, so reset must be high in every cycle of the wait, and nothing comes out in the
  // ISSUE_LAT cycles after a reset.
  a_filt_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* ISSUE_LAT] |=> o_filt_valid == $past(
      i_issue_valid, ISSUE_LAT
  ));

  a_filt_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_filt_valid [* ISSUE_LAT]);

  // Nothing from before a reset is left to leave after it
  a_empty_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_tag_valid && !send_r && !issue_valid_r
      && stored_r == '0 && unsent_r == '0 && level_r == '0 && credits_r == CREDIT_W'(TAGQ_DEPTH));

  a_tag_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_valid |-> !$isunknown(o_tag));

  a_filt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_filt_valid |-> !$isunknown(
      {o_filt_tag, o_filt_dir, o_filt_half, o_filt_first, o_filt_last, o_filt_data}
  ));
`endif

endmodule
