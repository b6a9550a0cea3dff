// Sequencer filter side: issue of REs into the array, weight loads, read banks and build grants
//
// The RE at the ingress head issues when egress has room and its block is in the active set, or
// fully loaded in the shadow set, in which case its first beat swaps the sets. Markers and REs
// that come out as zeros (excess or cancelled) need no weights. One load at a time fills the
// shadow set, with the block the head waits for or else the block after the active one, which at
// the end of a time block is the first block in the next full bank. The load of the block after
// the active one starts in the swap cycle. Build pass pairs get the array whenever the filter
// cannot issue or the ingress FIFO holds fewer than BUILD_LEVEL REs.
module lm_seq_filt
  import lm_pkg::*;
#(
    parameter int BUILD_LEVEL = 32,
    localparam int BANK_W = $clog2(BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job table
    input job_cfg_t            i_job_cfg   [JOBS],
    input logic     [JOBS-1:0] i_job_cancel,

    // Build passes
    input  logic       i_bld_req,
    input  logic [5:0] i_bld_len,
    output logic       o_bld_grant,

    // Ingress head
    input  logic          i_beat_valid,
    output logic          o_beat_ready,
    input  logic          i_beat_half,
    input  logic          i_beat_first,
    input  logic          i_beat_last,
    input  re_tag_t       i_beat_tag,
    input  logic    [7:0] i_fifo_level,

    // Array filter controls
    output logic    o_filt_valid,
    output dir_e    o_filt_dir,
    output logic    o_filt_half,
    output logic    o_filt_first,
    output logic    o_filt_last,
    output logic    o_filt_swap,
    output re_tag_t o_filt_tag,
    input  logic    i_egress_room,

    // Weight store
    input  bank_state_e              i_bank_state     [BANKS],
    input  logic        [ JOB_W-1:0] i_bank_job       [BANKS],
    input  logic        [  TB_W-1:0] i_bank_t         [BANKS],
    output logic                     o_rd_open_valid,
    output logic        [BANK_W-1:0] o_rd_open_bank,
    output logic                     o_load_valid,
    input  logic                     i_load_ready,
    output logic        [BANK_W-1:0] o_load_bank,
    output logic        [  FB_W-1:0] o_load_f,
    output dir_e                     o_load_dir,
    input  logic                     i_load_zero_valid,
    input  logic                     i_load_zero,
    input  logic                     i_load_done,
    output logic                     o_rd_close_valid,
    output logic        [BANK_W-1:0] o_rd_close_bank,

    // Short streams
    output logic             o_stream_short_valid,
    output logic [JOB_W-1:0] o_stream_short_job
);

  localparam int BLOCK_W = JOB_W + TB_W + FB_W;
  localparam int BUSY_W = 6;

  typedef enum logic [1:0] {
    SHADOW_EMPTY   = 2'd0,
    SHADOW_LOADING = 2'd1,
    SHADOW_LOADED  = 2'd2
  } shadow_e;

  // Head RE
  job_cfg_t head_cfg;
  logic head_seen_r;
  logic [JOB_W-1:0] head_job_r;
  dir_e head_dir_r;
  logic head_wide_r;
  logic [FB_W-1:0] head_last_f_r;
  logic head_cancel_r;
  logic head_known;
  logic [BLOCK_W-1:0] head_block;
  logic two_pass;
  logic free_re;
  logic active_hit;
  logic shadow_match;
  logic shadow_hit;
  logic use_swap;
  logic can_issue;
  logic build_first;
  logic issue;
  logic grant;
  logic re_end;
  logic [FB_W-1:0] head_next_f;
  logic swap_load;

  // Array and weight sets
  logic [BUSY_W-1:0] busy_r;
  logic mid_r;
  logic pass_r;
  logic active_valid_r;
  logic [BLOCK_W-1:0] active_block_r;
  logic [FB_W-1:0] active_next_f_r;
  dir_e active_dir_r;
  logic active_zero_r;
  logic active_last_r;
  shadow_e shadow_r;
  logic [BLOCK_W-1:0] shadow_block_r;
  logic shadow_zero_r;
  logic [BLOCK_W-1:0] preload_block;

  // Banks and loads
  logic read_valid_r;
  logic [BANK_W-1:0] read_bank_r;
  logic [JOB_W+TB_W-1:0] read_tb_r;
  logic [NSYM_W-1:0] read_syms_r;
  logic [NSYM_W-1:0] syms_done_r;
  logic close_pending_r;
  logic close;
  logic head_in_read;
  logic need_load;
  logic preload;
  logic open;
  logic [BANK_W-1:0] open_bank;
  logic full_hit;
  logic last_symbol;
  logic wrap_in_last;

  // Next bank, open while the current one still reads
  logic next_valid_r;
  logic [BANK_W-1:0] next_bank_r;
  logic [JOB_W+TB_W-1:0] next_tb_r;
  logic [NSYM_W-1:0] next_syms_r;
  dir_e next_dir_r;
  logic next_close_r;
  logic head_in_next;
  logic next_stall;
  logic marker_next;
  logic next_full;
  logic [BANK_W-1:0] next_bank;
  job_cfg_t next_cfg;
  logic pre_open;
  logic preload_next;
  logic keep_shadow;
  logic load_start;
  logic load_req_r;
  logic [BANK_W-1:0] load_bank_r;
  logic [FB_W-1:0] load_f_r;
  dir_e load_dir_r;

  // Head job
  // The job's shape and cancel bit are looked up in the cycle before they are used, which keeps
  // the job table off the issue path. The first beat of every new job at the head waits one cycle
  // for them, and a cancel takes effect one cycle late.
  assign head_cfg = i_job_cfg[i_beat_tag.job];

  // The head registers load only from a valid beat, because the FIFO head's tag is undefined
  // while it is empty. Between beats the held job's cancel bit is still followed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_seen_r <= 1'b0;
    end else if (i_beat_valid) begin
      head_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      head_job_r <= i_beat_tag.job;
      head_dir_r <= head_cfg.dir;
      head_wide_r <= head_cfg.m > M_W'(LANES);
      head_last_f_r <= head_cfg.nfb - 1'b1;
      head_cancel_r <= i_job_cancel[i_beat_tag.job];
    end else begin
      head_cancel_r <= i_job_cancel[head_job_r];
    end
  end

  // Head RE
  assign head_known = head_seen_r && i_beat_tag.job == head_job_r;
  assign head_block = {i_beat_tag.job, i_beat_tag.t, i_beat_tag.f};
  assign two_pass = head_dir_r == DIR_DL && head_wide_r && !i_beat_tag.marker;
  assign free_re = i_beat_tag.marker || i_beat_tag.excess || i_beat_tag.zero || head_cancel_r;
  assign active_hit = active_valid_r && active_block_r == head_block;
  assign shadow_match = shadow_r != SHADOW_EMPTY && shadow_block_r == head_block;
  assign shadow_hit = shadow_r == SHADOW_LOADED && shadow_block_r == head_block;
  assign use_swap = !mid_r && !free_re && !active_hit && shadow_hit;
  assign head_next_f = i_beat_tag.f == head_last_f_r ? '0 : i_beat_tag.f + 1'b1;

  // Issue and grant
  // A build is granted only between REs, so the two beats of an uplink RE or the two passes of a
  // downlink RE are never split by a build. A build that goes first because the FIFO is low is
  // decided without the issue check, which keeps the grant off the issue path.
  assign can_issue = i_beat_valid && head_known && busy_r == '0 && (mid_r || i_egress_room)
      && !next_stall && (free_re || active_hit || (!mid_r && shadow_hit));
  assign build_first = i_bld_req && busy_r == '0 && !mid_r && i_fifo_level < 8'(BUILD_LEVEL);
  assign grant = build_first || (i_bld_req && busy_r == '0 && !mid_r && !can_issue);
  assign issue = can_issue && !build_first;
  assign o_bld_grant = grant;

  always_comb begin
    o_filt_tag = i_beat_tag;
    o_filt_tag.zero = i_beat_tag.zero || (head_cancel_r && !i_beat_tag.marker);
    o_filt_tag.zero_block = !free_re && (use_swap ? shadow_zero_r : active_zero_r);
  end

  assign o_filt_valid = issue;
  assign o_filt_dir = head_dir_r;
  assign o_filt_half = two_pass ? pass_r : i_beat_half;
  assign o_filt_first = two_pass ? !pass_r : i_beat_first;
  assign o_filt_last = two_pass ? pass_r : i_beat_last;
  assign o_filt_swap = issue && use_swap;
  assign o_beat_ready = issue && (!two_pass || pass_r);
  assign re_end = issue && o_filt_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      mid_r  <= 1'b0;
      pass_r <= 1'b0;
    end else begin
      if (grant) begin
        busy_r <= i_bld_len;
      end else if (busy_r != '0) begin
        busy_r <= busy_r - 1'b1;
      end
      if (issue) begin
        mid_r  <= !o_filt_last;
        pass_r <= two_pass && !pass_r;
      end
    end
  end

  // Read banks
  // The reading bank is closed after the last RE of its time block or the job's end marker has
  // issued, and only once no load is in flight. Once the last load from it has been issued, the
  // full bank of the next time block may open and preload its first block. Its REs wait until the
  // current bank has closed and the next one has taken its place.
  assign head_in_read = read_valid_r && read_tb_r == {i_beat_tag.job, i_beat_tag.t};
  assign head_in_next = next_valid_r && next_tb_r == {i_beat_tag.job, i_beat_tag.t};
  assign next_stall = head_in_next && !head_in_read && !i_beat_tag.marker;
  assign marker_next = issue && i_beat_tag.marker && next_valid_r
      && next_tb_r[JOB_W+TB_W-1:TB_W] == i_beat_tag.job;

  always_comb begin
    full_hit  = 1'b0;
    open_bank = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (i_bank_state[b] == BANK_FULL && i_bank_job[b] == i_beat_tag.job
          && i_bank_t[b] == i_beat_tag.t) begin
        full_hit  = 1'b1;
        open_bank = BANK_W'(b);
      end
    end
  end

  always_comb begin
    next_full = 1'b0;
    next_bank = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (i_bank_state[b] == BANK_FULL && BANK_W'(b) != read_bank_r) begin
        next_full = 1'b1;
        next_bank = BANK_W'(b);
      end
    end
  end

  assign next_cfg = i_job_cfg[i_bank_job[next_bank]];
  assign close = close_pending_r && shadow_r != SHADOW_LOADING;
  assign keep_shadow = next_valid_r && !next_close_r && !marker_next
      && shadow_block_r[BLOCK_W-1:FB_W] == next_tb_r;

  // Loads
  // The head's own block wins over the preload of the block after the active one. In the last
  // symbol of a time block the block after the last one is block 0 of the next time block.
  assign last_symbol = syms_done_r == read_syms_r - 1'b1;
  assign wrap_in_last = active_valid_r && read_valid_r && last_symbol && active_next_f_r == '0
      && (active_last_r || active_block_r[FB_W-1:0] == '0)
      && read_tb_r == active_block_r[BLOCK_W-1:FB_W];
  assign need_load = i_beat_valid && head_known && !mid_r && !free_re && !active_hit
      && !shadow_match;
  assign preload_block = {active_block_r[BLOCK_W-1:FB_W], active_next_f_r};
  assign preload = !need_load && active_valid_r && shadow_r == SHADOW_EMPTY && read_valid_r
      && read_tb_r == active_block_r[BLOCK_W-1:FB_W] && active_next_f_r != active_block_r[FB_W-1:0]
      && !wrap_in_last;
  // An end marker at the head would have to close the next bank too, so it goes first.
  assign pre_open = wrap_in_last && !need_load && !next_valid_r && !close_pending_r && next_full
      && !i_job_cancel[i_bank_job[next_bank]] && !(i_beat_valid && i_beat_tag.marker);
  assign preload_next = wrap_in_last && !need_load && next_valid_r && shadow_r == SHADOW_EMPTY;
  assign open = need_load && !read_valid_r && full_hit && !close_pending_r;
  // The swap frees the shadow set, so the block after the new active one loads from the swap
  // cycle on. A wrap to the next bank is left to the preload of the next bank.
  assign swap_load = o_filt_swap && head_in_read && head_next_f != i_beat_tag.f
      && !(last_symbol && head_next_f == '0);
  assign load_start = !close_pending_r && shadow_r != SHADOW_LOADING
      && ((need_load && head_in_read) || preload || preload_next || swap_load);

  // Symbols of a time block, the last one short when nt does not divide nsym
  function automatic logic [NSYM_W-1:0] tb_symbols(
      input logic [NT_W-1:0] nt, input logic [NSYM_W-1:0] nsym, input logic [TB_W-1:0] ntb,
      input logic [TB_W-1:0] t);
    logic [NSYM_W-1:0] earlier;
    earlier = NSYM_W'(t * nt);
    return t == ntb - 1'b1 ? nsym - earlier : NSYM_W'(nt);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      close_pending_r <= 1'b0;
      syms_done_r <= '0;
      next_valid_r <= 1'b0;
      next_close_r <= 1'b0;
      active_valid_r <= 1'b0;
      shadow_r <= SHADOW_EMPTY;
      load_req_r <= 1'b0;
      o_rd_open_valid <= 1'b0;
      o_rd_close_valid <= 1'b0;
    end else begin
      o_rd_open_valid  <= open || pre_open;
      o_rd_close_valid <= close;

      // Open and close
      if (open) begin
        read_valid_r <= 1'b1;
        syms_done_r  <= '0;
      end
      if (pre_open) begin
        next_valid_r <= 1'b1;
      end
      if (issue && read_valid_r && ((re_end && i_beat_tag.tb_last && head_in_read)
          || (i_beat_tag.marker && read_tb_r[JOB_W+TB_W-1:TB_W] == i_beat_tag.job))) begin
        close_pending_r <= 1'b1;
      end
      if (marker_next) begin
        next_close_r <= 1'b1;
      end
      if (re_end && i_beat_tag.sym_last && head_in_read) begin
        syms_done_r <= syms_done_r + 1'b1;
      end

      // Swap, then shadow loads, the next of which may start in the swap cycle
      if (o_filt_swap) begin
        active_valid_r <= 1'b1;
        shadow_r <= SHADOW_EMPTY;
      end
      if (load_req_r && i_load_ready) begin
        load_req_r <= 1'b0;
      end
      if (i_load_done) begin
        shadow_r <= SHADOW_LOADED;
      end
      if (load_start) begin
        shadow_r   <= SHADOW_LOADING;
        load_req_r <= 1'b1;
      end

      // The sets of a closed bank are stale, and the job tag may come back with a later job. A
      // shadow preloaded from the next bank stays.
      if (close) begin
        read_valid_r <= next_valid_r;
        close_pending_r <= next_close_r || marker_next;
        syms_done_r <= '0;
        next_valid_r <= 1'b0;
        next_close_r <= 1'b0;
        active_valid_r <= 1'b0;
        if (!keep_shadow) begin
          shadow_r <= SHADOW_EMPTY;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (open) begin
      read_bank_r <= open_bank;
      read_tb_r   <= {i_beat_tag.job, i_beat_tag.t};
      read_syms_r <= tb_symbols(head_cfg.nt, head_cfg.nsym, head_cfg.ntb, i_beat_tag.t);
    end
    if (pre_open) begin
      next_bank_r <= next_bank;
      next_tb_r   <= {i_bank_job[next_bank], i_bank_t[next_bank]};
      next_syms_r <= tb_symbols(next_cfg.nt, next_cfg.nsym, next_cfg.ntb, i_bank_t[next_bank]);
      next_dir_r  <= next_cfg.dir;
    end
    if (close && next_valid_r) begin
      read_bank_r <= next_bank_r;
      read_tb_r   <= next_tb_r;
      read_syms_r <= next_syms_r;
    end
    if (load_start) begin
      shadow_zero_r <= 1'b0;
      if (need_load && head_in_read) begin
        shadow_block_r <= head_block;
        load_bank_r <= read_bank_r;
        load_f_r <= i_beat_tag.f;
        load_dir_r <= head_dir_r;
      end else if (preload) begin
        shadow_block_r <= preload_block;
        load_bank_r <= read_bank_r;
        load_f_r <= active_next_f_r;
        load_dir_r <= active_dir_r;
      end else if (swap_load) begin
        shadow_block_r <= {i_beat_tag.job, i_beat_tag.t, head_next_f};
        load_bank_r <= read_bank_r;
        load_f_r <= head_next_f;
        load_dir_r <= head_dir_r;
      end else begin
        shadow_block_r <= {next_tb_r, FB_W'(0)};
        load_bank_r <= next_bank_r;
        load_f_r <= '0;
        load_dir_r <= next_dir_r;
      end
    end
    if (i_load_zero_valid) begin
      shadow_zero_r <= i_load_zero;
    end
    if (o_filt_swap) begin
      active_block_r <= shadow_block_r;
      active_zero_r <= shadow_zero_r;
      active_last_r <= last_symbol;
      active_next_f_r <= head_next_f;
      active_dir_r <= head_dir_r;
    end
    o_rd_open_bank  <= pre_open ? next_bank : open_bank;
    o_rd_close_bank <= read_bank_r;
  end

  // Short streams
  // A short job is cancelled only from its end marker, so every RE ahead of it has had its weights.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stream_short_valid <= 1'b0;
    end else begin
      o_stream_short_valid <= issue && i_beat_tag.marker && i_beat_tag.short_end;
    end
  end

  always_ff @(posedge i_clk) begin
    o_stream_short_job <= i_beat_tag.job;
  end

  assign o_load_valid = load_req_r;
  assign o_load_bank = load_bank_r;
  assign o_load_f = load_f_r;
  assign o_load_dir = load_dir_r;

  // Unused
  logic unused_cfg;
  assign unused_cfg = ^{head_cfg.alg, head_cfg.k, head_cfg.nb, head_cfg.nsc, head_cfg.out_shift,
      head_cfg.jobnum, next_cfg.alg, next_cfg.m, next_cfg.k, next_cfg.nb, next_cfg.nsc,
      next_cfg.nfb, next_cfg.out_shift, next_cfg.jobnum};

  // Assertions
`ifndef SYNTHESIS
  a_filter_not_during_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_filt_valid |-> busy_r == '0);

  a_grant_or_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_bld_grant && o_filt_valid));

  a_swap_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_filt_swap |-> shadow_r == SHADOW_LOADED && o_filt_first);

  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      {o_load_bank, o_load_f, o_load_dir}
  ));

  a_load_from_reading_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid |-> i_bank_state[o_load_bank] == BANK_READING)
  else $error("lm_seq_filt: load from bank %0d, which is not reading", o_load_bank);

  a_open_full_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_open_valid |-> i_bank_state[o_rd_open_bank] == BANK_FULL)
  else $error("lm_seq_filt: open of bank %0d, which is not full", o_rd_open_bank);

  a_close_reading_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_close_valid |-> i_bank_state[o_rd_close_bank] == BANK_READING)
  else $error("lm_seq_filt: close of bank %0d, which is not reading", o_rd_close_bank);

  a_done_while_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_done |-> shadow_r == SHADOW_LOADING && !load_req_r);

  a_next_behind_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      next_valid_r |-> read_valid_r && next_bank_r != read_bank_r);

  a_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(open && pre_open));

  a_weights_for_re :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_filt_valid && !free_re |-> active_hit || use_swap);
`endif

endmodule
