// Shared sizes, formats and inter-unit types of Lalitpur-MIMO
package lm_pkg;

  // Grid and matrix sizes
  localparam int M_MAX = 64;
  localparam int K_MAX = 16;
  localparam int NB_MAX = 16;
  localparam int NT_MAX = 14;
  localparam int NSYM_MAX = 14;
  localparam int NFB_MAX = 207;
  localparam int NSC_MAX = 4095;
  localparam int TRI = 136;
  localparam int LANES = 32;
  localparam int HALVES = 2;
  localparam int WORDS_PER_BLOCK = 32;
  localparam int SIDEBAND_WORD = 32;

  localparam int M_W = 7;
  localparam int K_W = 5;
  localparam int KIDX_W = 4;
  localparam int NB_W = 5;
  localparam int NT_W = 4;
  localparam int NSYM_W = 4;
  localparam int NSC_W = 12;
  localparam int FB_W = 8;
  localparam int TB_W = 4;
  localparam int TRI_W = 8;
  localparam int WORD_W = 5;
  localparam int WADDR_W = 6;

  // Queue, slots and contexts
  localparam int JOBS = 32;
  localparam int JOB_W = 5;
  localparam int JOBNUM_W = 8;
  localparam int HSLOTS = 16;
  localparam int HSLOT_W = 4;
  localparam int CONTEXTS = 4;
  localparam int BANKS = 2;

  // Number formats
  localparam int SAMPLE_W = 16;
  localparam int CPLX_W = 2 * SAMPLE_W;
  localparam int GRAM_W = 40;
  localparam int ACC_W = 40;
  localparam int EXP_W = 8;
  localparam int SHIFT_W = 5;
  localparam int GAIN_W = 16;
  localparam int NORM_W = 6;
  localparam int FP_W = 32;
  localparam logic [FP_W-1:0] FP_ONE = 32'h3f80_0000;
  localparam logic [FP_W-1:0] FP_NEG_ZERO = 32'h8000_0000;
  localparam logic [FP_W-1:0] FP_QNAN = 32'h7fc0_0000;

  // Pivot check and retry loadings (FP32, normalized scale)
  localparam int PIVOT_FLOOR_EXP = -20;  // first attempt, against 1.0
  localparam int RETRY_PIVOT_REL_EXP = -9;  // retries, against the loaded diagonal
  localparam logic [FP_W-1:0] RETRY1_LOADING = 32'h3800_0000;  // 2^-15
  localparam logic [FP_W-1:0] RETRY2_LOADING = 32'h3980_0000;  // 2^-12
  localparam int MAX_RETRIES = 2;

  // Fixed latencies that several units rely on
  localparam int FMA_LAT = 5;
  localparam int SFU_LAT = 32;
  localparam int HRD_LAT = 2;
  // Array column, in cycles from the array's input ports. Every chain takes one register per group,
  // so group g sees a beat or step after the input stage and g + 1 group stages, and its results
  // join the chain as the results of group g - 1 pass it. A drain request runs out to the last
  // group with the steps, and each group reads a cycle after the request reaches it, so group g
  // reads after ARRAY_IN_LAT + 2 ARRAY_GROUPS - g cycles and the word leaves one cycle after group 0.
  localparam int ARRAY_GROUP_ROWS = 4;  // rows of one group
  localparam int ARRAY_GROUPS = K_MAX / ARRAY_GROUP_ROWS;
  localparam int ARRAY_GROUP_W = $clog2(ARRAY_GROUPS);
  localparam int ARRAY_IN_LAT = 1;  // input stage in front of the first group
  localparam int ARRAY_ROW_LAT = 8;  // group stage to the row result register
  localparam int ARRAY_OUT_LAT = 1;  // output stage behind the last group
  localparam int ARRAY_BLD_LAT = 4;  // group stage of a step to the first read of its result
  localparam int ARRAY_FILT_LAT = ARRAY_IN_LAT + ARRAY_GROUPS + ARRAY_ROW_LAT + ARRAY_OUT_LAT;
  localparam int ARRAY_DRAIN_LAT = ARRAY_IN_LAT + 2 * ARRAY_GROUPS + 1;
  // Last build step to its first drain request, and last drain request to the next pass pair's
  // first step, both at the array input and bound by the last and the first group
  localparam int ARRAY_DRAIN_OFFSET = ARRAY_BLD_LAT - 1;
  localparam int ARRAY_BUILD_GAP = 2 * ARRAY_GROUPS - ARRAY_BLD_LAT;
  // Swap at the array input to o_swap_done (S). The chain keeps loads behind their swap, and S is
  // kept at 4 so that a visit bound by its load stays at 37 + S cycles.
  localparam int ARRAY_SWAP_DONE_LAT = 4;

  // Cycle relations between units, each from a unit's input port to its output port
  localparam int TAB_LAT = 1;  // job table read: job in, entry out
  localparam int ISSUE_LAT = 2;  // ingress: issue in, filter beat out to the array
  localparam int BLD_GRANT_LAT = 1;  // weight build: grant in, first build step out

  // Filter issue (decision in lm_seq to the array input) and build grant (decision to first step)
  localparam int FILT_PATH_LAT = 1 + ISSUE_LAT;
  localparam int BLD_PATH_LAT = 1 + BLD_GRANT_LAT;
  localparam int BUILD_SKEW = FILT_PATH_LAT - BLD_PATH_LAT;

  // Credits and sequence numbers of the loops between units
  localparam int TAGQ_DEPTH = 8;  // beat tags that lm_ingress may send ahead of lm_seq's pops
  localparam int EGRESS_CREDITS = 32;  // results that lm_seq may have in flight to lm_egress
  localparam int SWAP_SEQ_W = 3;  // swaps counted modulo 8 between lm_seq, lm_array and lm_wstore

  // Register stages in lm_top on the narrow bundles between blocks, one per about 1 mm
  localparam int INGRESS_EVENT_STAGES = 1;  // job events to lm_regs_jobq, about 0.9 mm
  localparam int EGRESS_EVENT_STAGES = 2;  // job events to lm_regs_jobq, about 2 mm
  localparam int WBUILD_EVENT_STAGES = 0;  // job events to lm_regs_jobq, neighbours
  localparam int CREDIT_STAGES = 2;  // egress credit to lm_seq, about 2 mm
  localparam int RECORD_DONE_STAGES = 0;  // record write response to lm_wbuild, neighbours
  localparam int TB_FULL_STAGES = 1;  // time block full from the store's pins along its 1.2 mm edge
  localparam int EGRESS_VIEW_STAGES = 1;  // egress view to lm_regs_jobq and back, each way, about 2 mm

  // Egress view: job shown by lm_egress to its answer back at lm_egress
  localparam int EGRESS_VIEW_LAT = EGRESS_VIEW_STAGES + TAB_LAT + EGRESS_VIEW_STAGES;

  // Buses
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int ANT_DATA_W = LANES * CPLX_W;
  localparam int LYR_DATA_W = K_MAX * CPLX_W;
  localparam int USER_W = 16;
  localparam int BEATS_PER_DESC = 2;
  localparam int BEATS_PER_RECORD = 4;
  localparam int HBEATS_MAX = 128;
  localparam int HBEAT_W = 7;
  localparam int BURST_MAX = 16;
  localparam int OUTSTANDING_MAX = 32;

  // Stream tuser bits
  localparam int TUSER_SOJ = 0;
  localparam int TUSER_EXCESS = 1;
  localparam int TUSER_ZERO_BLOCK = 2;
  localparam int TUSER_ABORTED = 3;
  localparam int TUSER_CLIP = 4;
  localparam int TUSER_JOBNUM_LSB = 8;

  typedef enum logic {
    DIR_UL = 1'b0,
    DIR_DL = 1'b1
  } dir_e;

  typedef enum logic [1:0] {
    ALG_MMSE = 2'd0,
    ALG_ZF   = 2'd1,
    ALG_RZF  = 2'd2
  } alg_e;

  typedef enum logic {
    SFU_RECIP = 1'b0,
    SFU_RSQRT = 1'b1
  } sfu_op_e;

  typedef enum logic [3:0] {
    ST_OK        = 4'd0,
    ST_MALFORMED = 4'd1,
    ST_DESC_ERR  = 4'd2,
    ST_ABORTED   = 4'd3,
    ST_TIMEOUT   = 4'd4
  } status_code_e;

  typedef enum logic [1:0] {
    JOB_EMPTY = 2'd0,
    JOB_FETCH = 2'd1,
    JOB_READY = 2'd2,
    JOB_SKIP  = 2'd3
  } job_state_e;

  typedef enum logic [1:0] {
    BANK_FREE    = 2'd0,
    BANK_FILLING = 2'd1,
    BANK_FULL    = 2'd2,
    BANK_READING = 2'd3
  } bank_state_e;

  // Per-job status flags, ORed into the job status by lm_regs_jobq
  typedef struct packed {
    logic [4:0] reserved;
    logic missing;
    logic out_sat;
    logic clipped;
    logic excess;
    logic short_stream;
    logic dropped;
    logic rec_err;
    logic h_err;
    logic pivot_fail;
    logic retried;
    logic weak_layer;
    logic dead_layer;
  } stat_flags_t;

  // Decoded job shape, one per queue entry
  typedef struct packed {
    dir_e                dir;
    alg_e                alg;
    logic [M_W-1:0]      m;
    logic [K_W-1:0]      k;
    logic [NB_W-1:0]     nb;
    logic [NT_W-1:0]     nt;
    logic [NSC_W-1:0]    nsc;
    logic [NSYM_W-1:0]   nsym;
    logic [FB_W-1:0]     nfb;
    logic [TB_W-1:0]     ntb;
    logic signed [7:0]   out_shift;
    logic [JOBNUM_W-1:0] jobnum;
  } job_cfg_t;

  // Loading terms, Gram units
  typedef struct packed {
    logic [31:0] noise_var;
    logic [31:0] reg_term;
  } job_load_t;

  // Memory addresses of a job
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] h_base;
    logic [23:0]           h_stride;
    logic [AXI_ADDR_W-1:0] rec_base;
  } job_addr_t;

  // Job table entry as the read ports of lm_regs_jobq return it
  typedef struct packed {
    logic [JOB_W-1:0] job;
    job_state_e       state;
    job_cfg_t         cfg;
  } job_view_t;

  typedef struct packed {
    job_view_t view;
    job_load_t load;
    job_addr_t addr;
  } job_entry_t;

  // View ports of lm_regs_jobq
  localparam int VIEW_PORTS = 4;
  localparam int VIEW_INGRESS = 0;
  localparam int VIEW_HEAD = 1;
  localparam int VIEW_NEXT = 2;
  localparam int VIEW_EGRESS = 3;

  // Job fields that travel with every weight-path block
  typedef struct packed {
    dir_e                  dir;
    alg_e                  alg;
    logic [M_W-1:0]        m;
    logic [K_W-1:0]        k;
    logic [FB_W-1:0]       nfb;
    logic [JOBNUM_W-1:0]   jobnum;
    job_load_t             load;
    logic [AXI_ADDR_W-1:0] rec_base;
  } blk_cfg_t;

  // Weight-path block token, filled in as the block moves on
  typedef struct packed {
    blk_cfg_t           cfg;
    logic [JOB_W-1:0]   job;
    logic [TB_W-1:0]    t;
    logic [FB_W-1:0]    f;
    logic [HSLOT_W-1:0] slot;
    logic               last_in_tb;
    logic               last_in_job;
    logic               flush;
    logic               poison;
    logic [NORM_W-1:0]  s;
    logic [K_MAX-1:0]   dead_mask;
    logic [1:0]         retries;
    logic               failed;
  } blk_info_t;

  // Stream-path RE tag
  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [TB_W-1:0]  t;
    logic [FB_W-1:0]  f;
    logic             marker;
    logic             short_end;
    logic             job_first;
    logic             sym_last;
    logic             tb_last;
    logic             excess;
    logic             clip;
    logic             zero;
    logic             zero_block;
  } re_tag_t;

  // Ingress FIFO beat as lm_seq sees it ahead of the data
  typedef struct packed {
    re_tag_t tag;
    logic    half;
    logic    first;
    logic    last;
  } beat_tag_t;

  // Filter issue from lm_seq to lm_ingress, which sends the head beat on to the array with it
  typedef struct packed {
    logic pop;
    dir_e dir;
    logic half;
    logic first;
    logic last;
    logic swap;
    logic zero;
    logic zero_block;
  } filt_issue_t;

  // Weight store sideband word
  typedef struct packed {
    logic [277:0]                  reserved;
    logic [NORM_W-1:0]             s;
    logic                          poison;
    logic                          failed;
    logic [1:0]                    retries;
    logic [K_MAX-1:0]              weak_mask;
    logic [K_MAX-1:0]              dead_mask;
    logic [M_MAX-1:0][SHIFT_W-1:0] shift;
    logic [K_MAX-1:0][EXP_W-1:0]   base_exp;
    logic [K_MAX-1:0][GAIN_W-1:0]  gain;
  } sideband_t;

  // Block record in memory, byte 0 in the low bits
  localparam int RECORD_W = 1024;
  localparam int FIFO_LEVEL_W = 8;
  localparam int BLD_LEN_W = 6;
  localparam int HBEATS_W = 8;
  localparam int DL_SAT_W = 6;

  typedef struct packed {
    logic [415:0]               reserved;
    logic [15:0]                f;
    logic [15:0]                t;
    logic [JOBNUM_W-1:0]        jobnum;
    logic [7:0]                 s;
    logic [4:0]                 flag_reserved;
    logic                       downlink;
    logic                       dma_error;
    logic                       failed;
    logic [7:0]                 retries;
    logic [K_MAX-1:0]           weak_mask;
    logic [K_MAX-1:0]           dead_mask;
    logic [K_MAX-1:0][FP_W-1:0] value;
  } record_t;

  // Complex sample, Q in the upper half
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } cplx16_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } cplx_acc_t;

  typedef struct packed {
    logic [FP_W-1:0] im;
    logic [FP_W-1:0] re;
  } cplx_fp_t;

  // Unloaded Gram diagonal from lm_gram to lm_wbuild, one N_j per beat and K_MAX beats per block.
  // Every block between the two units holds an H slot, so HSLOTS blocks fill the queue.
  localparam int DIAG_QUEUE_DEPTH = HSLOTS * K_MAX;

  typedef struct packed {
    logic            last;
    logic [FP_W-1:0] norm;
  } diag_beat_t;

  // Upper-triangle position of (row, column), row <= column, in row order
  function automatic logic [TRI_W-1:0] tri_index(input logic [KIDX_W-1:0] row,
                                                 input logic [KIDX_W-1:0] col);
    int r;
    int c;
    r = int'(row);
    c = int'(col);
    return TRI_W'(r * K_MAX - ((r * (r - 1)) >> 1) + (c - r));
  endfunction

endpackage
