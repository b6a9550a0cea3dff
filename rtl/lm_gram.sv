// Gram unit with the H store, loading, normalization and FP32 conversion
//
// We write each block's H beats into its H store slot for lm_wbuild and, a layer at a time,
// into one of four areas of the column buffer. The energy of each layer is summed as its beats
// arrive, so the dead mask and the normalization exponent are ready when the last beat has
// landed. A filled block then streams its 136 upper-triangle entries in row order through the
// MAC tree and the FP32 conversion, one per clock, while the next blocks fill. Its 16 diagonal
// entries also pass a conversion without the loading and go to lm_wbuild as N_j.
module lm_gram
  import lm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job cancel bits
    input logic [JOBS-1:0] i_job_cancel,

    // Block tokens
    input  logic      i_blk_valid,
    output logic      o_blk_ready,
    input  blk_info_t i_blk_info,

    // H beats
    input  logic                  i_hbeat_valid,
    output logic                  o_hbeat_ready,
    input  logic [   HSLOT_W-1:0] i_hbeat_slot,
    input  logic [   HBEAT_W-1:0] i_hbeat_index,
    input  logic [AXI_DATA_W-1:0] i_hbeat_data,
    input  logic                  i_hbeat_err,
    input  logic                  i_hbeat_last,

    // Matrix to lm_chol
    output logic      o_mat_valid,
    input  logic      i_mat_ready,
    output logic      o_mat_first,
    output logic      o_mat_last,
    output blk_info_t o_mat_info,
    output cplx_fp_t  o_mat_data,

    // Unloaded diagonal to lm_wbuild
    output logic       o_diag_valid,
    output diag_beat_t o_diag_beat,

    // H store read
    input  logic                  i_hrd_valid,
    input  logic [   HSLOT_W-1:0] i_hrd_slot,
    input  logic [    KIDX_W-1:0] i_hrd_layer,
    input  logic                  i_hrd_half,
    output logic [ANT_DATA_W-1:0] o_hrd_data,

    // Status events
    output logic                    o_stat_valid,
    output logic        [JOB_W-1:0] o_stat_job,
    output stat_flags_t             o_stat_flags
);

  // Sizes
  localparam int AREAS = 4;
  localparam int AREA_W = $clog2(AREAS);
  localparam int AREA_COUNT_W = $clog2(AREAS + 1);
  localparam int COL_DEPTH = AREAS * K_MAX;
  localparam int COL_ADDR_W = AREA_W + KIDX_W;
  localparam int COL_W = M_MAX * CPLX_W;
  localparam int MAC_LAT = 2 + $clog2(M_MAX);
  localparam int CVT_LAT = 4;
  localparam int PIPE_LAT = 1 + MAC_LAT + CVT_LAT;

  // Every issued entry holds a credit until it leaves the output FIFO. Full rate needs
  // PIPE_LAT + 2 credits, and the FIFO depth is kept a power of two.
  localparam int OUT_DEPTH = 2 ** $clog2(PIPE_LAT + 2);
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [KIDX_W-1:0] LAST_INDEX = KIDX_W'(K_MAX - 1);

  typedef struct packed {
    blk_info_t info;
    logic      poison;
  } filled_t;

  typedef struct packed {
    logic [GRAM_W-1:0] max;
    logic [K_MAX-1:0]  dead;
  } energy_t;

  typedef struct packed {
    logic first;
    logic last;
    cplx_fp_t data;
  } mat_beat_t;

  typedef struct packed {
    logic first;
    logic last;
    logic diag;
    logic read;
    logic one;
    logic norm;
    logic parity;
  } entry_tag_t;

  typedef struct packed {
    logic [31:0]       load;
    logic [NORM_W-1:0] shift;
  } block_param_t;

  function automatic logic [31:0] loading_of(input alg_e alg, input job_load_t load);
    case (alg)
      ALG_MMSE: loading_of = load.noise_var;
      ALG_RZF:  loading_of = load.reg_term;
      default:  loading_of = '0;
    endcase
  endfunction

  function automatic logic [NORM_W-1:0] top_bit(input logic [GRAM_W-1:0] value);
    top_bit = '0;
    for (int bit_index = 0; bit_index < GRAM_W; bit_index++) begin
      if (value[bit_index]) begin
        top_bit = NORM_W'(bit_index);
      end
    end
  endfunction

  // Token FIFO, behind a register slice so that ready leaves a flop
  logic token_in_valid;
  logic token_in_ready;
  blk_info_t token_in;
  logic token_valid;
  logic token_take;
  blk_info_t token_head;
  logic [M_W-1:0] token_m;
  logic [K_W-1:0] token_k;
  logic [$clog2(HSLOTS+1)-1:0] token_count;

  lm_skid #(
      .WIDTH($bits(blk_info_t))
  ) u_token_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_blk_valid),
      .o_ready(o_blk_ready),
      .i_data (i_blk_info),
      .o_valid(token_in_valid),
      .i_ready(token_in_ready),
      .o_data (token_in)
  );

  lm_fifo #(
      .WIDTH($bits(blk_info_t)),
      .DEPTH(HSLOTS)
  ) u_token_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(token_in_valid),
      .o_ready(token_in_ready),
      .i_data (token_in),
      .o_valid(token_valid),
      .i_ready(token_take),
      .o_data (token_head),
      .o_count(token_count)
  );

  assign token_m = token_head.cfg.m;
  assign token_k = token_head.cfg.k;

  // Fill
  blk_info_t fill_token_r;
  logic fill_busy;
  logic fill_done;
  logic fill_poison;
  logic [AREA_COUNT_W-1:0] areas_used_r;
  logic area_release;
  logic col_write;
  logic [COL_ADDR_W-1:0] col_waddr;
  logic [COL_W-1:0] col_wdata;
  logic energy_valid;
  energy_t energy_result;

  assign token_take = token_valid && !fill_busy && areas_used_r != AREA_COUNT_W'(AREAS);

  // H beats, behind a register slice so that ready leaves a flop
  typedef struct packed {
    logic [HSLOT_W-1:0]    slot;
    logic [HBEAT_W-1:0]    index;
    logic [AXI_DATA_W-1:0] data;
    logic                  err;
    logic                  last;
  } hbeat_t;

  hbeat_t hbeat_in;
  hbeat_t hbeat;
  logic   hbeat_valid;
  logic   hbeat_ready;

  assign hbeat_in.slot  = i_hbeat_slot;
  assign hbeat_in.index = i_hbeat_index;
  assign hbeat_in.data  = i_hbeat_data;
  assign hbeat_in.err   = i_hbeat_err;
  assign hbeat_in.last  = i_hbeat_last;

  lm_skid #(
      .WIDTH($bits(hbeat_t))
  ) u_hbeat_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_hbeat_valid),
      .o_ready(o_hbeat_ready),
      .i_data (hbeat_in),
      .o_valid(hbeat_valid),
      .i_ready(hbeat_ready),
      .o_data (hbeat)
  );

  always_ff @(posedge i_clk) begin
    if (token_take) begin
      fill_token_r <= token_head;
    end
  end

  lm_gram_fill #(
      .AREAS(AREAS)
  ) u_fill (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (token_take),
      .i_m           (token_m),
      .i_k           (token_k),
      .i_slot        (token_head.slot),
      .o_busy        (fill_busy),
      .o_done        (fill_done),
      .o_poison      (fill_poison),
      .i_hbeat_valid (hbeat_valid),
      .o_hbeat_ready (hbeat_ready),
      .i_hbeat_slot  (hbeat.slot),
      .i_hbeat_index (hbeat.index),
      .i_hbeat_data  (hbeat.data),
      .i_hbeat_err   (hbeat.err),
      .i_hbeat_last  (hbeat.last),
      .i_hrd_valid   (i_hrd_valid),
      .i_hrd_slot    (i_hrd_slot),
      .i_hrd_layer   (i_hrd_layer),
      .i_hrd_half    (i_hrd_half),
      .o_hrd_data    (o_hrd_data),
      .o_col_write   (col_write),
      .o_col_addr    (col_waddr),
      .o_col_data    (col_wdata),
      .o_energy_valid(energy_valid),
      .o_energy_max  (energy_result.max),
      .o_energy_dead (energy_result.dead)
  );

  // Column buffer areas
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      areas_used_r <= '0;
    end else begin
      areas_used_r <= areas_used_r + AREA_COUNT_W'(token_take) - AREA_COUNT_W'(area_release);
    end
  end

  // Column buffer
  logic col_read;
  logic [COL_ADDR_W-1:0] col_raddr;
  cplx16_t [M_MAX-1:0] col_rdata;

  lm_ram_1r1w #(
      .DEPTH(COL_DEPTH),
      .WIDTH(COL_W)
  ) u_columns (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (col_write),
      .i_waddr(col_waddr),
      .i_wdata(col_wdata),
      .i_ren  (col_read),
      .i_raddr(col_raddr),
      .o_rdata(col_rdata)
  );

  // Filled blocks
  logic filled_push;
  logic filled_ready;
  logic filled_valid;
  filled_t filled_in;
  filled_t filled_head;
  logic [$clog2(AREAS+1)-1:0] filled_count;
  logic energy_ready;
  logic energy_head_valid;
  energy_t energy_head;
  logic [$clog2(AREAS+1)-1:0] energy_count;
  logic diag_take;

  assign filled_push = fill_done;
  assign filled_in.info = fill_token_r;
  assign filled_in.poison = fill_poison;

  lm_fifo #(
      .WIDTH($bits(filled_t)),
      .DEPTH(AREAS)
  ) u_filled_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(filled_push),
      .o_ready(filled_ready),
      .i_data (filled_in),
      .o_valid(filled_valid),
      .i_ready(diag_take),
      .o_data (filled_head),
      .o_count(filled_count)
  );

  lm_fifo #(
      .WIDTH($bits(energy_t)),
      .DEPTH(AREAS)
  ) u_energy_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(energy_valid),
      .o_ready(energy_ready),
      .i_data (energy_result),
      .o_valid(energy_head_valid),
      .i_ready(diag_take),
      .o_data (energy_head),
      .o_count(energy_count)
  );

  // Largest loaded diagonal
  logic diag_valid_r;
  filled_t diag_block_r;
  logic [K_MAX-1:0] diag_dead_r;
  logic diag_live_r;
  logic [GRAM_W-1:0] diag_top_r;
  logic [31:0] diag_load_r;
  logic [31:0] filled_load;
  logic next_take;

  assign filled_load = loading_of(filled_head.info.cfg.alg, filled_head.info.cfg.load);
  assign diag_take   = filled_valid && energy_head_valid && (!diag_valid_r || next_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diag_valid_r <= 1'b0;
    end else if (diag_take) begin
      diag_valid_r <= 1'b1;
    end else if (next_take) begin
      diag_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (diag_take) begin
      diag_block_r <= filled_head;
      diag_dead_r  <= energy_head.dead;
      diag_live_r  <= energy_head.max != '0;
      diag_top_r   <= energy_head.max + GRAM_W'(filled_load);
      diag_load_r  <= filled_load;
    end
  end

  // Normalization exponent, with no dead layers in a poisoned block
  logic next_valid_r;
  blk_info_t next_info_r;
  logic [31:0] next_load_r;
  logic [KIDX_W-1:0] next_k_last_r;
  logic start;
  logic [K_W-1:0] diag_k;

  assign diag_k = diag_block_r.info.cfg.k;
  assign next_take = diag_valid_r && (!next_valid_r || start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
    end else if (next_take) begin
      next_valid_r <= 1'b1;
    end else if (start) begin
      next_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_take) begin
      next_info_r <= diag_block_r.info;
      next_info_r.poison <= diag_block_r.poison;
      next_info_r.s <= diag_block_r.poison || diag_live_r ? top_bit(diag_top_r) : '0;
      next_info_r.dead_mask <= diag_block_r.poison ? '0 : diag_dead_r;
      next_load_r <= diag_load_r;
      next_k_last_r <= KIDX_W'(diag_k - 1'b1);
    end
  end

  // Entry issue
  logic busy_r;
  logic [KIDX_W-1:0] row_r;
  logic [KIDX_W-1:0] col_r;
  logic [AREA_W-1:0] read_area_r;
  logic block_zero_r;
  logic block_poison_r;
  logic [K_MAX-1:0] block_dead_r;
  logic [KIDX_W-1:0] block_k_last_r;
  logic parity_r;
  block_param_t [1:0] param_r;
  logic [CREDIT_W-1:0] credit_r;
  logic issue;
  logic issue_last;
  logic issue_forced;
  logic issue_one;
  logic start_zero;
  logic info_ready;
  logic info_valid;
  blk_info_t info_in;
  blk_info_t info_head;
  logic [1:0] info_count;
  logic out_pop;
  mat_beat_t out_head;
  logic out_head_valid;
  logic mat_in_ready;

  assign issue = busy_r && credit_r != '0;
  assign issue_last = issue && row_r == LAST_INDEX && col_r == LAST_INDEX;
  assign start = next_valid_r && info_ready && (!busy_r || issue_last);
  assign start_zero = i_job_cancel[next_info_r.job];
  assign area_release = issue_last;

  assign issue_forced = block_zero_r || col_r > block_k_last_r || block_dead_r[row_r]
      || block_dead_r[col_r];
  assign issue_one = !block_zero_r && row_r == col_r && col_r <= block_k_last_r
      && block_dead_r[row_r];
  assign col_read = issue && !issue_forced;
  assign col_raddr = {read_area_r, col_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      row_r       <= '0;
      col_r       <= '0;
      read_area_r <= '0;
      parity_r    <= 1'b0;
    end else begin
      if (issue) begin
        if (col_r == LAST_INDEX) begin
          row_r <= row_r + 1'b1;
          col_r <= row_r + 1'b1;
        end else begin
          col_r <= col_r + 1'b1;
        end
      end
      if (issue_last) begin
        busy_r      <= 1'b0;
        read_area_r <= read_area_r + 1'b1;
      end
      if (start) begin
        busy_r   <= 1'b1;
        row_r    <= '0;
        col_r    <= '0;
        parity_r <= !parity_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      block_zero_r <= start_zero;
      block_poison_r <= next_info_r.poison;
      block_dead_r <= start_zero ? '0 : next_info_r.dead_mask;
      block_k_last_r <= next_k_last_r;
      param_r[!parity_r].load <= next_load_r;
      param_r[!parity_r].shift <= start_zero ? '0 : next_info_r.s;
    end
  end

  // Block info, with s and the dead mask cleared for a cancelled block
  always_comb begin
    info_in = next_info_r;
    if (start_zero) begin
      info_in.s = '0;
      info_in.dead_mask = '0;
    end
  end

  lm_fifo #(
      .WIDTH($bits(blk_info_t)),
      .DEPTH(2)
  ) u_info_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(start),
      .o_ready(info_ready),
      .i_data (info_in),
      .o_valid(info_valid),
      .i_ready(out_pop && out_head.last),
      .o_data (info_head),
      .o_count(info_count)
  );

  // Status
  logic stat_valid_r;
  logic [JOB_W-1:0] stat_job_r;
  stat_flags_t stat_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_valid_r <= 1'b0;
    end else begin
      stat_valid_r <= start && (info_in.poison || info_in.dead_mask != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      stat_job_r <= info_in.job;
      stat_flags_r <= '0;
      stat_flags_r.h_err <= info_in.poison;
      stat_flags_r.dead_layer <= info_in.dead_mask != '0;
    end
  end

  assign o_stat_valid = stat_valid_r;
  assign o_stat_job   = stat_job_r;
  assign o_stat_flags = stat_flags_r;

  // Entry tags
  logic [PIPE_LAT-1:0] tag_valid_r;
  entry_tag_t tag_r[PIPE_LAT];
  logic mac_diag;
  logic mac_parity;
  logic out_valid;
  logic out_first;
  logic out_last;
  logic out_read;
  logic out_one;
  logic out_diag;
  logic out_norm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[PIPE_LAT-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0].first <= row_r == '0 && col_r == '0;
    tag_r[0].last <= row_r == LAST_INDEX && col_r == LAST_INDEX;
    tag_r[0].diag <= row_r == col_r;
    tag_r[0].read <= !issue_forced;
    tag_r[0].one <= issue_one;
    tag_r[0].norm <= row_r == col_r && !issue_forced && !block_poison_r;
    tag_r[0].parity <= parity_r;
    for (int stage = 1; stage < PIPE_LAT; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  assign mac_diag = tag_r[MAC_LAT].diag;
  assign mac_parity = tag_r[MAC_LAT].parity;
  assign out_valid = tag_valid_r[PIPE_LAT-1];
  assign out_first = tag_r[PIPE_LAT-1].first;
  assign out_last = tag_r[PIPE_LAT-1].last;
  assign out_read = tag_r[PIPE_LAT-1].read;
  assign out_one = tag_r[PIPE_LAT-1].one;
  assign out_diag = tag_r[PIPE_LAT-1].diag;
  assign out_norm = tag_r[PIPE_LAT-1].norm;

  // Column a is kept from the diagonal read that starts its row, and used from the read data
  // on that clock itself.
  cplx16_t [M_MAX-1:0] col_a_r;
  cplx16_t [M_MAX-1:0] mac_a;
  logic signed [GRAM_W-1:0] mac_re;
  logic signed [GRAM_W-1:0] mac_im;

  always_ff @(posedge i_clk) begin
    if (tag_valid_r[0] && tag_r[0].read && tag_r[0].diag) begin
      col_a_r <= col_rdata;
    end
  end

  assign mac_a = tag_r[0].diag ? col_rdata : col_a_r;

  lm_gram_mac u_mac (
      .i_clk  (i_clk),
      .i_col_a(mac_a),
      .i_col_b(col_rdata),
      .o_re   (mac_re),
      .o_im   (mac_im)
  );

  // Loading and conversion
  block_param_t mac_param;
  logic [31:0] diag_load;
  logic [FP_W-1:0] fp_re;
  logic [FP_W-1:0] fp_im;

  assign mac_param = param_r[mac_parity];
  assign diag_load = mac_diag ? mac_param.load : '0;

  lm_gram_cvt u_cvt_re (
      .i_clk  (i_clk),
      .i_value(mac_re),
      .i_load (diag_load),
      .i_shift(mac_param.shift),
      .o_fp   (fp_re)
  );

  lm_gram_cvt u_cvt_im (
      .i_clk  (i_clk),
      .i_value(mac_im),
      .i_load ('0),
      .i_shift(mac_param.shift),
      .o_fp   (fp_im)
  );

  // Unloaded diagonal
  logic [FP_W-1:0] fp_norm;
  logic diag_valid_out_r;
  diag_beat_t diag_beat_r;

  lm_gram_cvt u_cvt_norm (
      .i_clk  (i_clk),
      .i_value(mac_re),
      .i_load ('0),
      .i_shift(mac_param.shift),
      .o_fp   (fp_norm)
  );

  // Dead layers, layers at or beyond K and every layer of a cancelled or poisoned block send +0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diag_valid_out_r <= 1'b0;
    end else begin
      diag_valid_out_r <= out_valid && out_diag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid && out_diag) begin
      diag_beat_r.last <= out_last;
      diag_beat_r.norm <= out_norm ? fp_norm : '0;
    end
  end

  assign o_diag_valid = diag_valid_out_r;
  assign o_diag_beat  = diag_beat_r;

  // Output FIFO, with credits for every entry in flight
  mat_beat_t out_in;
  logic out_ready;
  logic [CREDIT_W-1:0] out_count;

  always_comb begin
    out_in.first = out_first;
    out_in.last = out_last;
    out_in.data.re = fp_re;
    out_in.data.im = fp_im;
    if (!out_read) begin
      out_in.data.re = out_one ? FP_ONE : '0;
      out_in.data.im = '0;
    end
  end

  lm_fifo #(
      .WIDTH($bits(mat_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid),
      .o_ready(out_ready),
      .i_data (out_in),
      .o_valid(out_head_valid),
      .i_ready(mat_in_ready),
      .o_data (out_head),
      .o_count(out_count)
  );

  assign out_pop = out_head_valid && mat_in_ready;

  // Matrix port, a register slice that carries the block info with every beat
  typedef struct packed {
    blk_info_t info;
    mat_beat_t beat;
  } mat_port_t;

  mat_port_t mat_in;
  mat_port_t mat_out;

  assign mat_in.info = info_head;
  assign mat_in.beat = out_head;

  lm_skid #(
      .WIDTH($bits(mat_port_t))
  ) u_mat_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_head_valid),
      .o_ready(mat_in_ready),
      .i_data (mat_in),
      .o_valid(o_mat_valid),
      .i_ready(i_mat_ready),
      .o_data (mat_out)
  );

  assign o_mat_first = mat_out.beat.first;
  assign o_mat_last  = mat_out.beat.last;
  assign o_mat_data  = mat_out.beat.data;
  assign o_mat_info  = mat_out.info;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(OUT_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_W'(issue) + CREDIT_W'(out_pop);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_token_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_valid |-> o_blk_ready)
  else $error("token arrived with %0d tokens queued", token_count);

  // verilog_format: off
  a_token_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && !o_blk_ready |=> i_blk_valid && $stable(i_blk_info));
  // verilog_format: on

  a_beat_has_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hbeat_valid |-> fill_busy || token_valid);

  a_job_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_take |-> token_m >= M_W'(8) && token_m <= M_W'(M_MAX) && token_m[2:0] == '0
      && token_k >= K_W'(1) && token_k <= K_W'(K_MAX) && M_W'(token_k) <= token_m);

  a_filled_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filled_push |-> filled_ready)
  else $error("filled block queue overflow, %0d queued", filled_count);

  a_energy_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) energy_valid |-> energy_ready)
  else $error("energy queue overflow, %0d queued", energy_count);

  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid |-> out_ready)
  else $error("output FIFO overflow, %0d queued", out_count);

  // One diagonal of K_MAX beats for every matrix, sent before the matrix's last beat leaves
  logic [KIDX_W-1:0] diag_index_r;
  logic signed [3:0] diag_ahead_r;
  logic mat_block_out;

  assign mat_block_out = o_mat_valid && i_mat_ready && o_mat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diag_index_r <= '0;
      diag_ahead_r <= '0;
    end else begin
      if (o_diag_valid) diag_index_r <= o_diag_beat.last ? '0 : diag_index_r + 1'b1;
      diag_ahead_r <= diag_ahead_r + 4'(o_diag_valid && o_diag_beat.last) - 4'(mat_block_out);
    end
  end

  a_diag_last_of_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_diag_valid |-> o_diag_beat.last == (diag_index_r == LAST_INDEX))
  else $error("diagonal beat %0d of a block with last %b", diag_index_r, o_diag_beat.last);

  a_diag_before_matrix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mat_block_out |-> diag_ahead_r > 0)
  else $error("matrix left ahead of its diagonal");

  a_diag_ahead_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) diag_ahead_r >= 0 && diag_ahead_r <= 4)
  else $error("%0d diagonals ahead of their matrices", diag_ahead_r);

  a_credits_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(OUT_DEPTH));

  a_areas_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) areas_used_r <= AREA_COUNT_W'(AREAS));

  a_info_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_head_valid |-> info_valid)
  else $error("matrix beat without block info, %0d infos", info_count);

  // verilog_format: off
  a_mat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mat_valid && !i_mat_ready |=> o_mat_valid && $stable(o_mat_data)
      && $stable(o_mat_first) && $stable(o_mat_last) && $stable(o_mat_info));
  // verilog_format: on
`endif

endmodule
