// Random job test of lm_seq with behavioural models of the job table, weight path, weight store,
// array, ingress and egress. +rate runs one 64x16 uplink time block at full input, +issue the same
// block with a check of the issue loop at one beat per cycle, +cross two narrow-block time blocks
// at full input, +credit_hold holds egress credits off, +wide gives every job M = 64 and mostly the
// downlink, +abort_head aborts jobs while their first RE waits at the head.
module tb_lm_seq;
  import lm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int RESET_CYCLES = 5;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MAX_JOBS = 256;
  // Weight store timing as in lm_wstore, in cycles from the accept of a load to its zero flag and
  // to o_load_done, for a load of the slot that the store read ahead (hit) and for any other
  localparam int MISS_ZERO_AT = 2;
  localparam int MISS_DONE_AT = 34;
  localparam int HIT_ZERO_AT = 1;
  localparam int HIT_DONE_AT = 31;
  // Rate run: 64x16 uplink, nb = 16, one time block of five symbols at 3300 subcarriers
  localparam int RATE_M = 64;
  localparam int RATE_NSC = 3300;
  localparam int RATE_NSYM = 5;
  // Cross run: 64x16 uplink, nb = 4, two time blocks of two symbols at 48 subcarriers
  localparam int CROSS_NB = 4;
  localparam int CROSS_NSC = 48;
  localparam int CROSS_NSYM = 4;
  localparam int CROSS_NT = 2;
  // A load holds the bank for 33 reads from the swap of the block before, and its first word waits
  // for that swap to pass the array, SWAP_DONE_AT cycles after the issue: ISSUE_LAT to the array
  // input, then the array's swap-done delay. A block of fewer beats than the two together is
  // followed by a stall of the difference.
  localparam int SWAP_DONE_AT = ISSUE_LAT + ARRAY_SWAP_DONE_LAT;
  localparam int LOAD_PERIOD = WORDS_PER_BLOCK + 1 + SWAP_DONE_AT;
  localparam int PATH_DELAY = 30;
  localparam int REUSE_DELAY = 20;
  localparam int STREAM_DONE_LAT = ISSUE_LAT + ARRAY_FILT_LAT + 4;
  // Credit run: the egress output stops for HOLD_CYCLES in every HOLD_PERIOD
  localparam int HOLD_PERIOD = 3000;
  localparam int HOLD_CYCLES = 600;
  localparam int SLOW_PHASE = 500;
  // A head that waited for credits alone issues within RESUME_LAT cycles of the pulse that covered
  // it. The interface does not fix this delay, so we allow the count, a registered credit test and
  // the issue flop.
  localparam int RESUME_LAT = 3;
  // A tag that enters lm_seq in cycle p can issue from p + 3
  localparam int TAG_ISSUE_LAT = 3;
  // Head aborts land 0 to HEAD_ABORT_SPAN - 1 cycles after the first RE was sent
  localparam int HEAD_ABORT_SPAN = 10;
  localparam int HEAD_HOLD_MAX = 3000;

  typedef enum int {
    K_NORMAL,
    K_SHORT,
    K_MISSING,
    K_ABORT
  } kind_e;

  typedef struct {
    logic    half;
    logic    first;
    logic    last;
    re_tag_t tag;
    int      sent_at;
  } head_t;

  // Weight set, named by job number rather than tag so that a stale set of a reused tag shows
  typedef struct {
    bit valid;
    int job;
    int t;
    int f;
    bit zero;
  } set_t;

  // DUT
  logic clk;
  logic rst_n;
  logic [JOB_W-1:0] fetch_job;
  job_entry_t fetch;
  logic [JOB_W-1:0] head_view_job;
  job_view_t head_view;
  logic [JOB_W-1:0] next_view_job;
  job_view_t next_view;
  logic retire_valid;
  logic [JOB_W-1:0] retire_job;
  logic [JOBS-1:0] job_cancel;
  logic hreq_valid;
  logic hreq_ready;
  logic [AXI_ADDR_W-1:0] hreq_addr;
  logic [7:0] hreq_beats;
  logic [HSLOT_W-1:0] hreq_slot;
  logic [JOB_W-1:0] hreq_job;
  logic blk_valid;
  logic blk_ready;
  blk_info_t blk_info;
  logic slot_free_valid;
  logic [HSLOT_W-1:0] slot_free;
  logic blk_done_valid;
  blk_info_t blk_done_info;
  logic bld_req;
  logic [BLD_LEN_W-1:0] bld_len;
  logic bld_grant;
  logic tag_valid;
  beat_tag_t sent_tag;
  logic [FIFO_LEVEL_W-1:0] fifo_level;
  logic issue_valid;
  filt_issue_t issue;
  logic egress_credit;
  bank_state_e bank_state[BANKS];
  logic [JOB_W-1:0] bank_job[BANKS];
  logic [TB_W-1:0] bank_t[BANKS];
  logic rd_open_valid;
  logic rd_open_bank;
  logic load_valid;
  logic load_ready;
  logic load_bank;
  logic [FB_W-1:0] load_f;
  dir_e load_dir;
  logic [SWAP_SEQ_W-1:0] load_swaps;
  logic load_zero_valid;
  logic load_zero;
  logic load_done;
  logic rd_close_valid;
  logic rd_close_bank;
  logic free_job_valid;
  logic [JOB_W-1:0] free_job;
  logic stream_short_valid;
  logic [JOB_W-1:0] stream_short_job;

  lm_seq u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .o_fetch_job         (fetch_job),
      .i_fetch             (fetch),
      .o_head_view_job     (head_view_job),
      .i_head_view         (head_view),
      .o_next_view_job     (next_view_job),
      .i_next_view         (next_view),
      .i_retire_valid      (retire_valid),
      .i_retire_job        (retire_job),
      .i_job_cancel        (job_cancel),
      .o_hreq_valid        (hreq_valid),
      .i_hreq_ready        (hreq_ready),
      .o_hreq_addr         (hreq_addr),
      .o_hreq_beats        (hreq_beats),
      .o_hreq_slot         (hreq_slot),
      .o_hreq_job          (hreq_job),
      .o_blk_valid         (blk_valid),
      .i_blk_ready         (blk_ready),
      .o_blk_info          (blk_info),
      .i_slot_free_valid   (slot_free_valid),
      .i_slot_free         (slot_free),
      .i_blk_done_valid    (blk_done_valid),
      .i_blk_done_info     (blk_done_info),
      .i_bld_req           (bld_req),
      .i_bld_len           (bld_len),
      .o_bld_grant         (bld_grant),
      .i_tag_valid         (tag_valid),
      .i_tag               (sent_tag),
      .i_fifo_level        (fifo_level),
      .o_issue_valid       (issue_valid),
      .o_issue             (issue),
      .i_egress_credit     (egress_credit),
      .i_bank_state        (bank_state),
      .i_bank_job          (bank_job),
      .i_bank_t            (bank_t),
      .o_rd_open_valid     (rd_open_valid),
      .o_rd_open_bank      (rd_open_bank),
      .o_load_valid        (load_valid),
      .i_load_ready        (load_ready),
      .o_load_bank         (load_bank),
      .o_load_f            (load_f),
      .o_load_dir          (load_dir),
      .o_load_swaps        (load_swaps),
      .i_load_zero_valid   (load_zero_valid),
      .i_load_zero         (load_zero),
      .i_load_done         (load_done),
      .o_rd_close_valid    (rd_close_valid),
      .o_rd_close_bank     (rd_close_bank),
      .o_free_job_valid    (free_job_valid),
      .o_free_job          (free_job),
      .o_stream_short_valid(stream_short_valid),
      .o_stream_short_job  (stream_short_job)
  );

  initial clk = 1'b0;
  always #CLK_HALF clk = ~clk;

  // Random source
  logic [31:0] state = 32'h6b8b_4567;

  function automatic int draw(input int range);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return int'(state % 32'(range));
  endfunction

  // Jobs, by job number; the tag is the number mod JOBS
  bit rate_run;
  bit cross_run;
  bit cross_go;
  bit wide_run;
  bit abort_head_run;
  int njobs;
  kind_e kind[MAX_JOBS];
  job_cfg_t cfg[MAX_JOBS];
  job_addr_t addr[MAX_JOBS];
  job_load_t load_terms[MAX_JOBS];
  int poison_salt[MAX_JOBS];
  int abort_after[MAX_JOBS];
  int abort_head[MAX_JOBS];
  int slot_job[JOBS];

  function automatic bit poisoned(input int j, input int t, input int f);
    return ((poison_salt[j] + 37 * t + 11 * f) % 10) == 0;
  endfunction

  function automatic job_cfg_t make_cfg(input int j);
    job_cfg_t c;
    int m;
    c = '0;
    if (cross_run) begin
      c.dir = DIR_UL;
      c.m = M_W'(RATE_M);
      c.k = K_W'(K_MAX);
      c.nb = NB_W'(CROSS_NB);
      c.nsc = NSC_W'(CROSS_NSC);
      c.nsym = NSYM_W'(CROSS_NSYM);
      c.nt = NT_W'(CROSS_NT);
      c.nfb = FB_W'((CROSS_NSC + CROSS_NB - 1) / CROSS_NB);
      c.ntb = TB_W'((CROSS_NSYM + CROSS_NT - 1) / CROSS_NT);
      c.jobnum = JOBNUM_W'(j % 256);
      return c;
    end
    if (rate_run) begin
      c.dir = DIR_UL;
      c.m = M_W'(RATE_M);
      c.k = K_W'(K_MAX);
      c.nb = NB_W'(NB_MAX);
      c.nsc = NSC_W'(RATE_NSC);
      c.nsym = NSYM_W'(RATE_NSYM);
      c.nt = NT_W'(RATE_NSYM);
      c.nfb = FB_W'((RATE_NSC + NB_MAX - 1) / NB_MAX);
      c.ntb = TB_W'(1);
      c.jobnum = JOBNUM_W'(j % 256);
      return c;
    end
    m = wide_run ? M_MAX : 8 * (1 + draw(8));
    if (wide_run) begin
      c.dir = draw(4) == 0 ? DIR_UL : DIR_DL;
    end else begin
      c.dir = dir_e'(draw(2));
    end
    c.m = M_W'(m);
    c.k = K_W'(1 + draw(m < K_MAX ? m : K_MAX));
    c.nb = NB_W'(draw(5) == 0 ? 16 : 1 + draw(6));
    c.nsc = NSC_W'(1 + draw(wide_run ? 90 : 30));
    c.nsym = NSYM_W'(1 + draw(6));
    c.nt = NT_W'(1 + draw(3));
    // Short and missing streams leave later time blocks unread
    if (kind[j] == K_SHORT || kind[j] == K_MISSING) begin
      c.nsym = NSYM_W'(4 + draw(3));
      c.nt   = NT_W'(1 + draw(2));
    end
    c.nfb = FB_W'((int'(c.nsc) + int'(c.nb) - 1) / int'(c.nb));
    c.ntb = TB_W'((int'(c.nsym) + int'(c.nt) - 1) / int'(c.nt));
    c.jobnum = JOBNUM_W'(j % 256);
    return c;
  endfunction

  task automatic generate_jobs();
    for (int j = 0; j < njobs; j++) begin
      int r;
      r = draw(100);
      kind[j] = r < 62 ? K_NORMAL : r < 76 ? K_SHORT : r < 86 ? K_MISSING : K_ABORT;
      if (abort_head_run && r < 62 && r % 2 == 0) kind[j] = K_ABORT;
      // Every kind before and after the tags wrap
      case (j % JOBS)
        3: kind[j] = K_SHORT;
        5: kind[j] = K_MISSING;
        7: kind[j] = K_ABORT;
        default: ;
      endcase
      if (rate_run) kind[j] = K_NORMAL;
      cfg[j] = make_cfg(j);
      addr[j].h_base = AXI_ADDR_W'(64'h10_0000_0000 + 64'(j) * 64'h100_0000);
      addr[j].h_stride = 24'(32 * (1 + draw(300)));
      addr[j].rec_base = AXI_ADDR_W'(64'h20_0000_0000 + 64'(j) * 64'h1_0000);
      load_terms[j].noise_var = 32'(draw(1 << 30));
      load_terms[j].reg_term = 32'(draw(1 << 30));
      poison_salt[j] = draw(1000);
      abort_after[j] = kind[j] != K_ABORT ? -1 : draw(3) == 0 ? 0 : 1 + draw(int'(cfg[j].nsc) * 2);
      // The cancel lands a few cycles after the first RE reached the head, around its bank's open.
      // One or two time blocks let the whole weight path end first, so the cancel frees at once.
      abort_head[j] = -1;
      if (abort_head_run && kind[j] == K_ABORT) begin
        abort_after[j] = -1;
        abort_head[j] = draw(HEAD_ABORT_SPAN);
        cfg[j].nsym = NSYM_W'(int'(cfg[j].nt) * (1 + draw(2)));
        cfg[j].ntb = TB_W'((int'(cfg[j].nsym) + int'(cfg[j].nt) - 1) / int'(cfg[j].nt));
      end
    end
  endtask

  // Ingress FIFO, whose first tags_sent beats have their tags in the sequencer
  // Entries of a job appear once its entry is ready. A short stream is cut after a whole RE, since
  // ingress completes a cut RE with a zero beat.
  head_t head_q[$];
  int head_percent;
  int res_total[MAX_JOBS];

  task automatic make_stream(input int j);
    job_cfg_t c;
    int beats;
    int nre[NSYM_MAX];
    int total;
    int keep;
    int emitted;
    bit first_re;
    bit cut;
    c = cfg[j];
    beats = c.dir == DIR_UL && c.m > M_W'(LANES) ? 2 : 1;
    total = 0;
    for (int sym = 0; sym < int'(c.nsym); sym++) begin
      nre[sym] = int'(c.nsc);
      case (draw(
          6
      ))
        0: nre[sym] = 1 + draw(int'(c.nsc));
        1: nre[sym] = int'(c.nsc) + 1 + draw(2);
        default: ;
      endcase
      if (rate_run) nre[sym] = int'(c.nsc);
      total += nre[sym];
    end
    // A short stream stops within its first two time blocks, before its last RE
    keep = -1;
    if (kind[j] == K_MISSING) begin
      keep = 0;
    end else if (kind[j] == K_SHORT) begin
      keep = 1 + draw(nre[0] + nre[1] + nre[2]);
      if (keep >= total) keep = total - 1;
    end
    first_re = 1'b1;
    emitted = 0;
    cut = keep == 0;
    for (int sym = 0; sym < int'(c.nsym) && !cut; sym++) begin
      for (int sc = 0; sc < nre[sym] && !cut; sc++) begin
        for (int h = 0; h < beats; h++) begin
          head_t e;
          e.half = h == 1;
          e.first = h == 0;
          e.last = h == beats - 1;
          e.tag = '0;
          e.tag.job = JOB_W'(j % JOBS);
          e.tag.t = TB_W'(sym / int'(c.nt));
          e.tag.f = FB_W'((sc < int'(c.nsc) ? sc : int'(c.nsc) - 1) / int'(c.nb));
          e.tag.job_first = first_re;
          e.tag.excess = sc >= int'(c.nsc);
          e.tag.sym_last = e.last && sc == nre[sym] - 1;
          e.tag.tb_last = e.tag.sym_last
              && (sym % int'(c.nt) == int'(c.nt) - 1 || sym == int'(c.nsym) - 1);
          e.sent_at = -1;
          head_q.push_back(e);
        end
        first_re = 1'b0;
        emitted++;
        cut = keep >= 0 && emitted == keep;
      end
    end
    res_total[j] = emitted;
    begin
      head_t e;
      e.half = 1'b0;
      e.first = 1'b1;
      e.last = 1'b1;
      e.tag = '0;
      e.tag.job = JOB_W'(j % JOBS);
      e.tag.marker = 1'b1;
      e.tag.short_end = kind[j] == K_SHORT || kind[j] == K_MISSING;
      e.sent_at = -1;
      head_q.push_back(e);
    end
  endtask

  // Job queue model
  // Entries are retired in ring order once a job's stream and weight path are done and, for a
  // cancelled job, its banks were freed. The entry then shows JOB_EMPTY, JOB_FETCH and the next
  // job on that tag.
  job_state_e tb_state[JOBS];
  job_cfg_t   tab_cfg [JOBS];
  job_addr_t  tab_addr[JOBS];
  job_load_t  tab_load[JOBS];

  function automatic job_view_t view_of(input logic [JOB_W-1:0] tag);
    job_view_t v;
    v.job   = tag;
    v.state = tb_state[tag];
    v.cfg   = tab_cfg[tag];
    return v;
  endfunction

  function automatic job_entry_t entry_of(input logic [JOB_W-1:0] tag);
    job_entry_t e;
    e.view = view_of(tag);
    e.load = tab_load[tag];
    e.addr = tab_addr[tag];
    return e;
  endfunction
  logic [JOBS-1:0] tb_cancel;
  int next_fill;
  int oldest;
  int reuse_timer[JOBS];
  bit marker_issued[MAX_JOBS];
  bit marker_sent[MAX_JOBS];
  int marker_cycle[MAX_JOBS];
  int res_issued[MAX_JOBS];
  int last_re_cycle[MAX_JOBS];
  bit short_seen[MAX_JOBS];
  bit path_done[MAX_JOBS];
  bit freed[MAX_JOBS];

  task automatic fill_entry(input int j);
    int tag;
    tag = j % JOBS;
    slot_job[tag] = j;
    tab_cfg[tag] = cfg[j];
    tab_addr[tag] = addr[j];
    tab_load[tag] = load_terms[j];
    tb_state[tag] = JOB_READY;
    tb_cancel[tag] = abort_after[j] == 0;
    make_stream(j);
  endtask

  // Weight path: tokens in order, each built after a delay once a bank takes it
  blk_info_t token_q[$];
  int token_job_q[$];
  int token_age;
  int grants_left;
  int busy_cycles;
  bit building;
  bit [HSLOTS-1:0] slot_used;
  int blocks_built;
  int flush_tokens;
  int flush_reads;
  int next_t[MAX_JOBS];
  int next_f[MAX_JOBS];
  bit tokens_done[MAX_JOBS];

  // Weight store, banks named by job number
  bank_state_e bank_st[BANKS];
  int bank_jb[BANKS];
  int bank_tb[BANKS];
  int load_timer;
  int zero_timer;
  int load_b;
  int load_ff;
  int ahead_bank;
  int ahead_f;
  int ahead_hits;
  int boundary_cycle;
  int boundary_gaps;
  int boundary_count;
  int open_order[BANKS];
  int opens;
  int early_opens;
  bit loads_ended[BANKS];

  // Array sets and checks
  set_t active;
  set_t shadow;
  set_t loading;
  int issued_beats;
  int swaps;
  int loads;
  int builds;
  int zero_blocks;
  int zero_res;
  int short_res;
  int short_events;
  int aborts;
  int head_since;
  int hold_since;
  int head_aborts;
  int head_aborts_full;
  bit pass_pending;
  logic [AXI_ADDR_W-1:0] expected_addr[HSLOTS];
  logic [AXI_ADDR_W-1:0] read_addr[HSLOTS];
  bit have_expected[HSLOTS];
  bit have_read[HSLOTS];
  bit expected_flush[HSLOTS];
  bit re_open;

  int cycle;
  logic [JOBS-1:0] cancel_b1;
  logic [JOBS-1:0] cancel_b2;

  // Ingress tag credits and egress result credits
  int tags_sent;
  int tag_credits;
  int egress_used;
  int egress_q[$];
  int egress_max;
  bit credit_hold;
  int pace;
  int hold_left;
  int holds;
  int full_hold_cycles;

  // Operands at the array input, by cycle
  bit array_filt[int];
  bit array_step[int];
  int last_filt_at;
  int last_step_at;
  int grant_gap_min;
  int resume_gap_min;

  // Swaps returned to the weight store, and a load waiting for its swap
  int swap_done_at[$];
  int swaps_done;
  bit load_seen;
  bit load_held;
  logic [SWAP_SEQ_W-1:0] held_swaps;
  int held_zero_at;
  int held_done_at;

  // Issue loop
  bit issue_run;
  int steady_beats;
  int steady_cycles;

  // Two-pass downlink REs and credit stalls
  int dl_pairs;
  int wide_ul_res;
  int pairs_at_two;
  int pair_held_cycles;
  int first_pass_cycle;
  int pass_gap_max;
  bit starved;
  int enough_at;
  bit resume_dirty;
  int block_until;
  int stalls;
  int resumes;
  int resume_max;

  // Rate run
  int first_beat_cycle;
  int last_beat_cycle;
  int block_beats;
  int rate_blocks;
  int rate_boundaries;
  int cross_boundaries;
  int rate_block_t;
  int rate_stalls;
  int full_boundaries;
  int full_stalls;
  int full_stall_max;

  // Credits that the head beat needs: two for the first pass of a two-pass downlink RE, one for any
  // other beat that makes an egress entry
  function automatic int head_need();
    int j;
    if (tags_sent == 0) return 0;
    j = slot_job[head_q[0].tag.job];
    if (cfg[j].dir == DIR_DL && cfg[j].m > M_W'(LANES) && !head_q[0].tag.marker) begin
      return pass_pending ? 1 : 2;
    end
    return head_q[0].last || cfg[j].dir == DIR_DL ? 1 : 0;
  endfunction

  function automatic bit bank_holds(input int j);
    for (int b = 0; b < BANKS; b++) begin
      if (bank_st[b] != BANK_FREE && bank_jb[b] == j) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit bank_full_for(input int j);
    for (int b = 0; b < BANKS; b++) begin
      if (bank_st[b] == BANK_FULL && bank_jb[b] == j && bank_tb[b] == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    int seed;
    string name;
    if ($value$plusargs("seed=%d", seed)) begin
      state = state ^ (32'(seed) * 32'h9e37_79b9);
    end
    if (!$value$plusargs("name=%s", name)) begin
      name = "seq";
    end
    if (!$value$plusargs("jobs=%d", njobs)) begin
      njobs = 44;
    end
    issue_run = $test$plusargs("issue");
    cross_run = $test$plusargs("cross");
    cross_go = 1'b0;
    rate_run = $test$plusargs("rate") || issue_run || cross_run;
    credit_hold = $test$plusargs("credit_hold");
    wide_run = $test$plusargs("wide");
    abort_head_run = $test$plusargs("abort_head");
    if (rate_run) begin
      njobs = 1;
    end else if (njobs <= JOBS || njobs > MAX_JOBS) begin
      $fatal(1, "tb_lm_seq: %0d jobs do not reuse tags", njobs);
    end
    generate_jobs();

    for (int t = 0; t < JOBS; t++) begin
      tb_state[t] = JOB_EMPTY;
      tb_cancel[t] = 1'b0;
      tab_cfg[t] = '0;
      tab_addr[t] = '0;
      tab_load[t] = '0;
      slot_job[t] = -1;
      reuse_timer[t] = -1;
    end
    for (int j = 0; j < njobs; j++) begin
      marker_issued[j] = 1'b0;
      marker_sent[j] = 1'b0;
      marker_cycle[j] = -1;
      res_issued[j] = 0;
      last_re_cycle[j] = -1;
      short_seen[j] = 1'b0;
      path_done[j] = 1'b0;
      freed[j] = 1'b0;
      next_t[j] = 0;
      next_f[j] = 0;
      tokens_done[j] = 1'b0;
    end
    next_fill = 0;
    oldest = 0;
    for (int j = 0; j < JOBS && j < njobs; j++) begin
      fill_entry(j);
      next_fill++;
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_st[b] = BANK_FREE;
      bank_jb[b] = -1;
      bank_tb[b] = 0;
      open_order[b] = 0;
      loads_ended[b] = 1'b0;
    end
    opens = 0;
    early_opens = 0;
    boundary_cycle = -1;
    boundary_gaps = 0;
    boundary_count = 0;
    active = '{valid: 1'b0, default: 0};
    shadow = '{valid: 1'b0, default: 0};
    loading = '{valid: 1'b0, default: 0};
    token_age = 0;
    grants_left = 0;
    busy_cycles = 0;
    building = 1'b0;
    slot_used = '0;
    blocks_built = 0;
    flush_tokens = 0;
    flush_reads = 0;
    load_timer = -1;
    zero_timer = -1;
    ahead_bank = -1;
    ahead_f = 0;
    ahead_hits = 0;
    cancel_b1 = '0;
    cancel_b2 = '0;
    tags_sent = 0;
    tag_credits = TAGQ_DEPTH;
    egress_used = 0;
    egress_max = 0;
    hold_left = 0;
    holds = 0;
    full_hold_cycles = 0;
    last_filt_at = -1;
    last_step_at = -1;
    grant_gap_min = 1_000_000;
    resume_gap_min = 1_000_000;
    swaps_done = 0;
    load_seen = 1'b0;
    load_held = 1'b0;
    steady_beats = 0;
    steady_cycles = 0;
    dl_pairs = 0;
    wide_ul_res = 0;
    pairs_at_two = 0;
    pair_held_cycles = 0;
    first_pass_cycle = -1;
    pass_gap_max = 0;
    starved = 1'b0;
    enough_at = -1;
    resume_dirty = 1'b0;
    block_until = -1;
    stalls = 0;
    resumes = 0;
    resume_max = 0;
    first_beat_cycle = -1;
    last_beat_cycle = -1;
    block_beats = 0;
    rate_blocks = 0;
    rate_boundaries = 0;
    cross_boundaries = 0;
    rate_block_t = 0;
    rate_stalls = 0;
    full_boundaries = 0;
    full_stalls = 0;
    full_stall_max = 0;
    issued_beats = 0;
    swaps = 0;
    loads = 0;
    builds = 0;
    zero_blocks = 0;
    zero_res = 0;
    short_res = 0;
    short_events = 0;
    aborts = 0;
    head_since = 0;
    hold_since = -1;
    head_aborts = 0;
    head_aborts_full = 0;
    pass_pending = 1'b0;
    re_open = 1'b0;
    for (int n = 0; n < HSLOTS; n++) begin
      have_expected[n] = 1'b0;
      have_read[n] = 1'b0;
      expected_flush[n] = 1'b0;
    end

    rst_n = 1'b0;
    job_cancel <= tb_cancel;
    fetch = '0;
    head_view = '0;
    next_view = '0;
    retire_valid = 1'b0;
    retire_job = '0;
    hreq_ready = 1'b0;
    blk_ready = 1'b0;
    slot_free_valid = 1'b0;
    blk_done_valid = 1'b0;
    bld_req = 1'b0;
    bld_len = '0;
    tag_valid = 1'b0;
    sent_tag = '0;
    egress_credit = 1'b0;
    load_ready = 1'b0;
    load_zero_valid = 1'b0;
    load_done = 1'b0;
    fifo_level = '0;
    for (int b = 0; b < BANKS; b++) begin
      bank_state[b] = BANK_FREE;
      bank_job[b] = '0;
      bank_t[b] = '0;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      head_percent = rate_run || (cycle / 2000) % 2 == 0 ? 100 : 40;
      // The cross run holds its stream until both banks are full, so no build takes the array
      if (cross_run && !cross_go) begin
        cross_go = 1'b1;
        for (int b = 0; b < BANKS; b++) cross_go &= bank_st[b] == BANK_FULL;
        if (!cross_go) head_percent = 0;
      end
      @(posedge clk);

      // Job table read ports, answered from the table as it stood in the cycle of the request
      fetch <= entry_of(fetch_job);
      head_view <= view_of(head_view_job);
      next_view <= view_of(next_view_job);
      retire_valid <= 1'b0;

      // Issues: the beat at the FIFO head goes to the array ISSUE_LAT cycles later with the tag
      // that ingress makes of it
      if (issue_valid) begin
        bit free_re;
        int j;
        re_tag_t ft;
        if (head_q.size() == 0 || tags_sent == 0) begin
          $fatal(1, "tb_lm_seq: issue without a tag sent ahead");
        end
        ft = head_q[0].tag;
        ft.zero = issue.zero;
        ft.zero_block = issue.zero_block;
        j = slot_job[ft.job];
        if (issue.dir != cfg[j].dir) $fatal(1, "tb_lm_seq: issue direction of job %0d", j);

        // A head that waited for credits alone issues at most RESUME_LAT cycles after the pulse
        // that covered it. Waits that met a build window, a swap, a job's first beat or a young
        // tag are not timed. An issue without the credits fails below.
        if (starved) begin
          if (enough_at >= 0 && !resume_dirty && !issue.swap && !ft.job_first
              && head_q[0].sent_at + TAG_ISSUE_LAT <= enough_at) begin
            if (cycle - enough_at > resume_max) resume_max = cycle - enough_at;
            if (cycle - enough_at > RESUME_LAT) begin
              $fatal(1, "tb_lm_seq: head issued %0d cycles after the credit it waited for in %0d",
                     cycle - enough_at, enough_at);
            end
            resumes++;
          end
          starved   = 1'b0;
          enough_at = -1;
        end
        if (issue.swap) begin
          if (load_timer >= 0 || load_held) begin
            $fatal(1, "tb_lm_seq: swap while a load is in flight");
          end
          begin
            set_t old;
            old = active;
            active = shadow;
            shadow = old;
          end
          swaps++;
          swap_done_at.push_back(cycle + SWAP_DONE_AT);
        end

        // Zeros exactly for REs of a job that was cancelled two cycles before the issue left
        if (ft.zero != (!ft.marker && cancel_b2[ft.job])) begin
          $fatal(1, "tb_lm_seq: job %0d RE zero %0b with cancel %0b", j, ft.zero,
                 cancel_b2[ft.job]);
        end
        free_re = ft.marker || ft.excess || ft.zero;
        if (!free_re) begin
          if (!active.valid || active.job != j || active.t != int'(ft.t)
              || active.f != int'(ft.f)) begin
            $fatal(1,
                   "tb_lm_seq: RE of block (%0d, %0d, %0d) filtered with (%0d, %0d, %0d) valid %0b",
                   j, ft.t, ft.f, active.job, active.t, active.f, active.valid);
          end
          if (ft.zero_block != active.zero) begin
            $fatal(1, "tb_lm_seq: zero block flag %0b, expected %0b", ft.zero_block, active.zero);
          end
          zero_blocks += int'(ft.zero_block);
          if (kind[j] == K_SHORT && issue.last) short_res++;
        end
        if (ft.zero && issue.last) zero_res++;

        // Cycles from the last RE of a time block to the first RE with weights of the next one
        if (!free_re && issue.first && boundary_cycle >= 0) begin
          boundary_gaps += cycle - boundary_cycle;
          boundary_count++;
          boundary_cycle = -1;
        end
        if (!free_re && issue.last && ft.tb_last) boundary_cycle = cycle;
        if (ft.marker) boundary_cycle = -1;

        // Stall at every block boundary after the first block, which must not exceed what the
        // load of the next block leaves
        if (rate_run && !free_re) begin
          if (first_beat_cycle < 0) first_beat_cycle = cycle;
          if (issue.swap) begin
            if (rate_blocks > 0) begin
              int stall;
              int allowed;
              stall   = cycle - last_beat_cycle - 1;
              allowed = LOAD_PERIOD > block_beats ? LOAD_PERIOD - block_beats : 0;
              if (stall > allowed) begin
                $fatal(1,
                       "tb_lm_seq: block (%0d, %0d) waited %0d cycles after a block of %0d beats",
                       ft.t, ft.f, stall, block_beats);
              end
              rate_boundaries++;
              cross_boundaries += int'(int'(ft.t) != rate_block_t);
              rate_stalls += stall;
              if (block_beats == 2 * NB_MAX) begin
                full_boundaries++;
                full_stalls += stall;
                if (stall > full_stall_max) full_stall_max = stall;
              end
            end
            rate_blocks++;
            rate_block_t = int'(ft.t);
            block_beats  = 0;
          end else if (issue_run) begin
            // Inside a block nothing but the issue loop paces the beats
            if (cycle != last_beat_cycle + 1) begin
              $fatal(1, "tb_lm_seq: issue loop left %0d cycles before beat %0d of block (%0d, %0d)",
                     cycle - last_beat_cycle - 1, block_beats, ft.t, ft.f);
            end
            steady_beats++;
            steady_cycles += cycle - last_beat_cycle;
          end
          block_beats++;
          last_beat_cycle = cycle;
        end
        if (!ft.marker && issue.last) begin
          res_issued[j]++;
          last_re_cycle[j] = cycle;
          wide_ul_res += int'(issue.dir == DIR_UL && issue.half);
        end
        if (ft.marker) begin
          if (res_issued[j] != res_total[j]) begin
            $fatal(1, "tb_lm_seq: marker of job %0d after %0d of its %0d REs", j, res_issued[j],
                   res_total[j]);
          end
          marker_issued[j] = 1'b1;
          marker_cycle[j]  = cycle;
        end

        // Two-pass downlink RE: half 0 without pop and only with two credits in hand, then half 1
        // with pop and last
        if (issue.dir == DIR_DL && cfg[j].m > M_W'(LANES) && !ft.marker) begin
          if (issue.half != pass_pending || issue.first == pass_pending
              || issue.last != pass_pending || issue.pop != pass_pending) begin
            $fatal(1, "tb_lm_seq: downlink pass order");
          end
          if (pass_pending) begin
            if (issue.swap) $fatal(1, "tb_lm_seq: swap on the second downlink pass");
            if (cycle - first_pass_cycle > pass_gap_max) pass_gap_max = cycle - first_pass_cycle;
            dl_pairs++;
          end else begin
            if (EGRESS_CREDITS - egress_used < 2) begin
              $fatal(1, "tb_lm_seq: first downlink pass in cycle %0d with %0d credits in hand",
                     cycle, EGRESS_CREDITS - egress_used);
            end
            pairs_at_two += int'(EGRESS_CREDITS - egress_used == 2);
            first_pass_cycle = cycle;
          end
          pass_pending = !pass_pending;
        end else if (issue.half != head_q[0].half || issue.first != head_q[0].first
            || issue.last != head_q[0].last || !issue.pop) begin
          $fatal(1, "tb_lm_seq: beat controls differ from the head");
        end
        issued_beats++;
        re_open = !issue.last;

        // Every downlink pass and every other beat with last makes one egress entry, and pops
        // return tag credits
        if (issue.last || issue.dir == DIR_DL) begin
          egress_used++;
          egress_q.push_back(ft.marker ? j : -1);
          if (egress_used > EGRESS_CREDITS) begin
            $fatal(1, "tb_lm_seq: %0d results in an egress FIFO of %0d", egress_used,
                   EGRESS_CREDITS);
          end
          if (egress_used > egress_max) egress_max = egress_used;
        end
        if (issue.pop) begin
          void'(head_q.pop_front());
          tags_sent--;
          tag_credits++;
          head_since = cycle;
        end

        // Filter beat at the array input
        if (array_step.exists(cycle + ISSUE_LAT)) begin
          $fatal(1, "tb_lm_seq: filter beat on a build step at the array in cycle %0d",
                 cycle + ISSUE_LAT);
        end
        array_filt[cycle+ISSUE_LAT] = 1'b1;
      end
      if (bld_grant && re_open) begin
        $fatal(1, "tb_lm_seq: build granted inside an RE");
      end

      // Build steps at the array input, BLD_GRANT_LAT cycles after the grant for bld_len cycles
      if (bld_grant) begin
        int first_step;
        if (!bld_req) $fatal(1, "tb_lm_seq: grant without a request");
        // Issues seen from the cycle before the grant to bld_len - 2 after it would land on steps
        block_until = cycle + int'(bld_len) - 2;
        first_step  = cycle + BLD_GRANT_LAT;
        for (int n = 0; n < int'(bld_len); n++) begin
          if (array_filt.exists(first_step + n) || array_step.exists(first_step + n)) begin
            $fatal(1, "tb_lm_seq: build step %0d meets another operand at the array in cycle %0d",
                   n, first_step + n);
          end
          array_step[first_step+n] = 1'b1;
        end
      end

      // Closest approach of the two operand streams at the array input
      if (array_step.exists(cycle)) begin
        if (!array_step.exists(
                cycle - 1
            ) && last_filt_at >= 0 && cycle - last_filt_at < grant_gap_min) begin
          grant_gap_min = cycle - last_filt_at;
        end
        last_step_at = cycle;
      end
      if (array_filt.exists(cycle)) begin
        if (last_step_at > last_filt_at && cycle - last_step_at < resume_gap_min) begin
          resume_gap_min = cycle - last_step_at;
        end
        last_filt_at = cycle;
      end
      if (array_filt.exists(cycle - 1)) array_filt.delete(cycle - 1);
      if (array_step.exists(cycle - 1)) array_step.delete(cycle - 1);
      if (busy_cycles > 0) begin
        busy_cycles--;
      end

      // Short stream reports, each with its job's end marker
      if (stream_short_valid) begin
        int j;
        j = slot_job[stream_short_job];
        if (kind[j] != K_SHORT && kind[j] != K_MISSING) begin
          $fatal(1, "tb_lm_seq: short stream reported for job %0d of kind %0d", j, kind[j]);
        end
        if (short_seen[j]) $fatal(1, "tb_lm_seq: short stream of job %0d reported twice", j);
        if (!marker_issued[j] || marker_cycle[j] != cycle) begin
          $fatal(1, "tb_lm_seq: short stream of job %0d reported at %0d, marker at %0d", j, cycle,
                 marker_cycle[j]);
        end
        if (last_re_cycle[j] >= cycle) begin
          $fatal(1, "tb_lm_seq: short stream of job %0d reported before its last RE", j);
        end
        short_seen[j] = 1'b1;
        short_events++;
        tb_cancel[stream_short_job] = 1'b1;
      end

      // Weight store commands
      // As in the store, a free wins over an open of the same full bank, so the two must never
      // meet. Two banks may read only while the older one has no loads left.
      if (rd_open_valid && free_job_valid && bank_jb[rd_open_bank] == slot_job[free_job]) begin
        $fatal(1, "tb_lm_seq: bank %0d of job %0d opened and freed together", rd_open_bank,
               slot_job[free_job]);
      end
      if (free_job_valid) begin
        int j;
        j = slot_job[free_job];
        if (!job_cancel[free_job]) $fatal(1, "tb_lm_seq: banks of job %0d freed, not cancelled", j);
        if (!path_done[j]) $fatal(1, "tb_lm_seq: banks of job %0d freed before its path ended", j);
        for (int b = 0; b < BANKS; b++) begin
          if (bank_jb[b] == j && (bank_st[b] == BANK_FILLING || bank_st[b] == BANK_FULL)) begin
            bank_st[b] = BANK_FREE;
          end
        end
        freed[j] = 1'b1;
      end
      if (rd_open_valid) begin
        if (bank_st[rd_open_bank] != BANK_FULL) $fatal(1, "tb_lm_seq: open of a bank not full");
        bank_st[rd_open_bank] = BANK_READING;
        open_order[rd_open_bank] = opens++;
        loads_ended[rd_open_bank] = 1'b0;
        for (int b = 0; b < BANKS; b++) begin
          if (b != int'(rd_open_bank) && bank_st[b] == BANK_READING) early_opens++;
        end
      end
      if (rd_close_valid) begin
        if (bank_st[rd_close_bank] != BANK_READING)
          $fatal(1, "tb_lm_seq: close of a bank not reading");
        if ((load_timer >= 0 || load_held) && load_b == int'(rd_close_bank))
          $fatal(1, "tb_lm_seq: close of bank %0d with a load from it in flight", rd_close_bank);
        bank_st[rd_close_bank] = BANK_FREE;
        if (ahead_bank == int'(rd_close_bank)) ahead_bank = -1;
      end
      load_zero_valid <= 1'b0;
      load_done <= 1'b0;
      // Swaps pass the array input stage and return to the store SWAP_DONE_AT cycles after the
      // issue. A load carries the count of swaps issued up to its first cycle, and its first word
      // waits until the store has seen that many.
      while (swap_done_at.size() != 0 && swap_done_at[0] <= cycle) begin
        void'(swap_done_at.pop_front());
        swaps_done++;
      end
      if (load_valid && !load_seen) begin
        if (load_swaps != SWAP_SEQ_W'(swaps)) begin
          $fatal(1, "tb_lm_seq: load with swap count %0d after %0d swaps", load_swaps, swaps);
        end
      end
      load_seen = load_valid && !load_ready;
      if (load_held && SWAP_SEQ_W'(swaps_done) == held_swaps) begin
        load_held  = 1'b0;
        // The reads of a miss go on during the wait, so after the pulse a miss is as quick as a
        // hit unless its reads have not ended yet.
        zero_timer = held_zero_at - cycle;
        load_timer = held_done_at - cycle;
        if (zero_timer < HIT_ZERO_AT - 1) zero_timer = HIT_ZERO_AT - 1;
        if (load_timer < HIT_DONE_AT - 1) load_timer = HIT_DONE_AT - 1;
      end

      // Loads, with the read-ahead of the slot after the last one loaded, until its bank closes.
      // A flag set here is seen by the DUT in the next cycle.
      if (load_valid && load_ready) begin
        int j;
        bit hit;
        if (bank_st[load_bank] != BANK_READING)
          $fatal(1, "tb_lm_seq: load from a bank not reading");
        if (load_timer >= 0 || load_held) $fatal(1, "tb_lm_seq: second load in flight");
        j = bank_jb[load_bank];
        if (loads_ended[load_bank]) begin
          $fatal(1, "tb_lm_seq: load from bank %0d after a load from the next bank", load_bank);
        end
        for (int b = 0; b < BANKS; b++) begin
          if (b != int'(load_bank) && bank_st[b] == BANK_READING
              && open_order[b] < open_order[load_bank]) begin
            loads_ended[b] = 1'b1;
            if (load_f != '0) $fatal(1, "tb_lm_seq: first load from the next bank is not block 0");
          end
        end
        if (int'(load_f) >= int'(cfg[j].nfb)) begin
          $fatal(1, "tb_lm_seq: load of block %0d beyond the job's %0d", load_f, cfg[j].nfb);
        end
        if (load_dir != cfg[j].dir) $fatal(1, "tb_lm_seq: load direction");
        hit = ahead_bank == int'(load_bank) && ahead_f == int'(load_f);
        ahead_hits += int'(hit);
        zero_timer = (hit ? HIT_ZERO_AT : MISS_ZERO_AT) - 1;
        load_timer = (hit ? HIT_DONE_AT : MISS_DONE_AT) - 1;
        if (SWAP_SEQ_W'(swaps_done) != load_swaps) begin
          load_held = 1'b1;
          held_swaps = load_swaps;
          held_zero_at = cycle + zero_timer;
          held_done_at = cycle + load_timer;
          zero_timer = -1;
          load_timer = -1;
        end
        ahead_bank = int'(load_bank);
        ahead_f = int'(load_f) == int'(cfg[j].nfb) - 1 ? 0 : int'(load_f) + 1;
        load_b = int'(load_bank);
        load_ff = int'(load_f);
        loading.valid = 1'b1;
        loading.job = j;
        loading.t = bank_tb[load_bank];
        loading.f = load_ff;
        loading.zero = poisoned(j, loading.t, loading.f);
        loads++;
      end
      if (zero_timer == 0) begin
        load_zero_valid <= 1'b1;
        load_zero <= loading.zero;
      end
      if (zero_timer >= 0) zero_timer--;
      if (load_timer == 0) begin
        shadow = loading;
        load_done <= 1'b1;
      end
      if (load_timer >= 0) load_timer--;
      load_ready <= rate_run || draw(4) != 0;

      // H reads and tokens, paired by slot
      if (hreq_valid && hreq_ready) begin
        int j;
        j = slot_job[hreq_job];
        if (tb_state[hreq_job] != JOB_READY || path_done[j]) begin
          $fatal(1, "tb_lm_seq: H read for job %0d, which has no blocks left", j);
        end
        if (slot_used[hreq_slot]) $fatal(1, "tb_lm_seq: slot %0d used twice", hreq_slot);
        slot_used[hreq_slot] = 1'b1;
        read_addr[hreq_slot] = hreq_addr;
        have_read[hreq_slot] = 1'b1;
        if (int'(hreq_beats) != int'(cfg[j].k) * int'(cfg[j].m) / 8) begin
          $fatal(1, "tb_lm_seq: H read of %0d beats", hreq_beats);
        end
      end
      if (blk_valid && blk_ready) begin
        int j;
        bit last_f;
        bit last_t;
        j = slot_job[blk_info.job];
        if (tb_state[blk_info.job] != JOB_READY || tokens_done[j]) begin
          $fatal(1, "tb_lm_seq: token for job %0d, which has no blocks left", j);
        end
        if (int'(blk_info.t) != next_t[j] || int'(blk_info.f) != next_f[j]) begin
          $fatal(1, "tb_lm_seq: token (%0d, %0d) of job %0d, expected (%0d, %0d)", blk_info.t,
                 blk_info.f, j, next_t[j], next_f[j]);
        end
        last_f = next_f[j] == int'(cfg[j].nfb) - 1;
        last_t = next_t[j] == int'(cfg[j].ntb) - 1;
        if (blk_info.flush) begin
          if (!job_cancel[blk_info.job]) $fatal(1, "tb_lm_seq: flush token of job %0d", j);
          if (!blk_info.last_in_tb || !blk_info.last_in_job) begin
            $fatal(1, "tb_lm_seq: flush token of job %0d without its last flags", j);
          end
          flush_tokens++;
        end else if (blk_info.last_in_tb != last_f || blk_info.last_in_job != (last_f && last_t))
            begin
          $fatal(1, "tb_lm_seq: token (%0d, %0d) of job %0d with last flags %0b %0b", blk_info.t,
                 blk_info.f, j, blk_info.last_in_tb, blk_info.last_in_job);
        end
        if (blk_info.cfg.dir != cfg[j].dir || blk_info.cfg.alg != cfg[j].alg
            || blk_info.cfg.m != cfg[j].m || blk_info.cfg.k != cfg[j].k
            || blk_info.cfg.nfb != cfg[j].nfb || blk_info.cfg.jobnum != cfg[j].jobnum
            || blk_info.cfg.load != load_terms[j] || blk_info.cfg.rec_base != addr[j].rec_base)
            begin
          $fatal(1, "tb_lm_seq: token (%0d, %0d) of job %0d carries the fields of another job",
                 blk_info.t, blk_info.f, j);
        end
        tokens_done[j] = blk_info.last_in_job;
        if (last_f) begin
          next_f[j] = 0;
          next_t[j]++;
        end else begin
          next_f[j]++;
        end
        token_q.push_back(blk_info);
        token_job_q.push_back(j);
        if (blk_info.flush) begin
          expected_addr[blk_info.slot] = addr[j].h_base;
        end else begin
          longint offset;
          offset = (longint'(blk_info.t) * longint'(cfg[j].nfb) + longint'(blk_info.f))
              * longint'(addr[j].h_stride);
          expected_addr[blk_info.slot] = addr[j].h_base + offset[AXI_ADDR_W-1:0];
        end
        if (have_expected[blk_info.slot]) begin
          $fatal(1, "tb_lm_seq: second token on slot %0d before its read", blk_info.slot);
        end
        have_expected[blk_info.slot]  = 1'b1;
        expected_flush[blk_info.slot] = blk_info.flush;
      end
      for (int n = 0; n < HSLOTS; n++) begin
        if (have_expected[n] && have_read[n]) begin
          if (read_addr[n] != expected_addr[n]) begin
            $fatal(1, "tb_lm_seq: H read at %h, expected %h", read_addr[n], expected_addr[n]);
          end
          flush_reads += int'(expected_flush[n]);
          have_expected[n] = 1'b0;
          have_read[n] = 1'b0;
        end
      end
      hreq_ready <= draw(3) != 0;
      blk_ready <= draw(3) != 0;

      // Weight path: the head token waits, asks for its bank, builds and is written. Blocks of a
      // cancelled job pass without a bank and release their slot, like every other block.
      slot_free_valid <= 1'b0;
      blk_done_valid <= 1'b0;
      bld_req <= 1'b0;
      if (bld_grant) begin
        busy_cycles = int'(bld_len);
        grants_left--;
        builds++;
      end
      if (token_q.size() != 0) begin
        blk_info_t tk;
        int tj;
        bit skip_build;
        tk = token_q[0];
        tj = token_job_q[0];
        skip_build = tk.flush || job_cancel[tk.job];
        token_age++;
        if (token_age >= PATH_DELAY && !building && !have_expected[tk.slot]) begin
          if (skip_build) begin
            building = 1'b1;
            grants_left = 0;
          end else begin
            for (int b = 0; b < BANKS; b++) begin
              if (!building && bank_st[b] == BANK_FILLING && bank_jb[b] == tj
                  && bank_tb[b] == int'(tk.t)) begin
                building = 1'b1;
              end
            end
            for (int b = 0; b < BANKS; b++) begin
              if (!building && bank_st[b] == BANK_FREE) begin
                bank_st[b] = BANK_FILLING;
                bank_jb[b] = tj;
                bank_tb[b] = int'(tk.t);
                building   = 1'b1;
              end
            end
            if (building) begin
              grants_left = cfg[tj].m > M_W'(LANES) ? 2 : 1;
            end
          end
        end
        if (building && grants_left > 0 && busy_cycles == 0 && !bld_grant) begin
          bld_req <= 1'b1;
          bld_len <= 6'(2 * int'(cfg[tj].k));
        end
        if (building && grants_left == 0 && busy_cycles == 0) begin
          slot_free_valid <= 1'b1;
          slot_free <= tk.slot;
          slot_used[tk.slot] = 1'b0;
          if (!skip_build) begin
            blocks_built++;
            if (tk.last_in_tb) begin
              for (int b = 0; b < BANKS; b++) begin
                if (bank_st[b] == BANK_FILLING && bank_jb[b] == tj && bank_tb[b] == int'(tk.t))
                    begin
                  bank_st[b] = BANK_FULL;
                end
              end
            end
          end
          if (tk.last_in_job) path_done[tj] = 1'b1;
          blk_done_valid <= 1'b1;
          blk_done_info  <= tk;
          void'(token_q.pop_front());
          void'(token_job_q.pop_front());
          building  = 1'b0;
          token_age = 0;
        end
      end

      // Aborts once some of a job's REs have issued
      for (int tag = 0; tag < JOBS; tag++) begin
        int j;
        j = slot_job[tag];
        if (j >= 0 && tb_state[tag] == JOB_READY && !tb_cancel[tag] && abort_after[j] > 0
            && res_issued[j] >= abort_after[j] && !marker_issued[j]) begin
          tb_cancel[tag] = 1'b1;
          aborts++;
        end
      end
      if (tags_sent > 0 && head_q[0].tag.job_first && !head_q[0].tag.marker) begin
        int tag;
        int j;
        tag = int'(head_q[0].tag.job);
        j = slot_job[tag];
        if (abort_head[j] >= 0 && !tb_cancel[tag] && res_issued[j] == 0
            && cycle >= head_q[0].sent_at + abort_head[j] && cycle >= head_since + abort_head[j])
        begin
          tb_cancel[tag] = 1'b1;
          aborts++;
          head_aborts++;
          if (bank_full_for(j) && path_done[j]) head_aborts_full++;
        end
      end

      // Retire in ring order, then refill the entry after a delay. The stream counts as done once
      // the end marker could have left the array and has left the egress FIFO.
      if (oldest < next_fill && marker_issued[oldest] && marker_sent[oldest]
          && cycle > marker_cycle[oldest] + STREAM_DONE_LAT
          && path_done[oldest] && (!tb_cancel[oldest%JOBS] || freed[oldest])
          && !bank_holds(
              oldest
          )) begin
        int tag;
        tag = oldest % JOBS;
        tb_state[tag] = JOB_EMPTY;
        tb_cancel[tag] = 1'b0;
        retire_valid <= 1'b1;
        retire_job   <= JOB_W'(tag);
        if (next_fill < njobs) begin
          reuse_timer[tag] = REUSE_DELAY + draw(REUSE_DELAY);
        end
        oldest++;
      end
      for (int tag = 0; tag < JOBS; tag++) begin
        if (reuse_timer[tag] > 0) begin
          reuse_timer[tag]--;
          if (reuse_timer[tag] == REUSE_DELAY / 2) begin
            tb_state[tag] = JOB_FETCH;
          end
        end else if (reuse_timer[tag] == 0 && next_fill % JOBS == tag && next_fill < njobs) begin
          reuse_timer[tag] = -1;
          fill_entry(next_fill);
          next_fill++;
        end
      end
      job_cancel <= tb_cancel;

      // Weight store state to the DUT
      for (int b = 0; b < BANKS; b++) begin
        bank_state[b] <= bank_st[b];
        bank_job[b] <= JOB_W'(bank_jb[b] < 0 ? 0 : bank_jb[b] % JOBS);
        bank_t[b] <= TB_W'(bank_tb[b]);
      end

      // Ingress tags, sent while a tag credit is in hand
      // A head abort job's first RE waits for its weight path to end, a while at most
      if (abort_head_run && tags_sent < head_q.size() && head_q[tags_sent].tag.job_first
          && !head_q[tags_sent].tag.marker && abort_head[slot_job[head_q[tags_sent].tag.job]] >= 0
          && !(bank_full_for(slot_job[head_q[tags_sent].tag.job])
          && path_done[slot_job[head_q[tags_sent].tag.job]])) begin
        if (hold_since < 0) hold_since = cycle;
        if (cycle < hold_since + HEAD_HOLD_MAX) head_percent = 0;
      end else begin
        hold_since = -1;
      end
      if (tags_sent < head_q.size() && tag_credits > 0 && draw(100) < head_percent) begin
        tag_valid <= 1'b1;
        sent_tag <= '{
            tag: head_q[tags_sent].tag,
            half: head_q[tags_sent].half,
            first: head_q[tags_sent].first,
            last: head_q[tags_sent].last
        };
        head_q[tags_sent].sent_at = cycle;
        tags_sent++;
        tag_credits--;
      end else begin
        tag_valid <= 1'b0;
      end
      // A low level now and then lets builds in ahead of REs that could issue
      fifo_level <= (cycle / 1000) % 3 == 0 && !rate_run ? FIFO_LEVEL_W'(draw(
          64
      )) : FIFO_LEVEL_W'(head_q.size() > 255 ? 255 : head_q.size());

      // Egress: one entry leaves now and then, and returns its credit. With +credit_hold the
      // output stops for HOLD_CYCLES at a time, long enough for every credit to be spent. Wide
      // runs return credits at half rate in every other SLOW_PHASE cycles, so downlink pairs at
      // one beat per cycle run out of credits between the holds too.
      if (credit_hold) begin
        if (hold_left > 0) begin
          hold_left--;
          if (egress_used == EGRESS_CREDITS) full_hold_cycles++;
        end else if (cycle % HOLD_PERIOD == 0) begin
          hold_left = HOLD_CYCLES;
          holds++;
        end
      end
      pace = wide_run && (cycle / SLOW_PHASE) % 2 == 1 ? 5 : 1;
      if (egress_used > 0 && hold_left == 0 && (rate_run || draw(10) >= pace)) begin
        egress_used--;
        begin
          int left;
          left = egress_q.pop_front();
          if (left >= 0) marker_sent[left] = 1'b1;
        end
        egress_credit <= 1'b1;
      end else begin
        egress_credit <= 1'b0;
      end
      cancel_b2 = cancel_b1;
      cancel_b1 = job_cancel;

      // Credits in hand for the decision of this cycle, with the pulse just driven, against what
      // the head beat needs
      begin
        int need;
        need = head_need();
        if (need > EGRESS_CREDITS - egress_used) begin
          if (!starved) begin
            stalls++;
            resume_dirty = 1'b0;
          end
          starved   = 1'b1;
          enough_at = -1;
          if (need == 2 && EGRESS_CREDITS - egress_used == 1) pair_held_cycles++;
        end else if (starved && enough_at < 0) begin
          enough_at = cycle;
        end
        if (starved && enough_at >= 0 && block_until > enough_at) resume_dirty = 1'b1;
      end

      if (oldest == njobs) break;
    end
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(
          1,
          "tb_lm_seq: watchdog, oldest job %0d, %0d head entries, %0d tokens, head %0d t %0d f %0d",
          oldest, head_q.size(), token_q.size(), head_q.size() != 0 ? int'(head_q[0].tag.job) : -1,
          head_q.size() != 0 ? int'(head_q[0].tag.t) : -1,
          head_q.size() != 0 ? int'(head_q[0].tag.f) : -1);
    end

    // The pulses of the last cycle end, and nothing may move once every job has retired
    repeat (10) begin
      @(posedge clk);
      retire_valid <= 1'b0;
      slot_free_valid <= 1'b0;
      blk_done_valid <= 1'b0;
      bld_req <= 1'b0;
      tag_valid <= 1'b0;
      egress_credit <= 1'b0;
      load_zero_valid <= 1'b0;
      load_done <= 1'b0;
      if (rd_open_valid || rd_close_valid || free_job_valid || load_valid || hreq_valid
          || blk_valid || issue_valid || stream_short_valid) begin
        $fatal(1, "tb_lm_seq: activity after the last job");
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (bank_st[b] != BANK_FREE) begin
        $fatal(1, "tb_lm_seq: bank %0d left in state %0d with job %0d", b, bank_st[b], bank_jb[b]);
      end
    end
    if (slot_used != '0) $fatal(1, "tb_lm_seq: slots %b still used", slot_used);
    for (int n = 0; n < HSLOTS; n++) begin
      if (have_expected[n] || have_read[n]) begin
        $fatal(1, "tb_lm_seq: slot %0d has a token without a read or a read without a token", n);
      end
    end
    for (int j = 0; j < njobs; j++) begin
      if ((kind[j] == K_SHORT || kind[j] == K_MISSING) && !short_seen[j]) begin
        $fatal(1, "tb_lm_seq: short stream of job %0d not reported", j);
      end
    end
    if (flush_reads != flush_tokens || (flush_tokens == 0 && !rate_run)) begin
      $fatal(1, "tb_lm_seq: %0d flush tokens, %0d with their read", flush_tokens, flush_reads);
    end
    if (early_opens == 0 && !rate_run)
      $fatal(1, "tb_lm_seq: no bank opened while another one read");
    if ((short_res == 0 || zero_res == 0) && !rate_run) begin
      $fatal(1, "tb_lm_seq: %0d REs of short streams and %0d zeroed REs checked", short_res,
             zero_res);
    end
    if (egress_used != 0) $fatal(1, "tb_lm_seq: %0d egress entries left", egress_used);
    if (tags_sent != 0 || tag_credits != TAGQ_DEPTH) begin
      $fatal(1, "tb_lm_seq: %0d tags sent and not issued", tags_sent);
    end
    if (credit_hold && (holds == 0 || full_hold_cycles == 0 || egress_max != EGRESS_CREDITS)) begin
      $fatal(1, "tb_lm_seq: %0d holds, %0d cycles with every credit spent, at most %0d entries",
             holds, full_hold_cycles, egress_max);
    end
    if (issue_run) begin
      if (steady_beats == 0 || steady_cycles != steady_beats) begin
        $fatal(1, "tb_lm_seq: issue loop %0d beats in %0d cycles", steady_beats, steady_cycles);
      end
      $display("tb_lm_seq: issue loop %0d beats in %0d cycles inside blocks, 1.000 beats per cycle",
               steady_beats, steady_cycles);
    end
    if (rate_run) begin
      int res;
      res = int'(cfg[0].nsc) * int'(cfg[0].nsym);
      if (res_issued[0] != res || rate_blocks != int'(cfg[0].nsym) * int'(cfg[0].nfb)
          || (!cross_run && full_boundaries == 0)) begin
        $fatal(1, "tb_lm_seq: rate run issued %0d REs in %0d blocks", res_issued[0], rate_blocks);
      end
      if (cross_run && cross_boundaries != int'(cfg[0].ntb) - 1) begin
        $fatal(1, "tb_lm_seq: %0d boundaries into the next bank timed, %0d expected",
               cross_boundaries, int'(cfg[0].ntb) - 1);
      end
      $display("tb_lm_seq: rate %0d REs in %0d filter cycles, %0d.%03d cycles per RE", res,
               last_beat_cycle - first_beat_cycle + 1,
               (last_beat_cycle - first_beat_cycle + 1) / res,
               (last_beat_cycle - first_beat_cycle + 1) % res * 1000 / res);
      $display("tb_lm_seq: %0d block boundaries, %0d stall cycles, %0d loads read ahead of %0d",
               rate_boundaries, rate_stalls, ahead_hits, loads);
      $display("tb_lm_seq: %0d boundaries after a full block, %0d stall cycles, at most %0d each",
               full_boundaries, full_stalls, full_stall_max);
      $display("tb_lm_seq: %0d boundaries into the next bank", cross_boundaries);
    end
    $display("tb_lm_seq: %0d jobs, %0d cycles, %0d beats, %0d blocks built, %0d flush tokens",
             njobs, cycle, issued_beats, blocks_built, flush_tokens);
    $display("tb_lm_seq: %0d loads, %0d swaps, %0d builds, %0d opens, %0d while another bank read",
             loads, swaps, builds, opens, early_opens);
    $display("tb_lm_seq: %0d short stream reports, %0d REs of short streams, %0d aborts",
             short_events, short_res, aborts);
    $display("tb_lm_seq: %0d zeroed REs, %0d zero-block beats", zero_res, zero_blocks);
    if (abort_head_run) begin
      $display("tb_lm_seq: %0d aborts at the head, %0d with the weights built and unread",
               head_aborts, head_aborts_full);
      if (head_aborts_full == 0) $fatal(1, "tb_lm_seq: no abort at the head met a full bank");
    end
    $display("tb_lm_seq: at most %0d of %0d egress entries, %0d holds, %0d cycles with all spent",
             egress_max, EGRESS_CREDITS, holds, full_hold_cycles);
    $display("tb_lm_seq: %0d two-pass downlink REs, %0d started on two credits, passes %0d apart",
             dl_pairs, pairs_at_two, pass_gap_max);
    $display("tb_lm_seq: %0d two-beat uplink REs, %0d cycles a first pass held on one credit",
             wide_ul_res, pair_held_cycles);
    $display("tb_lm_seq: %0d credit stalls, %0d resumes timed, at most %0d cycles after the credit",
             stalls, resumes, resume_max);
    $display("tb_lm_seq: closest build step after a beat %0d cycles, beat after a step %0d cycles",
             grant_gap_min, resume_gap_min);
    $display("tb_lm_seq: %0d time-block boundaries, %0d cycles each on average", boundary_count,
             boundary_count != 0 ? boundary_gaps / boundary_count : 0);
    if (wide_run && (dl_pairs == 0 || wide_ul_res == 0 || pairs_at_two == 0
        || pair_held_cycles == 0 || resumes == 0)) begin
      $fatal(1, "tb_lm_seq: the wide run missed a case counted above");
    end
    $display("TEST PASSED %s", name);
    $finish;
  end

endmodule
