// Group scheduler of the decomposition engine
//
// Each of the four contexts walks its matrix through the fixed group sequence L0, L1, then S and
// M1 to M9 for every step, and knows from fixed latencies when its next group can issue. Every
// cycle one ready group is issued to all lanes: groups on the pivot chain (L0, S, M1) first, then
// the oldest matrix. A failed pivot restarts the matrix with the next loading after its groups in
// flight are written, and the last step of a matrix waits for its turn and an output buffer.
module lm_chol_sched
  import lm_pkg::*;
  import lm_chol_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Kept slots from the intake
    input  logic      [KEPT_SLOTS-1:0] i_kept_full,
    input  kept_cfg_t                  i_kept_cfg    [KEPT_SLOTS],
    output logic      [KEPT_SLOTS-1:0] o_kept_release,

    // Pivot checks
    input logic             i_pivot_valid,
    input logic [CTX_W-1:0] i_pivot_ctx,
    input logic             i_pivot_pass,

    // Output buffers freed by the drain
    input logic i_obuf_release,

    // Group in its read stage
    output issue_t o_issue,

    // Outcomes, counters
    output outcome_t o_done,
    output outcome_t o_fail,
    output logic     o_retry_inc,
    output logic     o_fail_inc
);

  typedef enum logic [1:0] {
    CTX_IDLE  = 2'd0,
    CTX_RUN   = 2'd1,
    CTX_FLUSH = 2'd2
  } ctx_state_e;

  localparam logic [SLOT_W-1:0] LAST_LOAD_SLOT = SLOT_W'(LOAD_SLOTS - 1);
  localparam logic [SLOT_W-1:0] LAST_MAC_SLOT = SLOT_W'(MAC_SLOTS);
  localparam logic [SLOT_W-1:0] FIRST_MAC_SLOT = SLOT_W'(1);
  localparam logic [WAIT_W-1:0] SCALE_COUNT = WAIT_W'(SCALE_WAIT - 1);
  localparam logic [WAIT_W-1:0] FLUSH_COUNT = WAIT_W'(RAW_WAIT);
  localparam logic [WAIT_W-1:0] RAW_COUNT = WAIT_W'(RAW_WAIT);
  localparam logic [WAIT_W-1:0] MAC_COUNT = WAIT_W'(MAC_WAIT);
  localparam logic [OBUF_W:0] OBUF_COUNT = (OBUF_W + 1)'(OBUF_SLOTS);
  localparam int DONE_DELAY = WRITE_STAGE + 1;

  // Context state
  ctx_state_e state_r[CONTEXTS];
  ctx_state_e state_nxt[CONTEXTS];
  logic parity_r[CONTEXTS];
  logic parity_nxt[CONTEXTS];
  logic [KEPT_W-1:0] kept_r[CONTEXTS];
  logic [KEPT_W-1:0] kept_nxt[CONTEXTS];
  kept_cfg_t cfg_r[CONTEXTS];
  kept_cfg_t cfg_nxt[CONTEXTS];
  logic [ATTEMPT_W-1:0] attempt_r[CONTEXTS];
  logic [ATTEMPT_W-1:0] attempt_nxt[CONTEXTS];
  group_e kind_r[CONTEXTS];
  group_e kind_nxt[CONTEXTS];
  logic [KIDX_W-1:0] step_r[CONTEXTS];
  logic [KIDX_W-1:0] step_nxt[CONTEXTS];
  logic [SLOT_W-1:0] slot_r[CONTEXTS];
  logic [SLOT_W-1:0] slot_nxt[CONTEXTS];
  logic [WAIT_W-1:0] wait_r[CONTEXTS];
  logic [WAIT_W-1:0] wait_nxt[CONTEXTS];
  logic armed_r[CONTEXTS];
  logic armed_nxt[CONTEXTS];
  logic [WAIT_W-1:0] since_r[CONTEXTS];
  logic [WAIT_W-1:0] since_nxt[CONTEXTS];
  logic [WAIT_W-1:0] scale_age_r[CONTEXTS];
  logic [WAIT_W-1:0] scale_age_nxt[CONTEXTS];
  logic [OBUF_W-1:0] obuf_r[CONTEXTS];
  logic [OBUF_W-1:0] obuf_nxt[CONTEXTS];

  // Shared state
  logic [KEPT_W-1:0] final_ptr_r;
  logic [KEPT_W-1:0] final_ptr_nxt;
  logic [KEPT_SLOTS-1:0] finished_r;
  logic [KEPT_SLOTS-1:0] finished_nxt;
  logic [OBUF_W-1:0] alloc_ptr_r;
  logic [OBUF_W-1:0] alloc_ptr_nxt;
  logic [OBUF_W:0] obuf_used_r;
  logic [OBUF_W:0] obuf_used_nxt;

  // Readiness
  logic [CONTEXTS-1:0] ready;
  logic [CONTEXTS-1:0] critical;
  logic [CONTEXTS-1:0] last_step;
  logic [CONTEXTS-1:0] pivot_fail;
  logic [KEPT_W-1:0] age[CONTEXTS];
  logic obuf_free;

  assign obuf_free = obuf_used_r != OBUF_COUNT;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      last_step[c] = K_W'(step_r[c]) + 1'b1 == cfg_r[c].layers;
      pivot_fail[c] = i_pivot_valid && i_pivot_ctx == CTX_W'(c) && !i_pivot_pass;
      critical[c] = (kind_r[c] == GROUP_LOAD && slot_r[c] == '0) || kind_r[c] == GROUP_SCALE ||
          (kind_r[c] == GROUP_MAC && slot_r[c] == FIRST_MAC_SLOT);
      age[c] = (last_step[c] && kind_r[c] == GROUP_MAC && slot_r[c] > FIRST_MAC_SLOT) ? '0 :
          kept_r[c] - final_ptr_r;
      unique case (kind_r[c])
        GROUP_LOAD:  ready[c] = 1'b1;
        GROUP_SCALE: ready[c] = armed_r[c] && wait_r[c] == '0;
        default: begin
          if (slot_r[c] == FIRST_MAC_SLOT) begin
            ready[c] = scale_age_r[c] >= MAC_COUNT && since_r[c] >= RAW_COUNT &&
                (!last_step[c] || (kept_r[c] == final_ptr_r && obuf_free));
          end else begin
            ready[c] = 1'b1;
          end
        end
      endcase
      ready[c] = ready[c] && state_r[c] == CTX_RUN && !pivot_fail[c];
    end
  end

  // Arbitration: chain groups first, then the oldest matrix
  logic issue_valid;
  logic [CTX_W-1:0] issue_ctx;

  always_comb begin
    logic [KEPT_W:0] best_key;
    logic [KEPT_W:0] key;
    issue_valid = 1'b0;
    issue_ctx = '0;
    best_key = '1;
    for (int c = 0; c < CONTEXTS; c++) begin
      key = {!critical[c], age[c]};
      if (ready[c] && (!issue_valid || key < best_key)) begin
        issue_valid = 1'b1;
        issue_ctx = CTX_W'(c);
        best_key = key;
      end
    end
  end

  // Issue register
  issue_t issue_nxt;
  issue_t issue_r;
  logic   obuf_alloc;

  always_comb begin
    issue_nxt = '0;
    issue_nxt.valid = issue_valid;
    issue_nxt.ctx = issue_ctx;
    issue_nxt.kept = kept_r[issue_ctx];
    issue_nxt.attempt = attempt_r[issue_ctx];
    issue_nxt.kind = kind_r[issue_ctx];
    issue_nxt.step = step_r[issue_ctx];
    issue_nxt.slot = slot_r[issue_ctx];
    issue_nxt.layers = cfg_r[issue_ctx].layers;
    issue_nxt.dead_mask = cfg_r[issue_ctx].dead_mask;
    issue_nxt.poison = cfg_r[issue_ctx].poison;
    issue_nxt.last_step = last_step[issue_ctx];
    issue_nxt.obuf = obuf_alloc ? alloc_ptr_r : obuf_r[issue_ctx];
  end

  assign obuf_alloc = issue_valid && last_step[issue_ctx] && kind_r[issue_ctx] == GROUP_MAC &&
      slot_r[issue_ctx] == FIRST_MAC_SLOT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= '0;
    end else begin
      issue_r <= issue_nxt;
    end
  end

  assign o_issue = issue_r;

  // Context sequencing
  outcome_t done_nxt;
  outcome_t fail_nxt;
  logic [KEPT_SLOTS-1:0] release_nxt;
  logic retry_nxt;
  logic fail_count_nxt;

  always_comb begin
    logic [KEPT_W-1:0] next_kept;
    final_ptr_nxt = final_ptr_r;
    finished_nxt = finished_r;
    alloc_ptr_nxt = alloc_ptr_r;
    obuf_used_nxt = obuf_used_r;
    done_nxt = '0;
    fail_nxt = '0;
    release_nxt = '0;
    retry_nxt = 1'b0;
    fail_count_nxt = 1'b0;

    for (int c = 0; c < CONTEXTS; c++) begin
      state_nxt[c] = state_r[c];
      parity_nxt[c] = parity_r[c];
      kept_nxt[c] = kept_r[c];
      cfg_nxt[c] = cfg_r[c];
      attempt_nxt[c] = attempt_r[c];
      kind_nxt[c] = kind_r[c];
      step_nxt[c] = step_r[c];
      slot_nxt[c] = slot_r[c];
      wait_nxt[c] = wait_r[c] != '0 ? wait_r[c] - 1'b1 : '0;
      armed_nxt[c] = armed_r[c];
      since_nxt[c] = since_r[c] < RAW_COUNT ? since_r[c] + 1'b1 : since_r[c];
      scale_age_nxt[c] = scale_age_r[c] < MAC_COUNT ? scale_age_r[c] + 1'b1 : scale_age_r[c];
      obuf_nxt[c] = obuf_r[c];
      next_kept = {parity_r[c], CTX_W'(c)};

      unique case (state_r[c])
        CTX_IDLE: begin
          if (i_kept_full[next_kept]) begin
            state_nxt[c] = CTX_RUN;
            parity_nxt[c] = !parity_r[c];
            kept_nxt[c] = next_kept;
            cfg_nxt[c] = i_kept_cfg[next_kept];
            attempt_nxt[c] = '0;
            kind_nxt[c] = GROUP_LOAD;
            step_nxt[c] = '0;
            slot_nxt[c] = '0;
            armed_nxt[c] = 1'b0;
          end
        end

        CTX_RUN: begin
          if (pivot_fail[c]) begin
            state_nxt[c] = CTX_FLUSH;
            wait_nxt[c]  = FLUSH_COUNT;
            if (attempt_r[c] == ATTEMPT_W'(MAX_RETRIES)) begin
              fail_count_nxt = 1'b1;
            end else begin
              retry_nxt = 1'b1;
            end
          end else if (i_pivot_valid && i_pivot_ctx == CTX_W'(c)) begin
            armed_nxt[c] = 1'b1;
            wait_nxt[c]  = SCALE_COUNT;
          end

          if (issue_valid && issue_ctx == CTX_W'(c)) begin
            if (kind_r[c] != GROUP_SCALE) begin
              since_nxt[c] = WAIT_W'(1);
            end
            unique case (kind_r[c])
              GROUP_LOAD: begin
                if (slot_r[c] == LAST_LOAD_SLOT) begin
                  kind_nxt[c] = GROUP_SCALE;
                  slot_nxt[c] = '0;
                end else begin
                  slot_nxt[c] = slot_r[c] + 1'b1;
                end
              end
              GROUP_SCALE: begin
                kind_nxt[c] = GROUP_MAC;
                slot_nxt[c] = FIRST_MAC_SLOT;
                armed_nxt[c] = 1'b0;
                scale_age_nxt[c] = WAIT_W'(1);
              end
              default: begin
                if (obuf_alloc) begin
                  obuf_nxt[c] = alloc_ptr_r;
                  finished_nxt[kept_r[c]] = 1'b1;
                end
                if (slot_r[c] != LAST_MAC_SLOT) begin
                  slot_nxt[c] = slot_r[c] + 1'b1;
                end else if (last_step[c]) begin
                  state_nxt[c] = CTX_IDLE;
                  release_nxt[kept_r[c]] = 1'b1;
                  done_nxt = '{
                      valid: 1'b1,
                      retire: cfg_r[c].retire,
                      retries: attempt_r[c],
                      failed: 1'b0,
                      obuf: obuf_r[c]
                  };
                end else begin
                  kind_nxt[c] = GROUP_SCALE;
                  step_nxt[c] = step_r[c] + 1'b1;
                  slot_nxt[c] = '0;
                end
              end
            endcase
          end
        end

        CTX_FLUSH: begin
          if (wait_r[c] == '0) begin
            if (attempt_r[c] == ATTEMPT_W'(MAX_RETRIES)) begin
              state_nxt[c] = CTX_IDLE;
              release_nxt[kept_r[c]] = 1'b1;
              finished_nxt[kept_r[c]] = 1'b1;
              fail_nxt = '{
                  valid: 1'b1,
                  retire: cfg_r[c].retire,
                  retries: 2'(MAX_RETRIES),
                  failed: 1'b1,
                  obuf: '0
              };
            end else begin
              state_nxt[c] = CTX_RUN;
              attempt_nxt[c] = attempt_r[c] + 1'b1;
              kind_nxt[c] = GROUP_LOAD;
              step_nxt[c] = '0;
              slot_nxt[c] = '0;
              armed_nxt[c] = 1'b0;
            end
          end
        end

        default: begin
          state_nxt[c] = CTX_IDLE;
        end
      endcase
    end

    // Last steps in entry order
    if (finished_nxt[final_ptr_r]) begin
      finished_nxt[final_ptr_r] = 1'b0;
      final_ptr_nxt = final_ptr_r + 1'b1;
    end

    // Output buffers
    if (obuf_alloc) begin
      alloc_ptr_nxt = alloc_ptr_r + 1'b1;
    end
    if (obuf_alloc && !i_obuf_release) begin
      obuf_used_nxt = obuf_used_r + 1'b1;
    end else if (!obuf_alloc && i_obuf_release) begin
      obuf_used_nxt = obuf_used_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        state_r[c] <= CTX_IDLE;
        parity_r[c] <= 1'b0;
        kept_r[c] <= '0;
        cfg_r[c] <= '0;
        attempt_r[c] <= '0;
        kind_r[c] <= GROUP_LOAD;
        step_r[c] <= '0;
        slot_r[c] <= '0;
        wait_r[c] <= '0;
        armed_r[c] <= 1'b0;
        since_r[c] <= RAW_COUNT;
        scale_age_r[c] <= MAC_COUNT;
        obuf_r[c] <= '0;
      end
      final_ptr_r <= '0;
      finished_r  <= '0;
      alloc_ptr_r <= '0;
      obuf_used_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        state_r[c] <= state_nxt[c];
        parity_r[c] <= parity_nxt[c];
        kept_r[c] <= kept_nxt[c];
        cfg_r[c] <= cfg_nxt[c];
        attempt_r[c] <= attempt_nxt[c];
        kind_r[c] <= kind_nxt[c];
        step_r[c] <= step_nxt[c];
        slot_r[c] <= slot_nxt[c];
        wait_r[c] <= wait_nxt[c];
        armed_r[c] <= armed_nxt[c];
        since_r[c] <= since_nxt[c];
        scale_age_r[c] <= scale_age_nxt[c];
        obuf_r[c] <= obuf_nxt[c];
      end
      final_ptr_r <= final_ptr_nxt;
      finished_r  <= finished_nxt;
      alloc_ptr_r <= alloc_ptr_nxt;
      obuf_used_r <= obuf_used_nxt;
    end
  end

  // Outcomes: a success is reported once its last group is written
  outcome_t done_pipe_r[DONE_DELAY];
  outcome_t fail_r;
  logic [KEPT_SLOTS-1:0] release_r;
  logic retry_r;
  logic fail_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < DONE_DELAY; i++) begin
        done_pipe_r[i] <= '0;
      end
      fail_r <= '0;
      release_r <= '0;
      retry_r <= 1'b0;
      fail_count_r <= 1'b0;
    end else begin
      done_pipe_r[0] <= done_nxt;
      for (int i = 1; i < DONE_DELAY; i++) begin
        done_pipe_r[i] <= done_pipe_r[i-1];
      end
      fail_r <= fail_nxt;
      release_r <= release_nxt;
      retry_r <= retry_nxt;
      fail_count_r <= fail_count_nxt;
    end
  end

  assign o_done = done_pipe_r[DONE_DELAY-1];
  assign o_fail = fail_r;
  assign o_kept_release = release_r;
  assign o_retry_inc = retry_r;
  assign o_fail_inc = fail_count_r;

  // Assertions
`ifndef SYNTHESIS
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_assert
    a_pivot_only_when_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_pivot_valid && i_pivot_ctx == CTX_W'(c) |-> state_r[c] == CTX_RUN && !armed_r[c])
    else $error("context %0d: pivot result while not waiting for one", c);

    a_scale_needs_rsqrt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issue_valid && issue_ctx == CTX_W'(c) && kind_r[c] == GROUP_SCALE |-> armed_r[c])
    else $error("context %0d: scale group without its inverse square root", c);

    a_context_runs_own_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[c] != CTX_IDLE |-> kept_r[c][CTX_W-1:0] == CTX_W'(c))
    else $error("context %0d: runs a matrix of another context", c);

  end

  // Working writes land while their own matrix and attempt still own the context
  localparam int WRITE_AGE = WRITE_STAGE - READ_STAGE;

  typedef struct packed {
    logic                 valid;
    logic [CTX_W-1:0]     ctx;
    logic [KEPT_W-1:0]    kept;
    logic [ATTEMPT_W-1:0] attempt;
  } owner_t;

  owner_t write_pipe_r[WRITE_AGE];
  owner_t write_check;

  always_ff @(posedge i_clk) begin
    write_pipe_r[0] <= '{
        valid:
        i_rst_n
        &&
        issue_r.valid
        && (
        issue_r.kind == GROUP_LOAD || (issue_r.kind == GROUP_MAC && !issue_r.last_step)
        ),
        ctx: issue_r.ctx,
        kept: issue_r.kept,
        attempt: issue_r.attempt
    };
    for (int i = 1; i < WRITE_AGE; i++) begin
      write_pipe_r[i] <= i_rst_n ? write_pipe_r[i-1] : '0;
    end
  end

  assign write_check = write_pipe_r[WRITE_AGE-1];

  a_context_owned_by_one_matrix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_check.valid |-> state_r[write_check.ctx] != CTX_IDLE &&
      kept_r[write_check.ctx] == write_check.kept &&
      attempt_r[write_check.ctx] == write_check.attempt)
  else $error("context %0d written by a matrix that does not own it", write_check.ctx);

  a_obuf_alloc_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) obuf_alloc |-> obuf_free)
  else $error("output buffer allocated while none is free");

  a_obuf_release_when_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_obuf_release |-> obuf_used_r != '0)
  else $error("output buffer released while none is used");

  a_last_step_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      obuf_alloc |-> kept_r[issue_ctx] == final_ptr_r)
  else $error("last step out of entry order");
`endif

endmodule
