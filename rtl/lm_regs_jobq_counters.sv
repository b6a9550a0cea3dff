// Saturating event counters behind SAT_COUNT0..15, CLIP, DROP, RETRY, FAIL and DL_SAT
module lm_regs_jobq_counters
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_clear,
    input logic             i_clip,
    input logic             i_drop,
    input logic             i_retry,
    input logic             i_fail,
    input logic [K_MAX-1:0] i_sat,
    input logic [      5:0] i_dl_sat,

    output logic [COUNTER_W-1:0] o_count[COUNTERS]
);

  localparam int STEP_W = 6;

  logic [STEP_W-1:0] step[COUNTERS];

  // Increments
  always_comb begin
    for (int k = 0; k < K_MAX; k++) begin
      step[CNT_SAT0+k] = STEP_W'(i_sat[k]);
    end
    step[CNT_CLIP]   = STEP_W'(i_clip);
    step[CNT_DROP]   = STEP_W'(i_drop);
    step[CNT_RETRY]  = STEP_W'(i_retry);
    step[CNT_FAIL]   = STEP_W'(i_fail);
    step[CNT_DL_SAT] = i_dl_sat;
  end

  // A clear in the same cycle as an increment wins, and that increment is not counted
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    logic [  COUNTER_W:0] sum;
    logic [COUNTER_W-1:0] count_r;

    assign sum = {1'b0, count_r} + (COUNTER_W + 1)'(step[c]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        count_r <= '0;
      end else if (step[c] != '0) begin
        count_r <= sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
      end
    end

    assign o_count[c] = count_r;

`ifndef SYNTHESIS
    a_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_clear && step[c] != '0 && sum[COUNTER_W] |=> count_r == '1);
`endif
  end

endmodule
