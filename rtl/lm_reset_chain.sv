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

  // Synthesis would merge the chains of all units, which hold equal values, so every stage is
  // kept. Simulation starts them in reset, because a unit's checks look only at its own reset and
  // would otherwise see its random state before the first edge.
`ifdef SYNTHESIS
  (* keep *) logic [STAGES-1:0] unit_r;
`else
  /* verilator lint_off PROCASSINIT */
  (* keep *) logic [STAGES-1:0] unit_r = '0;
  /* verilator lint_on PROCASSINIT */
`endif

  always_ff @(posedge i_clk) begin
    unit_r[0] <= i_rst_n;
    for (int s = 1; s < STAGES; s++) unit_r[s] <= unit_r[s-1];
  end

  assign o_rst_n = unit_r[STAGES-1];
  assign o_released = &unit_r;

  // Event tail
  if (EVENT_TAIL) begin : g_event_tail
`ifdef SYNTHESIS
    (* keep *) logic [STAGES-1:0] event_r;
`else
    /* verilator lint_off PROCASSINIT */
    (* keep *) logic [STAGES-1:0] event_r = '0;
    /* verilator lint_on PROCASSINIT */
`endif

    always_ff @(posedge i_clk) begin
      event_r[0] <= i_rst_n;
      for (int s = 1; s < STAGES; s++) event_r[s] <= event_r[s-1];
    end

    assign o_event_rst_n = event_r[STAGES-1];
    assign o_event_released = &event_r;
  end else begin : g_shared_tail
    assign o_event_rst_n = o_rst_n;
    assign o_event_released = o_released;
  end

  // Port tail
  if (PORT_TAIL) begin : g_port_tail
`ifdef SYNTHESIS
    (* keep *) logic [STAGES-1:0] port_r;
`else
    /* verilator lint_off PROCASSINIT */
    (* keep *) logic [STAGES-1:0] port_r = '0;
    /* verilator lint_on PROCASSINIT */
`endif

    always_ff @(posedge i_clk) begin
      port_r[0] <= i_rst_n;
      for (int s = 1; s < STAGES; s++) port_r[s] <= port_r[s-1];
    end

    assign o_port_released = &port_r;
  end else begin : g_shared_port
    assign o_port_released = o_released;
  end

  // Assertions
  initial begin
    if (STAGES < 1) $fatal(1, "lm_reset_chain: STAGES must be at least 1");
  end

endmodule
