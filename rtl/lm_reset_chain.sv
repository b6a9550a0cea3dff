// Registered reset of one unit
//
// The port reset passes STAGES flops before it reaches the unit, so the unit's reset tree starts
// at a flop that can stand beside the unit. With EVENT_TAIL, a second run of STAGES flops takes
// the port reset as well and ends at lm_regs_jobq, where it masks the unit's events and resets
// their pipes. With PORT_TAIL, a third run ends at the reset gate of the unit's port handshakes.
// The runs share no flop, so each can stand beside its own end, and they release in the same
// cycle. The flops carry the reset and have no reset term of their own.
module lm_reset_chain #(
    parameter int STAGES = 2,
    parameter bit EVENT_TAIL = 1'b1,
    parameter bit PORT_TAIL = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n,
    output logic o_released,
    output logic o_event_rst_n,
    output logic o_event_released,
    output logic o_port_released
);

  // Runs: the unit's chain first, then the event tail and the port tail where present
  localparam int RUN_EVENT = 1;
  localparam int RUN_PORT = EVENT_TAIL ? 2 : 1;
  localparam int RUNS = 1 + int'(EVENT_TAIL) + int'(PORT_TAIL);

  logic [RUNS-1:0] run_rst_n;
  logic [RUNS-1:0] run_released;

  for (genvar r = 0; r < RUNS; r++) begin : g_run
    // Synthesis would merge the runs of all units, which hold equal values, so every stage is
    // kept. Simulation starts them in reset, because a unit's checks look only at its own reset
    // and would otherwise see its random state before the first edge.
`ifdef SYNTHESIS
    (* keep *) logic [STAGES-1:0] stage_r;
`else
    /* verilator lint_off PROCASSINIT */
    (* keep *) logic [STAGES-1:0] stage_r = '0;
    /* verilator lint_on PROCASSINIT */
`endif

    always_ff @(posedge i_clk) begin
      stage_r[0] <= i_rst_n;
      for (int s = 1; s < STAGES; s++) stage_r[s] <= stage_r[s-1];
    end

    assign run_rst_n[r] = stage_r[STAGES-1];
    assign run_released[r] = &stage_r;
  end

  // Unit chain
  assign o_rst_n = run_rst_n[0];
  assign o_released = run_released[0];

  // Tails, or the chain where a unit has none
  if (EVENT_TAIL) begin : g_event_tail
    assign o_event_rst_n = run_rst_n[RUN_EVENT];
    assign o_event_released = run_released[RUN_EVENT];
  end else begin : g_shared_event
    assign o_event_rst_n = o_rst_n;
    assign o_event_released = o_released;
  end

  if (PORT_TAIL) begin : g_port_tail
    assign o_port_released = run_released[RUN_PORT];
  end else begin : g_shared_port
    assign o_port_released = o_released;
  end

  // Assertions
  initial begin
    if (STAGES < 1) $fatal(1, "lm_reset_chain: STAGES must be at least 1");
  end

endmodule
