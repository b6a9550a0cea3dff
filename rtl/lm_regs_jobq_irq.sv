// Interrupt status with completion coalescing
//
// Completions are counted as their records are acknowledged. COMPLETE is set when the count
// reaches IRQ_COAL_COUNT, or when IRQ_COAL_TIMER cycles have passed since the first completion
// that is still pending; either event restarts both. ERROR and TB_READY are set at once.
module lm_regs_jobq_irq
  import lm_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [COAL_COUNT_W-1:0] i_coal_count,
    input logic [COAL_TIMER_W-1:0] i_coal_timer,
    input logic [    IRQ_BITS-1:0] i_enable,
    input logic [    IRQ_BITS-1:0] i_clear,

    input logic i_complete,
    input logic i_error,
    input logic i_tb_ready,

    output logic [IRQ_BITS-1:0] o_status,
    output logic                o_irq
);

  logic [COAL_COUNT_W-1:0] pending_r;
  logic [COAL_COUNT_W-1:0] pending_inc;
  logic [COAL_COUNT_W-1:0] threshold;
  logic [COAL_TIMER_W-1:0] timer_r;
  logic by_count;
  logic by_timer;
  logic fire;
  logic [IRQ_BITS-1:0] status_r;
  logic [IRQ_BITS-1:0] events;
  logic irq_r;

  // A count of 0 behaves as 1
  assign threshold = i_coal_count == '0 ? COAL_COUNT_W'(1) : i_coal_count;
  assign pending_inc = pending_r + COAL_COUNT_W'(i_complete);
  assign by_count = i_complete && pending_inc >= threshold;
  assign by_timer = i_coal_timer != '0 && pending_r != '0 && timer_r >= i_coal_timer - 1'b1;
  assign fire = by_count || by_timer;

  // Coalescing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      timer_r   <= '0;
    end else if (fire) begin
      pending_r <= '0;
      timer_r   <= '0;
    end else begin
      pending_r <= pending_inc;
      if (pending_r != '0) begin
        timer_r <= timer_r + 1'b1;
      end
    end
  end

  // Status, with a new event winning over a clear in the same cycle
  always_comb begin
    events = '0;
    events[IRQ_COMPLETE] = fire;
    events[IRQ_ERROR] = i_error;
    events[IRQ_TB_READY] = i_tb_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= (status_r & ~i_clear) | events;
    end
  end

  // Interrupt line
  // The line follows the next status, so a clear or an event shows on it in the same cycle as in
  // the status register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(((status_r & ~i_clear) | events) & i_enable);
    end
  end

  assign o_status = status_r;
  assign o_irq = irq_r;

  // Assertions
`ifndef SYNTHESIS
  a_event_sets_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|events) |=> (status_r & $past(
      events
  )) == $past(
      events
  ));

  a_timer_only_with_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r == '0 |-> timer_r == '0);
`endif

endmodule
