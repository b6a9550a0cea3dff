// Reference counts and per-entry bits of lm_regs_jobq, kept from its events alone
module lm_regs_jobq_shadow
  import lm_pkg::*;
  import lm_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic             fetch,
    input logic [JOB_W-1:0] alloc_index,
    input logic             issue,
    input logic [JOB_W-1:0] issue_index,
    input logic             retire,
    input logic [JOB_W-1:0] free_index,

    input logic             i_wpath_done_valid,
    input logic [JOB_W-1:0] i_wpath_done_job,
    input logic             i_stream_done_valid,
    input logic [JOB_W-1:0] i_stream_done_job,
    input logic             o_cwr_valid,
    input logic             i_cwr_ready,
    input logic             i_cwr_done_valid,

    output logic [  JOBNUM_W-1:0] o_alloc_count,
    output logic [  JOBNUM_W-1:0] o_issue_count,
    output logic [  JOBNUM_W-1:0] o_free_count,
    output logic [RING_PTR_W-1:0] o_record_count,
    output logic [         JOB_W:0] o_outstanding,
    output logic [      JOBS-1:0] o_wpath_seen,
    output logic [      JOBS-1:0] o_stream_seen,
    output logic [      JOBS-1:0] o_pending
);

  logic record_taken;

  assign record_taken = o_cwr_valid && i_cwr_ready;

  // Sequence counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_alloc_count <= '0;
      o_issue_count <= '0;
      o_free_count <= '0;
      o_record_count <= '0;
      o_outstanding <= '0;
    end else begin
      if (fetch) o_alloc_count <= o_alloc_count + 1'b1;
      if (issue) o_issue_count <= o_issue_count + 1'b1;
      if (retire) o_free_count <= o_free_count + 1'b1;
      if (record_taken) o_record_count <= o_record_count + 1'b1;
      o_outstanding <= o_outstanding + (JOB_W + 1)'(record_taken) - (JOB_W + 1)'(i_cwr_done_valid);
    end
  end

  // Done events seen and records pending, per entry
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < JOBS; e++) begin
      if (!i_rst_n) begin
        o_wpath_seen[e] <= 1'b0;
        o_stream_seen[e] <= 1'b0;
        o_pending[e] <= 1'b0;
      end else if (fetch && alloc_index == JOB_W'(e)) begin
        o_wpath_seen[e] <= 1'b0;
        o_stream_seen[e] <= 1'b0;
        o_pending[e] <= 1'b0;
      end else begin
        if (i_wpath_done_valid && i_wpath_done_job == JOB_W'(e)) o_wpath_seen[e] <= 1'b1;
        if (i_stream_done_valid && i_stream_done_job == JOB_W'(e)) o_stream_seen[e] <= 1'b1;
        if (issue && issue_index == JOB_W'(e)) begin
          o_pending[e] <= 1'b1;
        end else if (retire && free_index == JOB_W'(e)) begin
          o_pending[e] <= 1'b0;
        end
      end
    end
  end

endmodule
