// Sequencer filter side: issue of beats to ingress, weight loads, read banks and build grants
//
// The beat at the head of the tag queue issues when it has a credit and its block is in the
// active set, or fully loaded in the shadow set, in which case its first beat swaps the sets.
// Markers and REs that come out as zeros need no weights. One load at a time fills the shadow set,
// with the block the head waits for or else the block after the active one, which at the end of a
// time block is the first block in the next full bank. Build pass pairs get the array whenever the
// filter cannot issue or the ingress FIFO holds fewer than BUILD_LEVEL beats. A grant waits until
// no beat issued before it can land on its first steps, and holds the filter off until its last
// step has passed.
module lm_seq_filt
  import lm_pkg::*;
#(
    parameter int BUILD_LEVEL = 32,
    localparam int BANK_W = $clog2(BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job table
    input  logic      [ JOBS-1:0] i_job_cancel,
    output logic      [JOB_W-1:0] o_head_view_job,
    input  job_view_t             i_head_view,
    output logic      [JOB_W-1:0] o_next_view_job,
    input  job_view_t             i_next_view,

    // Build passes
    input  logic                 i_bld_req,
    input  logic [BLD_LEN_W-1:0] i_bld_len,
    output logic                 o_bld_grant,

    // Ingress tags and issues
    input  logic                           i_tag_valid,
    input  beat_tag_t                      i_tag,
    input  logic        [FIFO_LEVEL_W-1:0] i_fifo_level,
    output logic                           o_issue_valid,
    output filt_issue_t                    o_issue,

    // Egress credits
    input logic i_egress_credit,

    // Weight store
    input  bank_state_e                  i_bank_state     [BANKS],
    input  logic        [     JOB_W-1:0] i_bank_job       [BANKS],
    input  logic        [      TB_W-1:0] i_bank_t         [BANKS],
    output logic                         o_rd_open_valid,
    output logic        [    BANK_W-1:0] o_rd_open_bank,
    output logic                         o_load_valid,
    input  logic                         i_load_ready,
    output logic        [    BANK_W-1:0] o_load_bank,
    output logic        [      FB_W-1:0] o_load_f,
    output dir_e                         o_load_dir,
    output logic        [SWAP_SEQ_W-1:0] o_load_swaps,
    input  logic                         i_load_zero_valid,
    input  logic                         i_load_zero,
    input  logic                         i_load_done,
    output logic                         o_rd_close_valid,
    output logic        [    BANK_W-1:0] o_rd_close_bank,

    // Short streams
    output logic             o_stream_short_valid,
    output logic [JOB_W-1:0] o_stream_short_job
);

  localparam int BLOCK_W = JOB_W + TB_W + FB_W;
  localparam int CREDIT_W = $clog2(EGRESS_CREDITS + 1);
  // Beats decided in the last BUILD_SKEW cycles before a grant would land on its first steps when
  // the filter path is the longer one, so the grant waits for them.
  localparam int PRE_GRANT = BUILD_SKEW > 0 ? BUILD_SKEW : 0;
  localparam int RECENT_W = PRE_GRANT > 0 ? PRE_GRANT : 1;

  typedef enum logic [1:0] {
    SHADOW_EMPTY   = 2'd0,
    SHADOW_LOADING = 2'd1,
    SHADOW_LOADED  = 2'd2
  } shadow_e;

  // Head beat
  logic head_valid;
  beat_tag_t head;
  re_tag_t head_tag;
  dir_e head_dir;
  logic head_wide;
  logic [FB_W-1:0] head_last_f;
  logic [NT_W-1:0] head_nt;
  logic [NSYM_W-1:0] head_nsym;
  logic [TB_W-1:0] head_ntb;
  logic cancel_valid_r;
  logic [JOB_W-1:0] cancel_job_r;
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
  logic issue;
  logic issue_pop;
  logic issue_last;
  logic grant;
  logic re_end;
  logic credit_ok;
  logic result_issue;
  logic [FB_W-1:0] head_next_f;
  logic swap_load;
  logic swap_issue;

  // Array, credits and weight sets
  logic [BLD_LEN_W-1:0] build_busy_r;
  logic [BLD_LEN_W-1:0] filt_hold_r;
  logic [RECENT_W-1:0] recent_r;
  logic recent_issue;
  logic build_room;
  logic build_want;
  logic [CREDIT_W-1:0] credits_r;
  logic [SWAP_SEQ_W-1:0] swaps_r;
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
  logic next_known;
  job_cfg_t next_cfg;
  logic pre_open;
  logic preload_next;
  logic keep_shadow;
  logic next_load;
  logic load_start;
  logic load_req_r;
  logic [BANK_W-1:0] load_bank_r;
  logic [FB_W-1:0] load_f_r;
  dir_e load_dir_r;

  // Tag queue
  lm_seq_tagq u_tagq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tag_valid  (i_tag_valid),
      .i_tag        (i_tag),
      .o_view_job   (o_head_view_job),
      .i_view       (i_head_view),
      .o_head_valid (head_valid),
      .o_head       (head),
      .o_head_dir   (head_dir),
      .o_head_wide  (head_wide),
      .o_head_last_f(head_last_f),
      .o_head_nt    (head_nt),
      .o_head_nsym  (head_nsym),
      .o_head_ntb   (head_ntb),
      .i_pop        (issue_pop)
  );

  assign head_tag = head.tag;

  // Head cancel
  // The head job's cancel bit is registered, which keeps the broadcast off the issue path. The
  // first beat of every new job at the head waits one cycle for it. A tag that arrives into an
  // empty queue is at the head for two cycles before its shape is known, so it never waits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_valid_r <= 1'b0;
      cancel_job_r   <= '0;
      head_cancel_r  <= 1'b0;
    end else begin
      cancel_valid_r <= 1'b1;
      cancel_job_r   <= head_tag.job;
      head_cancel_r  <= i_job_cancel[head_tag.job];
    end
  end

  // Head RE
  assign head_known = head_valid && cancel_valid_r && cancel_job_r == head_tag.job;
  assign head_block = {head_tag.job, head_tag.t, head_tag.f};
  assign two_pass = head_dir == DIR_DL && head_wide && !head_tag.marker;
  assign free_re = head_tag.marker || head_tag.excess || head_tag.zero || head_cancel_r;
  assign active_hit = active_valid_r && active_block_r == head_block;
  assign shadow_match = shadow_r != SHADOW_EMPTY && shadow_block_r == head_block;
  assign shadow_hit = shadow_r == SHADOW_LOADED && shadow_block_r == head_block;
  assign use_swap = !mid_r && !free_re && !active_hit && shadow_hit;
  assign head_next_f = head_tag.f == head_last_f ? '0 : head_tag.f + 1'b1;
  assign issue_last = two_pass ? pass_r : head.last;

  // Issue and grant
  // A build is granted only between REs, so the two beats of an uplink RE or the two passes of a
  // downlink RE are never split by a build. Every downlink pass makes its own egress entry, so a
  // two-pass RE starts only with two credits in hand and any other RE with one, kept for the beats
  // that spend them. A build that goes first because the FIFO is low also stops the filter for
  // the cycles of the skew, or a busy stream would keep it out.
  assign recent_issue = PRE_GRANT > 0 && recent_r != '0;
  assign build_room = i_bld_req && build_busy_r == '0 && !mid_r;
  assign build_want = build_room && i_fifo_level < FIFO_LEVEL_W'(BUILD_LEVEL);
  assign credit_ok = mid_r || credits_r >= CREDIT_W'(two_pass ? 2 : 1);
  assign can_issue = head_known && filt_hold_r == '0 && credit_ok
      && !next_stall && (free_re || active_hit || (!mid_r && shadow_hit));
  assign issue = can_issue && !build_want;
  assign grant = (build_want || (build_room && !can_issue)) && !recent_issue;
  assign issue_pop = issue && (!two_pass || pass_r);
  assign re_end = issue && issue_last;
  assign result_issue = issue && (issue_last || two_pass);
  assign swap_issue = issue && use_swap;

  // Filter beats decided after a grant at g reach the array from g + FILT_PATH_LAT on, its steps
  // from g + BLD_PATH_LAT for len cycles, so the filter waits len - BUILD_SKEW cycles.
  function automatic logic [BLD_LEN_W-1:0] hold_cycles(input logic [BLD_LEN_W-1:0] len);
    int hold;
    hold = int'(len) - BUILD_SKEW - 1;
    return hold > 0 ? BLD_LEN_W'(hold) : '0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_busy_r <= '0;
      filt_hold_r <= '0;
      recent_r <= '0;
      credits_r <= CREDIT_W'(EGRESS_CREDITS);
      swaps_r <= '0;
      mid_r <= 1'b0;
      pass_r <= 1'b0;
      o_bld_grant <= 1'b0;
      o_issue_valid <= 1'b0;
    end else begin
      o_bld_grant   <= grant;
      o_issue_valid <= issue;

      // Build window
      if (grant) begin
        build_busy_r <= i_bld_len - 1'b1;
        filt_hold_r  <= hold_cycles(i_bld_len);
      end else begin
        if (build_busy_r != '0) begin
          build_busy_r <= build_busy_r - 1'b1;
        end
        if (filt_hold_r != '0) begin
          filt_hold_r <= filt_hold_r - 1'b1;
        end
      end
      recent_r  <= RECENT_W'({recent_r, issue});

      // Credits and swaps
      credits_r <= credits_r - CREDIT_W'(result_issue) + CREDIT_W'(i_egress_credit);
      if (swap_issue) begin
        swaps_r <= swaps_r + 1'b1;
      end

      if (issue) begin
        mid_r  <= !issue_last;
        pass_r <= two_pass && !pass_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_issue.pop <= !two_pass || pass_r;
      o_issue.dir <= head_dir;
      o_issue.half <= two_pass ? pass_r : head.half;
      o_issue.first <= two_pass ? !pass_r : head.first;
      o_issue.last <= issue_last;
      o_issue.swap <= use_swap;
      o_issue.zero <= head_tag.zero || (head_cancel_r && !head_tag.marker);
      o_issue.zero_block <= !free_re && (use_swap ? shadow_zero_r : active_zero_r);
    end
  end

  // Read banks
  // The reading bank is closed after the last RE of its time block or the job's end marker has
  // issued, and only once no load from it is in flight. Once the last load from it has been
  // issued, the full bank of the next time block may open and preload its first block. Its REs
  // wait until the current bank has closed and the next one has taken its place.
  assign head_in_read = read_valid_r && read_tb_r == {head_tag.job, head_tag.t};
  assign head_in_next = next_valid_r && next_tb_r == {head_tag.job, head_tag.t};
  assign next_stall = head_in_next && !head_in_read && !head_tag.marker;
  assign marker_next = issue && head_tag.marker && next_valid_r
      && next_tb_r[JOB_W+TB_W-1:TB_W] == head_tag.job;

  always_comb begin
    full_hit  = 1'b0;
    open_bank = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (i_bank_state[b] == BANK_FULL && i_bank_job[b] == head_tag.job
          && i_bank_t[b] == head_tag.t) begin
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

  // The next bank's job is looked up on every cycle, and its shape is used once the answer is for
  // that job.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_next_view_job <= '0;
    end else begin
      o_next_view_job <= i_bank_job[next_bank];
    end
  end

  assign next_cfg = i_next_view.cfg;
  assign next_known = i_next_view.job == i_bank_job[next_bank] && i_next_view.state == JOB_READY;
  assign close = close_pending_r && (shadow_r != SHADOW_LOADING || next_load);
  assign keep_shadow = next_valid_r && !next_close_r && !marker_next
      && shadow_block_r[BLOCK_W-1:FB_W] == next_tb_r;
  // A load from the next bank does not read the closing one, so the close need not wait for it.
  // Waiting would hold the first swap into the next bank a cycle past the load's end.
  assign next_load = keep_shadow && load_bank_r == next_bank_r;

  // Loads
  // The head's own block wins over the preload of the block after the active one. In the last
  // symbol of a time block the block after the last one is block 0 of the next time block.
  assign last_symbol = syms_done_r == read_syms_r - 1'b1;
  assign wrap_in_last = active_valid_r && read_valid_r && last_symbol && active_next_f_r == '0
      && (active_last_r || active_block_r[FB_W-1:0] == '0)
      && read_tb_r == active_block_r[BLOCK_W-1:FB_W];
  assign need_load = head_known && !mid_r && !free_re && !active_hit && !shadow_match;
  assign preload_block = {active_block_r[BLOCK_W-1:FB_W], active_next_f_r};
  assign preload = !need_load && active_valid_r && shadow_r == SHADOW_EMPTY && read_valid_r
      && read_tb_r == active_block_r[BLOCK_W-1:FB_W] && active_next_f_r != active_block_r[FB_W-1:0]
      && !wrap_in_last;
  // An end marker at the head would have to close the next bank too, so it goes first.
  assign pre_open = wrap_in_last && !need_load && !next_valid_r && !close_pending_r && next_full
      && next_known && !i_job_cancel[i_bank_job[next_bank]]
      && !(head_valid && head_tag.marker);
  assign preload_next = wrap_in_last && !need_load && next_valid_r && shadow_r == SHADOW_EMPTY;
  // The head's cancel bit lags the broadcast by a cycle, and lm_seq_fetch frees a cancelled job's
  // full bank from the broadcast itself. The open therefore checks the broadcast too, or a bank
  // could be opened and freed in the same cycle.
  assign open = need_load && !read_valid_r && full_hit && !close_pending_r
      && !i_job_cancel[head_tag.job];
  // The swap frees the shadow set, so the block after the new active one loads from the swap
  // cycle on. A wrap to the next bank is left to the preload of the next bank.
  assign swap_load = swap_issue && head_in_read && head_next_f != head_tag.f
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
      if (issue && read_valid_r && ((re_end && head_tag.tb_last && head_in_read)
          || (head_tag.marker && read_tb_r[JOB_W+TB_W-1:TB_W] == head_tag.job))) begin
        close_pending_r <= 1'b1;
      end
      if (marker_next) begin
        next_close_r <= 1'b1;
      end
      if (re_end && head_tag.sym_last && head_in_read) begin
        syms_done_r <= syms_done_r + 1'b1;
      end

      // Swap, then shadow loads, the next of which may start in the swap cycle
      if (swap_issue) begin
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
      read_tb_r   <= {head_tag.job, head_tag.t};
      read_syms_r <= tb_symbols(head_nt, head_nsym, head_ntb, head_tag.t);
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
      o_load_swaps  <= swaps_r + SWAP_SEQ_W'(swap_issue);
      if (need_load && head_in_read) begin
        shadow_block_r <= head_block;
        load_bank_r <= read_bank_r;
        load_f_r <= head_tag.f;
        load_dir_r <= head_dir;
      end else if (preload) begin
        shadow_block_r <= preload_block;
        load_bank_r <= read_bank_r;
        load_f_r <= active_next_f_r;
        load_dir_r <= active_dir_r;
      end else if (swap_load) begin
        shadow_block_r <= {head_tag.job, head_tag.t, head_next_f};
        load_bank_r <= read_bank_r;
        load_f_r <= head_next_f;
        load_dir_r <= head_dir;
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
    if (swap_issue) begin
      active_block_r <= shadow_block_r;
      active_zero_r <= shadow_zero_r;
      active_last_r <= last_symbol;
      active_next_f_r <= head_next_f;
      active_dir_r <= head_dir;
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
      o_stream_short_valid <= issue && head_tag.marker && head_tag.short_end;
    end
  end

  always_ff @(posedge i_clk) begin
    o_stream_short_job <= head_tag.job;
  end

  assign o_load_valid = load_req_r;
  assign o_load_bank = load_bank_r;
  assign o_load_f = load_f_r;
  assign o_load_dir = load_dir_r;

  // Unused
  logic unused_fields;
  assign unused_fields = ^{head_tag.job_first, head_tag.clip, head_tag.zero_block, next_cfg.alg,
      next_cfg.m, next_cfg.k, next_cfg.nb, next_cfg.nsc, next_cfg.nfb, next_cfg.out_shift,
      next_cfg.jobnum};

  // Assertions
`ifndef SYNTHESIS
  a_filter_not_during_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> filt_hold_r == '0);

  a_grant_or_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant && issue));

  a_grant_to_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant |-> i_bld_req && i_bld_len >= BLD_LEN_W'(2));

  a_swap_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swap_issue |-> shadow_r == SHADOW_LOADED && !mid_r);

  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      {o_load_bank, o_load_f, o_load_dir, o_load_swaps}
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

  a_close_without_its_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close && shadow_r == SHADOW_LOADING |-> load_bank_r != read_bank_r)
  else $error("lm_seq_filt: bank %0d closed with a load from it in flight", read_bank_r);

  a_next_behind_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      next_valid_r |-> read_valid_r && next_bank_r != read_bank_r);

  a_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(open && pre_open));

  // Banks we read against the store's reading banks, apart from a bank with a command on its way
  logic [BANKS-1:0] seq_reads;
  logic [BANKS-1:0] store_reads;
  logic [BANKS-1:0] command_out;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      seq_reads[b] = (read_valid_r && read_bank_r == BANK_W'(b))
          || (next_valid_r && next_bank_r == BANK_W'(b));
      store_reads[b] = i_bank_state[b] == BANK_READING;
      command_out[b] = (o_rd_open_valid && o_rd_open_bank == BANK_W'(b))
          || (o_rd_close_valid && o_rd_close_bank == BANK_W'(b));
    end
  end

  a_banks_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((seq_reads ^ store_reads) & ~command_out) == '0)
  else $error("lm_seq_filt: reading banks %b, the store's %b", seq_reads, store_reads);

  a_weights_for_re :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && !free_re |-> active_hit || use_swap);

  // Credits
  a_credit_spent_in_hand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_issue |-> credits_r != '0)
  else $error("lm_seq_filt: result beat issued without an egress credit");

  a_credit_not_above_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_egress_credit && !result_issue |-> credits_r < CREDIT_W'(EGRESS_CREDITS))
  else $error("lm_seq_filt: egress returned more than %0d credits", EGRESS_CREDITS);

  // Meeting point at the array input
  // Beats and steps are followed from the decision along the two paths, with the latencies of
  // ingress and the weight build, and must never reach the array in the same cycle.
  logic [FILT_PATH_LAT-1:0] filt_line_r;
  logic [BLD_PATH_LAT-1:0] grant_line_r;
  logic [BLD_LEN_W-1:0] len_line_r[BLD_PATH_LAT];
  logic [BLD_LEN_W-1:0] steps_left_r;
  logic filt_at_array;
  logic step_at_array;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filt_line_r  <= '0;
      grant_line_r <= '0;
      steps_left_r <= '0;
    end else begin
      filt_line_r  <= FILT_PATH_LAT'({filt_line_r, issue});
      grant_line_r <= BLD_PATH_LAT'({grant_line_r, grant});
      if (grant_line_r[BLD_PATH_LAT-1]) begin
        steps_left_r <= len_line_r[BLD_PATH_LAT-1] - 1'b1;
      end else if (steps_left_r != '0) begin
        steps_left_r <= steps_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    len_line_r[0] <= i_bld_len;
    for (int s = 1; s < BLD_PATH_LAT; s++) begin
      len_line_r[s] <= len_line_r[s-1];
    end
  end

  assign filt_at_array = filt_line_r[FILT_PATH_LAT-1];
  assign step_at_array = grant_line_r[BLD_PATH_LAT-1] || steps_left_r != '0;

  a_array_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(filt_at_array && step_at_array))
  else $error("lm_seq_filt: a filter beat and a build step reach the array together");
`endif

endmodule
