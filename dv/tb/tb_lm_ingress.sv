// Random test of lm_ingress framing, with models of the job table read port and of the sequencer
module tb_lm_ingress;
  import lm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int RESET_CYCLES = 5;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MAX_JOBS = 256;
  localparam int REUSE_DELAY = 40;
  localparam int LINE_RATE_SKIP = 8;
  localparam int RATE_HOLD_CYCLES = 400;
  localparam int RATE_WARMUP = 4;
  localparam int STALL_CYCLES = 100_000;
  localparam int RESET_AT = 600;
  localparam int QUIET_CYCLES = 40;

  typedef enum int {
    K_NORMAL,
    K_JUNK,
    K_OLD,
    K_MISSING,
    K_SHORT,
    K_DROP_RUN,
    K_DROP_SEEK
  } kind_e;

  typedef struct {
    logic [ANT_DATA_W-1:0] data;
    logic                  last;
    logic [USER_W-1:0]     user;
    int                    gate;
    int                    after;
    int                    free_gate;
  } beat_t;

  typedef struct {
    logic [ANT_DATA_W-1:0] data;
    logic                  half;
    logic                  first;
    logic                  last;
    re_tag_t               tag;
    bit                    pad;
    int                    job;
  } entry_t;

  typedef struct {
    int          due;
    filt_issue_t issue;
    beat_tag_t   beat;
    int          job;
  } issue_t;

  // DUT
  logic clk;
  logic rst_n;
  logic [JOB_W-1:0] view_job;
  job_view_t view;
  logic [JOBS-1:0] job_cancel;
  logic [JOBS-1:0] job_drop;
  logic sant_tvalid;
  logic sant_tready;
  logic [ANT_DATA_W-1:0] sant_tdata;
  logic sant_tlast;
  logic [USER_W-1:0] sant_tuser;
  logic slyr_tvalid;
  logic slyr_tready;
  logic [LYR_DATA_W-1:0] slyr_tdata;
  logic slyr_tlast;
  logic [USER_W-1:0] slyr_tuser;
  logic tag_valid;
  beat_tag_t tag;
  logic issue_valid;
  filt_issue_t issue;
  logic [FIFO_LEVEL_W-1:0] fifo_level;
  logic filt_valid;
  dir_e filt_dir;
  logic filt_half;
  logic filt_first;
  logic filt_last;
  logic filt_swap;
  re_tag_t filt_tag;
  logic [ANT_DATA_W-1:0] filt_data;
  logic stat_valid;
  logic [JOB_W-1:0] stat_job;
  stat_flags_t stat_flags;
  logic cnt_clip;
  logic cnt_drop;
  logic activity_valid;
  logic [JOB_W-1:0] activity_job;

  lm_ingress u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_view_job      (view_job),
      .i_view          (view),
      .i_job_cancel    (job_cancel),
      .i_job_drop      (job_drop),
      .i_sant_tvalid   (sant_tvalid),
      .o_sant_tready   (sant_tready),
      .i_sant_tdata    (sant_tdata),
      .i_sant_tlast    (sant_tlast),
      .i_sant_tuser    (sant_tuser),
      .i_slyr_tvalid   (slyr_tvalid),
      .o_slyr_tready   (slyr_tready),
      .i_slyr_tdata    (slyr_tdata),
      .i_slyr_tlast    (slyr_tlast),
      .i_slyr_tuser    (slyr_tuser),
      .o_tag_valid     (tag_valid),
      .o_tag           (tag),
      .i_issue_valid   (issue_valid),
      .i_issue         (issue),
      .o_fifo_level    (fifo_level),
      .o_filt_valid    (filt_valid),
      .o_filt_dir      (filt_dir),
      .o_filt_half     (filt_half),
      .o_filt_first    (filt_first),
      .o_filt_last     (filt_last),
      .o_filt_swap     (filt_swap),
      .o_filt_tag      (filt_tag),
      .o_filt_data     (filt_data),
      .o_stat_valid    (stat_valid),
      .o_stat_job      (stat_job),
      .o_stat_flags    (stat_flags),
      .o_cnt_clip      (cnt_clip),
      .o_cnt_drop      (cnt_drop),
      .o_activity_valid(activity_valid),
      .o_activity_job  (activity_job)
  );

  initial clk = 1'b0;
  always #CLK_HALF clk = ~clk;

  // Random source
  logic [31:0] state = 32'h2545_f491;

  function automatic int draw(input int range);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return int'(state % 32'(range));
  endfunction

  // Jobs, streams and expected FIFO entries
  int njobs;
  bit skip[MAX_JOBS];
  bit abort[MAX_JOBS];
  kind_e kind[MAX_JOBS];
  job_cfg_t cfg[MAX_JOBS];
  int drop_after[MAX_JOBS];
  beat_t ant_q[$];
  beat_t lyr_q[$];
  entry_t exp_q[$];
  int exp_count[MAX_JOBS];
  int exp_pad_count[MAX_JOBS];
  stat_flags_t exp_flags[MAX_JOBS];
  int exp_drop_flag[MAX_JOBS];
  bit exp_short[MAX_JOBS];
  int seek_drops[MAX_JOBS];
  int line_job;
  bit rate_mode;
  bit ring_mode;
  bit other_mode;
  bit abort_mode;
  bit reset_mode;

  // Aborts while the walk is at a job, in its seek or once it has taken cut_at beats of its stream.
  // A start of job that names a job its abort ended, 1 to 31 jobs back, and the beats behind it up
  // to the next start of job are late and discarded, as is the rest of a stream that an abort cut.
  bit abort_seek[MAX_JOBS];
  int cut_at[MAX_JOBS];
  int exp_discards;
  int exp_late;
  int gate_next[2];

  // Observed
  bit marker_seen[MAX_JOBS];
  int seen_count[MAX_JOBS];
  stat_flags_t seen_flags[MAX_JOBS];
  bit seen_short[MAX_JOBS];
  int slot_job[JOBS];
  int real_entries;
  int clip_entries;
  int clip_count;
  int drop_count;
  int activity_count;
  int ant_sent;
  int lyr_sent;
  bit drop_pad_seen[MAX_JOBS];
  bit drop_mid[MAX_JOBS];
  bit timeout_raised[MAX_JOBS];
  bit abort_raised[MAX_JOBS];
  int accepted[MAX_JOBS];
  int idle_cycles;
  int line_stalls;
  bit line_phase;
  int line_beats;
  int cycle;

  // About one beat in eight holds a sample at an int16 limit, in any lane
  function automatic logic [ANT_DATA_W-1:0] draw_beat_data();
    logic [ANT_DATA_W-1:0] value;
    for (int n = 0; n < 2 * LANES; n++) begin
      value[n*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(draw(65536));
    end
    if (draw(8) == 0) begin
      value[draw(2*LANES)*SAMPLE_W+:SAMPLE_W] = draw(2) == 0 ? 16'h8000 : 16'h7fff;
    end
    return value;
  endfunction

  function automatic beat_t make_beat(input bit soj, input int jobnum, input bit last);
    beat_t b;
    b.data = draw_beat_data();
    b.last = last;
    b.user = USER_W'(draw(65536));
    b.user[TUSER_SOJ] = soj;
    if (soj) begin
      b.user[TUSER_JOBNUM_LSB+:JOBNUM_W] = JOBNUM_W'(jobnum);
    end
    b.gate = -1;
    b.after = 0;
    b.free_gate = -1;
    return b;
  endfunction

  // Stream of one job, cut after keep beats when keep >= 0
  function automatic void gen_stream(input int i, input int keep, ref beat_t q[$]);
    job_cfg_t c;
    int beats;
    int nre;
    int emitted;
    bit cut_half;
    c = cfg[i];
    beats = c.dir == DIR_UL && c.m > M_W'(LANES) ? 2 : 1;
    emitted = 0;
    for (int sym = 0; sym < int'(c.nsym); sym++) begin
      nre = int'(c.nsc);
      // Short and long symbols, and a last RE cut after its first beat, except at line rate
      case (draw(
          8
      ))
        0: nre = 1 + draw(int'(c.nsc));
        1: nre = int'(c.nsc) + 1 + draw(3);
        default: ;
      endcase
      cut_half = beats == 2 && draw(10) == 0;
      if (i == line_job || rate_mode || cut_at[i] >= 0) begin
        nre = int'(c.nsc);
        cut_half = 1'b0;
      end
      for (int re = 0; re < nre; re++) begin
        for (int h = 0; h < beats; h++) begin
          bit last;
          if (cut_half && re == nre - 1 && h == 1) begin
            break;
          end
          if (keep >= 0 && emitted == keep) begin
            return;
          end
          last = re == nre - 1 && (h == beats - 1 || (cut_half && h == 0));
          q.push_back(make_beat(emitted == 0, i % 256, last));
          emitted++;
        end
      end
    end
  endfunction

  function automatic int stream_len(input int i);
    job_cfg_t c;
    c = cfg[i];
    return int'(c.nsym) * (int'(c.nsc) + 3) * (c.dir == DIR_UL && c.m > M_W'(LANES) ? 2 : 1);
  endfunction

  // Input s: 0 antenna, 1 layer
  function automatic void push_beat(input int s, input beat_t b);
    if (s == 0) ant_q.push_back(b);
    else lyr_q.push_back(b);
  endfunction

  function automatic void push_loose(input int s);
    push_beat(s, make_beat(1'b0, 0, draw(4) == 0));
  endfunction

  function automatic void stream_on(input int s, input int i, input int keep);
    if (s == 0) gen_stream(i, keep, ant_q);
    else gen_stream(i, keep, lyr_q);
  endfunction

  function automatic int queue_size(input int s);
    return s == 0 ? ant_q.size() : lyr_q.size();
  endfunction

  // Beat index of input s waits for the end marker of job
  function automatic void gate_beat(input int s, input int index, input int job);
    if (s == 0 && ant_q[index].gate < job) ant_q[index].gate = job;
    if (s == 1 && lyr_q[index].gate < job) lyr_q[index].gate = job;
  endfunction

  // A job's own stream. Its start of job waits for the end of an aborted job before it on the same
  // input that has no stream, so that it cannot end that job as missing before the abort does.
  function automatic int own_stream(input int s, input int i, input int keep);
    int first;
    first = queue_size(s);
    stream_on(s, i, keep);
    if (gate_next[s] >= 0 && queue_size(s) > first) begin
      gate_beat(s, first, gate_next[s]);
      gate_next[s] = -1;
    end
    return first;
  endfunction

  // Regular streams, as generated for the line-rate job and for jobs cut by an abort
  function automatic int regular_len(input int i);
    job_cfg_t c;
    c = cfg[i];
    return int'(c.nsym) * int'(c.nsc) * (c.dir == DIR_UL && c.m > M_W'(LANES) ? 2 : 1);
  endfunction

  function automatic void set_blocks(input int i, input job_cfg_t c);
    c.nfb  = FB_W'((int'(c.nsc) + int'(c.nb) - 1) / int'(c.nb));
    c.ntb  = TB_W'((int'(c.nsym) + int'(c.nt) - 1) / int'(c.nt));
    cfg[i] = c;
  endfunction

  function automatic void plain_job(input int i, input job_cfg_t c);
    set_blocks(i, c);
    skip[i] = 1'b0;
    abort[i] = 1'b0;
    kind[i] = K_NORMAL;
    drop_after[i] = -1;
    abort_seek[i] = 1'b0;
    cut_at[i] = -1;
  endfunction

  // Generation
  task automatic generate_jobs();
    bit pending[2];
    njobs = ring_mode ? 150 : 60;
    line_job = njobs - 1;
    pending[0] = 1'b0;
    pending[1] = 1'b0;
    gate_next[0] = -1;
    gate_next[1] = -1;
    for (int i = 0; i < njobs; i++) begin
      job_cfg_t c;
      int r;
      int s;
      c = '0;
      c.dir = dir_e'(draw(2));
      c.alg = ALG_MMSE;
      c.m = M_W'(8 * (1 + draw(8)));
      c.k = K_W'(1 + draw(int'(c.m) < K_MAX ? int'(c.m) : K_MAX));
      c.nb = NB_W'(draw(4) == 0 ? 1 + draw(16) : 1 + draw(5));
      c.nt = NT_W'(1 + draw(3));
      c.nsc = NSC_W'(1 + draw(20));
      c.nsym = NSYM_W'(1 + draw(4));
      c.out_shift = 8'(draw(256));
      c.jobnum = JOBNUM_W'(i % 256);
      // Jobs of one or two REs, so the walk can go round the ring ahead of the issue
      if (ring_mode) begin
        c.nsc  = NSC_W'(1 + draw(2));
        c.nsym = 4'd1;
      end
      skip[i] = draw(12) == 0;
      abort[i] = draw(10) == 0;
      drop_after[i] = -1;
      r = draw(100);
      kind[i] = r < 55 ? K_NORMAL : r < 64 ? K_JUNK : r < 72 ? K_OLD : r < 78 ? K_MISSING
          : r < 86 ? K_SHORT : r < 93 ? K_DROP_RUN : K_DROP_SEEK;

      // The two jobs before the last end whatever is still open, and the last one runs at line rate
      if (i >= njobs - 3) begin
        skip[i] = 1'b0;
        abort[i] = 1'b0;
        kind[i] = K_NORMAL;
        c.dir = i == njobs - 2 ? DIR_DL : DIR_UL;
      end
      if (i == line_job) begin
        c.m = 7'd64;
        c.k = 5'd16;
        c.nb = 5'd12;
        c.nsc = 12'd96;
        c.nsym = 4'd3;
        c.nt = 4'd2;
      end
      s = int'(c.dir);
      if (kind[i] == K_DROP_SEEK && (pending[0] || pending[1])) begin
        kind[i] = K_NORMAL;
      end
      if (kind[i] == K_DROP_RUN) begin
        c.m = 7'd64;
        c.nsc = NSC_W'(24 + draw(24));
        c.nsym = 4'd4;
        abort[i] = 1'b0;
      end
      if (kind[i] == K_DROP_SEEK) begin
        abort[i] = 1'b0;
      end
      set_blocks(i, c);

      // Aborts while the walk is at the job. An abort in the seek needs the input free of a job
      // before it that only a later start of job can end.
      abort_seek[i] = 1'b0;
      cut_at[i] = -1;
      if (!skip[i] && !abort[i] && i < njobs - 3) begin
        r = draw(12);
        if (r == 0 && !pending[s] && (kind[i] == K_NORMAL || kind[i] == K_JUNK || kind[i] == K_OLD
            || kind[i] == K_MISSING)) begin
          abort_seek[i] = 1'b1;
        end else if (r == 1 && kind[i] == K_NORMAL && regular_len(i) > 1) begin
          cut_at[i] = 1 + draw(regular_len(i) - 1);
        end
      end
      if (skip[i]) begin
        continue;
      end

      // Own stream
      if (kind[i] == K_JUNK) begin
        for (int n = 1 + draw(3); n > 0; n--) push_loose(s);
      end
      // The older job number never names an aborted job, whose start of job can still be late
      // while the walk is less than 40 jobs past it
      if (kind[i] == K_OLD) begin
        int old;
        old = i - 40 - draw(60);
        while (old >= 0 && (abort[old] || abort_seek[old] || cut_at[old] >= 0)) begin
          old--;
        end
        push_beat(s, make_beat(1'b1, (old + 256) % 256, 1'b0));
        for (int n = draw(3); n > 0; n--) push_loose(s);
      end
      case (kind[i])
        K_MISSING: begin
          pending[s] = 1'b1;
          if (abort_seek[i]) begin
            gate_next[s] = i;
          end
        end
        K_DROP_SEEK: begin
          // Beats after this job wait for its end marker, so the next start of job cannot end it
          // as missing before the timeout does.
          beat_t held;
          held = make_beat(1'b0, 0, 1'b0);
          held.gate = i;
          push_beat(s, held);
          drop_after[i] = 0;
        end
        K_SHORT: begin
          void'(own_stream(s, i, 1 + draw(stream_len(i) / 2)));
          pending[s] = 1'b1;
        end
        default: begin
          int first;
          first = own_stream(s, i, -1);
          pending[s] = 1'b0;
          // An abort in the seek comes before the job's start of job, and one in the stream before
          // the rest of it
          if (abort_seek[i]) begin
            gate_beat(s, first, i);
          end
          if (cut_at[i] >= 0) begin
            gate_beat(s, first + cut_at[i], i);
          end
          // The line-rate stream waits until the jobs before it have left the FIFO, because a
          // downlink backlog drains at half a beat per cycle.
          if (i == line_job) begin
            ant_q[first].gate = i - 1;
          end
          if (kind[i] == K_DROP_RUN) begin
            drop_after[i] = draw(3) == 0 ? 0 : 1 + draw(stream_len(i) / 3);
          end
        end
      endcase

      // An aborted job ends without waiting for any start of job
      if (abort[i] || abort_seek[i]) begin
        pending[s] = 1'b0;
      end

      // Stray beats on either stream, none behind the line-rate job
      if (i != line_job && draw(8) == 0) begin
        for (int n = 1 + draw(2); n > 0; n--) push_loose(draw(2));
      end
    end
  endtask

  // Long streams at full rate: 64 and 32 antennas uplink, and a 64-antenna downlink job that takes
  // two issues per beat
  task automatic generate_rate_jobs();
    njobs = 4;
    line_job = -1;
    for (int i = 0; i < njobs; i++) begin
      job_cfg_t c;
      c = '0;
      c.alg = ALG_MMSE;
      c.k = 5'd16;
      c.nb = 5'd12;
      c.nt = 4'd2;
      c.jobnum = JOBNUM_W'(i);
      case (i)
        0: begin
          c.dir  = DIR_UL;
          c.m    = 7'd64;
          c.nsc  = 12'd1200;
          c.nsym = 4'd4;
        end
        1: begin
          c.dir  = DIR_DL;
          c.m    = 7'd64;
          c.nsc  = 12'd600;
          c.nsym = 4'd2;
        end
        2: begin
          c.dir  = DIR_UL;
          c.m    = 7'd32;
          c.nsc  = 12'd1200;
          c.nsym = 4'd2;
        end
        default: begin
          c.dir  = DIR_UL;
          c.m    = 7'd64;
          c.nsc  = 12'd600;
          c.nsym = 4'd2;
        end
      endcase
      plain_job(i, c);
      stream_on(int'(c.dir), i, -1);
    end
  endtask

  // Stale beats on the input that the waiting job does not read. Each job's stream is held back
  // for a while, so the stale beats arrive while it waits, and they must flag the next job of
  // their own input, not the waiting one. Then an uplink job that times out before its stream,
  // whose stream is dropped while a downlink job waits, and a skipped downlink entry.
  task automatic generate_other_jobs();
    int first;
    njobs = 10;
    line_job = -1;
    for (int i = 0; i < njobs; i++) begin
      job_cfg_t c;
      c = '0;
      c.dir = i == 0 || i == 3 || i == 4 || i == 6 || i == 9 ? DIR_UL : DIR_DL;
      c.alg = ALG_MMSE;
      c.m = 7'd32;
      c.k = 5'd4;
      c.nb = 5'd4;
      c.nt = 4'd2;
      c.nsc = 12'd8;
      c.nsym = 4'd2;
      c.jobnum = JOBNUM_W'(i);
      plain_job(i, c);
    end

    // Five beats of an ended job on the layer input while uplink job 0 waits
    for (int n = 0; n < 5; n++) begin
      lyr_q.push_back(make_beat(n == 0, 250, 1'b0));
    end
    first = ant_q.size();
    gen_stream(0, -1, ant_q);
    ant_q[first].after = 300;
    gen_stream(1, -1, lyr_q);

    // Four on the antenna input while downlink job 2 waits, after job 1 has ended
    first = lyr_q.size();
    gen_stream(2, -1, lyr_q);
    lyr_q[first].gate = 1;
    lyr_q[first].after = 1200;
    first = ant_q.size();
    for (int n = 0; n < 4; n++) begin
      ant_q.push_back(make_beat(n == 0, 251, 1'b0));
    end
    ant_q[first].gate = 1;
    gen_stream(3, -1, ant_q);

    // Job 4 is aborted and timed out in the queue, and its stream comes after its end marker
    // while downlink job 5 waits, so it flags uplink job 6
    kind[4] = K_DROP_SEEK;
    drop_after[4] = 0;
    first = ant_q.size();
    gen_stream(4, -1, ant_q);
    ant_q[first].gate = 4;
    first = lyr_q.size();
    gen_stream(5, -1, lyr_q);
    lyr_q[first].gate  = 4;
    lyr_q[first].after = 2000;

    // Layer beats of an ended job while uplink job 6 waits pass over skipped entry 7 to job 8
    for (int n = 0; n < 3; n++) begin
      lyr_q.push_back(make_beat(n == 0, 253, 1'b0));
    end
    lyr_q[$-2].gate = 5;
    first = ant_q.size();
    gen_stream(6, -1, ant_q);
    ant_q[first].gate = 5;
    ant_q[first].after = 2600;
    skip[7] = 1'b1;
    gen_stream(8, -1, lyr_q);
    gen_stream(9, -1, ant_q);
  endtask

  // Aborts at each point of the walk, with and without a stream that comes after the job has ended.
  // Jobs 1 and 3 are aborted in their seek, 5 and 7 in their stream and 9, 11 and 12 in the queue.
  // Job 1 never gets a stream, and the loose beats after its end flag job 2. Job 3 takes the loose
  // beats dropped before its abort, and those after it flag job 4, because its late start of job,
  // which comes once its entry is free, clears no record. Job 5 is cut in the middle of an RE and
  // job 7 between two, and the rest of both streams is discarded, with a second start of job of
  // job 5. Jobs 12 to 43 are downlink jobs, and the late streams of jobs 11 and 12 wait until the
  // walk has passed job 42. Job 12's is 31 jobs behind and discarded, and job 11's is 32 behind
  // and flags job 44.
  task automatic generate_abort_jobs();
    int first;
    njobs = 48;
    line_job = -1;
    gate_next[0] = -1;
    gate_next[1] = -1;
    for (int i = 0; i < njobs; i++) begin
      job_cfg_t c;
      c = '0;
      if (i < 12) begin
        c.dir = i == 3 || i == 4 || i == 7 || i == 8 ? DIR_DL : DIR_UL;
      end else if (i < 44) begin
        c.dir = DIR_DL;
      end else begin
        c.dir = dir_e'(i % 2);
      end
      c.alg = ALG_MMSE;
      c.m = c.dir == DIR_UL ? 7'd64 : 7'd32;
      c.k = 5'd4;
      c.nb = 5'd2;
      c.nt = 4'd1;
      c.nsc = 12'd3;
      c.nsym = 4'd2;
      c.jobnum = JOBNUM_W'(i);
      plain_job(i, c);
    end
    abort_seek[1] = 1'b1;
    abort_seek[3] = 1'b1;
    cut_at[5] = 5;
    cut_at[7] = 3;
    abort[9] = 1'b1;
    abort[11] = 1'b1;
    abort[12] = 1'b1;

    void'(own_stream(0, 0, -1));
    for (int n = 0; n < 3; n++) push_loose(0);
    gate_beat(0, ant_q.size() - 3, 1);
    void'(own_stream(0, 2, -1));

    push_loose(1);
    push_loose(1);
    push_loose(1);
    gate_beat(1, lyr_q.size() - 1, 3);
    first = own_stream(1, 3, -1);
    lyr_q[first].free_gate = 3;
    void'(own_stream(1, 4, -1));

    first = own_stream(0, 5, -1);
    gate_beat(0, first + cut_at[5], 5);
    push_loose(0);
    push_loose(0);
    push_beat(0, make_beat(1'b1, 5, 1'b0));
    push_loose(0);
    void'(own_stream(0, 6, -1));

    first = own_stream(1, 7, -1);
    gate_beat(1, first + cut_at[7], 7);
    void'(own_stream(1, 8, -1));

    void'(own_stream(0, 9, -1));
    void'(own_stream(0, 10, -1));
    first = own_stream(0, 11, -1);
    gate_beat(0, first, 42);
    for (int i = 13; i < 43; i++) begin
      void'(own_stream(1, i, -1));
    end
    first = own_stream(1, 12, -1);
    gate_beat(1, first, 42);
    for (int i = 43; i < njobs; i++) begin
      void'(own_stream(int'(cfg[i].dir), i, -1));
    end
  endtask

  // Expected FIFO entries
  function automatic entry_t make_entry(input int i, input beat_t b, input bit half,
                                        input bit first, input bit last, input re_tag_t tag);
    entry_t   e;
    job_cfg_t c;
    c = cfg[i];
    e.data = '0;
    for (int n = 0; n < LANES; n++) begin
      bit live;
      if (c.dir == DIR_UL) begin
        live = (half ? n + LANES : n) < int'(c.m);
      end else begin
        live = n < int'(c.k);
      end
      if (live) begin
        e.data[n*CPLX_W+:CPLX_W] = b.data[n*CPLX_W+:CPLX_W];
      end
    end
    e.half  = half;
    e.first = first;
    e.last  = last;
    e.tag   = tag;
    e.pad   = 1'b0;
    e.job   = i;
    return e;
  endfunction

  function automatic bit beat_clip(input int i, input beat_t b, input bit half);
    job_cfg_t c;
    bit clip;
    c = cfg[i];
    clip = 1'b0;
    for (int n = 0; n < LANES; n++) begin
      bit live;
      live = c.dir == DIR_UL ? (half ? n + LANES : n) < int'(c.m) : n < int'(c.k);
      for (int q = 0; q < 2; q++) begin
        logic [SAMPLE_W-1:0] v;
        v = b.data[n*CPLX_W+q*SAMPLE_W+:SAMPLE_W];
        if (live && (v == 16'h8000 || v == 16'h7fff)) begin
          clip = 1'b1;
        end
      end
    end
    return clip;
  endfunction

  function automatic void push_marker(input int i, input bit short_end);
    entry_t e;
    e.data = '0;
    e.half = 1'b0;
    e.first = 1'b1;
    e.last = 1'b1;
    e.tag = '0;
    e.tag.job = JOB_W'(i % JOBS);
    e.tag.marker = 1'b1;
    e.tag.short_end = short_end;
    e.pad = 1'b0;
    e.job = i;
    exp_q.push_back(e);
    exp_count[i]++;
  endfunction

  // The rest of a cut stream, up to the next start of job, is discarded
  function automatic void model_discard(ref beat_t q[$], ref int p);
    while (p < q.size() && !q[p].user[TUSER_SOJ]) begin
      exp_discards++;
      p++;
    end
  endfunction

  // A start of job that job i meets in its seek names a job that its abort ended on this input, 1
  // to 31 jobs back. Ingress may meet it while it walks an earlier job of the other input, which
  // is also less than 32 jobs past the aborted one.
  function automatic bit late_start(input int i, input int behind);
    int n;
    n = i - behind;
    return behind >= 1 && behind <= JOBS - 1 && n >= 0 && !skip[n]
        && (abort[n] || abort_seek[n] || cut_at[n] >= 0) && cfg[n].dir == cfg[i].dir;
  endfunction

  function automatic void model_job(input int i, ref beat_t q[$], ref int p);
    job_cfg_t c;
    bit two;
    int taken;
    bit cutting;
    int sc;
    int sym;
    bit half;
    bit job_first;
    bit clip_acc;
    bit pad_tlast;
    bit started;
    bit done;
    beat_t b;
    c = cfg[i];
    two = c.dir == DIR_UL && c.m > M_W'(LANES);
    exp_flags[i] = '0;

    if (kind[i] == K_DROP_SEEK) begin
      push_marker(i, 1'b0);
      return;
    end
    if (abort[i] || abort_seek[i]) begin
      push_marker(i, 1'b0);
      return;
    end

    // Seek
    forever begin
      int distance;
      if (p >= q.size()) begin
        $fatal(1, "tb_lm_ingress: generator left job %0d without a stream", i);
      end
      b = q[p];
      if (b.user[TUSER_SOJ]) begin
        distance = (int'(b.user[TUSER_JOBNUM_LSB+:JOBNUM_W]) - i % 256 + 256) % 256;
        if (distance == 0) begin
          break;
        end
        if (distance < 128) begin
          exp_flags[i].missing = 1'b1;
          exp_short[i] = 1'b1;
          push_marker(i, 1'b1);
          return;
        end
        if (late_start(i, 256 - distance)) begin
          exp_late++;
          exp_discards++;
          p++;
          model_discard(q, p);
          continue;
        end
      end
      seek_drops[i]++;
      p++;
    end

    // Run
    sc = 0;
    sym = 0;
    half = 1'b0;
    job_first = 1'b1;
    clip_acc = 1'b0;
    pad_tlast = 1'b0;
    started = 1'b0;
    done = 1'b0;
    taken = 0;
    cutting = 1'b0;
    while (!done) begin
      re_tag_t tag;
      bit pad;
      bit last;
      bit sym_end;
      bit clip;
      pad = 1'b0;
      // An abort after cut_at beats completes an open RE with a zero half, then ends the job
      if (cut_at[i] >= 0 && taken == cut_at[i]) begin
        if (!half) begin
          push_marker(i, 1'b0);
          model_discard(q, p);
          return;
        end
        pad = 1'b1;
        sym_end = 1'b0;
        cutting = 1'b1;
      end else if (half && pad_tlast) begin
        pad = 1'b1;
        sym_end = 1'b1;
      end else begin
        if (p >= q.size()) begin
          $fatal(1, "tb_lm_ingress: generator left job %0d open", i);
        end
        b = q[p];
        if (b.user[TUSER_SOJ] && started) begin
          if (half) begin
            pad = 1'b1;
            sym_end = 1'b0;
          end else begin
            exp_flags[i].short_stream = 1'b1;
            exp_short[i] = 1'b1;
            push_marker(i, 1'b1);
            return;
          end
        end
      end

      tag = '0;
      tag.job = JOB_W'(i % JOBS);
      tag.t = TB_W'(sym / int'(c.nt));
      tag.f = FB_W'((sc < int'(c.nsc) ? sc : int'(c.nsc) - 1) / int'(c.nb));
      tag.job_first = job_first;
      tag.excess = sc >= int'(c.nsc);
      tag.zero = abort[i] || cutting;
      if (pad) begin
        entry_t e;
        tag.sym_last = sym_end;
        tag.tb_last = sym_end && (sym % int'(c.nt) == int'(c.nt) - 1 || sym == int'(c.nsym) - 1);
        tag.clip = clip_acc;
        e.data = '0;
        e.half = 1'b1;
        e.first = 1'b0;
        e.last = 1'b1;
        e.tag = tag;
        e.pad = 1'b1;
        e.job = i;
        exp_pad_count[i]++;
        exp_q.push_back(e);
        exp_count[i]++;
        last = 1'b1;
        clip = clip_acc;
      end else begin
        started = 1'b1;
        p++;
        taken++;
        last = !two || half;
        sym_end = b.last && last;
        clip = clip_acc || beat_clip(i, b, half);
        tag.sym_last = sym_end;
        tag.tb_last = sym_end && (sym % int'(c.nt) == int'(c.nt) - 1 || sym == int'(c.nsym) - 1);
        tag.clip = clip;
        exp_q.push_back(make_entry(i, b, two && half, !half, last, tag));
        exp_count[i]++;
        if (two && !half) begin
          half = 1'b1;
          clip_acc = clip;
          pad_tlast = b.last;
        end
      end

      // End of an RE
      if (last) begin
        if (clip) exp_flags[i].clipped = 1'b1;
        if (sc >= int'(c.nsc)) exp_flags[i].excess = 1'b1;
        half = 1'b0;
        clip_acc = 1'b0;
        pad_tlast = 1'b0;
        job_first = 1'b0;
        if (sym_end) begin
          if (sc + 1 < int'(c.nsc)) exp_flags[i].short_stream = 1'b1;
          if (sym == int'(c.nsym) - 1) begin
            done = 1'b1;
          end
          sc = 0;
          sym++;
        end else begin
          sc++;
        end
      end
      if (cutting) begin
        push_marker(i, 1'b0);
        model_discard(q, p);
        return;
      end
    end
    push_marker(i, 1'b0);
  endfunction

  task automatic build_expected();
    int pa;
    int pl;
    bit open_drop[2];
    int aborted  [2] [$];
    pa = 0;
    pl = 0;
    open_drop[0] = 1'b0;
    open_drop[1] = 1'b0;
    exp_discards = 0;
    exp_late = 0;
    for (int i = 0; i < njobs; i++) begin
      exp_count[i] = 0;
      exp_pad_count[i] = 0;
      seek_drops[i] = 0;
      exp_short[i] = 1'b0;
      exp_drop_flag[i] = -1;
    end
    for (int i = 0; i < njobs; i++) begin
      int s;
      if (skip[i]) begin
        continue;
      end
      s = int'(cfg[i].dir);
      if (s == 0) model_job(i, ant_q, pa);
      else model_job(i, lyr_q, pl);

      // A beat dropped on an input belongs to the next job of that input to meet a start of job,
      // so the flag is exact unless a timed-out job of that input left beats behind. A job timed
      // out in its seek meets none and leaves its drops to the next job of its input. A job that
      // its abort ends in its seek takes them at that point, so the beats dropped between the
      // job before it and the next job of its input go to one or the other by their timing.
      if (abort[i] || abort_seek[i]) begin
        aborted[s].push_back(i);
        continue;
      end
      if (open_drop[s]) begin
        exp_drop_flag[i] = -1;
      end else begin
        exp_drop_flag[i] = seek_drops[i] == 0 ? 0 : 1;
      end
      if (kind[i] != K_DROP_SEEK && aborted[s].size() > 0) begin
        if (open_drop[s] || seek_drops[i] != 0) begin
          exp_drop_flag[i] = -1;
        end
        for (int n = 0; n < aborted[s].size(); n++) begin
          exp_drop_flag[aborted[s][n]] = exp_drop_flag[i] == 0 ? 0 : -1;
        end
        aborted[s].delete();
      end
      if (kind[i] == K_DROP_RUN) begin
        open_drop[s] = 1'b1;
      end else if (kind[i] != K_DROP_SEEK) begin
        open_drop[s] = 1'b0;
      end
    end
  endtask

  // Job table
  // The testbench edits its own copy with blocking assignments, and the copy becomes the table at
  // the next edge.
  job_state_e tb_state[JOBS];
  job_cfg_t tb_cfg[JOBS];
  logic [JOBS-1:0] tb_cancel;
  logic [JOBS-1:0] tb_drop;
  job_state_e job_state[JOBS];
  job_cfg_t job_cfg[JOBS];
  int stray_percent;

  // Like the register block, the table empties in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < JOBS; t++) begin
        job_state[t] <= JOB_EMPTY;
      end
      job_cancel <= '0;
      job_drop   <= '0;
    end else begin
      job_state  <= tb_state;
      job_cancel <= tb_cancel;
      job_drop   <= tb_drop;
    end
    job_cfg <= tb_cfg;
  end

  // Read port
  // The entry of the requested job as the table stood in the cycle of the request, one cycle
  // later. Now and then the port shows another job's entry instead, which the DUT must ignore.
  always @(posedge clk) begin
    logic [JOB_W-1:0] job;
    job = view_job;
    if (stray_percent > 0 && draw(100) < stray_percent) begin
      job = view_job + JOB_W'(1 + draw(JOBS - 1));
    end
    view.job   <= job;
    view.state <= rst_n ? job_state[job] : JOB_EMPTY;
    view.cfg   <= job_cfg[job];
  end

  // Entries of the first 32 jobs are filled at the start. An entry is reused once its job's end
  // marker has left the FIFO (a skipped job's once a later marker has), after a delay in which it
  // shows the old job for a while, as until its completion is written, then JOB_EMPTY and then
  // JOB_FETCH.
  int next_fill;
  int reuse_timer[JOBS];
  int old_entry_waits;

  task automatic fill_entry(input int i);
    int tag;
    tag = i % JOBS;
    slot_job[tag] = i;
    tb_cfg[tag] = cfg[i];
    tb_state[tag] = skip[i] ? JOB_SKIP : JOB_READY;
    tb_cancel[tag] = abort[i] || drop_after[i] == 0;
    tb_drop[tag] = drop_after[i] == 0;
  endtask

  function automatic bit job_passed(input int i);
    if (!skip[i]) begin
      return marker_seen[i];
    end
    for (int j = i + 1; j < njobs; j++) begin
      if (!skip[j]) begin
        return marker_seen[j];
      end
    end
    return 1'b1;
  endfunction

  // Stream drivers
  int ant_index;
  int lyr_index;
  int ant_percent;
  int lyr_percent;

  // A beat may also wait until the entry of a job is free, after the job has completed
  function automatic bit gate_open(input beat_t b);
    return (b.gate < 0 || marker_seen[b.gate]) && cycle >= b.after && (b.free_gate < 0
        || (slot_job[b.free_gate%JOBS] == b.free_gate && tb_state[b.free_gate%JOBS] == JOB_EMPTY));
  endfunction

  // Checking of the FIFO head
  // The beat that an issue with pop takes out of the FIFO, as the array sees it, with the half,
  // first and last bits of its tag
  logic [ANT_DATA_W-1:0] beat_data;
  logic beat_half;
  logic beat_first;
  logic beat_last;
  re_tag_t beat_tag;

  function automatic bit is_pad_entry(input int i);
    return !beat_tag.marker && beat_half && !beat_first && beat_last && beat_data == '0
        && int'(beat_tag.job) == i % JOBS;
  endfunction

  task automatic check_head();
    entry_t e;
    int i;
    if (exp_q.size() == 0) begin
      $fatal(1, "tb_lm_ingress: entry with job %0d and no entry expected", beat_tag.job);
    end
    e = exp_q[0];
    i = e.job;

    // A timed-out job ends after a prefix of its REs, completed by a zero beat when cut mid-RE
    if (kind[i] == K_DROP_RUN && !e.tag.marker && beat_tag.marker && int'(beat_tag.job) == i % JOBS)
        begin
      if (drop_mid[i] && !drop_pad_seen[i]) begin
        $fatal(1, "tb_lm_ingress: job %0d ended mid-RE without a zero beat", i);
      end
      while (!exp_q[0].tag.marker) begin
        void'(exp_q.pop_front());
      end
      e = exp_q[0];
    end else if (kind[i] == K_DROP_RUN && drop_pad_seen[i]) begin
      $fatal(1, "tb_lm_ingress: job %0d: entry after its zero beat", i);
    end else if (kind[i] == K_DROP_RUN && e.half && !e.pad && is_pad_entry(
            i
        ) && beat_tag.t == e.tag.t && beat_tag.f == e.tag.f && !beat_tag.sym_last) begin
      drop_pad_seen[i] = 1'b1;
      seen_count[i]++;
      if (beat_tag.clip) clip_entries++;
      return;
    end

    // Once a timeout is raised the job's cancel bit is set, so the entries that ingress pushes
    // before it sees the drop bit may carry zero.
    if (kind[i] == K_DROP_RUN && timeout_raised[i] && beat_tag.zero) begin
      e.tag.zero = 1'b1;
    end

    if (beat_data !== e.data || beat_half !== e.half || beat_first !== e.first
        || beat_last !== e.last || beat_tag !== e.tag) begin
      $display("expected job %0d: half %0b first %0b last %0b pad %0b tag %p", i, e.half, e.first,
               e.last, e.pad, e.tag);
      $display("got: half %0b first %0b last %0b tag %p data %0s", beat_half, beat_first,
               beat_last, beat_tag, beat_data === e.data ? "equal" : "different");
      $fatal(1, "tb_lm_ingress: FIFO entry %0d of job %0d differs", seen_count[i], i);
    end
    void'(exp_q.pop_front());
    seen_count[i]++;
    idle_cycles = 0;
    drop_mid[i] = !e.tag.marker && !e.last;
    if (e.tag.marker) begin
      marker_seen[i] = 1'b1;
      seen_short[i]  = beat_tag.short_end;
    end else if (!e.pad) begin
      real_entries++;
    end
    if (!e.tag.marker && e.last && e.tag.clip) begin
      clip_entries++;
    end
  endtask

  // Sequencer model
  // Tags go into a queue that holds what the credits allow and no more. An issue names the queue
  // head, twice for a downlink beat at M > 32 (the first pass without pop), and its filter beat is
  // due exactly ISSUE_LAT cycles after the DUT sees the issue.
  beat_tag_t tag_q[$];
  issue_t pending_q[$];
  int issue_percent;
  bit issue_hold;
  bit second_pass;
  bit first_pass_seen;
  logic [ANT_DATA_W-1:0] first_pass_data;
  int tags_received;
  int tag_q_peak;
  int issues;
  int two_pass_beats;
  int swaps;

  task automatic take_tag();
    if (!tag_valid) begin
      return;
    end
    tag_q.push_back(tag);
    tags_received++;
    if (tag_q.size() > tag_q_peak) begin
      tag_q_peak = tag_q.size();
    end
    if (tag_q.size() > TAGQ_DEPTH) begin
      $fatal(1, "tb_lm_ingress: %0d tags held, more than the %0d credits", tag_q.size(),
             TAGQ_DEPTH);
    end
  endtask

  task automatic check_filt();
    issue_t  p;
    re_tag_t expected;
    if (pending_q.size() == 0 || pending_q[0].due != cycle) begin
      if (filt_valid) begin
        $fatal(1, "tb_lm_ingress: filter beat with no issue %0d cycles before", ISSUE_LAT);
      end
      if (pending_q.size() > 0 && pending_q[0].due < cycle) begin
        $fatal(1, "tb_lm_ingress: issue due in cycle %0d left behind", pending_q[0].due);
      end
      return;
    end
    p = pending_q.pop_front();
    if (!filt_valid) begin
      $fatal(1, "tb_lm_ingress: no filter beat %0d cycles after the issue of job %0d", ISSUE_LAT,
             p.job);
    end

    // Control copied from the issue, the tag from the FIFO beat
    expected = p.beat.tag;
    expected.zero = p.issue.zero;
    expected.zero_block = p.issue.zero_block;
    if (filt_dir !== p.issue.dir || filt_half !== p.issue.half || filt_first !== p.issue.first
        || filt_last !== p.issue.last || filt_swap !== p.issue.swap || filt_tag !== expected) begin
      $display("issue %p", p.issue);
      $display("expected tag %p", expected);
      $display("got dir %0d half %0b first %0b last %0b swap %0b tag %p", filt_dir, filt_half,
               filt_first, filt_last, filt_swap, filt_tag);
      $fatal(1, "tb_lm_ingress: filter beat of job %0d differs from its issue and tag", p.job);
    end

    // Both passes of a beat carry the same data
    if (!p.issue.pop) begin
      first_pass_data = filt_data;
      first_pass_seen = 1'b1;
      return;
    end
    if (first_pass_seen && filt_data !== first_pass_data) begin
      $fatal(1, "tb_lm_ingress: second pass of a beat of job %0d has other data", p.job);
    end
    first_pass_seen = 1'b0;
    beat_data = filt_data;
    beat_half = p.beat.half;
    beat_first = p.beat.first;
    beat_last = p.beat.last;
    beat_tag = p.beat.tag;
    check_head();
  endtask

  // Job events and counter pulses
  task automatic count_events();
    if (stat_valid) seen_flags[slot_job[stat_job]] |= stat_flags;
    clip_count += int'(cnt_clip);
    drop_count += int'(cnt_drop);
    activity_count += int'(activity_valid);
  endtask

  task automatic drive_issue();
    filt_issue_t next;
    beat_tag_t head;
    job_cfg_t c;
    int i;
    bit two;
    issue_valid <= 1'b0;
    if (tag_q.size() == 0 || issue_hold || draw(100) >= issue_percent) begin
      return;
    end
    head = tag_q[0];
    i = slot_job[head.tag.job];
    c = cfg[i];
    two = c.dir == DIR_DL && c.m > M_W'(LANES) && !head.tag.marker;
    next = '0;
    next.dir = c.dir;
    next.swap = draw(16) == 0;
    next.zero = head.tag.zero || draw(8) == 0;
    next.zero_block = draw(8) == 0;
    if (two) begin
      next.pop = second_pass;
      next.half = second_pass;
      next.first = !second_pass;
      next.last = second_pass;
      second_pass = !second_pass;
      two_pass_beats += int'(!next.pop);
    end else begin
      next.pop   = 1'b1;
      next.half  = head.half;
      next.first = head.first;
      next.last  = head.last;
    end
    if (next.pop) begin
      void'(tag_q.pop_front());
    end
    issue_valid <= 1'b1;
    issue <= next;
    issues++;
    swaps += int'(next.swap);
    pending_q.push_back('{due: cycle + 1 + ISSUE_LAT, issue: next, beat: head, job: i});
  endtask

  // Main
  int stalled;
  int total_entries;
  int rate_release;
  int rate_window;
  int rate_bubbles;

  int quiet_until;
  bit reset_done;
  bit reset_edge;

  // Jobs, expected entries and the state of one run
  task automatic prepare();
    if (rate_mode) begin
      generate_rate_jobs();
    end else if (other_mode) begin
      generate_other_jobs();
    end else if (abort_mode) begin
      generate_abort_jobs();
    end else begin
      generate_jobs();
    end
    build_expected();
    total_entries = exp_q.size();
    tags_received = 0;
    tag_q_peak = 0;
    issues = 0;
    two_pass_beats = 0;
    swaps = 0;
    second_pass = 1'b0;
    first_pass_seen = 1'b0;
    rate_release = -1;
    rate_window = 0;
    rate_bubbles = 0;
    for (int t = 0; t < JOBS; t++) begin
      tb_state[t] = JOB_EMPTY;
      tb_cfg[t] = '0;
      tb_cancel[t] = 1'b0;
      tb_drop[t] = 1'b0;
      slot_job[t] = -1;
      reuse_timer[t] = -1;
    end
    for (int i = 0; i < njobs; i++) begin
      marker_seen[i] = 1'b0;
      seen_count[i] = 0;
      seen_flags[i] = '0;
      seen_short[i] = 1'b0;
      drop_pad_seen[i] = 1'b0;
      drop_mid[i] = 1'b0;
      timeout_raised[i] = 1'b0;
      abort_raised[i] = 1'b0;
      accepted[i] = 0;
    end
    real_entries = 0;
    clip_entries = 0;
    clip_count = 0;
    drop_count = 0;
    activity_count = 0;
    ant_sent = 0;
    lyr_sent = 0;
    ant_index = 0;
    lyr_index = 0;
    line_stalls = 0;
    line_phase = 1'b0;
    line_beats = 0;
    next_fill = 0;
    old_entry_waits = 0;
    idle_cycles = 0;
    for (int i = 0; i < JOBS && i < njobs; i++) begin
      fill_entry(i);
      next_fill++;
    end
  endtask

  // A reset of one edge in mid-traffic forgets every job. The table empties with it, and nothing
  // may leave the DUT until a new run starts.
  task automatic forget_run();
    for (int t = 0; t < JOBS; t++) begin
      tb_state[t]  = JOB_EMPTY;
      tb_cancel[t] = 1'b0;
      tb_drop[t]   = 1'b0;
    end
    ant_q.delete();
    lyr_q.delete();
    exp_q.delete();
    tag_q.delete();
    pending_q.delete();
    njobs = 0;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      state = state ^ (32'(seed) * 32'h9e37_79b9);
    end
    rate_mode = $test$plusargs("rate");
    ring_mode = $test$plusargs("ring");
    other_mode = $test$plusargs("other");
    abort_mode = $test$plusargs("abort");
    reset_mode = $test$plusargs("reset");
    stray_percent = rate_mode ? 0 : 12;
    quiet_until = -1;
    reset_done = 1'b0;
    reset_edge = 1'b0;

    rst_n = 1'b0;
    sant_tvalid = 1'b0;
    slyr_tvalid = 1'b0;
    sant_tdata = '0;
    slyr_tdata = '0;
    sant_tlast = 1'b0;
    slyr_tlast = 1'b0;
    sant_tuser = '0;
    slyr_tuser = '0;
    issue_valid = 1'b0;
    issue = '0;
    prepare();

    // Reset with traffic offered
    sant_tvalid <= 1'b1;
    slyr_tvalid <= 1'b1;
    for (int c = 0; c < RESET_CYCLES; c++) begin
      @(posedge clk);
      if (c > 0 && (sant_tready || slyr_tready)) begin
        $fatal(1, "tb_lm_ingress: tready high in reset");
      end
    end
    sant_tvalid <= 1'b0;
    slyr_tvalid <= 1'b0;
    rst_n <= 1'b1;

    for (cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      // Traffic phases
      case ((cycle / 700) % 4)
        0: begin
          ant_percent   = 100;
          lyr_percent   = 100;
          issue_percent = 100;
        end
        1: begin
          ant_percent   = 70;
          lyr_percent   = 50;
          issue_percent = 20;
        end
        2: begin
          ant_percent   = 40;
          lyr_percent   = 90;
          issue_percent = 80;
        end
        default: begin
          ant_percent   = 90;
          lyr_percent   = 90;
          issue_percent = 50;
        end
      endcase
      issue_hold = (cycle / 700) % 4 == 3 && cycle % 700 < (ring_mode ? 600 : 150);
      if (line_phase) begin
        ant_percent   = 100;
        issue_percent = 100;
        issue_hold    = 1'b0;
      end
      if (rate_mode) begin
        ant_percent   = 100;
        lyr_percent   = 100;
        issue_percent = 100;
        issue_hold    = cycle < RATE_HOLD_CYCLES;
      end

      @(posedge clk);

      // After a reset of one edge, nothing from before it may come out
      if (quiet_until >= 0) begin
        if (tag_valid || filt_valid || stat_valid || cnt_clip || cnt_drop || activity_valid) begin
          $fatal(1, "tb_lm_ingress: output of a beat from before the reset in cycle %0d", cycle);
        end
        if (cycle == quiet_until) begin
          quiet_until = -1;
          prepare();
        end
        continue;
      end

      // Beats of its stream that the DUT has accepted for each job
      if (u_dut.own_accept && slot_job[u_dut.job_r] >= 0) begin
        accepted[slot_job[u_dut.job_r]]++;
      end
      idle_cycles++;
      if (idle_cycles > STALL_CYCLES) begin
        $fatal(1, "tb_lm_ingress: no FIFO entry in %0d cycles, walk at job %0d in state %0d",
               STALL_CYCLES, u_dut.jobnum_r, u_dut.state_r);
      end

      // Transfers at this edge
      if (sant_tvalid && sant_tready) begin
        ant_index++;
        ant_sent++;
        if (line_phase) begin
          line_beats++;
        end
      end
      if (slyr_tvalid && slyr_tready) begin
        lyr_index++;
        lyr_sent++;
      end
      if (line_phase && line_beats >= LINE_RATE_SKIP && sant_tvalid && !sant_tready) begin
        $display("line-rate stall at beat %0d, FIFO level %0d, state %0d", line_beats, fifo_level,
                 u_dut.state_r);
        line_stalls++;
      end
      check_filt();
      take_tag();

      count_events();

      // The reset edge has passed: the run is forgotten and the inputs and issues stop
      if (reset_edge) begin
        reset_edge = 1'b0;
        rst_n <= 1'b1;
        sant_tvalid <= 1'b0;
        slyr_tvalid <= 1'b0;
        issue_valid <= 1'b0;
        forget_run();
        quiet_until = cycle + QUIET_CYCLES;
        continue;
      end

      // Timeouts while the stream runs
      for (int i = 0; i < njobs; i++) begin
        if (kind[i] == K_DROP_RUN && drop_after[i] > 0 && seen_count[i] >= drop_after[i]
            && slot_job[i%JOBS] == i && !tb_drop[i%JOBS]) begin
          tb_drop[i%JOBS]   = 1'b1;
          tb_cancel[i%JOBS] = 1'b1;
          timeout_raised[i] = 1'b1;
        end
      end

      // Aborts while the walk is at the job, in its seek or after cut_at beats of its stream
      for (int i = 0; i < njobs; i++) begin
        if (!abort_raised[i] && slot_job[i%JOBS] == i && ((abort_seek[i]
            && int'(u_dut.state_r) == 1 && int'(u_dut.jobnum_r) == i % 256)
            || (cut_at[i] >= 0 && accepted[i] == cut_at[i]))) begin
          tb_cancel[i%JOBS] = 1'b1;
          abort_raised[i]   = 1'b1;
        end
      end

      // Entry reuse
      if (reuse_timer[view_job] > REUSE_DELAY) begin
        old_entry_waits++;
      end
      for (int t = 0; t < JOBS; t++) begin
        int i;
        i = slot_job[t];
        if (i >= 0 && next_fill >= njobs && tb_state[t] != JOB_EMPTY && job_passed(i)) begin
          tb_state[t] = JOB_EMPTY;
        end else if (i >= 0 && next_fill < njobs && next_fill % JOBS == t && reuse_timer[t] < 0
            && job_passed(
                i
            )) begin
          reuse_timer[t] = REUSE_DELAY + 1 + draw(REUSE_DELAY);
          if (draw(2) == 0) begin
            reuse_timer[t] += draw(4 * REUSE_DELAY);
          end
        end else if (reuse_timer[t] > 0) begin
          reuse_timer[t]--;
          if (reuse_timer[t] == REUSE_DELAY) begin
            tb_state[t]  = JOB_EMPTY;
            tb_cancel[t] = 1'b0;
            tb_drop[t]   = 1'b0;
          end else if (reuse_timer[t] == REUSE_DELAY / 2) begin
            tb_state[t] = JOB_FETCH;
          end
        end else if (reuse_timer[t] == 0) begin
          reuse_timer[t] = -1;
          fill_entry(next_fill);
          next_fill++;
        end
      end

      // Drive the streams
      line_phase = ant_index < ant_q.size() && ant_q[ant_index].user[TUSER_SOJ]
          && int'(ant_q[ant_index].user[TUSER_JOBNUM_LSB+:JOBNUM_W]) == line_job % 256
          || (line_phase && ant_index < ant_q.size());
      if (ant_index < ant_q.size() && gate_open(
              ant_q[ant_index]
          ) && (draw(
              100
          ) < ant_percent || (sant_tvalid && !sant_tready))) begin
        sant_tvalid <= 1'b1;
        sant_tdata  <= ant_q[ant_index].data;
        sant_tlast  <= ant_q[ant_index].last;
        sant_tuser  <= ant_q[ant_index].user;
      end else begin
        sant_tvalid <= 1'b0;
      end
      if (lyr_index < lyr_q.size() && gate_open(
              lyr_q[lyr_index]
          ) && (draw(
              100
          ) < lyr_percent || (slyr_tvalid && !slyr_tready))) begin
        slyr_tvalid <= 1'b1;
        slyr_tdata  <= lyr_q[lyr_index].data[LYR_DATA_W-1:0];
        slyr_tlast  <= lyr_q[lyr_index].last;
        slyr_tuser  <= lyr_q[lyr_index].user;
      end else begin
        slyr_tvalid <= 1'b0;
      end

      // A reset of one edge right after an issue, with beats in the FIFO and a stream running
      if (reset_mode && !reset_done && cycle >= RESET_AT && issue_valid
          && u_dut.u_fifo.stored_r != 0 && int'(u_dut.state_r) == 2) begin
        rst_n <= 1'b0;
        reset_done = 1'b1;
        reset_edge = 1'b1;
        $display("tb_lm_ingress: reset of one edge in cycle %0d with %0d beats in the FIFO",
                 cycle + 1, u_dut.u_fifo.stored_r);
      end

      // Issue, counting the cycles at full rate in which the sequencer has no tag to issue
      if (rate_mode && !issue_hold) begin
        if (rate_release < 0) begin
          rate_release = cycle;
        end
        if (cycle >= rate_release + RATE_WARMUP && tags_received < total_entries) begin
          rate_window++;
          rate_bubbles += int'(tag_q.size() == 0);
        end
      end
      drive_issue();

      if (exp_q.size() == 0 && ant_index == ant_q.size() && lyr_index == lyr_q.size()
          && tag_q.size() == 0 && pending_q.size() == 0) begin
        break;
      end
    end
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "tb_lm_ingress: watchdog, %0d entries left, ant %0d/%0d lyr %0d/%0d", exp_q.size(),
             ant_index, ant_q.size(), lyr_index, lyr_q.size());
    end

    // Settle, then the counters and job events
    sant_tvalid <= 1'b0;
    slyr_tvalid <= 1'b0;
    issue_valid <= 1'b0;
    repeat (20) begin
      @(posedge clk);
      count_events();
      if (tag_valid || filt_valid) begin
        $fatal(1, "tb_lm_ingress: unexpected tag or filter beat of job %0d", tag.tag.job);
      end
    end

    for (int i = 0; i < njobs; i++) begin
      stat_flags_t expected;
      stat_flags_t got;
      if (skip[i] || kind[i] == K_DROP_RUN) begin
        continue;
      end
      expected = exp_flags[i];
      got = seen_flags[i];
      if (exp_drop_flag[i] < 0) begin
        got.dropped = 1'b0;
      end else begin
        expected.dropped = exp_drop_flag[i] == 1;
      end
      if (got != expected) begin
        $fatal(1, "tb_lm_ingress: job %0d kind %0d flags %b, expected %b", i, kind[i], got,
               expected);
      end
      if (seen_short[i] != exp_short[i]) begin
        $fatal(1, "tb_lm_ingress: job %0d short_end %0b, expected %0b", i, seen_short[i],
               exp_short[i]);
      end
    end
    if (clip_count != clip_entries) begin
      $fatal(1, "tb_lm_ingress: %0d clipped REs counted, %0d in the FIFO", clip_count,
             clip_entries);
    end
    if (drop_count != ant_sent + lyr_sent - real_entries - exp_discards) begin
      $fatal(1, "tb_lm_ingress: %0d drops counted, %0d beats in, %0d kept and %0d discarded",
             drop_count, ant_sent + lyr_sent, real_entries, exp_discards);
    end
    // A discarded beat may share its cycle, and so its event, with a beat that is kept
    if (activity_count < real_entries + int'(exp_discards > 0)
        || activity_count > real_entries + exp_discards) begin
      $fatal(1, "tb_lm_ingress: %0d activity events for %0d beats kept and %0d discarded",
             activity_count, real_entries, exp_discards);
    end
    if (line_stalls != 0) begin
      $fatal(1, "tb_lm_ingress: %0d stalled cycles at line rate", line_stalls);
    end
    if (issues != tags_received + two_pass_beats || (rate_mode && tags_received != total_entries))
        begin
      $fatal(1, "tb_lm_ingress: %0d tags and %0d issues for %0d expected FIFO entries",
             tags_received, issues, total_entries);
    end
    if (other_mode && (seen_flags[0].dropped || !seen_flags[1].dropped || seen_flags[2].dropped
        || !seen_flags[3].dropped || seen_flags[4].dropped || seen_flags[5].dropped
        || !seen_flags[6].dropped || !seen_flags[8].dropped || seen_flags[9].dropped)) begin
      $fatal(1, "tb_lm_ingress: stale beats on the other input flagged the wrong jobs");
    end
    if (ring_mode && old_entry_waits == 0) begin
      $fatal(1, "tb_lm_ingress: the walk never met an entry that still holds its old job");
    end
    if (abort_mode) begin
      bit dropped[48];
      for (int i = 0; i < 48; i++) begin
        dropped[i] = i == 2 || i == 3 || i == 4 || i == 44;
        if (seen_flags[i].dropped != dropped[i]) begin
          $fatal(1, "tb_lm_ingress: job %0d DROPPED %0b, expected %0b", i, seen_flags[i].dropped,
                 dropped[i]);
        end
      end
      if (exp_late != 4 || exp_pad_count[5] != 1 || exp_pad_count[7] != 0) begin
        $fatal(1, "tb_lm_ingress: %0d late starts of job, the directed jobs expect 4", exp_late);
      end
    end
    for (int i = 0; i < njobs; i++) begin
      if ((abort_seek[i] || cut_at[i] >= 0) && !abort_raised[i]) begin
        $fatal(1, "tb_lm_ingress: the abort of job %0d was never raised", i);
      end
    end
    if (reset_mode && !reset_done) begin
      $fatal(1, "tb_lm_ingress: no reset in mid-traffic");
    end
    if (rate_mode && (rate_window < 10_000 || rate_bubbles != 0)) begin
      $fatal(1, "tb_lm_ingress: %0d cycles without a tag to issue in %0d at full rate",
             rate_bubbles, rate_window);
    end
    begin
      int kinds[7];
      int pads;
      int cut;
      int flagged;
      int open_flags;
      int aborts[3];
      aborts = '{0, 0, 0};
      pads = 0;
      cut = 0;
      flagged = 0;
      open_flags = 0;
      for (int n = 0; n < 7; n++) kinds[n] = 0;
      for (int i = 0; i < njobs; i++) begin
        if (!skip[i]) kinds[int'(kind[i])]++;
        if (drop_pad_seen[i]) cut++;
        if (!skip[i] && kind[i] != K_DROP_RUN && exp_drop_flag[i] == 1) flagged++;
        if (!skip[i] && kind[i] != K_DROP_RUN && exp_drop_flag[i] < 0) open_flags++;
        if (!skip[i] && abort[i]) aborts[0]++;
        if (!skip[i] && abort_seek[i]) aborts[1]++;
        if (!skip[i] && cut_at[i] >= 0) aborts[2]++;
      end
      foreach (exp_pad_count[n]) pads += exp_pad_count[n];
      $display("tb_lm_ingress: %0d jobs, %0d beats in, %0d kept, %0d dropped, %0d clipped REs",
               njobs, ant_sent + lyr_sent, real_entries, drop_count, clip_count);
      $display("tb_lm_ingress: kinds %p, %0d zero beats expected, %0d timeouts mid-RE", kinds,
               pads, cut);
      $display("tb_lm_ingress: DROPPED expected on %0d jobs, left open on %0d", flagged,
               open_flags);
      $display("tb_lm_ingress: aborts %0d in the queue, %0d in the seek, %0d in the stream",
               aborts[0], aborts[1], aborts[2]);
      $display("tb_lm_ingress: %0d late starts of job, %0d beats discarded", exp_late,
               exp_discards);
      $display("tb_lm_ingress: %0d issues, %0d first passes, %0d swaps, at most %0d tags held",
               issues, two_pass_beats, swaps, tag_q_peak);
      $display("tb_lm_ingress: %0d cycles with the walk at an entry that still holds its old job",
               old_entry_waits);
      $display("tb_lm_ingress: %0d beats of the line-rate job, %0d stalled cycles", line_beats,
               line_stalls);
      if (rate_mode) begin
        $display("tb_lm_ingress: %0d cycles at one issue per cycle, %0d without a tag",
                 rate_window, rate_bubbles);
      end
    end
    begin
      string name;
      if (!$value$plusargs("name=%s", name)) begin
        name = "ingress";
      end
      $display("TEST PASSED %s", name);
    end
    $finish;
  end

endmodule
