// Random filter, load, swap, build and drain traffic on lm_array, checked against exact arithmetic
// and the reference model

module tb_lm_array;
  import lm_pkg::*;

  localparam int ROWS = K_MAX;
  localparam int WORDS = WORDS_PER_BLOCK;
  localparam int HALF_LANES = LANES / HALVES;
  localparam int MAX_CYCLES = 100000;
  localparam int SWAP_DONE_LAT = ARRAY_SWAP_DONE_LAT;
  localparam int GROUP_ROWS = ARRAY_GROUP_ROWS;
  localparam int GROUPS = ARRAY_GROUPS;

  // Reference model, through the glue
  import "DPI-C" function int tb_array_model_linked();
  import "DPI-C" function void tb_array_model_build(
    input int steps,
    input int conj,
    input shortint lo[ROWS*ROWS*2],
    input shortint hi[ROWS*ROWS*2],
    input shortint col[ROWS*LANES*2],
    output longint acc[ROWS*LANES*2]
  );
  import "DPI-C" function void tb_array_model_filter_ul(
    input shortint w[WORDS*LANES*2],
    input int f_exp[WORDS],
    input int m,
    input shortint x[M_MAX*2],
    output longint y[K_MAX*2],
    output int f_r[K_MAX]
  );
  import "DPI-C" function void tb_array_model_filter_dl(
    input shortint w[WORDS*LANES*2],
    input int f_exp[M_MAX],
    input int m,
    input shortint x[K_MAX*2],
    output longint y[M_MAX*2],
    output int f_r[M_MAX]
  );

  typedef struct packed {
    int                           due;
    dir_e                         dir;
    logic                         half;
    logic                         last;
    re_tag_t                      tag;
    cplx_acc_t [LANES-1:0]        data;
    logic [LANES-1:0][EXP_W-1:0]  exp;
    logic [K_MAX-1:0][GAIN_W-1:0] gain;
    int                           swaps;
    int                           load_words;
  } res_t;

  typedef struct packed {
    int                    due;
    logic                  mode;
    logic [KIDX_W-1:0]     index;
    cplx_acc_t [LANES-1:0] data;
  } drain_t;

  logic clk = 1'b0;
  logic rst_n;
  int cycle = 0;

  logic filt_valid;
  dir_e filt_dir;
  logic filt_half;
  logic filt_first;
  logic filt_last;
  logic filt_swap;
  re_tag_t filt_tag;
  cplx16_t [LANES-1:0] filt_data;
  logic res_valid;
  dir_e res_dir;
  logic res_half;
  logic res_last;
  re_tag_t res_tag;
  cplx_acc_t [LANES-1:0] res_data;
  logic [LANES-1:0][EXP_W-1:0] res_exp;
  logic [K_MAX-1:0][GAIN_W-1:0] res_gain;
  logic wload_valid;
  logic swap_done;
  dir_e wload_dir;
  logic [WORD_W-1:0] wload_index;
  cplx16_t [LANES-1:0] wload_data;
  logic [1:0][EXP_W-1:0] wload_exp;
  logic [GAIN_W-1:0] wload_gain;
  logic bld_valid;
  logic bld_first;
  logic bld_high;
  logic bld_conj;
  cplx16_t [K_MAX-1:0] bld_row;
  cplx16_t [LANES-1:0] bld_col;
  logic drain_valid;
  logic drain_mode;
  logic [KIDX_W-1:0] drain_index;
  logic drain_out_valid;
  cplx_acc_t [LANES-1:0] drain_data;

  lm_array u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_filt_valid (filt_valid),
      .i_filt_dir   (filt_dir),
      .i_filt_half  (filt_half),
      .i_filt_first (filt_first),
      .i_filt_last  (filt_last),
      .i_filt_swap  (filt_swap),
      .i_filt_tag   (filt_tag),
      .i_filt_data  (filt_data),
      .o_res_valid  (res_valid),
      .o_res_dir    (res_dir),
      .o_res_half   (res_half),
      .o_res_last   (res_last),
      .o_res_tag    (res_tag),
      .o_res_data   (res_data),
      .o_res_exp    (res_exp),
      .o_res_gain   (res_gain),
      .i_wload_valid(wload_valid),
      .i_wload_dir  (wload_dir),
      .i_wload_index(wload_index),
      .i_wload_data (wload_data),
      .i_wload_exp  (wload_exp),
      .i_wload_gain (wload_gain),
      .o_swap_done  (swap_done),
      .i_bld_valid  (bld_valid),
      .i_bld_first  (bld_first),
      .i_bld_high   (bld_high),
      .i_bld_conj   (bld_conj),
      .i_bld_row    (bld_row),
      .i_bld_col    (bld_col),
      .i_drain_valid(drain_valid),
      .i_drain_mode (drain_mode),
      .i_drain_index(drain_index),
      .o_drain_valid(drain_out_valid),
      .o_drain_data (drain_data)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Random source
  logic [31:0] state = 32'h2545_f491;

  function automatic logic [31:0] draw();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic bit chance(int percent);
    return int'(draw() % 100) < percent;
  endfunction

  // Samples with the int16 limits well represented
  function automatic int draw16();
    logic [31:0] r = draw();
    if (r[31:28] == 4'd0) return -32768;
    if (r[31:28] == 4'd1) return 32767;
    if (r[31:28] == 4'd2) return int'($signed(r[3:0])) - 4;
    return int'($signed(r[15:0]));
  endfunction

  // Exponents, mostly close together, sometimes anywhere in range
  function automatic int draw_exp();
    logic [31:0] r = draw();
    if (r[31:29] == 3'd0) return int'($signed(r[7:0]));
    return int'(r[15:8]) % 40 - 10;
  endfunction

  function automatic longint rhu(longint x, int d);
    if (d <= 0) return x;
    if (d > 63) d = 63;
    return (x + (longint'(1) <<< (d - 1))) >>> d;
  endfunction

  // Array model: weight sets as loaded words, and the accumulators
  int w_re[2][WORDS][LANES];
  int w_im[2][WORDS][LANES];
  int w_exp[2][WORDS][2];
  int w_gain[2][ROWS];
  dir_e set_dir[2];
  int active;
  bit have_active;
  longint acc_re[ROWS][LANES];
  longint acc_im[ROWS][LANES];

  res_t res_queue[$];
  drain_t drain_queue[$];
  int swap_done_due[$];

  int res_checked;
  int drain_checked;
  int model_checks;
  int swaps;
  int swap_pulses;
  int loads;
  int load_words;
  int gain_checks;
  int stale_gain_checks;
  int swap_gain_checks;
  int markers;
  int two_beat_ul;
  int one_beat_ul;
  int dl_passes;
  int big_shifts;
  int conj_builds;
  int mode_drains[2];
  int overlapped_drains;
  int earliest_drains[2];
  int earliest_group_drains[2][GROUPS];
  int earliest_group_beside[2][GROUPS];
  int res_group_checks[GROUPS];
  int drain_group_checks[2][GROUPS];
  int earliest_beside_beat[2];
  int drain_orders[2];
  int reloads;
  int held_loads;
  int first_word_gap;
  int beat_before_build;
  int beat_after_build;
  int back_to_back_builds;
  int same_cycle_loads;

  // Resets in traffic
  localparam int RESETS = 9;
  int resets;
  bit build_after_reset;
  int first_edge_builds;
  int short_resets;
  int next_reset;
  int cut_results;
  int cut_drains;
  int cut_swaps;
  int drain_resets;
  int build_resets;
  int load_resets;
  int inputs_in_reset;

  // Traffic mix: random, narrow (one RE per block, every RE swaps, loads at full rate), tight
  // (builds at the tightest spacing, drains from the earliest cycle), order (word 0 of a load in
  // the cycle of its swap, which the column keeps in order although lm_wstore waits for o_swap_done)
  // or reset (random traffic cut by resets, most of them one edge long)
  string mix;
  bit narrow;
  bit tight;
  bit order;
  bit resets_on;
  int re_count;
  int build_count;

  // Filter reference
  // Uplink beat h of row k uses word 2k + h; downlink pass h of row r uses word 16h + r.
  task automatic ul_sums(input int set, input int h, input int x_re[LANES], input int x_im[LANES],
                         output longint s_re[ROWS], output longint s_im[ROWS]);
    for (int k = 0; k < ROWS; k++) begin
      s_re[k] = 0;
      s_im[k] = 0;
      for (int c = 0; c < LANES; c++) begin
        int wr = w_re[set][2*k+h][c];
        int wi = w_im[set][2*k+h][c];
        s_re[k] += longint'(wr) * x_re[c] - longint'(wi) * x_im[c];
        s_im[k] += longint'(wr) * x_im[c] + longint'(wi) * x_re[c];
      end
    end
  endtask

  function automatic void model_ul(int set, bit two_beat, int x_re[M_MAX], int x_im[M_MAX],
                                   longint y_re[ROWS], longint y_im[ROWS], int f_r[ROWS]);
    shortint w[WORDS*LANES*2];
    int f_exp[WORDS];
    shortint x[M_MAX*2];
    longint y[K_MAX*2];
    int f[K_MAX];
    for (int i = 0; i < WORDS; i++) begin
      f_exp[i] = w_exp[set][i][0];
      for (int n = 0; n < LANES; n++) begin
        w[(i*LANES+n)*2]   = shortint'(w_re[set][i][n]);
        w[(i*LANES+n)*2+1] = shortint'(w_im[set][i][n]);
      end
    end
    for (int a = 0; a < M_MAX; a++) begin
      x[a*2]   = shortint'(x_re[a]);
      x[a*2+1] = shortint'(x_im[a]);
    end
    tb_array_model_filter_ul(w, f_exp, two_beat ? M_MAX : LANES, x, y, f);
    model_checks++;
    for (int k = 0; k < ROWS; k++) begin
      if (y[k*2] != y_re[k] || y[k*2+1] != y_im[k] || f[k] != f_r[k]) begin
        $fatal(1, "uplink layer %0d: model %0d %0d exp %0d, testbench %0d %0d exp %0d", k, y[k*2],
               y[k*2+1], f[k], y_re[k], y_im[k], f_r[k]);
      end
    end
  endfunction

  function automatic void model_dl(int set, int passes, int x_re[M_MAX], int x_im[M_MAX],
                                   longint y_re[M_MAX], longint y_im[M_MAX], int f_r[M_MAX]);
    shortint w[WORDS*LANES*2];
    int f_exp[M_MAX];
    shortint x[K_MAX*2];
    longint y[M_MAX*2];
    int f[M_MAX];
    for (int i = 0; i < WORDS; i++) begin
      f_exp[2*i]   = w_exp[set][i][0];
      f_exp[2*i+1] = w_exp[set][i][1];
      for (int n = 0; n < LANES; n++) begin
        w[(i*LANES+n)*2]   = shortint'(w_re[set][i][n]);
        w[(i*LANES+n)*2+1] = shortint'(w_im[set][i][n]);
      end
    end
    for (int k = 0; k < K_MAX; k++) begin
      x[k*2]   = shortint'(x_re[k]);
      x[k*2+1] = shortint'(x_im[k]);
    end
    tb_array_model_filter_dl(w, f_exp, passes * LANES, x, y, f);
    model_checks++;
    for (int a = 0; a < passes * LANES; a++) begin
      if (y[a*2] != y_re[a] || y[a*2+1] != y_im[a] || f[a] != f_r[a]) begin
        $fatal(1, "downlink antenna %0d: model %0d %0d exp %0d, testbench %0d %0d exp %0d", a,
               y[a*2], y[a*2+1], f[a], y_re[a], y_im[a], f_r[a]);
      end
    end
  endfunction

  // Build reference
  function automatic void product(int a_re, int a_im, int b_re, int b_im, bit conj,
                                  output longint p_re, output longint p_im);
    if (conj) begin
      p_re = longint'(a_re) * b_re + longint'(a_im) * b_im;
      p_im = longint'(a_im) * b_re - longint'(a_re) * b_im;
    end else begin
      p_re = longint'(a_re) * b_re - longint'(a_im) * b_im;
      p_im = longint'(a_im) * b_re + longint'(a_re) * b_im;
    end
  endfunction

  // Stimulus state
  int re_left;
  int builds_left;
  bit re_active;
  dir_e re_dir;
  bit re_marker;
  int re_beats;
  int re_beat;
  re_tag_t re_tag;
  int re_x_re[M_MAX];
  int re_x_im[M_MAX];
  longint held_re[ROWS];
  longint held_im[ROWS];
  longint dl_y_re[M_MAX];
  longint dl_y_im[M_MAX];
  int dl_f[M_MAX];

  bit load_active;
  int load_swaps;
  int swaps_done;
  int load_swap_cycle;
  bit load_at_swap;
  bit set_ready;
  int load_sets_left;
  int load_order[WORDS];
  int load_count;
  dir_e load_dir;
  int blk_re[WORDS][LANES];
  int blk_im[WORDS][LANES];
  int blk_exp[WORDS][2];
  int blk_gain[ROWS];
  bit re_swapped;

  typedef enum {
    B_IDLE,
    B_STEPS,
    B_WAIT,
    B_DRAIN
  } build_state_e;
  build_state_e bstate;
  int bld_k;
  bit bld_conj_now;
  int bld_step;
  bit bld_gaps;
  bit bld_tight;
  int last_step_cycle;
  int last_drain_cycle;
  int drain_start;
  bit drain_first;
  int gappy_builds;
  int bld_wait;
  int drain_count;
  int drain_total;
  logic drain_mode_now;
  int lo_re[ROWS][ROWS];
  int lo_im[ROWS][ROWS];
  int hi_re[ROWS][ROWS];
  int hi_im[ROWS][ROWS];
  int col_re[ROWS][LANES];
  int col_im[ROWS][LANES];

  // A load asked for after a swap holds its word 0 until the array has returned o_swap_done for
  // that swap, as the weight store does.
  task automatic start_load(input bit at_swap);
    load_active = 1'b1;
    load_at_swap = at_swap;
    load_count = 0;
    load_swaps = swaps;
    load_swap_cycle = cycle;
    load_dir = chance(50) ? DIR_UL : DIR_DL;
    // Uplink gains as the store sends them, zero with downlink words
    for (int k = 0; k < ROWS; k++) begin
      blk_gain[k] = load_dir == DIR_UL ? 32768 + int'(draw() % 32768) : 0;
    end
    for (int i = 0; i < WORDS; i++) begin
      load_order[i] = i;
      blk_exp[i][0] = draw_exp();
      blk_exp[i][1] = draw_exp();
      for (int n = 0; n < LANES; n++) begin
        blk_re[i][n] = draw16();
        blk_im[i][n] = draw16();
      end
    end
    // The store sends word 0 first
    for (int i = WORDS - 1; i > 1; i--) begin
      int j = 1 + int'(draw() % i);
      int t = load_order[i];
      load_order[i] = load_order[j];
      load_order[j] = t;
    end
  endtask

  // One load word into the shadow set of the model and onto the port
  task automatic load_word();
    int i = load_order[load_count];
    int shadow = 1 - active;
    if (load_count == 0 && load_at_swap) begin
      int gap = cycle - load_swap_cycle;
      if (first_word_gap == 0 || gap < first_word_gap) first_word_gap = gap;
      if (gap == 0) same_cycle_loads++;
    end
    for (int n = 0; n < LANES; n++) begin
      w_re[shadow][i][n] = blk_re[i][n];
      w_im[shadow][i][n] = blk_im[i][n];
    end
    w_exp[shadow][i][0] = blk_exp[i][0];
    w_exp[shadow][i][1] = blk_exp[i][1];
    w_gain[shadow][i/2] = blk_gain[i/2];
    set_dir[shadow] = load_dir;
    wload_valid <= 1'b1;
    wload_dir   <= load_dir;
    wload_index <= WORD_W'(i);
    for (int n = 0; n < LANES; n++) begin
      wload_data[n].re <= SAMPLE_W'(blk_re[i][n]);
      wload_data[n].im <= SAMPLE_W'(blk_im[i][n]);
    end
    wload_exp[0] <= EXP_W'(blk_exp[i][0]);
    wload_exp[1] <= EXP_W'(blk_exp[i][1]);
    wload_gain   <= GAIN_W'(blk_gain[i/2]);
    load_count++;
    load_words++;
    if (load_count == WORDS) begin
      load_active = 1'b0;
      set_ready   = 1'b1;
      loads++;
    end
  endtask

  task automatic start_re();
    logic [31:0] tag_bits;
    re_active = 1'b1;
    re_beat = 0;
    re_swapped = 1'b0;
    re_dir = set_dir[active];
    re_marker = chance(5);
    tag_bits = draw();
    re_tag = tag_bits[$bits(re_tag_t)-1:0];
    re_tag.marker = re_marker;
    if (re_marker) begin
      re_beats = 1;
      markers++;
    end else if (chance(70)) begin
      re_beats = 2;
    end else begin
      re_beats = 1;
    end
    for (int a = 0; a < M_MAX; a++) begin
      re_x_re[a] = draw16();
      re_x_im[a] = draw16();
    end
  endtask

  // One filter beat, with its expected result
  task automatic filter_beat(input bit swap);
    res_t e;
    int h = re_beat;
    bit first = re_beat == 0;
    bit last = re_beat == re_beats - 1;
    int x_re[LANES];
    int x_im[LANES];
    longint s_re[ROWS];
    longint s_im[ROWS];

    filt_valid <= 1'b1;
    filt_dir   <= re_dir;
    filt_half  <= 1'(h);
    filt_first <= first;
    filt_last  <= last;
    filt_swap  <= swap;
    filt_tag   <= re_tag;
    for (int n = 0; n < LANES; n++) begin
      if (re_dir == DIR_UL) begin
        x_re[n] = re_x_re[LANES*h+n];
        x_im[n] = re_x_im[LANES*h+n];
      end else begin
        // Layers in the low half, noise in the high half
        x_re[n] = n < HALF_LANES ? re_x_re[n] : draw16();
        x_im[n] = n < HALF_LANES ? re_x_im[n] : draw16();
      end
      filt_data[n].re <= SAMPLE_W'(x_re[n]);
      filt_data[n].im <= SAMPLE_W'(x_im[n]);
    end

    e = '0;
    e.due = cycle + 1 + ARRAY_FILT_LAT;
    e.dir = re_dir;
    e.half = 1'(h);
    e.last = last;
    e.tag = re_tag;
    e.swaps = swaps;
    e.load_words = load_words;
    if (swap) begin
      re_swapped = 1'b1;
      swap_done_due.push_back(cycle + 1 + SWAP_DONE_LAT);
    end

    if (re_dir == DIR_UL) begin
      ul_sums(active, h, x_re, x_im, s_re, s_im);
      if (first && !last) begin
        held_re = s_re;
        held_im = s_im;
      end
      if (last) begin
        longint y_re[ROWS];
        longint y_im[ROWS];
        int f_r[ROWS];
        for (int k = 0; k < ROWS; k++) begin
          if (re_beats == 1) begin
            y_re[k] = s_re[k];
            y_im[k] = s_im[k];
            f_r[k]  = w_exp[active][2*k][0];
          end else begin
            int f0 = w_exp[active][2*k][0];
            int f1 = w_exp[active][2*k+1][0];
            f_r[k] = f0 < f1 ? f0 : f1;
            if (f0 - f_r[k] >= ACC_W || f1 - f_r[k] >= ACC_W) big_shifts++;
            y_re[k] = rhu(held_re[k], f0 - f_r[k]) + rhu(s_re[k], f1 - f_r[k]);
            y_im[k] = rhu(held_im[k], f0 - f_r[k]) + rhu(s_im[k], f1 - f_r[k]);
          end
          e.data[k].re = ACC_W'(y_re[k]);
          e.data[k].im = ACC_W'(y_im[k]);
          e.exp[k] = EXP_W'(f_r[k]);
          e.gain[k] = GAIN_W'(w_gain[active][k]);
        end
        if (re_swapped) e.load_words = -1;
        if (!re_marker) begin
          if (re_beats == 1) one_beat_ul++;
          else two_beat_ul++;
          model_ul(active, re_beats == 2, re_x_re, re_x_im, y_re, y_im, f_r);
        end
      end
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        for (int hc = 0; hc < HALVES; hc++) begin
          int word = HALF_LANES * h + r;
          longint y_re = 0;
          longint y_im = 0;
          for (int k = 0; k < HALF_LANES; k++) begin
            int wr = w_re[active][word][HALF_LANES*hc+k];
            int wi = w_im[active][word][HALF_LANES*hc+k];
            y_re += longint'(wr) * x_re[k] - longint'(wi) * x_im[k];
            y_im += longint'(wr) * x_im[k] + longint'(wi) * x_re[k];
          end
          e.data[HALVES*r+hc].re = ACC_W'(y_re);
          e.data[HALVES*r+hc].im = ACC_W'(y_im);
          e.exp[HALVES*r+hc] = EXP_W'(w_exp[active][word][hc]);
          dl_y_re[LANES*h+HALVES*r+hc] = y_re;
          dl_y_im[LANES*h+HALVES*r+hc] = y_im;
          dl_f[LANES*h+HALVES*r+hc] = w_exp[active][word][hc];
        end
      end
      if (!re_marker) dl_passes++;
      if (last && !re_marker) begin
        model_dl(active, re_beats, re_x_re, re_x_im, dl_y_re, dl_y_im, dl_f);
      end
    end

    if (re_dir == DIR_DL || last) begin
      res_queue.push_back(e);
    end
    re_beat++;
    if (last) re_active = 1'b0;
  endtask

  // A new build: operands and the accumulators it leaves
  task automatic start_build();
    bld_k = builds_left == build_count ? 1 : 1 + int'(draw() % ROWS);
    bld_tight = tight || chance(30);
    bld_gaps = !bld_tight && (builds_left == build_count || chance(40));
    if (bld_gaps) gappy_builds++;
    bld_conj_now = chance(50);
    if (bld_conj_now) conj_builds++;
    bld_step = 0;
    for (int j = 0; j < ROWS; j++) begin
      for (int k = 0; k < ROWS; k++) begin
        lo_re[j][k] = draw16();
        lo_im[j][k] = draw16();
        hi_re[j][k] = draw16();
        hi_im[j][k] = draw16();
      end
      for (int m = 0; m < LANES; m++) begin
        col_re[j][m] = draw16();
        col_im[j][m] = draw16();
      end
    end
    for (int k = 0; k < ROWS; k++) begin
      for (int m = 0; m < LANES; m++) begin
        longint p_re;
        longint p_im;
        longint a_re = 0;
        longint a_im = 0;
        for (int j = 0; j < bld_k; j++) begin
          product(lo_re[j][k], lo_im[j][k], col_re[j][m], col_im[j][m], bld_conj_now, p_re, p_im);
          a_re += p_re;
          a_im += p_im;
        end
        a_re = rhu(a_re, 15);
        a_im = rhu(a_im, 15);
        for (int j = 0; j < bld_k; j++) begin
          product(hi_re[j][k], hi_im[j][k], col_re[j][m], col_im[j][m], bld_conj_now, p_re, p_im);
          a_re += p_re;
          a_im += p_im;
        end
        acc_re[k][m] = a_re;
        acc_im[k][m] = a_im;
      end
    end
    model_build();
  endtask

  function automatic void model_build();
    shortint lo [ ROWS*ROWS*2];
    shortint hi [ ROWS*ROWS*2];
    shortint col[ROWS*LANES*2];
    longint  acc[ROWS*LANES*2];
    for (int j = 0; j < ROWS; j++) begin
      for (int k = 0; k < ROWS; k++) begin
        lo[(j*ROWS+k)*2]   = shortint'(lo_re[j][k]);
        lo[(j*ROWS+k)*2+1] = shortint'(lo_im[j][k]);
        hi[(j*ROWS+k)*2]   = shortint'(hi_re[j][k]);
        hi[(j*ROWS+k)*2+1] = shortint'(hi_im[j][k]);
      end
      for (int m = 0; m < LANES; m++) begin
        col[(j*LANES+m)*2]   = shortint'(col_re[j][m]);
        col[(j*LANES+m)*2+1] = shortint'(col_im[j][m]);
      end
    end
    tb_array_model_build(bld_k, int'(bld_conj_now), lo, hi, col, acc);
    model_checks++;
    for (int k = 0; k < ROWS; k++) begin
      for (int m = 0; m < LANES; m++) begin
        if (acc[(k*LANES+m)*2] != acc_re[k][m] || acc[(k*LANES+m)*2+1] != acc_im[k][m]) begin
          $fatal(1, "build cell (%0d, %0d): model %0d %0d, testbench %0d %0d", k, m,
                 acc[(k*LANES+m)*2], acc[(k*LANES+m)*2+1], acc_re[k][m], acc_im[k][m]);
        end
      end
    end
  endfunction

  task automatic build_step();
    int j = bld_step % bld_k;
    bit high = bld_step >= bld_k;
    bld_valid <= 1'b1;
    bld_first <= j == 0;
    bld_high  <= high;
    bld_conj  <= bld_conj_now;
    for (int k = 0; k < ROWS; k++) begin
      bld_row[k].re <= SAMPLE_W'(high ? hi_re[j][k] : lo_re[j][k]);
      bld_row[k].im <= SAMPLE_W'(high ? hi_im[j][k] : lo_im[j][k]);
    end
    for (int m = 0; m < LANES; m++) begin
      bld_col[m].re <= SAMPLE_W'(col_re[j][m]);
      bld_col[m].im <= SAMPLE_W'(col_im[j][m]);
    end
    bld_step++;
  endtask

  // The first drain after a build at the earliest cycle, beside a filter beat, is the one that
  // shows a drain word read a stage early
  task automatic drain_request(input logic mode, input int index, input bit overlapped);
    drain_t e;
    drain_valid <= 1'b1;
    drain_mode  <= mode;
    drain_index <= KIDX_W'(index);
    e.due   = cycle + 1 + ARRAY_DRAIN_LAT;
    e.mode  = mode;
    e.index = KIDX_W'(index);
    for (int n = 0; n < LANES; n++) begin
      int r = mode ? n % HALF_LANES : index;
      int c = mode ? HALVES * index + n / HALF_LANES : n;
      e.data[n].re = ACC_W'(acc_re[r][c]);
      e.data[n].im = ACC_W'(acc_im[r][c]);
    end
    drain_queue.push_back(e);
    mode_drains[mode]++;
    if (drain_first && cycle - last_step_cycle == ARRAY_DRAIN_OFFSET) begin
      earliest_drains[mode]++;
      if (overlapped) earliest_beside_beat[mode]++;
      for (int g = 0; g < GROUPS; g++) begin
        if (mode || index / GROUP_ROWS == g) begin
          earliest_group_drains[mode][g]++;
          if (overlapped) earliest_group_beside[mode][g]++;
        end
      end
    end
    drain_first = 1'b0;
    last_drain_cycle = cycle;
    if (overlapped) overlapped_drains++;
  endtask

  // Monitor
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (rst_n) begin
      if (res_queue.size() != 0 && res_queue[0].due < cycle) begin
        $fatal(1, "cycle %0d: result due in cycle %0d missing", cycle, res_queue[0].due);
      end
      if (res_valid) begin
        res_t e;
        if (res_queue.size() == 0) $fatal(1, "cycle %0d: unexpected result", cycle);
        e = res_queue.pop_front();
        if (e.due != cycle) $fatal(1, "cycle %0d: result due in cycle %0d", cycle, e.due);
        if (res_dir != e.dir || res_half != e.half || res_last != e.last || res_tag != e.tag) begin
          $fatal(1, "cycle %0d: dir %0d half %0d last %0d tag %h, expected %0d %0d %0d %h", cycle,
                 res_dir, res_half, res_last, res_tag, e.dir, e.half, e.last, e.tag);
        end
        // Uplink gains, counting results whose set was swapped out and reloaded while they were in
        // flight, and results of the RE that swapped in their set
        if (e.dir == DIR_UL && !e.tag.marker) begin
          for (int k = 0; k < K_MAX; k++) begin
            if (res_gain[k] != e.gain[k]) begin
              $fatal(1, "cycle %0d: uplink lane %0d: gain %0d, expected %0d", cycle, k,
                     res_gain[k], e.gain[k]);
            end
          end
          gain_checks++;
          if (e.load_words < 0) begin
            swap_gain_checks++;
          end else if (swaps != e.swaps && load_words > e.load_words) begin
            stale_gain_checks++;
          end
        end
        // Every group's rows are checked in the same cycle, so a group whose results join the chain
        // late or early shows here
        if (!e.tag.marker) begin
          for (int g = 0; g < GROUPS; g++) begin
            bit nonzero;
            nonzero = 1'b0;
            for (int n = 0; n < LANES; n++) begin
              int row;
              row = e.dir == DIR_DL ? n / HALVES : n;
              if (row / GROUP_ROWS == g && (e.dir == DIR_DL || n < ROWS) && e.data[n] != '0) begin
                nonzero = 1'b1;
              end
            end
            if (nonzero) res_group_checks[g]++;
          end
          for (int n = 0; n < LANES; n++) begin
            if (res_data[n] != e.data[n] || res_exp[n] != e.exp[n]) begin
              $fatal(1, "cycle %0d: %s lane %0d: %0d %0d exp %0d, expected %0d %0d exp %0d", cycle,
                     e.dir == DIR_UL ? "uplink" : "downlink", n, $signed(res_data[n].re),
                     $signed(res_data[n].im), $signed(res_exp[n]), $signed(e.data[n].re),
                     $signed(e.data[n].im), $signed(e.exp[n]));
            end
          end
        end
        res_checked++;
      end

      // Swap-done pulses, each exactly SWAP_DONE_LAT after its swap beat reached the input
      if (swap_done_due.size() != 0 && swap_done_due[0] < cycle) begin
        $fatal(1, "cycle %0d: o_swap_done due in cycle %0d missing", cycle, swap_done_due[0]);
      end
      if (swap_done) begin
        if (swap_done_due.size() == 0) $fatal(1, "cycle %0d: o_swap_done without a swap", cycle);
        if (swap_done_due[0] != cycle) begin
          $fatal(1, "cycle %0d: o_swap_done due in cycle %0d", cycle, swap_done_due[0]);
        end
        void'(swap_done_due.pop_front());
        swap_pulses++;
      end

      if (drain_queue.size() != 0 && drain_queue[0].due < cycle) begin
        $fatal(1, "cycle %0d: drain due in cycle %0d missing", cycle, drain_queue[0].due);
      end
      if (drain_out_valid) begin
        drain_t e;
        if (drain_queue.size() == 0) $fatal(1, "cycle %0d: unexpected drain", cycle);
        e = drain_queue.pop_front();
        if (e.due != cycle) $fatal(1, "cycle %0d: drain due in cycle %0d", cycle, e.due);
        for (int n = 0; n < LANES; n++) begin
          if (drain_data[n] != e.data[n]) begin
            $fatal(1, "cycle %0d: drain mode %0d index %0d lane %0d: %0d %0d, expected %0d %0d",
                   cycle, e.mode, e.index, n, $signed(drain_data[n].re), $signed(drain_data[n].im),
                   $signed(e.data[n].re), $signed(e.data[n].im));
          end
        end
        for (int g = 0; g < GROUPS; g++) begin
          bit nonzero;
          nonzero = 1'b0;
          for (int n = 0; n < LANES; n++) begin
            int row;
            row = e.mode ? n % HALF_LANES : int'(e.index);
            if (row / GROUP_ROWS == g && e.data[n] != '0) nonzero = 1'b1;
          end
          if (nonzero) drain_group_checks[e.mode][g]++;
        end
        drain_checked++;
      end
    end
  end

  // Stimulus
  int seed;
  string name;
  bit swap;
  logic mode;
  bit filter_busy;
  bit beat_before;
  bit steps_done_now;
  bit after_steps;
  bit drains_done_now;
  bit build_now;
  bit re_now;

  // Port reset in the middle of traffic
  // Inputs at the reset edges carry random values, as units reset at the same edge may still show
  // a valid from before it. Whatever was in flight is dropped from the expected queues, so any
  // result, drain word or swap-done pulse from before the reset shows up as unexpected. The reset
  // changes a moment after the clock edge, because the simulator evaluates disable iff after the
  // edge's updates, and the checks at that edge must see the reset that the design sampled.
  task automatic cut_reset(input int edges);
    if (drain_queue.size() != 0 && res_queue.size() != 0) drain_resets++;
    if (bstate == B_STEPS && bld_step > 0) build_resets++;
    if (load_active && load_count > 0) load_resets++;
    if (edges == 1) short_resets++;
    cut_results += res_queue.size();
    cut_drains += drain_queue.size();
    cut_swaps += swap_done_due.size();
    resets++;
    rst_n <= #1 1'b0;
    repeat (edges) begin
      logic [3:0] valids = 4'(draw());
      filt_valid  <= valids[0];
      filt_swap   <= valids[1];
      bld_valid   <= valids[2] && !valids[0];
      wload_valid <= valids[3];
      drain_valid <= valids[1];
      if (valids != '0) inputs_in_reset++;
      filt_dir   <= dir_e'(draw() % 2);
      filt_first <= 1'(draw());
      filt_last  <= 1'(draw());
      filt_tag   <= $bits(re_tag_t)'(draw());
      for (int n = 0; n < LANES; n++) begin
        filt_data[n] <= $bits(cplx16_t)'(draw());
        bld_col[n] <= $bits(cplx16_t)'(draw());
        wload_data[n] <= $bits(cplx16_t)'(draw());
      end
      wload_index <= WORD_W'(draw());
      drain_index <= KIDX_W'(draw());
      @(posedge clk);
    end
    rst_n <= #1 1'b1;
    filt_valid <= 1'b0;
    filt_swap <= 1'b0;
    bld_valid <= 1'b0;
    wload_valid <= 1'b0;
    drain_valid <= 1'b0;

    // The array comes out of reset with set 0 active and nothing in flight
    res_queue.delete();
    drain_queue.delete();
    swap_done_due.delete();
    active = 0;
    have_active = 1'b0;
    set_ready = 1'b0;
    re_active = 1'b0;
    bstate = B_IDLE;
    last_drain_cycle = -ARRAY_BUILD_GAP;
    filter_busy = 1'b0;
    steps_done_now = 1'b0;
    swaps_done = swaps;
    start_load(1'b0);
    next_reset = cycle + 100 + int'(draw() % 150);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      state = state ^ (32'(seed) * 32'h85eb_ca6b);
    end
    if (!$value$plusargs("name=%s", name)) begin
      name = "array_random";
    end
    if (!$value$plusargs("mix=%s", mix)) begin
      mix = "random";
    end
    narrow = mix == "narrow";
    tight = mix == "tight";
    order = mix == "order";
    resets_on = mix == "reset";
    if (!narrow && !tight && !order && !resets_on && mix != "random") begin
      $fatal(1, "unknown mix %s", mix);
    end
    re_count = narrow ? 150 : resets_on ? 1000 : 600;
    build_count = tight ? 40 : resets_on ? 50 : 10;
    next_reset = 300;
    if (tb_array_model_linked() == 0) begin
      $fatal(1, "the reference model is not linked");
    end

    rst_n = 1'b0;
    filt_valid = 1'b0;
    filt_swap = 1'b0;
    wload_valid = 1'b0;
    bld_valid = 1'b0;
    drain_valid = 1'b0;
    active = 0;
    re_left = re_count;
    builds_left = build_count;
    load_sets_left = narrow ? 2 * re_count : re_count / 24;
    bstate = B_IDLE;
    last_drain_cycle = -ARRAY_BUILD_GAP;
    // The load check of the array input stands for lm_wstore's wait for o_swap_done, which this
    // mix leaves out on purpose
    if (order) $assertoff(0, u_dut.a_load_after_swap_done);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    start_load(1'b0);

    while (re_left > 0 || re_active || builds_left > 0 || bstate != B_IDLE) begin
      // Resets take turns to cut a drain run beside filter beats, a run of build steps and a swap
      // on its way to o_swap_done, and every fourth one holds for a few edges. After every other
      // reset a build starts at the first edge out of it.
      build_after_reset = 1'b0;
      if (resets_on && resets < RESETS && cycle >= next_reset && (resets % 3 == 0
          ? bstate == B_DRAIN && drain_queue.size() != 0 && res_queue.size() != 0
          : resets % 3 == 1 ? bstate == B_STEPS && bld_step > 0 : swap_done_due.size() != 0))
          begin
        cut_reset(resets % 4 == 3 ? 2 + int'(draw() % 3) : 1);
        build_after_reset = resets % 2 == 0 && builds_left > 0;
        if (build_after_reset) first_edge_builds++;
      end
      filt_valid  <= 1'b0;
      filt_swap   <= 1'b0;
      wload_valid <= 1'b0;
      bld_valid   <= 1'b0;
      drain_valid <= 1'b0;
      beat_before = filter_busy;
      filter_busy = 1'b0;
      after_steps = steps_done_now;
      steps_done_now = 1'b0;
      if (swap_done) swaps_done++;
      // The next pass pair's first step trails the last drain by at least ARRAY_BUILD_GAP
      build_now = bstate == B_IDLE && builds_left > 0 && !re_active
          && cycle - last_drain_cycle >= ARRAY_BUILD_GAP;
      re_now = re_left > 0 && (narrow ? set_ready : have_active || set_ready);

      // Build steps hold the array for 2K cycles
      if (bstate == B_STEPS) begin
        // Some builds pause between steps, which the array allows although lm_seq never does
        if (!bld_gaps || !chance(30)) begin
          build_step();
        end
        if (bld_step == 2 * bld_k) begin
          bstate = B_WAIT;
          bld_wait = ARRAY_DRAIN_OFFSET - 1 + (bld_tight || chance(50) ? 0 : int'(draw() % 4));
          last_step_cycle = cycle;
          drain_first = 1'b1;
          steps_done_now = 1'b1;
        end
      end else if (build_now && (bld_tight && cycle - last_drain_cycle == ARRAY_BUILD_GAP || tight
                                 || build_after_reset || chance(4))) begin
        if (cycle - last_drain_cycle == ARRAY_BUILD_GAP) back_to_back_builds++;
        if (beat_before) beat_before_build++;
        start_build();
        builds_left--;
        bstate = B_STEPS;
        build_step();
      end else if (re_active || re_now && (narrow || chance(75))) begin
        swap = 1'b0;
        if (after_steps) beat_after_build++;
        if (!re_active) begin
          // Swap on the first beat of a new RE once the shadow set is complete
          if (set_ready && (narrow || !have_active || chance(40))) begin
            swap = 1'b1;
            active = 1 - active;
            have_active = 1'b1;
            set_ready = 1'b0;
            swaps++;
            if (load_sets_left > 0) begin
              load_sets_left--;
              start_load(1'b1);
            end
          end
          start_re();
          re_left--;
        end
        if (re_beat == 0 || chance(80)) begin
          filter_beat(swap);
          filter_busy = 1'b1;
        end
      end

      // Drains, one word per request, beside filter beats
      drains_done_now = 1'b0;
      if (bstate == B_WAIT) begin
        if (bld_wait == 0) begin
          bstate = B_DRAIN;
          drain_count = 0;
          drain_mode_now = chance(50);
          // Each run of drains starts in the next group, so that every group has an earliest drain
          drain_start = (drain_start + GROUP_ROWS + 1) % ROWS;
          drain_total = chance(30) ? 2 * ROWS : ROWS;
          if (drain_total == 2 * ROWS) drain_orders[drain_mode_now]++;
        end else begin
          bld_wait--;
        end
      end else if (bstate == B_DRAIN && (bld_tight || chance(70))) begin
        mode = drain_count < ROWS ? drain_mode_now : !drain_mode_now;
        drain_request(mode, (drain_start + drain_count) % ROWS, filter_busy);
        drain_count++;
        if (drain_count == drain_total) begin
          bstate = B_IDLE;
          drains_done_now = 1'b1;
        end
      end

      // Loads into the shadow set. A complete shadow set is sometimes loaded again before its swap.
      if (load_active) begin
        if (load_count == 0 && swaps_done != load_swaps && !order) begin
          held_loads++;
        end else if (narrow || order || chance(60)) begin
          load_word();
        end
      end else if (set_ready && load_sets_left > 0 && chance(narrow ? 10 : 2)) begin
        set_ready = 1'b0;
        load_sets_left--;
        reloads++;
        start_load(1'b0);
      end

      @(posedge clk);
    end

    filt_valid  <= 1'b0;
    wload_valid <= 1'b0;
    bld_valid   <= 1'b0;
    drain_valid <= 1'b0;
    repeat (ARRAY_FILT_LAT + 4) @(posedge clk);
    if (res_queue.size() != 0 || drain_queue.size() != 0 || swap_done_due.size() != 0) begin
      $fatal(1, "%0d results, %0d drains and %0d swap-done pulses outstanding at the end",
             res_queue.size(), drain_queue.size(), swap_done_due.size());
    end

    $display("results %0d (uplink one-beat %0d, two-beat %0d, downlink passes %0d, markers %0d)",
             res_checked, one_beat_ul, two_beat_ul, dl_passes, markers);
    $display("alignments past the accumulator width %0d", big_shifts);
    $display("swaps %0d, loaded sets %0d, swap-done pulses %0d, each %0d cycles after its swap",
             swaps, loads, swap_pulses, SWAP_DONE_LAT);
    $display("uplink gain checks %0d (set reloaded in flight %0d, swapping RE %0d)", gain_checks,
             stale_gain_checks, swap_gain_checks);
    $display("builds %0d (conjugate %0d, with gaps %0d)", build_count, conj_builds, gappy_builds);
    $display("reloads %0d, load cycles held for o_swap_done %0d, fewest cycles swap to word 0 %0d",
             reloads, held_loads, first_word_gap);
    $display("builds %0d back to back, beat before the first step %0d, after the last step %0d",
             back_to_back_builds, beat_before_build, beat_after_build);
    $display("drains %0d (mode 0 %0d, mode 1 %0d, beside a beat %0d, earliest %0d and %0d)",
             drain_checked, mode_drains[0], mode_drains[1], overlapped_drains, earliest_drains[0],
             earliest_drains[1]);
    $display("earliest drains beside a beat %0d and %0d, two-mode drains from mode 0 %0d and 1 %0d",
             earliest_beside_beat[0], earliest_beside_beat[1], drain_orders[0], drain_orders[1]);
    for (int g = 0; g < GROUPS; g++) begin
      $display("group %0d: results %0d after %0d cycles, drains %0d and %0d after %0d cycles, %0d and %0d of them at the earliest cycle, %0d and %0d beside a beat",
               g, res_group_checks[g], ARRAY_FILT_LAT, drain_group_checks[0][g],
               drain_group_checks[1][g], ARRAY_DRAIN_LAT, earliest_group_drains[0][g],
               earliest_group_drains[1][g], earliest_group_beside[0][g],
               earliest_group_beside[1][g]);
    end
    $display("loads with word 0 in the cycle of their swap %0d", same_cycle_loads);
    if (resets_on) begin
      $display("resets %0d (one edge %0d, inputs at a reset edge %0d)", resets, short_resets,
               inputs_in_reset);
      $display("resets cutting drains and results %0d, build steps %0d, loads %0d", drain_resets,
               build_resets, load_resets);
      $display("cut results %0d, drain words %0d, swap-done pulses %0d", cut_results, cut_drains,
               cut_swaps);
      $display("builds from the first edge after a reset %0d", first_edge_builds);
      if (resets != RESETS || short_resets == 0 || short_resets == resets || drain_resets == 0
          || build_resets == 0 || load_resets == 0 || cut_drains == 0 || cut_swaps == 0
          || inputs_in_reset == 0 || first_edge_builds == 0) begin
        $fatal(1, "traffic missed a case: resets");
      end
    end
    $display("model comparisons %0d", model_checks);
    if (one_beat_ul == 0 || two_beat_ul == 0 || dl_passes == 0 || markers == 0 || swaps < 5
        || mode_drains[0] == 0 || mode_drains[1] == 0 || overlapped_drains == 0 || big_shifts == 0
        || conj_builds == 0 || conj_builds == build_count || swap_gain_checks == 0
        || !order && held_loads == 0 || reloads == 0) begin
      $fatal(1, "traffic missed a case");
    end
    if (!tight && (gappy_builds == 0 || gappy_builds == build_count)) begin
      $fatal(1, "traffic missed a case");
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (res_group_checks[g] == 0 || drain_group_checks[0][g] == 0
          || drain_group_checks[1][g] == 0) begin
        $fatal(1, "traffic missed a case: group %0d", g);
      end
      if (tight && (earliest_group_beside[0][g] == 0 || earliest_group_beside[1][g] == 0)) begin
        $fatal(1, "traffic missed a case: earliest drains of group %0d", g);
      end
    end
    if (order && same_cycle_loads == 0) begin
      $fatal(1, "traffic missed a case");
    end
    if (!tight && !narrow && stale_gain_checks == 0) begin
      $fatal(1, "traffic missed a case");
    end
    if (tight && (back_to_back_builds == 0 || beat_before_build == 0 || beat_after_build == 0
                  || earliest_drains[0] == 0 || earliest_drains[1] == 0
                  || earliest_beside_beat[0] == 0 || earliest_beside_beat[1] == 0
                  || drain_orders[0] == 0 || drain_orders[1] == 0)) begin
      $fatal(1, "traffic missed a case");
    end
    if (narrow && swaps < re_count - markers) begin
      $fatal(1, "narrow mix swapped %0d times for %0d REs", swaps, re_count);
    end
    $display("TEST PASSED %s", name);
    $finish;
  end

endmodule
