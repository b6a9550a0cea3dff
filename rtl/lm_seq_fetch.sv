// Sequencer fetch walk: H reads and block tokens in job, time block and frequency block order
//
// The walk takes one free H slot per block and issues the H read and the block token together,
// each on its own handshake. A job that is cancelled before its last block was issued gets one
// flush token instead of the rest, with a slot and a read of the job's first block like any other
// block. Once a cancelled job's last block has left the weight path, its filling or full bank is
// freed. The walk reads the job table through its own read port and fills the job fields of every
// token from the entry it read when the job started.
module lm_seq_fetch
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job table
    output logic       [JOB_W-1:0] o_fetch_job,
    input  job_entry_t             i_fetch,
    input  logic                   i_retire_valid,
    input  logic       [JOB_W-1:0] i_retire_job,
    input  logic       [ JOBS-1:0] i_job_cancel,

    // H read
    output logic                  o_hreq_valid,
    input  logic                  i_hreq_ready,
    output logic [AXI_ADDR_W-1:0] o_hreq_addr,
    output logic [           7:0] o_hreq_beats,
    output logic [   HSLOT_W-1:0] o_hreq_slot,
    output logic [     JOB_W-1:0] o_hreq_job,

    // Block token
    output logic      o_blk_valid,
    input  logic      i_blk_ready,
    output blk_info_t o_blk_info,

    // Weight path returns
    input logic                    i_slot_free_valid,
    input logic      [HSLOT_W-1:0] i_slot_free,
    input logic                    i_blk_done_valid,
    input blk_info_t               i_blk_done_info,

    // Banks of cancelled jobs
    output logic             o_free_job_valid,
    output logic [JOB_W-1:0] o_free_job
);

  localparam int BEATS_W = 8;
  localparam int ANT_GROUP_W = M_W - 3;

  typedef enum logic [1:0] {
    F_WAIT  = 2'd0,
    F_SLOT  = 2'd1,
    F_ISSUE = 2'd2
  } fetch_state_e;

  fetch_state_e state_r;
  logic [JOB_W-1:0] job_r;
  logic cancel_r;
  logic fetch_hit;
  job_state_e job_state;
  job_cfg_t job_cfg;
  job_addr_t job_addr;
  logic [JOBS-1:0] walked_r;
  blk_cfg_t blk_cfg_r;
  logic [AXI_ADDR_W-1:0] h_base_r;

  logic [TB_W-1:0] t_r;
  logic [FB_W-1:0] f_r;
  logic [TB_W-1:0] t_last_r;
  logic [FB_W-1:0] f_last_r;
  logic [AXI_ADDR_W-1:0] addr_r;
  logic [23:0] stride_r;
  logic [BEATS_W-1:0] beats_r;
  logic [HSLOT_W-1:0] slot_r;
  logic flush_r;
  logic last_in_tb_r;
  logic last_in_job_r;
  logic hreq_pending_r;
  logic blk_pending_r;
  logic hreq_fire;
  logic blk_fire;
  logic hreq_left;
  logic blk_left;
  logic block_done;
  logic last_block;

  logic [HSLOTS-1:0] free_slots_r;
  logic [HSLOTS-1:0] free_slots_nxt;
  logic [HSLOT_W-1:0] first_free;
  logic any_free;
  logic take_slot;

  logic [JOBS-1:0] path_done_r;
  logic [JOBS-1:0] freed_r;
  logic [JOBS-1:0] free_pending;
  logic [JOB_W-1:0] free_pick;
  logic start_job;
  logic leave_job;

  // Job entry
  // An answer counts only when it echoes the job we are at, and a job we have walked is not
  // walked again until the table has retired it, as its entry may still show it ready.
  assign o_fetch_job = job_r;
  assign fetch_hit = i_fetch.view.job == job_r && !walked_r[job_r];
  assign job_state = fetch_hit ? i_fetch.view.state : JOB_EMPTY;
  assign job_cfg = i_fetch.view.cfg;
  assign job_addr = i_fetch.addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_r <= 1'b0;
    end else begin
      cancel_r <= i_job_cancel[job_r];
    end
  end

  // Free slots
  always_comb begin
    first_free = '0;
    any_free   = 1'b0;
    for (int s = HSLOTS - 1; s >= 0; s--) begin
      if (free_slots_r[s]) begin
        first_free = HSLOT_W'(s);
        any_free   = 1'b1;
      end
    end
  end

  assign take_slot = state_r == F_SLOT && any_free;

  always_comb begin
    free_slots_nxt = free_slots_r;
    if (take_slot) begin
      free_slots_nxt[first_free] = 1'b0;
    end
    if (i_slot_free_valid) begin
      free_slots_nxt[i_slot_free] = 1'b1;
    end
  end

  // Handshakes
  assign hreq_fire = hreq_pending_r && i_hreq_ready;
  assign blk_fire = blk_pending_r && i_blk_ready;
  assign hreq_left = hreq_pending_r && !hreq_fire;
  assign blk_left = blk_pending_r && !blk_fire;
  assign block_done = state_r == F_ISSUE && !hreq_left && !blk_left;
  assign last_block = t_r == t_last_r && f_r == f_last_r;
  assign start_job = state_r == F_WAIT && job_state == JOB_READY;
  assign leave_job  = (state_r == F_WAIT && job_state == JOB_SKIP)
      || (block_done && (flush_r || last_block));

  // Walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= F_WAIT;
      job_r <= '0;
      hreq_pending_r <= 1'b0;
      blk_pending_r <= 1'b0;
      free_slots_r <= '1;
      walked_r <= '0;
    end else begin
      if (leave_job) begin
        walked_r[job_r] <= 1'b1;
      end
      if (i_retire_valid) begin
        walked_r[i_retire_job] <= 1'b0;
      end
      free_slots_r <= free_slots_nxt;
      if (hreq_fire) begin
        hreq_pending_r <= 1'b0;
      end
      if (blk_fire) begin
        blk_pending_r <= 1'b0;
      end

      case (state_r)
        F_WAIT: begin
          if (job_state == JOB_READY) begin
            state_r <= F_SLOT;
          end else if (job_state == JOB_SKIP) begin
            job_r <= job_r + 1'b1;
          end
        end

        F_SLOT: begin
          if (any_free) begin
            hreq_pending_r <= 1'b1;
            blk_pending_r <= 1'b1;
            state_r <= F_ISSUE;
          end
        end

        default: begin
          if (block_done) begin
            if (flush_r || last_block) begin
              job_r   <= job_r + 1'b1;
              state_r <= F_WAIT;
            end else begin
              state_r <= F_SLOT;
            end
          end
        end
      endcase
    end
  end

  // Block position and address
  always_ff @(posedge i_clk) begin
    if (start_job) begin
      t_r <= '0;
      f_r <= '0;
      t_last_r <= job_cfg.ntb - 1'b1;
      f_last_r <= job_cfg.nfb - 1'b1;
      addr_r <= job_addr.h_base;
      stride_r <= job_addr.h_stride;
      beats_r <= BEATS_W'(job_cfg.k) * BEATS_W'(job_cfg.m[M_W-1-:ANT_GROUP_W]);
      h_base_r <= job_addr.h_base;
      blk_cfg_r.dir <= job_cfg.dir;
      blk_cfg_r.alg <= job_cfg.alg;
      blk_cfg_r.m <= job_cfg.m;
      blk_cfg_r.k <= job_cfg.k;
      blk_cfg_r.nfb <= job_cfg.nfb;
      blk_cfg_r.jobnum <= job_cfg.jobnum;
      blk_cfg_r.load <= i_fetch.load;
      blk_cfg_r.rec_base <= job_addr.rec_base;
    end
    // The flush token reads block (0, 0) because lm_gram takes the beats of every token.
    if (state_r == F_SLOT) begin
      flush_r <= cancel_r;
      last_in_tb_r <= cancel_r || f_r == f_last_r;
      last_in_job_r <= cancel_r || last_block;
      slot_r <= first_free;
      if (cancel_r) begin
        addr_r <= h_base_r;
      end
    end
    if (block_done && !flush_r && !last_block) begin
      addr_r <= addr_r + AXI_ADDR_W'(stride_r);
      if (f_r == f_last_r) begin
        f_r <= '0;
        t_r <= t_r + 1'b1;
      end else begin
        f_r <= f_r + 1'b1;
      end
    end
  end

  assign o_hreq_valid = hreq_pending_r;
  assign o_hreq_addr  = addr_r;
  assign o_hreq_beats = beats_r;
  assign o_hreq_slot  = slot_r;
  assign o_hreq_job   = job_r;

  always_comb begin
    o_blk_info = '0;
    o_blk_info.cfg = blk_cfg_r;
    o_blk_info.job = job_r;
    o_blk_info.t = t_r;
    o_blk_info.f = f_r;
    o_blk_info.slot = slot_r;
    o_blk_info.flush = flush_r;
    o_blk_info.last_in_tb = last_in_tb_r;
    o_blk_info.last_in_job = last_in_job_r;
  end

  assign o_blk_valid = blk_pending_r;

  // Banks of cancelled jobs
  // A job whose weight path has ended and that is cancelled, now or later, gets one free.
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      free_pending[j] = path_done_r[j] && !freed_r[j] && i_job_cancel[j];
    end
    free_pick = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (free_pending[j]) begin
        free_pick = JOB_W'(j);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      path_done_r <= '0;
      freed_r <= '0;
      o_free_job_valid <= 1'b0;
    end else begin
      o_free_job_valid <= free_pending != '0;
      if (free_pending != '0) begin
        freed_r[free_pick] <= 1'b1;
      end
      if (i_blk_done_valid && i_blk_done_info.last_in_job) begin
        path_done_r[i_blk_done_info.job] <= 1'b1;
      end
      // A retired entry holds none of our jobs, so a reused tag starts clean.
      if (i_retire_valid) begin
        path_done_r[i_retire_job] <= 1'b0;
        freed_r[i_retire_job] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_free_job <= free_pick;
  end

  // Unused
  logic unused_fields;
  assign unused_fields = ^{job_cfg.nb, job_cfg.nt, job_cfg.nsc, job_cfg.nsym, job_cfg.out_shift,
      i_blk_done_info.cfg, i_blk_done_info.t, i_blk_done_info.f, i_blk_done_info.slot,
      i_blk_done_info.last_in_tb, i_blk_done_info.flush, i_blk_done_info.poison,
      i_blk_done_info.s, i_blk_done_info.dead_mask, i_blk_done_info.retries,
      i_blk_done_info.failed};

  // Assertions
`ifndef SYNTHESIS
  a_slot_freed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_free_valid |-> !free_slots_r[i_slot_free] && !(take_slot && first_free == i_slot_free))
  else $error("lm_seq_fetch: slot %0d freed while free", i_slot_free);

  a_hreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hreq_valid && !i_hreq_ready |=> o_hreq_valid && $stable(
      {o_hreq_addr, o_hreq_beats, o_hreq_slot, o_hreq_job}
  ));

  a_blk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blk_valid && !i_blk_ready |=> o_blk_valid && $stable(
      o_blk_info
  ));

  a_flush_reads_first_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hreq_valid && flush_r |-> o_hreq_addr == h_base_r);

  a_token_with_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == F_SLOT && any_free |=> o_hreq_valid && o_blk_valid);

  a_retire_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> !(state_r != F_WAIT && job_r == i_retire_job))
  else $error("lm_seq_fetch: job %0d retired while its blocks are being fetched", i_retire_job);

  a_beats_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hreq_valid |-> o_hreq_beats != '0 && o_hreq_beats <= BEATS_W'(HBEATS_MAX));
`endif

endmodule
