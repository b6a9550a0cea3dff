// Exact effective channel of the uplink filter rows
//
// For every row t(k) of an uplink block we form T[k][j] = sum_a t(k, a) H[a][j] over the layers
// j < K in exact integers, and from it the diagonal T[k][k], the interference I_k and the row
// power N_k. The block's H words are read once from the H store into a double-buffered copy of
// four banks (layer j in bank j mod 4), so each row word meets four H words per cycle. A row takes
// ceil(K/4) steps per antenna half, and its sums leave through a FIFO in layer order.
module lm_wbuild_probe
  import lm_pkg::*;
#(
    parameter int DIAG_W   = 40,
    parameter int INTF_W   = 82,
    parameter int ROWPOW_W = 38
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_blk_valid,
    output logic               o_blk_ready,
    input  logic [    M_W-1:0] i_blk_m,
    input  logic [    K_W-1:0] i_blk_k,
    input  logic [HSLOT_W-1:0] i_blk_slot,

    input  logic                i_row_valid,
    output logic                o_row_ready,
    input  cplx16_t [LANES-1:0] i_row_data,

    output logic                  o_hrd_valid,
    input  logic                  i_hrd_ready,
    output logic [   HSLOT_W-1:0] o_hrd_slot,
    output logic [    KIDX_W-1:0] o_hrd_layer,
    output logic                  o_hrd_half,
    input  logic [ANT_DATA_W-1:0] i_hrd_data,

    output logic                       o_sum_valid,
    input  logic                       i_sum_ready,
    output logic        [  KIDX_W-1:0] o_sum_layer,
    output logic                       o_sum_last,
    output logic signed [  DIAG_W-1:0] o_sum_diag_re,
    output logic signed [  DIAG_W-1:0] o_sum_diag_im,
    output logic        [  INTF_W-1:0] o_sum_intf,
    output logic        [ROWPOW_W-1:0] o_sum_norm
);

  // Step shape and buffers
  localparam int STEP_LAYERS = 4;
  localparam int GROUPS = K_MAX / STEP_LAYERS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int BANK_W = $clog2(STEP_LAYERS);
  localparam int HBUF_DEPTH = 2 * GROUPS * HALVES;
  localparam int HBUF_ADDR_W = $clog2(HBUF_DEPTH);
  localparam int ROW_SLOTS = 2;
  localparam int SUM_DEPTH = 16;
  localparam int OWED_W = $clog2(SUM_DEPTH + 1);

  // Number widths, all exact
  localparam int PRODUCT_W = 2 * SAMPLE_W;
  localparam int PAIR_W = PRODUCT_W + 1;
  localparam int PART_W = PAIR_W + $clog2(LANES);
  localparam int CROSS_W = PART_W + 1;
  localparam int MAG_W = CROSS_W - 1;
  localparam int PIECE_IN_W = MAG_W / 2;
  localparam int PIECE_W = 2 * PIECE_IN_W;
  localparam int COMPONENTS = 2 * STEP_LAYERS;
  localparam int PIECE_SUM_W = PIECE_W + 1 + $clog2(COMPONENTS);
  localparam int PIECE_ACC_W = PIECE_W + $clog2(COMPONENTS) + GROUP_W;
  localparam int MID_SHIFT = PIECE_IN_W + 1;
  localparam int HIGH_SHIFT = 2 * PIECE_IN_W;
  localparam int LOW_W = PIECE_ACC_W + MID_SHIFT + 1;
  localparam int INTF_FULL_W = PIECE_ACC_W + HIGH_SHIFT + 1;
  localparam int ROWPOW_FULL_W = PART_W;

  // Stage of each step after issue
  localparam int ST_PRODUCT = 1;
  localparam int ST_PART = ST_PRODUCT + 2 + $clog2(LANES);
  localparam int ST_MAG = ST_PART + 1;
  localparam int ST_PIECE = ST_MAG + 1;
  localparam int ST_ACC = ST_PIECE + 1 + $clog2(COMPONENTS);
  localparam int ST_LOW = ST_ACC + 1;
  localparam int ST_HIGH = ST_LOW + 1;
  localparam int ST_PUSH = ST_HIGH + 1;

  typedef struct packed {
    logic [M_W-1:0]     m;
    logic [K_W-1:0]     k;
    logic [HSLOT_W-1:0] slot;
  } blk_cfg_t;

  typedef struct packed {
    logic [KIDX_W-1:0]      layer;
    logic                   second_half;
    logic                   half_last;
    logic                   group_first;
    logic                   row_last;
    logic                   block_last;
    logic [STEP_LAYERS-1:0] live;
    logic [STEP_LAYERS-1:0] diag;
  } step_t;

  typedef struct packed {
    logic [KIDX_W-1:0]         layer;
    logic                      last;
    logic signed [CROSS_W-1:0] diag_re;
    logic signed [CROSS_W-1:0] diag_im;
    logic [INTF_FULL_W-1:0]    intf;
    logic [ROWPOW_FULL_W-1:0]  rowpow;
  } sum_t;

  function automatic logic last_half_of(input logic [M_W-1:0] m);
    return m > M_W'(LANES);
  endfunction

  function automatic logic [GROUP_W-1:0] last_group_of(input logic [K_W-1:0] k);
    return GROUP_W'(KIDX_W'(k - 1'b1) >> BANK_W);
  endfunction

  // Block entries, one per H buffer
  blk_cfg_t blk_cfg_r[2];
  logic [1:0] blk_busy_r;
  logic [1:0] blk_fetched_r;
  logic [1:0] blk_loaded_r;
  logic alloc_ptr_r;
  logic fetch_ptr_r;
  logic intake_ptr_r;
  logic issue_ptr_r;

  logic blk_accept;
  logic blk_free;
  logic fetch_done;
  logic load_done;
  logic load_entry;

  assign o_blk_ready = !blk_busy_r[alloc_ptr_r];
  assign blk_accept  = i_blk_valid && o_blk_ready;

  always_ff @(posedge i_clk) begin
    if (blk_accept) begin
      blk_cfg_r[alloc_ptr_r] <= '{m: i_blk_m, k: i_blk_k, slot: i_blk_slot};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_busy_r <= '0;
      blk_fetched_r <= '0;
      blk_loaded_r <= '0;
      alloc_ptr_r <= 1'b0;
    end else begin
      if (blk_accept) begin
        blk_busy_r[alloc_ptr_r] <= 1'b1;
        blk_fetched_r[alloc_ptr_r] <= 1'b0;
        blk_loaded_r[alloc_ptr_r] <= 1'b0;
        alloc_ptr_r <= !alloc_ptr_r;
      end
      if (fetch_done) begin
        blk_fetched_r[fetch_ptr_r] <= 1'b1;
      end
      if (load_done) begin
        blk_loaded_r[load_entry] <= 1'b1;
      end
      if (blk_free) begin
        blk_busy_r[issue_ptr_r]   <= 1'b0;
        blk_loaded_r[issue_ptr_r] <= 1'b0;
      end
    end
  end

  // H reads
  blk_cfg_t fetch_cfg;
  logic [KIDX_W-1:0] fetch_layer_r;
  logic fetch_half_r;
  logic fetch_grant;
  logic fetch_half_last;
  logic fetch_last;

  assign fetch_cfg = blk_cfg_r[fetch_ptr_r];
  assign o_hrd_valid = blk_busy_r[fetch_ptr_r] && !blk_fetched_r[fetch_ptr_r];
  assign o_hrd_slot = fetch_cfg.slot;
  assign o_hrd_layer = fetch_layer_r;
  assign o_hrd_half = fetch_half_r;
  assign fetch_grant = o_hrd_valid && i_hrd_ready;
  assign fetch_half_last = fetch_half_r == last_half_of(fetch_cfg.m);
  assign fetch_last = fetch_half_last && K_W'(fetch_layer_r) == fetch_cfg.k - 1'b1;
  assign fetch_done = fetch_grant && fetch_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ptr_r   <= 1'b0;
      fetch_layer_r <= '0;
      fetch_half_r  <= 1'b0;
    end else if (fetch_grant) begin
      fetch_half_r <= !fetch_half_last;
      if (fetch_last) begin
        fetch_layer_r <= '0;
        fetch_ptr_r   <= !fetch_ptr_r;
      end else if (fetch_half_last) begin
        fetch_layer_r <= fetch_layer_r + 1'b1;
      end
    end
  end

  // H returns, written into the bank of the layer
  logic [HRD_LAT-1:0] ret_valid_r;
  logic [HRD_LAT-1:0] ret_last_r;
  logic [HRD_LAT-1:0] ret_entry_r;
  logic [HRD_LAT-1:0][KIDX_W-1:0] ret_layer_r;
  logic [HRD_LAT-1:0] ret_half_r;
  logic [HBUF_ADDR_W-1:0] hbuf_waddr;
  logic [BANK_W-1:0] hbuf_wbank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= '0;
    end else begin
      ret_valid_r <= {ret_valid_r[HRD_LAT-2:0], fetch_grant};
    end
  end

  always_ff @(posedge i_clk) begin
    ret_last_r  <= {ret_last_r[HRD_LAT-2:0], fetch_last};
    ret_entry_r <= {ret_entry_r[HRD_LAT-2:0], fetch_ptr_r};
    ret_layer_r <= {ret_layer_r[HRD_LAT-2:0], fetch_layer_r};
    ret_half_r  <= {ret_half_r[HRD_LAT-2:0], fetch_half_r};
  end

  assign hbuf_wbank = ret_layer_r[HRD_LAT-1][BANK_W-1:0];
  assign hbuf_waddr = {
    ret_entry_r[HRD_LAT-1], ret_layer_r[HRD_LAT-1][BANK_W+:GROUP_W], ret_half_r[HRD_LAT-1]
  };
  assign load_done = ret_valid_r[HRD_LAT-1] && ret_last_r[HRD_LAT-1];
  assign load_entry = ret_entry_r[HRD_LAT-1];

  // Row intake, antennas at or beyond M cleared
  logic [M_W-1:0] intake_m;
  logic [K_W-1:0] intake_k;
  logic [KIDX_W-1:0] intake_layer_r;
  logic intake_half_r;
  logic intake_slot_r;
  logic intake_half_last;
  logic row_take;
  logic [ROW_SLOTS-1:0] row_full_r;
  cplx16_t [ROW_SLOTS-1:0][HALVES-1:0][LANES-1:0] row_words_r;
  cplx16_t [LANES-1:0] row_masked;

  assign intake_m = blk_cfg_r[intake_ptr_r].m;
  assign intake_k = blk_cfg_r[intake_ptr_r].k;
  assign o_row_ready = blk_busy_r[intake_ptr_r] && !row_full_r[intake_slot_r];
  assign row_take = i_row_valid && o_row_ready;
  assign intake_half_last = intake_half_r == last_half_of(intake_m);

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      row_masked[n] = M_W'(LANES * int'(intake_half_r) + n) < intake_m ? i_row_data[n] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_take) begin
      row_words_r[intake_slot_r][intake_half_r] <= row_masked;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_ptr_r   <= 1'b0;
      intake_layer_r <= '0;
      intake_half_r  <= 1'b0;
      intake_slot_r  <= 1'b0;
    end else if (row_take) begin
      intake_half_r <= !intake_half_last;
      if (intake_half_last) begin
        intake_slot_r <= !intake_slot_r;
        if (K_W'(intake_layer_r) == intake_k - 1'b1) begin
          intake_layer_r <= '0;
          intake_ptr_r   <= !intake_ptr_r;
        end else begin
          intake_layer_r <= intake_layer_r + 1'b1;
        end
      end
    end
  end

  // Step issue
  logic [M_W-1:0] issue_m;
  logic [K_W-1:0] issue_k;
  logic [KIDX_W-1:0] issue_layer_r;
  logic [GROUP_W-1:0] issue_group_r;
  logic issue_half_r;
  logic issue_slot_r;
  logic [OWED_W-1:0] rows_owed_r;
  logic issue;
  logic issue_row_first;
  logic issue_half_last;
  logic issue_row_last;
  logic row_done;
  logic sum_pop;
  step_t issue_step;

  assign issue_m = blk_cfg_r[issue_ptr_r].m;
  assign issue_k = blk_cfg_r[issue_ptr_r].k;
  assign issue_row_first = issue_group_r == '0 && !issue_half_r;
  assign issue_half_last = issue_half_r == last_half_of(issue_m);
  assign issue_row_last = issue_half_last && issue_group_r == last_group_of(issue_k);

  // A row is started only when the output FIFO has room for it beside every row still in flight,
  // so the step pipeline never has to stop.
  assign issue = blk_loaded_r[issue_ptr_r] && row_full_r[issue_slot_r]
      && (!issue_row_first || rows_owed_r < OWED_W'(SUM_DEPTH));
  assign row_done = issue && issue_row_last;
  assign blk_free = row_done && K_W'(issue_layer_r) == issue_k - 1'b1;

  always_comb begin
    issue_step = '0;
    issue_step.layer = issue_layer_r;
    issue_step.second_half = issue_half_r;
    issue_step.half_last = issue_half_last;
    issue_step.group_first = issue_group_r == '0;
    issue_step.row_last = issue_row_last;
    issue_step.block_last = issue_row_last && K_W'(issue_layer_r) == issue_k - 1'b1;
    for (int i = 0; i < STEP_LAYERS; i++) begin
      issue_step.live[i] = K_W'({issue_group_r, BANK_W'(i)}) < issue_k;
      issue_step.diag[i] = {issue_group_r, BANK_W'(i)} == issue_layer_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_ptr_r   <= 1'b0;
      issue_layer_r <= '0;
      issue_group_r <= '0;
      issue_half_r  <= 1'b0;
      issue_slot_r  <= 1'b0;
    end else if (issue) begin
      issue_half_r <= !issue_half_last;
      if (issue_row_last) begin
        issue_group_r <= '0;
        issue_slot_r  <= !issue_slot_r;
        if (blk_free) begin
          issue_layer_r <= '0;
          issue_ptr_r   <= !issue_ptr_r;
        end else begin
          issue_layer_r <= issue_layer_r + 1'b1;
        end
      end else if (issue_half_last) begin
        issue_group_r <= issue_group_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_full_r  <= '0;
      rows_owed_r <= '0;
    end else begin
      for (int s = 0; s < ROW_SLOTS; s++) begin
        if (row_take && intake_half_last && intake_slot_r == 1'(s)) row_full_r[s] <= 1'b1;
        if (row_done && issue_slot_r == 1'(s)) row_full_r[s] <= 1'b0;
      end
      rows_owed_r <= rows_owed_r + OWED_W'(issue && issue_row_first) - OWED_W'(sum_pop);
    end
  end

  // Step line
  logic [ST_PUSH:ST_PRODUCT] step_valid_r;
  step_t step_r[ST_PRODUCT:ST_PUSH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= '0;
    end else begin
      step_valid_r <= {step_valid_r[ST_PUSH-1:ST_PRODUCT], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    step_r[ST_PRODUCT] <= issue_step;
    for (int s = ST_PRODUCT + 1; s <= ST_PUSH; s++) step_r[s] <= step_r[s-1];
  end

  // H banks
  logic [HBUF_ADDR_W-1:0] hbuf_raddr;
  cplx16_t [STEP_LAYERS-1:0][LANES-1:0] h_words;
  cplx16_t [LANES-1:0] row_word_r;

  assign hbuf_raddr = {issue_ptr_r, issue_group_r, issue_half_r};

  for (genvar b = 0; b < STEP_LAYERS; b++) begin : g_bank
    lm_ram_1r1w #(
        .DEPTH(HBUF_DEPTH),
        .WIDTH(ANT_DATA_W)
    ) u_hbuf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_wen  (ret_valid_r[HRD_LAT-1] && hbuf_wbank == BANK_W'(b)),
        .i_waddr(hbuf_waddr),
        .i_wdata(i_hrd_data),
        .i_ren  (issue),
        .i_raddr(hbuf_raddr),
        .o_rdata(h_words[b])
    );
  end

  always_ff @(posedge i_clk) begin
    row_word_r <= row_words_r[issue_slot_r][issue_half_r];
  end

  // Products, then complex pairs
  logic signed [PRODUCT_W-1:0] re_re_r[STEP_LAYERS][LANES];
  logic signed [PRODUCT_W-1:0] im_im_r[STEP_LAYERS][LANES];
  logic signed [PRODUCT_W-1:0] re_im_r[STEP_LAYERS][LANES];
  logic signed [PRODUCT_W-1:0] im_re_r[STEP_LAYERS][LANES];
  logic signed [PRODUCT_W-1:0] row_re_sq_r[LANES];
  logic signed [PRODUCT_W-1:0] row_im_sq_r[LANES];
  logic signed [PAIR_W-1:0] pair_re_r[STEP_LAYERS][LANES];
  logic signed [PAIR_W-1:0] pair_im_r[STEP_LAYERS][LANES];
  logic signed [PAIR_W-1:0] lane_pow_r[LANES];

  for (genvar n = 0; n < LANES; n++) begin : g_lane
    for (genvar b = 0; b < STEP_LAYERS; b++) begin : g_layer
      always_ff @(posedge i_clk) begin
        re_re_r[b][n] <= row_word_r[n].re * h_words[b][n].re;
        im_im_r[b][n] <= row_word_r[n].im * h_words[b][n].im;
        re_im_r[b][n] <= row_word_r[n].re * h_words[b][n].im;
        im_re_r[b][n] <= row_word_r[n].im * h_words[b][n].re;
      end

      always_ff @(posedge i_clk) begin
        pair_re_r[b][n] <= PAIR_W'(re_re_r[b][n]) - PAIR_W'(im_im_r[b][n]);
        pair_im_r[b][n] <= PAIR_W'(re_im_r[b][n]) + PAIR_W'(im_re_r[b][n]);
      end
    end

    always_ff @(posedge i_clk) begin
      row_re_sq_r[n] <= row_word_r[n].re * row_word_r[n].re;
      row_im_sq_r[n] <= row_word_r[n].im * row_word_r[n].im;
      lane_pow_r[n]  <= PAIR_W'(row_re_sq_r[n]) + PAIR_W'(row_im_sq_r[n]);
    end
  end

  // Antenna sums
  logic signed [PART_W-1:0] part_re  [STEP_LAYERS];
  logic signed [PART_W-1:0] part_im  [STEP_LAYERS];
  logic signed [PART_W-1:0] part_pow;

  for (genvar b = 0; b < STEP_LAYERS; b++) begin : g_part
    lm_gram_tree #(
        .TERMS(LANES),
        .IN_W (PAIR_W)
    ) u_tree_re (
        .i_clk  (i_clk),
        .i_terms(pair_re_r[b]),
        .o_sum  (part_re[b])
    );

    lm_gram_tree #(
        .TERMS(LANES),
        .IN_W (PAIR_W)
    ) u_tree_im (
        .i_clk  (i_clk),
        .i_terms(pair_im_r[b]),
        .o_sum  (part_im[b])
    );
  end

  lm_gram_tree #(
      .TERMS(LANES),
      .IN_W (PAIR_W)
  ) u_tree_pow (
      .i_clk  (i_clk),
      .i_terms(lane_pow_r),
      .o_sum  (part_pow)
  );

  // Halves added, T of four layers and the row power
  logic part_valid;
  logic part_second;
  logic part_row_pow;
  logic signed [PART_W-1:0] first_re_r[STEP_LAYERS];
  logic signed [PART_W-1:0] first_im_r[STEP_LAYERS];
  logic signed [CROSS_W-1:0] cross_re_r[STEP_LAYERS];
  logic signed [CROSS_W-1:0] cross_im_r[STEP_LAYERS];
  logic signed [PART_W-1:0] first_pow_r;
  logic signed [CROSS_W-1:0] row_pow;
  logic signed [CROSS_W-1:0] row_pow_r;
  logic signed [CROSS_W-1:0] pow_line_r[ST_MAG:ST_PUSH];

  assign part_valid   = step_valid_r[ST_PART];
  assign part_second  = step_r[ST_PART].second_half;
  assign part_row_pow = step_r[ST_PART].group_first && step_r[ST_PART].half_last;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < STEP_LAYERS; b++) begin
      if (part_valid && !step_r[ST_PART].half_last) begin
        first_re_r[b] <= part_re[b];
        first_im_r[b] <= part_im[b];
      end
      cross_re_r[b] <= CROSS_W'(part_re[b]) + (part_second ? CROSS_W'(first_re_r[b]) : '0);
      cross_im_r[b] <= CROSS_W'(part_im[b]) + (part_second ? CROSS_W'(first_im_r[b]) : '0);
    end
  end

  assign row_pow = CROSS_W'(part_pow) + (part_second ? CROSS_W'(first_pow_r) : '0);

  always_ff @(posedge i_clk) begin
    if (part_valid && step_r[ST_PART].group_first) begin
      if (!step_r[ST_PART].half_last) first_pow_r <= part_pow;
      else row_pow_r <= row_pow;
    end
  end

  always_ff @(posedge i_clk) begin
    pow_line_r[ST_MAG] <= part_row_pow ? row_pow : row_pow_r;
    for (int s = ST_MAG + 1; s <= ST_PUSH; s++) pow_line_r[s] <= pow_line_r[s-1];
  end

  // Magnitudes for the interference, the diagonal kept apart
  logic mag_valid;
  logic [MAG_W-1:0] mag_r[COMPONENTS];
  logic signed [CROSS_W-1:0] diag_re;
  logic signed [CROSS_W-1:0] diag_im;
  logic signed [CROSS_W-1:0] diag_re_r;
  logic signed [CROSS_W-1:0] diag_im_r;
  logic signed [CROSS_W-1:0] diag_re_line_r[ST_PIECE:ST_PUSH];
  logic signed [CROSS_W-1:0] diag_im_line_r[ST_PIECE:ST_PUSH];
  logic diag_here;

  assign mag_valid = step_valid_r[ST_MAG];

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [CROSS_W-1:0] x);
    return MAG_W'(x < 0 ? -x : x);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < STEP_LAYERS; b++) begin
      if (step_r[ST_MAG].live[b] && !step_r[ST_MAG].diag[b]) begin
        mag_r[2*b]   <= magnitude(cross_re_r[b]);
        mag_r[2*b+1] <= magnitude(cross_im_r[b]);
      end else begin
        mag_r[2*b]   <= '0;
        mag_r[2*b+1] <= '0;
      end
    end
  end

  always_comb begin
    diag_here = step_r[ST_MAG].half_last && step_r[ST_MAG].diag != '0;
    diag_re   = '0;
    diag_im   = '0;
    for (int b = 0; b < STEP_LAYERS; b++) begin
      if (step_r[ST_MAG].diag[b]) begin
        diag_re = cross_re_r[b];
        diag_im = cross_im_r[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mag_valid && diag_here) begin
      diag_re_r <= diag_re;
      diag_im_r <= diag_im;
    end
    diag_re_line_r[ST_PIECE] <= diag_here ? diag_re : diag_re_r;
    diag_im_line_r[ST_PIECE] <= diag_here ? diag_im : diag_im_r;
    for (int s = ST_PIECE + 1; s <= ST_PUSH; s++) begin
      diag_re_line_r[s] <= diag_re_line_r[s-1];
      diag_im_line_r[s] <= diag_im_line_r[s-1];
    end
  end

  // Squares in three pieces: |x|^2 = high^2 2^38 + high low 2^20 + low^2
  logic signed [PIECE_W:0] piece_high_r[COMPONENTS];
  logic signed [PIECE_W:0] piece_mid_r [COMPONENTS];
  logic signed [PIECE_W:0] piece_low_r [COMPONENTS];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      logic [PIECE_W-1:0] high;
      logic [PIECE_W-1:0] low;
      high = PIECE_W'(mag_r[c][PIECE_IN_W+:PIECE_IN_W]);
      low  = PIECE_W'(mag_r[c][PIECE_IN_W-1:0]);
      piece_high_r[c] <= (PIECE_W + 1)'(high * high);
      piece_mid_r[c]  <= (PIECE_W + 1)'(high * low);
      piece_low_r[c]  <= (PIECE_W + 1)'(low * low);
    end
  end

  logic signed [PIECE_SUM_W-1:0] sum_high;
  logic signed [PIECE_SUM_W-1:0] sum_mid;
  logic signed [PIECE_SUM_W-1:0] sum_low;

  lm_gram_tree #(
      .TERMS(COMPONENTS),
      .IN_W (PIECE_W + 1)
  ) u_tree_high (
      .i_clk  (i_clk),
      .i_terms(piece_high_r),
      .o_sum  (sum_high)
  );

  lm_gram_tree #(
      .TERMS(COMPONENTS),
      .IN_W (PIECE_W + 1)
  ) u_tree_mid (
      .i_clk  (i_clk),
      .i_terms(piece_mid_r),
      .o_sum  (sum_mid)
  );

  lm_gram_tree #(
      .TERMS(COMPONENTS),
      .IN_W (PIECE_W + 1)
  ) u_tree_low (
      .i_clk  (i_clk),
      .i_terms(piece_low_r),
      .o_sum  (sum_low)
  );

  // Interference over the groups of a row, kept as three pieces
  logic [PIECE_ACC_W-1:0] acc_high_r;
  logic [PIECE_ACC_W-1:0] acc_mid_r;
  logic [PIECE_ACC_W-1:0] acc_low_r;

  always_ff @(posedge i_clk) begin
    if (step_valid_r[ST_ACC] && step_r[ST_ACC].half_last) begin
      acc_high_r <= PIECE_ACC_W'(sum_high) + (step_r[ST_ACC].group_first ? '0 : acc_high_r);
      acc_mid_r  <= PIECE_ACC_W'(sum_mid) + (step_r[ST_ACC].group_first ? '0 : acc_mid_r);
      acc_low_r  <= PIECE_ACC_W'(sum_low) + (step_r[ST_ACC].group_first ? '0 : acc_low_r);
    end
  end

  // Pieces joined over two stages, each add at most 44 bits wide
  logic [LOW_W-1:0] joined_low_r;
  logic [PIECE_ACC_W-1:0] joined_high_r;
  logic [INTF_FULL_W-1:0] intf_r;

  always_ff @(posedge i_clk) begin
    joined_low_r <= {
      (LOW_W - MID_SHIFT)'(acc_low_r[PIECE_ACC_W-1:MID_SHIFT]) + (LOW_W - MID_SHIFT)'(acc_mid_r),
      acc_low_r[MID_SHIFT-1:0]
    };
    joined_high_r <= acc_high_r;
  end

  always_ff @(posedge i_clk) begin
    intf_r <= {
      (INTF_FULL_W - HIGH_SHIFT)'(joined_low_r[LOW_W-1:HIGH_SHIFT])
          + (INTF_FULL_W - HIGH_SHIFT)'(joined_high_r),
      joined_low_r[HIGH_SHIFT-1:0]
    };
  end

  // Output FIFO
  logic sum_push;
  logic sum_push_ready;
  sum_t sum_in;
  sum_t sum_out;
  logic [$clog2(SUM_DEPTH+1)-1:0] unused_sum_count;

  assign sum_push = step_valid_r[ST_PUSH] && step_r[ST_PUSH].row_last;
  assign sum_in = '{
          layer: step_r[ST_PUSH].layer,
          last: step_r[ST_PUSH].block_last,
          diag_re: diag_re_line_r[ST_PUSH],
          diag_im: diag_im_line_r[ST_PUSH],
          intf: intf_r,
          rowpow: ROWPOW_FULL_W'(pow_line_r[ST_PUSH])
      };

  lm_fifo #(
      .WIDTH  ($bits(sum_t)),
      .DEPTH  (SUM_DEPTH),
      .USE_RAM(1'b0)
  ) u_sums (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sum_push),
      .o_ready(sum_push_ready),
      .i_data (sum_in),
      .o_valid(o_sum_valid),
      .i_ready(i_sum_ready),
      .o_data (sum_out),
      .o_count(unused_sum_count)
  );

  assign sum_pop = o_sum_valid && i_sum_ready;
  assign o_sum_layer = sum_out.layer;
  assign o_sum_last = sum_out.last;
  assign o_sum_diag_re = DIAG_W'(sum_out.diag_re);
  assign o_sum_diag_im = DIAG_W'(sum_out.diag_im);
  assign o_sum_intf = INTF_W'(sum_out.intf);
  assign o_sum_norm = ROWPOW_W'(sum_out.rowpow);

  // Assertions
`ifndef SYNTHESIS
  initial begin
    a_result_widths :
    assert (DIAG_W >= CROSS_W && INTF_W >= INTF_FULL_W && ROWPOW_W >= ROWPOW_FULL_W)
    else $fatal(1, "lm_wbuild_probe: result ports narrower than the exact sums");
  end

  logic [KIDX_W-1:0] out_layer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_layer_r <= '0;
    end else if (sum_pop) begin
      out_layer_r <= o_sum_last ? '0 : out_layer_r + 1'b1;
    end
  end

  a_blk_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_valid |->
      i_blk_k != '0 && i_blk_k <= K_W'(K_MAX) && i_blk_m != '0 && i_blk_m <= M_W'(M_MAX)
      && M_W'(i_blk_k) <= i_blk_m)
  else $error("lm_wbuild_probe: block with M %0d and K %0d", i_blk_m, i_blk_k);

  a_blk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && !o_blk_ready |=> i_blk_valid && $stable(
      {i_blk_m, i_blk_k, i_blk_slot}
  ))
  else $error("lm_wbuild_probe: block start withdrawn or changed while stalled");

  a_row_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid && !o_row_ready |=> i_row_valid && $stable(
      i_row_data
  ))
  else $error("lm_wbuild_probe: row word withdrawn or changed while stalled");

  a_hrd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hrd_valid && !i_hrd_ready |=> o_hrd_valid && $stable(
      {o_hrd_slot, o_hrd_layer, o_hrd_half}
  ))
  else $error("lm_wbuild_probe: H read withdrawn or changed before its grant");

  a_sum_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sum_valid && !i_sum_ready |=> o_sum_valid && $stable(
      sum_out
  ))
  else $error("lm_wbuild_probe: sum withdrawn or changed while stalled");

  a_sum_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sum_valid |-> o_sum_layer == out_layer_r)
  else $error("lm_wbuild_probe: sum of layer %0d, expected %0d", o_sum_layer, out_layer_r);

  a_sum_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_push |-> sum_push_ready)
  else $error("lm_wbuild_probe: sum pushed into a full FIFO");

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rows_owed_r <= OWED_W'(SUM_DEPTH))
  else $error("lm_wbuild_probe: %0d rows owed", rows_owed_r);

  a_h_write_unloaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_valid_r[HRD_LAT-1] |-> blk_busy_r[load_entry] && !blk_loaded_r[load_entry])
  else $error("lm_wbuild_probe: H word written into a buffer in use");

  a_issue_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> blk_busy_r[issue_ptr_r] && K_W'(issue_layer_r) < issue_k)
  else $error("lm_wbuild_probe: step issued outside a block");
`endif

endmodule
