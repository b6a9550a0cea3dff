// Smoke test of lm_seq with behavioural models of the weight path, weight store, array and ingress
module tb_lm_seq;
  import lm_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int RESET_CYCLES = 5;
  localparam int WATCHDOG_CYCLES = 300_000;
  localparam int TEST_JOBS = 7;
  localparam int LOAD_WORDS = WORDS_PER_BLOCK + 1;
  localparam int PATH_DELAY = 30;
  localparam int CANCEL_JOB = 4;
  localparam int CANCEL_AFTER = 10;

  typedef struct {
    logic    half;
    logic    first;
    logic    last;
    re_tag_t tag;
  } head_t;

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
  job_state_e job_state[JOBS];
  job_cfg_t job_cfg[JOBS];
  job_addr_t job_addr[JOBS];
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
  logic [5:0] bld_len;
  logic bld_grant;
  logic beat_valid;
  logic beat_ready;
  logic beat_half;
  logic beat_first;
  logic beat_last;
  re_tag_t beat_tag;
  logic [7:0] fifo_level;
  logic filt_valid;
  dir_e filt_dir;
  logic filt_half;
  logic filt_first;
  logic filt_last;
  logic filt_swap;
  re_tag_t filt_tag;
  logic egress_room;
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
  logic load_zero_valid;
  logic load_zero;
  logic load_done;
  logic rd_close_valid;
  logic rd_close_bank;
  logic free_job_valid;
  logic [JOB_W-1:0] free_job;

  lm_seq u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_job_state      (job_state),
      .i_job_cfg        (job_cfg),
      .i_job_addr       (job_addr),
      .i_job_cancel     (job_cancel),
      .o_hreq_valid     (hreq_valid),
      .i_hreq_ready     (hreq_ready),
      .o_hreq_addr      (hreq_addr),
      .o_hreq_beats     (hreq_beats),
      .o_hreq_slot      (hreq_slot),
      .o_hreq_job       (hreq_job),
      .o_blk_valid      (blk_valid),
      .i_blk_ready      (blk_ready),
      .o_blk_info       (blk_info),
      .i_slot_free_valid(slot_free_valid),
      .i_slot_free      (slot_free),
      .i_blk_done_valid (blk_done_valid),
      .i_blk_done_info  (blk_done_info),
      .i_bld_req        (bld_req),
      .i_bld_len        (bld_len),
      .o_bld_grant      (bld_grant),
      .i_beat_valid     (beat_valid),
      .o_beat_ready     (beat_ready),
      .i_beat_half      (beat_half),
      .i_beat_first     (beat_first),
      .i_beat_last      (beat_last),
      .i_beat_tag       (beat_tag),
      .i_fifo_level     (fifo_level),
      .o_filt_valid     (filt_valid),
      .o_filt_dir       (filt_dir),
      .o_filt_half      (filt_half),
      .o_filt_first     (filt_first),
      .o_filt_last      (filt_last),
      .o_filt_swap      (filt_swap),
      .o_filt_tag       (filt_tag),
      .i_egress_room    (egress_room),
      .i_bank_state     (bank_state),
      .i_bank_job       (bank_job),
      .i_bank_t         (bank_t),
      .o_rd_open_valid  (rd_open_valid),
      .o_rd_open_bank   (rd_open_bank),
      .o_load_valid     (load_valid),
      .i_load_ready     (load_ready),
      .o_load_bank      (load_bank),
      .o_load_f         (load_f),
      .o_load_dir       (load_dir),
      .i_load_zero_valid(load_zero_valid),
      .i_load_zero      (load_zero),
      .i_load_done      (load_done),
      .o_rd_close_valid (rd_close_valid),
      .o_rd_close_bank  (rd_close_bank),
      .o_free_job_valid (free_job_valid),
      .o_free_job       (free_job)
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

  // Jobs
  job_cfg_t cfg[JOBS];
  job_addr_t addr[JOBS];
  bit poison[JOBS][NT_MAX][NFB_MAX];

  function automatic job_cfg_t make_cfg(input dir_e dir, input int m, input int k, input int nb,
                                        input int nsc, input int nsym, input int nt, input int j);
    job_cfg_t c;
    c = '0;
    c.dir = dir;
    c.m = M_W'(m);
    c.k = K_W'(k);
    c.nb = NB_W'(nb);
    c.nsc = NSC_W'(nsc);
    c.nsym = NSYM_W'(nsym);
    c.nt = NT_W'(nt);
    c.nfb = FB_W'((nsc + nb - 1) / nb);
    c.ntb = TB_W'((nsym + nt - 1) / nt);
    c.jobnum = JOBNUM_W'(j);
    return c;
  endfunction

  // Ingress head
  head_t head_q[$];
  int head_percent;

  task automatic make_stream(input int j);
    job_cfg_t c;
    int beats;
    int nre;
    bit first_re;
    c = cfg[j];
    beats = c.dir == DIR_UL && c.m > M_W'(LANES) ? 2 : 1;
    first_re = 1'b1;
    for (int sym = 0; sym < int'(c.nsym); sym++) begin
      nre = int'(c.nsc);
      case (draw(
          6
      ))
        0: nre = 1 + draw(int'(c.nsc));
        1: nre = int'(c.nsc) + 1 + draw(2);
        default: ;
      endcase
      for (int sc = 0; sc < nre; sc++) begin
        for (int h = 0; h < beats; h++) begin
          head_t e;
          e.half = h == 1;
          e.first = h == 0;
          e.last = h == beats - 1;
          e.tag = '0;
          e.tag.job = JOB_W'(j);
          e.tag.t = TB_W'(sym / int'(c.nt));
          e.tag.f = FB_W'((sc < int'(c.nsc) ? sc : int'(c.nsc) - 1) / int'(c.nb));
          e.tag.job_first = first_re;
          e.tag.excess = sc >= int'(c.nsc);
          e.tag.sym_last = e.last && sc == nre - 1;
          e.tag.tb_last = e.tag.sym_last
              && (sym % int'(c.nt) == int'(c.nt) - 1 || sym == int'(c.nsym) - 1);
          head_q.push_back(e);
        end
        first_re = 1'b0;
      end
    end
    begin
      head_t e;
      e.half = 1'b0;
      e.first = 1'b1;
      e.last = 1'b1;
      e.tag = '0;
      e.tag.job = JOB_W'(j);
      e.tag.marker = 1'b1;
      head_q.push_back(e);
    end
  endtask

  // Weight path: tokens in order, each built after a delay once a bank takes it
  blk_info_t token_q[$];
  int token_age;
  int grants_left;
  int busy_cycles;
  bit building;
  bit [HSLOTS-1:0] slot_used;
  int blocks_built;
  int flush_tokens;
  bit path_done[JOBS];

  // Weight store
  bank_state_e bank_st[BANKS];
  int bank_jb[BANKS];
  int bank_tb[BANKS];
  int load_timer;
  int load_b;
  int load_ff;
  bit freed[JOBS];

  // Array sets
  set_t active;
  set_t shadow;
  set_t loading;
  int issued_beats;
  int swaps;
  int loads;
  int builds;
  int zero_blocks;
  bit pass_pending;
  logic [AXI_ADDR_W-1:0] expected_addr[HSLOTS];
  logic [AXI_ADDR_W-1:0] read_addr[HSLOTS];
  bit have_expected[HSLOTS];
  bit have_read[HSLOTS];
  int cancel_pops;
  bit re_open;

  int cycle;

  initial begin
    int seed;
    string name;
    if ($value$plusargs("seed=%d", seed)) begin
      state = state ^ (32'(seed) * 32'h9e37_79b9);
    end
    if (!$value$plusargs("name=%s", name)) begin
      name = "seq";
    end

    cfg[0] = make_cfg(DIR_UL, 64, 16, 4, 22, 4, 2, 0);
    cfg[1] = make_cfg(DIR_DL, 40, 8, 3, 10, 3, 1, 1);
    cfg[2] = make_cfg(DIR_UL, 16, 4, 16, 40, 2, 2, 2);
    cfg[3] = make_cfg(DIR_DL, 64, 16, 5, 23, 5, 3, 3);
    cfg[4] = make_cfg(DIR_UL, 64, 12, 1, 16, 4, 1, 4);
    cfg[5] = make_cfg(DIR_UL, 24, 2, 1, 3, 1, 1, 5);
    cfg[6] = make_cfg(DIR_DL, 64, 16, 16, 16, 2, 1, 6);
    for (int j = 0; j < TEST_JOBS; j++) begin
      addr[j].h_base   = AXI_ADDR_W'(64'h10_0000_0000 + 64'(j) * 64'h100_0000);
      addr[j].h_stride = 24'(32 * (1 + draw(300)));
      addr[j].rec_base = '0;
      for (int t = 0; t < NT_MAX; t++) begin
        for (int f = 0; f < NFB_MAX; f++) begin
          poison[j][t][f] = draw(10) == 0;
        end
      end
      path_done[j] = 1'b0;
      freed[j] = 1'b0;
      make_stream(j);
    end
    for (int t = 0; t < JOBS; t++) begin
      job_state[t] = t < TEST_JOBS ? JOB_READY : JOB_EMPTY;
      job_cfg[t] = t < TEST_JOBS ? cfg[t] : '0;
      job_addr[t] = t < TEST_JOBS ? addr[t] : '0;
      job_cancel[t] = 1'b0;
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_st[b] = BANK_FREE;
      bank_jb[b] = 0;
      bank_tb[b] = 0;
    end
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
    load_timer = -1;
    issued_beats = 0;
    swaps = 0;
    loads = 0;
    builds = 0;
    zero_blocks = 0;
    pass_pending = 1'b0;
    cancel_pops = 0;
    re_open = 1'b0;
    for (int n = 0; n < HSLOTS; n++) begin
      have_expected[n] = 1'b0;
      have_read[n] = 1'b0;
    end

    rst_n = 1'b0;
    hreq_ready = 1'b0;
    blk_ready = 1'b0;
    slot_free_valid = 1'b0;
    blk_done_valid = 1'b0;
    bld_req = 1'b0;
    bld_len = '0;
    beat_valid = 1'b0;
    egress_room = 1'b0;
    load_ready = 1'b0;
    load_zero_valid = 1'b0;
    load_done = 1'b0;
    fifo_level = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < WATCHDOG_CYCLES; cycle++) begin
      head_percent = (cycle / 2000) % 2 == 0 ? 100 : 40;
      @(posedge clk);

      // Array: filter beats against the active set, never inside a build
      if (filt_valid) begin
        bit free_re;
        if (busy_cycles > 0) begin
          $fatal(1, "tb_lm_seq: filter beat during a build");
        end
        if (head_q.size() == 0 || !beat_valid) begin
          $fatal(1, "tb_lm_seq: filter beat without a head");
        end
        if (filt_tag.job != head_q[0].tag.job || filt_tag.t != head_q[0].tag.t
            || filt_tag.f != head_q[0].tag.f || filt_tag.marker != head_q[0].tag.marker) begin
          $fatal(1, "tb_lm_seq: filter tag differs from the head");
        end
        if (filt_swap) begin
          if (load_timer >= 0) begin
            $fatal(1, "tb_lm_seq: swap while a load is in flight");
          end
          begin
            set_t old;
            old = active;
            active = shadow;
            shadow = old;
          end
          swaps++;
        end
        free_re = filt_tag.marker || filt_tag.excess || filt_tag.zero;
        if (!free_re) begin
          if (!active.valid || active.job != int'(filt_tag.job) || active.t != int'(filt_tag.t)
              || active.f != int'(filt_tag.f)) begin
            $fatal(
                1, "tb_lm_seq: RE of block (%0d, %0d, %0d) filtered with (%0d, %0d, %0d) valid %0b",
                filt_tag.job, filt_tag.t, filt_tag.f, active.job, active.t, active.f, active.valid);
          end
          if (filt_tag.zero_block != active.zero) begin
            $fatal(1, "tb_lm_seq: zero block flag %0b, expected %0b", filt_tag.zero_block,
                   active.zero);
          end
          zero_blocks += int'(filt_tag.zero_block);
        end
        if (int'(filt_tag.job) == CANCEL_JOB && job_cancel[CANCEL_JOB] && !filt_tag.marker
            && !filt_tag.zero) begin
          $fatal(1, "tb_lm_seq: RE of the cancelled job without zero");
        end
        if (filt_dir == DIR_DL && cfg[filt_tag.job].m > M_W'(LANES) && !filt_tag.marker) begin
          if (filt_half != pass_pending || filt_first == pass_pending
              || filt_last != pass_pending || beat_ready == !pass_pending) begin
            $fatal(1, "tb_lm_seq: downlink pass order");
          end
          pass_pending = !pass_pending;
        end else if (filt_half != head_q[0].half || filt_first != head_q[0].first
            || filt_last != head_q[0].last || !beat_ready) begin
          $fatal(1, "tb_lm_seq: beat controls differ from the head");
        end
        issued_beats++;
        re_open = !filt_last;
      end
      if (bld_grant && re_open) begin
        $fatal(1, "tb_lm_seq: build granted inside an RE");
      end
      if (beat_valid && beat_ready) begin
        if (int'(head_q[0].tag.job) == CANCEL_JOB) cancel_pops++;
        void'(head_q.pop_front());
      end
      if (busy_cycles > 0) begin
        busy_cycles--;
      end

      // Weight store commands
      if (rd_open_valid) begin
        if (bank_st[rd_open_bank] != BANK_FULL) $fatal(1, "tb_lm_seq: open of a bank not full");
        bank_st[rd_open_bank] = BANK_READING;
      end
      if (rd_close_valid) begin
        if (bank_st[rd_close_bank] != BANK_READING)
          $fatal(1, "tb_lm_seq: close of a bank not reading");
        bank_st[rd_close_bank] = BANK_FREE;
      end
      if (free_job_valid) begin
        for (int b = 0; b < BANKS; b++) begin
          if (bank_jb[b] == int'(free_job)
              && (bank_st[b] == BANK_FILLING || bank_st[b] == BANK_FULL)) begin
            bank_st[b] = BANK_FREE;
          end
        end
        freed[free_job] = 1'b1;
      end
      load_zero_valid <= 1'b0;
      load_done <= 1'b0;
      if (load_valid && load_ready) begin
        if (bank_st[load_bank] != BANK_READING)
          $fatal(1, "tb_lm_seq: load from a bank not reading");
        if (load_timer >= 0) $fatal(1, "tb_lm_seq: second load in flight");
        if (int'(load_f) >= int'(cfg[bank_jb[load_bank]].nfb)) begin
          $fatal(1, "tb_lm_seq: load of block %0d beyond the job's %0d", load_f,
                 cfg[bank_jb[load_bank]].nfb);
        end
        if (load_dir != cfg[bank_jb[load_bank]].dir) $fatal(1, "tb_lm_seq: load direction");
        load_timer = LOAD_WORDS;
        load_b = int'(load_bank);
        load_ff = int'(load_f);
        loading.valid = 1'b1;
        loading.job = bank_jb[load_bank];
        loading.t = bank_tb[load_bank];
        loading.f = load_ff;
        loading.zero = poison[loading.job][loading.t][loading.f];
        loads++;
      end else if (load_timer > 0) begin
        load_timer--;
        if (load_timer == LOAD_WORDS - 2) begin
          load_zero_valid <= 1'b1;
          load_zero <= loading.zero;
        end
        if (load_timer == 0) begin
          shadow = loading;
          load_done <= 1'b1;
          load_timer = -1;
        end
      end
      load_ready <= draw(4) != 0;

      // H reads and tokens
      if (hreq_valid && hreq_ready) begin
        int j;
        j = int'(hreq_job);
        if (slot_used[hreq_slot]) $fatal(1, "tb_lm_seq: slot %0d used twice", hreq_slot);
        slot_used[hreq_slot] = 1'b1;
        read_addr[hreq_slot] = hreq_addr;
        have_read[hreq_slot] = 1'b1;
        if (int'(hreq_beats) != int'(cfg[j].k) * int'(cfg[j].m) / 8) begin
          $fatal(1, "tb_lm_seq: H read of %0d beats", hreq_beats);
        end
      end
      if (blk_valid && blk_ready) begin
        token_q.push_back(blk_info);
        if (blk_info.flush) flush_tokens++;
        if (!blk_info.flush) begin
          longint offset;
          offset = (longint'(blk_info.t) * longint'(cfg[blk_info.job].nfb) + longint'(blk_info.f))
              * longint'(addr[blk_info.job].h_stride);
          expected_addr[blk_info.slot] = addr[blk_info.job].h_base + offset[AXI_ADDR_W-1:0];
          have_expected[blk_info.slot] = 1'b1;
        end
      end
      for (int n = 0; n < HSLOTS; n++) begin
        if (have_expected[n] && have_read[n]) begin
          if (read_addr[n] != expected_addr[n]) begin
            $fatal(1, "tb_lm_seq: H read at %h, expected %h", read_addr[n], expected_addr[n]);
          end
          have_expected[n] = 1'b0;
          have_read[n] = 1'b0;
        end
      end
      hreq_ready <= draw(3) != 0;
      blk_ready <= draw(3) != 0;

      // Weight path: the head token waits, asks for its bank, builds and is written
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
        bit skip_build;
        tk = token_q[0];
        skip_build = tk.flush || job_cancel[tk.job];
        token_age++;
        if (token_age >= PATH_DELAY && !building) begin
          if (skip_build) begin
            building = 1'b1;
            grants_left = 0;
          end else begin
            for (int b = 0; b < BANKS; b++) begin
              if (!building && bank_st[b] == BANK_FILLING && bank_jb[b] == int'(tk.job)
                  && bank_tb[b] == int'(tk.t)) begin
                building = 1'b1;
              end
            end
            for (int b = 0; b < BANKS; b++) begin
              if (!building && bank_st[b] == BANK_FREE) begin
                bank_st[b] = BANK_FILLING;
                bank_jb[b] = int'(tk.job);
                bank_tb[b] = int'(tk.t);
                building   = 1'b1;
              end
            end
            if (building) begin
              grants_left = cfg[tk.job].m > M_W'(LANES) ? 2 : 1;
            end
          end
        end
        if (building && grants_left > 0 && busy_cycles == 0 && !bld_grant) begin
          bld_req <= 1'b1;
          bld_len <= 6'(2 * int'(cfg[tk.job].k));
        end
        if (building && grants_left == 0 && busy_cycles == 0) begin
          if (!tk.flush) begin
            slot_free_valid <= 1'b1;
            slot_free <= tk.slot;
            slot_used[tk.slot] = 1'b0;
          end
          if (!skip_build) begin
            blocks_built++;
            if (tk.last_in_tb) begin
              for (int b = 0; b < BANKS; b++) begin
                if (bank_st[b] == BANK_FILLING && bank_jb[b] == int'(tk.job)
                    && bank_tb[b] == int'(tk.t)) begin
                  bank_st[b] = BANK_FULL;
                end
              end
            end
          end
          if (tk.last_in_job) path_done[tk.job] = 1'b1;
          blk_done_valid <= 1'b1;
          blk_done_info  <= tk;
          void'(token_q.pop_front());
          building  = 1'b0;
          token_age = 0;
        end
      end

      // Cancel one job once some of its REs have gone
      if (!job_cancel[CANCEL_JOB] && cancel_pops == CANCEL_AFTER) begin
        job_cancel[CANCEL_JOB] <= 1'b1;
      end

      // Weight store state to the DUT
      for (int b = 0; b < BANKS; b++) begin
        bank_state[b] <= bank_st[b];
        bank_job[b] <= JOB_W'(bank_jb[b]);
        bank_t[b] <= TB_W'(bank_tb[b]);
      end

      // Ingress head and egress room
      if (beat_valid && !beat_ready) begin
        // The head stays until it is taken
      end else if (head_q.size() != 0 && draw(100) < head_percent) begin
        beat_valid <= 1'b1;
        beat_half  <= head_q[0].half;
        beat_first <= head_q[0].first;
        beat_last  <= head_q[0].last;
        beat_tag   <= head_q[0].tag;
      end else begin
        beat_valid <= 1'b0;
      end
      // A low level now and then lets builds in ahead of REs that could issue
      fifo_level <= (cycle / 1000) % 3 == 0 ? 8'(draw(
          64
      )) : 8'(head_q.size() > 255 ? 255 : head_q.size());
      egress_room <= draw(10) != 0;

      if (head_q.size() == 0 && token_q.size() == 0 && !blk_valid && load_timer < 0) begin
        bit all_done;
        all_done = 1'b1;
        for (int j = 0; j < TEST_JOBS; j++) begin
          if (!path_done[j]) all_done = 1'b0;
        end
        if (all_done) break;
      end
    end
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1,
             "tb_lm_seq: watchdog, %0d head entries and %0d tokens left, head job %0d t %0d f %0d",
             head_q.size(), token_q.size(), head_q.size() != 0 ? int'(head_q[0].tag.job) : -1,
             head_q.size() != 0 ? int'(head_q[0].tag.t) : -1,
             head_q.size() != 0 ? int'(head_q[0].tag.f) : -1);
    end

    repeat (10) begin
      @(posedge clk);
      if (rd_close_valid) bank_st[rd_close_bank] = BANK_FREE;
      if (free_job_valid) begin
        for (int b = 0; b < BANKS; b++) begin
          if (bank_jb[b] == int'(free_job)) bank_st[b] = BANK_FREE;
        end
        freed[free_job] = 1'b1;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (bank_st[b] != BANK_FREE) begin
        $fatal(1, "tb_lm_seq: bank %0d left in state %0d with job %0d", b, bank_st[b], bank_jb[b]);
      end
    end
    if (slot_used != '0) $fatal(1, "tb_lm_seq: slots %b still used", slot_used);
    for (int j = 0; j < TEST_JOBS; j++) begin
      if (!path_done[j]) $fatal(1, "tb_lm_seq: weight path of job %0d not ended", j);
    end
    if (!freed[CANCEL_JOB]) $fatal(1, "tb_lm_seq: banks of the cancelled job not freed");
    $display(
        "tb_lm_seq: %0d cycles, %0d beats, %0d blocks built, %0d flush tokens, %0d loads, %0d swaps, %0d builds, %0d zero-block beats",
        cycle, issued_beats, blocks_built, flush_tokens, loads, swaps, builds, zero_blocks);
    $display("TEST PASSED %s", name);
    $finish;
  end

endmodule
