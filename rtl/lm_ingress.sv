// Stream ingress: job framing of the two input streams and the RE FIFO
//
// Ingress walks the jobs in ring order, reads each job's entry through the table read port and
// takes the input stream of the job's direction. A start of job with the job's number opens its
// stream, older ones are dropped and a newer one ends the job without a stream. Every accepted beat
// goes into a 128-entry FIFO with a tag naming its job, time block and frequency block, the tag
// goes ahead to the sequencer, and the beat follows to the array when the sequencer issues it. An
// RE cut off in the middle (tlast on its first beat, a start of job, an abort or a timeout) is
// completed with a zero beat, and every ready job ends with one end marker. The part of an aborted
// job's stream that comes after its end is taken and discarded without a count or a record.
module lm_ingress
  import lm_pkg::*;
#(
    parameter int FIFO_DEPTH = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job table
    output logic      [JOB_W-1:0] o_view_job,
    input  job_view_t             i_view,
    input  logic      [ JOBS-1:0] i_job_cancel,
    input  logic      [ JOBS-1:0] i_job_drop,

    // Antenna samples in
    input  logic                  i_sant_tvalid,
    output logic                  o_sant_tready,
    input  logic [ANT_DATA_W-1:0] i_sant_tdata,
    input  logic                  i_sant_tlast,
    input  logic [    USER_W-1:0] i_sant_tuser,

    // Layer symbols in
    input  logic                  i_slyr_tvalid,
    output logic                  o_slyr_tready,
    input  logic [LYR_DATA_W-1:0] i_slyr_tdata,
    input  logic                  i_slyr_tlast,
    input  logic [    USER_W-1:0] i_slyr_tuser,

    // Beat tags to the sequencer, issues back
    output logic                           o_tag_valid,
    output beat_tag_t                      o_tag,
    input  logic                           i_issue_valid,
    input  filt_issue_t                    i_issue,
    output logic        [FIFO_LEVEL_W-1:0] o_fifo_level,

    // Filter beats to the array
    output logic                     o_filt_valid,
    output dir_e                     o_filt_dir,
    output logic                     o_filt_half,
    output logic                     o_filt_first,
    output logic                     o_filt_last,
    output logic                     o_filt_swap,
    output re_tag_t                  o_filt_tag,
    output logic    [ANT_DATA_W-1:0] o_filt_data,

    // Job events and counters
    output logic                    o_stat_valid,
    output logic        [JOB_W-1:0] o_stat_job,
    output stat_flags_t             o_stat_flags,
    output logic                    o_cnt_clip,
    output logic                    o_cnt_drop,
    output logic                    o_activity_valid,
    output logic        [JOB_W-1:0] o_activity_job
);

  localparam int ANT_SKID_W = ANT_DATA_W + 1 + USER_W;
  localparam int LYR_SKID_W = LYR_DATA_W + 1 + USER_W;
  localparam logic [SAMPLE_W-1:0] SAMPLE_MIN = 16'h8000;
  localparam logic [SAMPLE_W-1:0] SAMPLE_MAX = 16'h7fff;

  typedef enum logic [1:0] {
    ST_WAIT = 2'd0,
    ST_SEEK = 2'd1,
    ST_RUN  = 2'd2,
    ST_END  = 2'd3
  } state_e;

  typedef enum logic [1:0] {
    PUSH_BEAT   = 2'd0,
    PUSH_PAD    = 2'd1,
    PUSH_MARKER = 2'd2
  } push_e;

  // Input slices
  logic ant_valid;
  logic ant_take;
  logic [ANT_DATA_W-1:0] ant_data;
  logic ant_tlast;
  logic [USER_W-1:0] ant_user;
  logic ant_ready;
  logic lyr_valid;
  logic lyr_take;
  logic [LYR_DATA_W-1:0] lyr_data;
  logic lyr_tlast;
  logic [USER_W-1:0] lyr_user;
  logic lyr_ready;

  // Job walk
  state_e state_r;
  state_e state_nxt;
  logic [JOB_W-1:0] job_r;
  logic [JOBNUM_W-1:0] jobnum_r;
  logic cancel_r;
  logic drop_r;
  logic abort_r;
  logic abort;
  logic cut;
  logic view_current;
  logic view_ours;
  job_state_e job_state;
  job_cfg_t job_cfg;

  // Current job's shape
  dir_e dir_r;
  logic two_beats_r;
  logic [NSC_W-1:0] nsc_last_r;
  logic [NB_W-1:0] nb_last_r;
  logic [NT_W-1:0] nt_last_r;
  logic [NSYM_W-1:0] nsym_last_r;
  logic [LANES-1:0] live_low_r;
  logic [LANES-1:0] live_high_r;

  // Position in the grid
  logic [NSC_W-1:0] sc_r;
  logic [NB_W-1:0] sc_in_block_r;
  logic [FB_W-1:0] f_r;
  logic [NSYM_W-1:0] sym_r;
  logic [NT_W-1:0] sym_in_tb_r;
  logic [TB_W-1:0] t_r;
  logic half_r;
  logic job_first_r;
  logic clip_r;
  logic pad_tlast_r;
  stat_flags_t flags_r;
  logic ant_dropped_r;
  logic lyr_dropped_r;

  // Late streams of aborted jobs
  logic [JOBS-1:0] ant_aborted_r;
  logic [JOBS-1:0] lyr_aborted_r;
  logic [JOBS-1:0] ant_aborted_nxt;
  logic [JOBS-1:0] lyr_aborted_nxt;
  logic ant_discard_r;
  logic lyr_discard_r;
  logic [JOBNUM_W-1:0] ant_behind;
  logic [JOBNUM_W-1:0] lyr_behind;
  logic ant_late;
  logic lyr_late;
  logic ant_toss;
  logic lyr_toss;
  logic ant_late_take;
  logic lyr_late_take;
  logic ant_late_start;
  logic lyr_late_start;
  logic abort_end;

  // Decisions
  logic own_valid;
  logic [ANT_DATA_W-1:0] own_data;
  logic own_tlast;
  logic [USER_W-1:0] own_user;
  logic own_soj;
  logic [JOBNUM_W-1:0] own_distance;
  logic own_equal;
  logic own_newer;
  logic own_take;
  logic own_drop;
  logic own_dropped;
  logic claim_drops;
  logic ant_drop;
  logic lyr_drop;
  logic ant_other_take;
  logic lyr_other_take;
  logic ant_hold;
  logic lyr_hold;
  logic wait_drops;
  logic [LANES-1:0] live;
  logic [ANT_DATA_W-1:0] masked_data;
  logic [LANES-1:0] lane_clip;
  logic beat_clip;

  logic data_beat;
  logic own_accept;
  logic push;
  push_e push_kind;
  logic push_last;
  logic push_sym_last;
  logic re_end;
  logic finish;
  logic load;
  logic skip;
  stat_flags_t flags_add;
  logic short_event;
  re_tag_t beat_tag;
  beat_tag_t push_tag;
  logic [ANT_DATA_W-1:0] push_data;
  logic fifo_ready;

  // Input slices
  lm_skid #(
      .WIDTH(ANT_SKID_W),
      .READY_LOW_IN_RESET(1'b1)
  ) u_ant_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_sant_tvalid),
      .o_ready(ant_ready),
      .i_data ({i_sant_tdata, i_sant_tlast, i_sant_tuser}),
      .o_valid(ant_valid),
      .i_ready(ant_take),
      .o_data ({ant_data, ant_tlast, ant_user})
  );

  lm_skid #(
      .WIDTH(LYR_SKID_W),
      .READY_LOW_IN_RESET(1'b1)
  ) u_lyr_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_slyr_tvalid),
      .o_ready(lyr_ready),
      .i_data ({i_slyr_tdata, i_slyr_tlast, i_slyr_tuser}),
      .o_valid(lyr_valid),
      .i_ready(lyr_take),
      .o_data ({lyr_data, lyr_tlast, lyr_user})
  );

  assign o_sant_tready = ant_ready;
  assign o_slyr_tready = lyr_ready;

  // Current job
  // The read port answers one cycle late, so in the cycle after the walk moves on it still shows
  // the previous job. ST_WAIT neither loads, skips nor drops on such an answer.
  assign o_view_job = job_r;
  assign view_current = i_view.job == job_r;

  // An entry keeps its old job until that job's completion is written, which can be after we have
  // walked once round the ring. We take an entry only when it holds the job number that follows
  // the last one we walked, and treat an older job like an entry that is not fetched yet.
  assign view_ours = view_current && i_view.cfg.jobnum == jobnum_r;
  assign job_state = i_view.state;
  assign job_cfg = i_view.cfg;

  // A timeout sets both bits and an abort the cancel bit alone, so both at once is a timeout, also
  // when an abort came in the same cycle. The job we walk gets its cancel bit from nothing else,
  // because a short stream is cancelled only after its end marker has left. An abort seen first is
  // kept, so a timeout that follows while the end marker waits for room changes nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_r <= 1'b0;
      drop_r   <= 1'b0;
      abort_r  <= 1'b0;
    end else begin
      cancel_r <= i_job_cancel[job_r];
      drop_r   <= i_job_drop[job_r];
      if (finish || skip) begin
        abort_r <= 1'b0;
      end else if ((state_r == ST_SEEK || state_r == ST_RUN) && cancel_r && !drop_r) begin
        abort_r <= 1'b1;
      end
    end
  end

  assign abort = abort_r || (cancel_r && !drop_r);
  assign cut   = cancel_r || drop_r;

  // Own stream
  always_comb begin
    if (dir_r == DIR_UL) begin
      own_valid = ant_valid;
      own_data  = ant_data;
      own_tlast = ant_tlast;
      own_user  = ant_user;
    end else begin
      own_valid = lyr_valid;
      own_data  = {(ANT_DATA_W - LYR_DATA_W)'(0), lyr_data};
      own_tlast = lyr_tlast;
      own_user  = lyr_user;
    end
  end

  assign own_soj = own_user[TUSER_SOJ];
  assign own_dropped = dir_r == DIR_UL ? ant_dropped_r : lyr_dropped_r;
  assign own_distance = own_user[TUSER_JOBNUM_LSB+:JOBNUM_W] - jobnum_r;
  assign own_equal = own_distance == '0;
  assign own_newer = own_distance != '0 && !own_distance[JOBNUM_W-1];

  // Live lanes and clipping
  assign live = dir_r == DIR_UL && half_r ? live_high_r : live_low_r;

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      masked_data[n*CPLX_W+:CPLX_W] = live[n] ? own_data[n*CPLX_W+:CPLX_W] : '0;
      lane_clip[n] = live[n] && (own_data[n*CPLX_W+:SAMPLE_W] == SAMPLE_MIN
          || own_data[n*CPLX_W+:SAMPLE_W] == SAMPLE_MAX
          || own_data[n*CPLX_W+SAMPLE_W+:SAMPLE_W] == SAMPLE_MIN
          || own_data[n*CPLX_W+SAMPLE_W+:SAMPLE_W] == SAMPLE_MAX);
    end
  end

  assign beat_clip = |lane_clip;

  // Framing
  // Only one beat is dropped per cycle, the own stream first, so the drop counter sees one event.
  always_comb begin
    state_nxt = state_r;
    push = 1'b0;
    push_kind = PUSH_BEAT;
    push_last = 1'b1;
    push_sym_last = 1'b0;
    own_take = 1'b0;
    own_drop = 1'b0;
    data_beat = 1'b0;
    re_end = 1'b0;
    finish = 1'b0;
    load = 1'b0;
    skip = 1'b0;
    flags_add = '0;
    short_event = 1'b0;
    claim_drops = 1'b0;
    abort_end = 1'b0;

    case (state_r)
      ST_WAIT: begin
        if (view_ours && job_state == JOB_READY) begin
          load = 1'b1;
          state_nxt = ST_SEEK;
        end else if (view_ours && job_state == JOB_SKIP) begin
          skip = 1'b1;
        end
      end

      ST_SEEK: begin
        if (cut) begin
          push = 1'b1;
          push_kind = PUSH_MARKER;
          finish = fifo_ready;
          abort_end = fifo_ready && abort;
        end else if (own_valid && own_soj && own_equal) begin
          data_beat   = 1'b1;
          state_nxt   = fifo_ready ? ST_RUN : ST_SEEK;
          claim_drops = fifo_ready;
        end else if (own_valid && own_soj && own_newer) begin
          push = 1'b1;
          push_kind = PUSH_MARKER;
          finish = fifo_ready;
          flags_add.missing = fifo_ready;
          short_event = 1'b1;
          claim_drops = fifo_ready;
        end else if (own_valid) begin
          own_take = 1'b1;
          own_drop = 1'b1;
        end
      end

      ST_RUN: begin
        if (half_r && (pad_tlast_r || cut || (own_valid && own_soj))) begin
          push = 1'b1;
          push_kind = PUSH_PAD;
          push_sym_last = pad_tlast_r;
          re_end = fifo_ready;
        end else if (cut) begin
          push = 1'b1;
          push_kind = PUSH_MARKER;
          finish = fifo_ready;
          abort_end = fifo_ready && abort;
        end else if (own_valid && own_soj) begin
          push = 1'b1;
          push_kind = PUSH_MARKER;
          finish = fifo_ready;
          flags_add.short_stream = fifo_ready;
          short_event = 1'b1;
        end else if (own_valid) begin
          data_beat = 1'b1;
        end
      end

      default: begin
        push = 1'b1;
        push_kind = PUSH_MARKER;
        finish = fifo_ready;
      end
    endcase

    // Drops on this job's input since the last job of that input, also when an abort ends the job
    if (abort_end) begin
      claim_drops = 1'b1;
    end
    if (claim_drops) begin
      flags_add.dropped = own_dropped;
    end

    // Input beat into the FIFO
    if (data_beat) begin
      push = 1'b1;
      own_take = fifo_ready;
      push_last = !two_beats_r || half_r;
      push_sym_last = own_tlast && push_last;
      re_end = fifo_ready && push_last;
    end

    // End of an RE, a symbol or the job
    if (re_end) begin
      flags_add.clipped = clip_r || (push_kind == PUSH_BEAT && beat_clip);
      flags_add.excess = sc_r > nsc_last_r;
      flags_add.short_stream = push_sym_last && sc_r < nsc_last_r;
      if (push_sym_last && sym_r == nsym_last_r) begin
        state_nxt = ST_END;
      end
    end
    if (finish || skip) begin
      state_nxt = ST_WAIT;
    end
  end

  // Other streams
  // A start of job that is not the current job's and not older waits for its job. In ST_WAIT the
  // direction is not known yet, so a start of job for the waiting job number waits on both streams.
  // Beats are dropped in ST_WAIT only while the entry is not yet ready. The cycle in which a ready
  // entry is loaded holds both streams, so the beats in front of a job's start of job are always
  // dropped in its own ST_SEEK.
  assign wait_drops = view_current
      && (job_state == JOB_EMPTY || job_state == JOB_FETCH || !view_ours);

  assign ant_hold = ant_user[TUSER_SOJ] && ((ant_user[TUSER_JOBNUM_LSB+:JOBNUM_W] - jobnum_r)
      < JOBNUM_W'(128)) && (state_r == ST_WAIT
      || ant_user[TUSER_JOBNUM_LSB+:JOBNUM_W] != jobnum_r);
  assign lyr_hold = lyr_user[TUSER_SOJ] && ((lyr_user[TUSER_JOBNUM_LSB+:JOBNUM_W] - jobnum_r)
      < JOBNUM_W'(128)) && (state_r == ST_WAIT
      || lyr_user[TUSER_JOBNUM_LSB+:JOBNUM_W] != jobnum_r);

  always_comb begin
    ant_other_take = 1'b0;
    lyr_other_take = 1'b0;
    if (state_r == ST_WAIT) begin
      ant_other_take = wait_drops && ant_valid && !ant_hold;
      lyr_other_take = wait_drops && lyr_valid && !lyr_hold && !ant_other_take;
    end else if (state_r != ST_END && !own_drop) begin
      ant_other_take = dir_r == DIR_DL && ant_valid && !ant_hold;
      lyr_other_take = dir_r == DIR_UL && lyr_valid && !lyr_hold;
    end
  end

  // Late streams of aborted jobs
  // A start of job is late when it names a job that its abort ended on this input, 1 to 31 jobs
  // behind the walk. The walk clears the job's mark when it takes up the job 32 later in the same
  // entry, and the window keeps the numbers from aliasing when they wrap. The beats behind a late
  // start of job, and the rest of a stream that an abort cut, are late up to the next start of job
  // on that input. Late beats are taken wherever other beats would be dropped, are neither counted
  // nor recorded, and count as progress of the job we walk.
  assign ant_behind = jobnum_r - ant_user[TUSER_JOBNUM_LSB+:JOBNUM_W];
  assign lyr_behind = jobnum_r - lyr_user[TUSER_JOBNUM_LSB+:JOBNUM_W];
  assign ant_late = ant_user[TUSER_SOJ] ? JOBNUM_W'(ant_behind - 1'b1) < JOBNUM_W'(JOBS - 1)
      && ant_aborted_r[ant_user[TUSER_JOBNUM_LSB+:JOB_W]] : ant_discard_r;
  assign lyr_late = lyr_user[TUSER_SOJ] ? JOBNUM_W'(lyr_behind - 1'b1) < JOBNUM_W'(JOBS - 1)
      && lyr_aborted_r[lyr_user[TUSER_JOBNUM_LSB+:JOB_W]] : lyr_discard_r;

  assign own_accept = own_take && !own_drop;
  assign ant_toss = (own_drop && dir_r == DIR_UL) || ant_other_take;
  assign lyr_toss = (own_drop && dir_r == DIR_DL) || lyr_other_take;
  assign ant_drop = ant_toss && !ant_late;
  assign lyr_drop = lyr_toss && !lyr_late;
  assign ant_late_take = ant_toss && ant_late;
  assign lyr_late_take = lyr_toss && lyr_late;
  assign ant_late_start = ant_late_take && ant_user[TUSER_SOJ];
  assign lyr_late_start = lyr_late_take && lyr_user[TUSER_SOJ];
  assign ant_take = (own_take && dir_r == DIR_UL) || ant_other_take;
  assign lyr_take = (own_take && dir_r == DIR_DL) || lyr_other_take;

  // Jobs that their abort ended, per input and entry
  always_comb begin
    ant_aborted_nxt = ant_aborted_r;
    lyr_aborted_nxt = lyr_aborted_r;
    if (load || skip) begin
      ant_aborted_nxt[job_r] = 1'b0;
      lyr_aborted_nxt[job_r] = 1'b0;
    end
    if (abort_end && dir_r == DIR_UL) begin
      ant_aborted_nxt[job_r] = 1'b1;
    end
    if (abort_end && dir_r == DIR_DL) begin
      lyr_aborted_nxt[job_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ant_aborted_r <= '0;
      lyr_aborted_r <= '0;
      ant_discard_r <= 1'b0;
      lyr_discard_r <= 1'b0;
    end else begin
      ant_aborted_r <= ant_aborted_nxt;
      lyr_aborted_r <= lyr_aborted_nxt;
      if (ant_take && ant_user[TUSER_SOJ]) begin
        ant_discard_r <= ant_late_start;
      end
      if (lyr_take && lyr_user[TUSER_SOJ]) begin
        lyr_discard_r <= lyr_late_start;
      end
      if (abort_end && state_r == ST_RUN && dir_r == DIR_UL) begin
        ant_discard_r <= 1'b1;
      end
      if (abort_end && state_r == ST_RUN && dir_r == DIR_DL) begin
        lyr_discard_r <= 1'b1;
      end
    end
  end

  // FIFO entry
  always_comb begin
    beat_tag = '0;
    beat_tag.job = job_r;
    if (push_kind == PUSH_MARKER) begin
      beat_tag.marker = 1'b1;
      beat_tag.short_end = short_event;
    end else begin
      beat_tag.t = t_r;
      beat_tag.f = f_r;
      beat_tag.job_first = job_first_r;
      beat_tag.sym_last = push_sym_last;
      beat_tag.tb_last = push_sym_last && (sym_in_tb_r == nt_last_r || sym_r == nsym_last_r);
      beat_tag.excess = sc_r > nsc_last_r;
      beat_tag.clip = clip_r || (push_kind == PUSH_BEAT && beat_clip);
      beat_tag.zero = cancel_r;
    end

    push_tag.tag = beat_tag;
    push_tag.half = push_kind == PUSH_PAD || (push_kind == PUSH_BEAT && dir_r == DIR_UL && half_r);
    push_tag.first = push_kind == PUSH_MARKER || !half_r;
    push_tag.last = push_kind == PUSH_BEAT ? push_last : 1'b1;
    push_data = push_kind == PUSH_BEAT ? masked_data : '0;
  end

  lm_ingress_fifo #(
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (push),
      .o_ready      (fifo_ready),
      .i_push_data  (push_data),
      .i_push_tag   (push_tag),
      .o_tag_valid  (o_tag_valid),
      .o_tag        (o_tag),
      .i_issue_valid(i_issue_valid),
      .i_issue      (i_issue),
      .o_filt_valid (o_filt_valid),
      .o_filt_dir   (o_filt_dir),
      .o_filt_half  (o_filt_half),
      .o_filt_first (o_filt_first),
      .o_filt_last  (o_filt_last),
      .o_filt_swap  (o_filt_swap),
      .o_filt_tag   (o_filt_tag),
      .o_filt_data  (o_filt_data),
      .o_level      (o_fifo_level)
  );

  // Walk and grid position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_WAIT;
      job_r <= '0;
      jobnum_r <= '0;
      flags_r <= '0;
      ant_dropped_r <= 1'b0;
      lyr_dropped_r <= 1'b0;
      half_r <= 1'b0;
      pad_tlast_r <= 1'b0;
      clip_r <= 1'b0;
      job_first_r <= 1'b1;
      sc_r <= '0;
      sc_in_block_r <= '0;
      f_r <= '0;
      sym_r <= '0;
      sym_in_tb_r <= '0;
      t_r <= '0;
    end else begin
      state_r <= state_nxt;
      flags_r <= flags_r | flags_add;

      // Dropped beats wait for the next job of their own input. A job that leaves without a start
      // of job on its input (a timeout in ST_SEEK, a skipped entry) passes them on.
      if (claim_drops && dir_r == DIR_UL) begin
        ant_dropped_r <= 1'b0;
      end
      if (claim_drops && dir_r == DIR_DL) begin
        lyr_dropped_r <= 1'b0;
      end
      if (ant_drop) begin
        ant_dropped_r <= 1'b1;
      end
      if (lyr_drop) begin
        lyr_dropped_r <= 1'b1;
      end

      // Shape of the next job
      if (load) begin
        jobnum_r <= job_cfg.jobnum;
      end

      // Beat within an RE
      if (own_accept) begin
        if (two_beats_r && !half_r) begin
          half_r <= 1'b1;
          clip_r <= clip_r || beat_clip;
          pad_tlast_r <= own_tlast;
        end
      end

      // End of an RE
      if (re_end) begin
        half_r <= 1'b0;
        clip_r <= 1'b0;
        pad_tlast_r <= 1'b0;
        job_first_r <= 1'b0;
        if (push_sym_last) begin
          sc_r <= '0;
          sc_in_block_r <= '0;
          f_r <= '0;
          sym_r <= sym_r + 1'b1;
          if (sym_in_tb_r == nt_last_r) begin
            sym_in_tb_r <= '0;
            t_r <= t_r + 1'b1;
          end else begin
            sym_in_tb_r <= sym_in_tb_r + 1'b1;
          end
        end else begin
          if (sc_r != '1) begin
            sc_r <= sc_r + 1'b1;
          end
          if (sc_in_block_r == nb_last_r) begin
            sc_in_block_r <= '0;
            if (sc_r < nsc_last_r) begin
              f_r <= f_r + 1'b1;
            end
          end else begin
            sc_in_block_r <= sc_in_block_r + 1'b1;
          end
        end
      end

      // Next job
      if (finish || skip) begin
        job_r <= job_r + 1'b1;
        jobnum_r <= jobnum_r + 1'b1;
        flags_r <= '0;
        half_r <= 1'b0;
        pad_tlast_r <= 1'b0;
        clip_r <= 1'b0;
        job_first_r <= 1'b1;
        sc_r <= '0;
        sc_in_block_r <= '0;
        f_r <= '0;
        sym_r <= '0;
        sym_in_tb_r <= '0;
        t_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      dir_r <= job_cfg.dir;
      two_beats_r <= job_cfg.dir == DIR_UL && job_cfg.m > M_W'(LANES);
      nsc_last_r <= job_cfg.nsc - 1'b1;
      nb_last_r <= job_cfg.nb - 1'b1;
      nt_last_r <= job_cfg.nt - 1'b1;
      nsym_last_r <= job_cfg.nsym - 1'b1;
      for (int n = 0; n < LANES; n++) begin
        if (job_cfg.dir == DIR_UL) begin
          live_low_r[n]  <= M_W'(n) < job_cfg.m;
          live_high_r[n] <= M_W'(n + LANES) < job_cfg.m;
        end else begin
          live_low_r[n]  <= K_W'(n) < job_cfg.k;
          live_high_r[n] <= 1'b0;
        end
      end
    end
  end

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_valid <= 1'b0;
      o_cnt_clip <= 1'b0;
      o_cnt_drop <= 1'b0;
      o_activity_valid <= 1'b0;
    end else begin
      o_stat_valid <= finish && (flags_r | flags_add) != '0;
      o_cnt_clip <= re_end && beat_tag.clip;
      o_cnt_drop <= ant_drop || lyr_drop;
      o_activity_valid <= own_accept || ant_late_take || lyr_late_take;
    end
  end

  always_ff @(posedge i_clk) begin
    o_stat_job <= job_r;
    o_stat_flags <= flags_r | flags_add;
    o_activity_job <= job_r;
  end

  // Unused fields of the job table
  logic unused_cfg;
  assign unused_cfg = ^{job_cfg.alg, job_cfg.nfb, job_cfg.ntb, job_cfg.out_shift};

  // Assertions
  // A reset may last a single edge, and disable iff sees it released by the time the edge is
  // checked, so a property that spans two cycles samples the reset in its antecedent too.
`ifndef SYNTHESIS
  // The ready flops clear at the first clock edge of a reset
  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> i_rst_n || !o_sant_tready && !o_slyr_tready);

  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      own_accept || re_end || finish |-> push && fifo_ready);

  a_one_drop_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(own_drop) + 32'(ant_other_take) + 32'(lyr_other_take) <= 1);

  a_short_end_on_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tag_valid && o_tag.tag.short_end |-> o_tag.tag.marker);

  a_marker_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && fifo_ready && push_kind == PUSH_MARKER |-> !half_r);

  a_view_from_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load || skip |-> view_ours);

  // Dropped beats per input
  a_dropped_at_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flags_add.dropped |-> claim_drops
      && (abort_end || state_r == ST_SEEK && own_valid && own_soj && !cut));

  a_ant_drop_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && ant_drop |=> ant_dropped_r);

  a_lyr_drop_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && lyr_drop |=> lyr_dropped_r);

  a_ant_set_by_ant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !ant_dropped_r && !ant_drop |=> !ant_dropped_r);

  a_lyr_set_by_lyr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !lyr_dropped_r && !lyr_drop |=> !lyr_dropped_r);

  a_ant_cleared_by_uplink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && ant_dropped_r && !(claim_drops && dir_r == DIR_UL) |=> ant_dropped_r);

  a_lyr_cleared_by_downlink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && lyr_dropped_r && !(claim_drops && dir_r == DIR_DL) |=> lyr_dropped_r);

  a_claim_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && claim_drops |=> !(dir_r == DIR_UL ? ant_dropped_r : lyr_dropped_r));

  // Aborts
  a_abort_takes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abort && (state_r == ST_SEEK || state_r == ST_RUN) |-> !own_accept);

  a_abort_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (state_r == ST_SEEK || state_r == ST_RUN) && abort && !finish |=> abort);

  a_abort_ends_seek :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_SEEK && abort && fifo_ready |-> finish && abort_end && claim_drops);

  a_abort_ends_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_RUN && abort && fifo_ready |-> half_r ? re_end && push_kind == PUSH_PAD
      : finish && abort_end && claim_drops);

  // Late streams
  a_late_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ant_late && ant_drop) && !(lyr_late && lyr_drop));

  a_late_is_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (ant_late_take || lyr_late_take) |=> o_activity_valid && o_activity_job == $past(
      job_r
  ));

  a_aborted_one_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ant_aborted_r & lyr_aborted_r) == '0);

  a_aborted_set_by_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ant_aborted_nxt & ~ant_aborted_r) != '0 || (lyr_aborted_nxt & ~lyr_aborted_r) != '0
      |-> abort_end);

  a_aborted_cleared_by_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ant_aborted_r & ~ant_aborted_nxt) != '0 || (lyr_aborted_r & ~lyr_aborted_nxt) != '0
      |-> load || skip);

  a_ant_discard_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !ant_discard_r && !(abort_end && state_r == ST_RUN && dir_r == DIR_UL)
      && !ant_late_start |=> !ant_discard_r);

  a_lyr_discard_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !lyr_discard_r && !(abort_end && state_r == ST_RUN && dir_r == DIR_DL)
      && !lyr_late_start |=> !lyr_discard_r);

  // A stream starts only at a start of job, which ends the discard on its input
  a_no_discard_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_RUN |-> !(dir_r == DIR_UL ? ant_discard_r : lyr_discard_r));

  // Nothing from before a reset leaves after it, also after a reset of one edge
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_tag_valid && !o_filt_valid && !o_stat_valid
      && !o_cnt_clip && !o_cnt_drop && !o_activity_valid);

`endif

endmodule
