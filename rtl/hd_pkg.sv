// Hoima-DEMOD package

package hd_pkg;

  // Build selection
`ifdef HD_SMALL
`ifdef HD_LARGE
  $error("define exactly one of HD_LARGE and HD_SMALL");
`endif
  localparam bit BUILD_SMALL = 1'b1;
`elsif HD_LARGE
  localparam bit BUILD_SMALL = 1'b0;
`else
  $error("define exactly one of HD_LARGE and HD_SMALL");
  localparam bit BUILD_SMALL = 1'b0;
`endif

  // Sizes
  localparam int NPOL = BUILD_SMALL ? 1 : 2;
  localparam int NPATH = NPOL * NPOL;
  localparam int NTAPS = BUILD_SMALL ? 32 : 64;
  localparam int FOLD = 4;
  localparam int NBANK = NTAPS / FOLD;
  localparam int NLANE = NPATH * NBANK;
  localparam int MAX_ORDER_CODE = BUILD_SMALL ? 4 : 5;
  localparam int NLLR = 12;
  localparam int POL_H = 0;
  localparam int POL_V = 1;

  // Symbol-domain loop delays, in symbols
  localparam int D_ADAPT = 12;
  localparam int D_CAR = 8;

  // Widths
  localparam int IN_W = 14;
  localparam int SMP_W = 16;
  localparam int TAP_W = 18;
  localparam int TAP_FRAC = 15;
  localparam int TAP_ACC_W = 30;
  localparam int LLR_W = 6;
  localparam int LLR_MAX = 31;
  localparam int CNT_W = 32;
  localparam int ORDER_W = 3;
  localparam int TAP_IDX_W = $clog2(NTAPS);
  localparam int PATH_IDX_W = 2;
  localparam int TAP_PATH_W = 3;
  localparam int BANK_IDX_W = $clog2(NBANK);

  // Stream formats
  localparam int S_TDATA_W = 32;
  localparam int M_TDATA_W = NLLR * LLR_W;
  localparam int M_TUSER_W = 40;
  localparam int TUSER_COUNT_LSB = 0;
  localparam int TUSER_ORDER_LSB = 32;
  localparam int TUSER_LOCK_BIT = 35;
  localparam int TUSER_GAP_BIT = 36;

  // Elastic buffer
  localparam int OUT_DEPTH = 2048;
  localparam int OUT_ADDR_W = $clog2(OUT_DEPTH);
  localparam int OUT_WORD_W = M_TDATA_W + CNT_W + ORDER_W + 2;

  // Capture RAM
  localparam int CAP_DEPTH = 4096;
  localparam int CAP_ADDR_W = $clog2(CAP_DEPTH);
  localparam int CAP_WORD_W = 36;

  // RAM macro mapping threshold, in bits
  localparam int RAM_MACRO_MIN_BITS = 4096;

  // Monitor
  localparam int MER_WIN_W = 4;
  localparam int MER_ACC_W = 40;
  localparam int MER_MEAN_W = 32;
  localparam int MER_LOG_IDX_W = 7;
  localparam int MER_LOG_FRAC = 12;
  localparam int MER_LOG_W = 5 + MER_LOG_FRAC;
  localparam int MER_DB_K = 12330;
  localparam int MER_DB_SHIFT = 16;
  localparam int MER_W = 16;
  localparam int CAP_POINT_EQ = 0;
  localparam int CAP_POINT_ROT = 1;
  localparam int CAP_POINT_ERR = 2;
  localparam int CAP_POINT_DEC = 3;
  localparam int CAP_COUNT_W = CAP_WORD_W - 2 * SMP_W;

  // Power control
  localparam int PWR_DRAIN_CYCLES = 64;
  localparam int PWR_WAKE_CYCLES = 16;
  localparam int PWR_CYCLE_W = 7;
  localparam int TRIM_ALIGN_W = 6;
  localparam logic [TRIM_ALIGN_W-1:0] TRIM_DECISION_SLOT = 6'd31;
  localparam int PWR_METRIC_W = 24;
  localparam int PROBE_W = 24;
  localparam int RETRIM_W = 4;

  typedef enum logic [2:0] {
    PWR_RUN   = 3'd0,
    PWR_CLOSE = 3'd1,
    PWR_DRAIN = 3'd2,
    PWR_IDLE  = 3'd3,
    PWR_WAKE  = 3'd4,
    PWR_STOP  = 3'd5,
    PWR_START = 3'd6
  } pwr_state_e;

  // Sample and symbol types
  typedef logic signed [IN_W-1:0] in_t;
  typedef logic signed [SMP_W-1:0] smp_t;

  // Clamp a front-end sum to a sample
  function automatic smp_t front_clamp(input logic signed [24:0] value);
    if (value > 25'sd32767) return 16'sh7fff;
    if (value < -25'sd32768) return 16'sh8000;
    return $signed(value[SMP_W-1:0]);
  endfunction

  function automatic logic front_clamps(input logic signed [24:0] value);
    return (value > 25'sd32767) || (value < -25'sd32768);
  endfunction
  typedef struct packed {
    smp_t re;
    smp_t im;
  } cplx_t;

  typedef logic signed [TAP_W-1:0] tap_t;
  typedef struct packed {
    tap_t re;
    tap_t im;
  } ctap_t;

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [CNT_W-1:0] symcnt_t;
  typedef logic [ORDER_W-1:0] order_t;

  // Per-symbol side information that travels with every symbol
  typedef struct packed {
    symcnt_t count;
    logic tag;
  } meta_t;

  // Step and gain: value = mant * 2^-shift, mant 0 means zero
  typedef struct packed {
    logic [4:0] shift;
    logic [3:0] mant;
  } step_t;

  // Order codes
  localparam order_t ORDER_QPSK = 3'd0;
  localparam order_t ORDER_16 = 3'd1;
  localparam order_t ORDER_64 = 3'd2;
  localparam order_t ORDER_256 = 3'd3;
  localparam order_t ORDER_1024 = 3'd4;
  localparam order_t ORDER_4096 = 3'd5;

  // Half level spacing per order, mean symbol energy about 2^22
  localparam int LEVEL_A[6] = '{1448, 648, 316, 157, 78, 39};

  // Hard decision per axis, in three pipeline steps: offset and clamp, reciprocal, correction
  localparam int DEC_INDEX_W = 6;
  localparam int DEC_UC_W = 13;
  localparam int DEC_RECIP_W = 10;
  localparam int DEC_RECIP_SHIFT = 16;
  localparam int DEC_QUOT_W = DEC_UC_W + DEC_RECIP_W - DEC_RECIP_SHIFT;
  localparam int DEC_A_W = 12;
  localparam int DEC_LEVEL_W = 8;
  localparam int DEC_SPAN_W = 18;
  localparam int DEC_THRESH_W = DEC_UC_W + DEC_QUOT_W;

  typedef logic [DEC_UC_W-1:0] dec_offset_t;
  typedef logic [DEC_QUOT_W-1:0] dec_quot_t;

  typedef struct packed {
    logic [DEC_INDEX_W-1:0] index;
    logic signed [DEC_LEVEL_W-1:0] level;
    smp_t value;
  } dec_t;

  function automatic logic [DEC_A_W-1:0] dec_level_a(input order_t order);
    return (order > ORDER_4096) ? DEC_A_W'(LEVEL_A[5]) : DEC_A_W'(LEVEL_A[order]);
  endfunction

  function automatic logic [DEC_INDEX_W:0] dec_level_count(input order_t order);
    return (DEC_INDEX_W + 1)'(2) << ((order > ORDER_4096) ? ORDER_4096 : order);
  endfunction

  // (L + offset) * A of an order, a table lookup
  function automatic int dec_span(input order_t order, input int offset);
    int code;
    code = (order > ORDER_4096) ? 5 : int'(order);
    return ((2 << code) + offset) * LEVEL_A[code];
  endfunction

  // ceil(2^16 / 2A), so the quotient is exact or one too large
  function automatic logic [DEC_RECIP_W-1:0] dec_recip(input order_t order);
    int a;
    a = int'(dec_level_a(order));
    return DEC_RECIP_W'(((1 << DEC_RECIP_SHIFT) + 2 * a - 1) / (2 * a));
  endfunction

  // Offset by L*A and clamp to 0 .. 2LA-1, flagging values outside the outermost levels
  function automatic dec_offset_t dec_offset(input smp_t y, input order_t order);
    logic signed [DEC_SPAN_W-1:0] shifted;
    logic signed [DEC_SPAN_W-1:0] top;
    shifted = DEC_SPAN_W'(y) + DEC_SPAN_W'(dec_span(order, 0));
    top = DEC_SPAN_W'(2 * dec_span(order, 0) - 1);
    if (shifted < 0) begin
      return '0;
    end else if (shifted > top) begin
      return top[DEC_UC_W-1:0];
    end
    return shifted[DEC_UC_W-1:0];
  endfunction

  // The value lies below -LA or at or above LA, so the offset clamps
  function automatic logic dec_clamped(input smp_t y, input order_t order);
    logic signed [DEC_SPAN_W-1:0] span;
    span = DEC_SPAN_W'(dec_span(order, 0));
    return (DEC_SPAN_W'(y) < -span) || (DEC_SPAN_W'(y) >= span);
  endfunction

  function automatic dec_quot_t dec_quotient(input dec_offset_t offset, input order_t order);
    logic [DEC_UC_W+DEC_RECIP_W-1:0] product;
    product = (DEC_UC_W + DEC_RECIP_W)'(offset) * (DEC_UC_W + DEC_RECIP_W)'(dec_recip(order));
    return DEC_QUOT_W'(product >> DEC_RECIP_SHIFT);
  endfunction

  // Correct the quotient against the exact threshold, giving index, level and value
  function automatic dec_t dec_pick(input dec_offset_t offset, input dec_quot_t quot,
                                    input order_t order);
    logic [DEC_THRESH_W-1:0] thresh;
    logic lower;
    logic [DEC_INDEX_W-1:0] index;
    logic signed [DEC_THRESH_W:0] edge_low;
    logic signed [DEC_THRESH_W:0] edge_high;
    dec_t result;
    thresh = DEC_THRESH_W'(quot) * DEC_THRESH_W'({dec_level_a(order), 1'b0});
    lower = DEC_THRESH_W'(offset) < thresh;
    index = DEC_INDEX_W'(lower ? quot - DEC_QUOT_W'(1) : quot);
    edge_high = (DEC_THRESH_W + 1)'(dec_span(order, -1));
    edge_low = (DEC_THRESH_W + 1)'(dec_span(order, 1));
    result.index = index;
    result.level = DEC_LEVEL_W'({1'b0, index, 1'b1})
        - DEC_LEVEL_W'(dec_level_count(order));
    result.value = smp_t'($signed({1'b0, thresh}) - (lower ? edge_low : edge_high));
    return result;
  endfunction

  // Carrier frequency detector rings, smallest first, level 0 ends a row
  localparam int CAR_NRING = 8;
  localparam int CAR_RING_GAIN_W = 16;
  localparam int CAR_RING_W_W = 23;
  localparam int CAR_RING_LEVEL[6][CAR_NRING] = '{
      '{1, 0, 0, 0, 0, 0, 0, 0},
      '{1, 3, 0, 0, 0, 0, 0, 0},
      '{1, 3, 7, 0, 0, 0, 0, 0},
      '{1, 3, 7, 9, 11, 13, 15, 0},
      '{1, 3, 7, 9, 11, 19, 21, 23},
      '{1, 3, 7, 9, 11, 19, 21, 23}
  };
  localparam int CAR_RING_GAIN[6][CAR_NRING] = '{
      '{1024, 0, 0, 0, 0, 0, 0, 0},
      '{2288, 763, 0, 0, 0, 0, 0, 0},
      '{4693, 1564, 670, 0, 0, 0, 0, 0},
      '{9445, 3148, 1349, 1049, 859, 727, 630, 0},
      '{19012, 6337, 2716, 2112, 1728, 1001, 905, 827},
      '{38023, 12674, 5432, 4225, 3457, 2001, 1811, 1653}
  };

  // Carrier pair reciprocals, index 0 unused
  localparam int CAR_FD_SPAN_MAX = 16;
  localparam int CAR_FD_AGE_NONE = 31;
  localparam int CAR_FD_RECIP[CAR_FD_SPAN_MAX+1] = '{
      0, 4096, 2048, 1365, 1024, 819, 683, 585, 512, 455, 410, 372, 341, 315, 293, 273, 256
  };

  // Carrier DD detector weights by the larger level of the decision, from scripts/gen_car_weight.py
  localparam int CAR_DD_WEIGHT_W = 16;
  localparam int CAR_DD_RECIP[6] = '{23, 51, 104, 209, 421, 841};
  localparam int CAR_DD_WEIGHT[6][32] = '{
      '{256, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{256, 256, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{256, 256, 256, 256, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{1358, 1358, 1358, 693, 419, 281, 201, 151, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{5285, 5285, 5285, 2696, 1631, 1092, 782, 587, 457, 366, 300, 250, 211, 181, 157, 137, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{21010, 21010, 21010, 10719, 6484, 4341, 3108, 2334, 1817, 1455, 1191, 993, 840, 720, 625, 547, 482, 429, 384, 345, 312, 284, 259, 238, 219, 202, 187, 174, 162, 151, 141, 132}
  };

  // Carrier phase, table and detector widths, frequency detector stages
  localparam int CAR_PHASE_W = 24;
  localparam int CAR_TRIG_W = 17;
  localparam int CAR_PD_W = 24;
  localparam int CAR_PE_W = 19;
  localparam int CAR_FD_W = 18;
  localparam int CAR_FD_EN = 7;
  localparam int CAR_FD_PUSH = 22;

  // Fourth-power frequency estimator: stage fields, widths, load gap and CORDIC angles
  localparam int CAR_FE_STAGES = 4;
  localparam int CAR_FE_B_W = 4;
  localparam int CAR_FE_N_W = 3;
  localparam int CAR_FE_SQ_W = 18;
  localparam int CAR_FE_U_W = 25;
  localparam int CAR_FE_A_W = CAR_FE_U_W + (1 << CAR_FE_B_W) - 1;
  localparam int CAR_FE_BLK_W = 18;
  localparam int CAR_FE_P_W = 2 * CAR_FE_BLK_W + 1 + (1 << CAR_FE_N_W) - 1;
  localparam int CAR_FE_NORM_W = 17;
  localparam int CAR_FE_XY_W = 19;
  localparam int CAR_FE_ITER = 16;
  localparam int CAR_FE_GAP = 16;
  localparam int CAR_FE_COUNT_W = (1 << CAR_FE_B_W) - 1 + (1 << CAR_FE_N_W) - 1;
  localparam int CAR_FE_ATAN[CAR_FE_ITER] = '{
      2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
      10430, 5215, 2608, 1304, 652, 326, 163, 81
  };

  typedef struct packed {
    logic [CAR_FE_N_W-1:0] n;
    logic [CAR_FE_B_W-1:0] b;
  } car_fe_stage_t;

  // Estimator control of one symbol, from the sequencer
  typedef struct packed {
    logic quiet;
    logic acc;
    logic block_end;
    logic first_block;
    logic stage_end;
    logic [CAR_FE_B_W-1:0] b;
    logic load;
  } car_fe_ctl_t;

  function automatic int car_ring_level(input order_t order, input logic [2:0] ring);
    return (order > ORDER_4096) ? 0 : CAR_RING_LEVEL[order][ring];
  endfunction

  function automatic int car_ring_gain(input order_t order, input logic [2:0] ring);
    return (order > ORDER_4096) ? 0 : CAR_RING_GAIN[order][ring];
  endfunction

  function automatic int car_ring_energy(input order_t order, input logic [2:0] ring);
    int level;
    level = car_ring_level(order, ring);
    return 2 * level * level * LEVEL_A[(order > ORDER_4096) ? 0 : order]
        * LEVEL_A[(order > ORDER_4096) ? 0 : order];
  endfunction

  function automatic int car_dd_recip(input order_t order);
    return (order > ORDER_4096) ? 0 : CAR_DD_RECIP[order];
  endfunction

  function automatic int car_dd_weight(input order_t order, input logic [4:0] index);
    return (order > ORDER_4096) ? 0 : CAR_DD_WEIGHT[order][index];
  endfunction

  function automatic int car_fd_recip(input logic [4:0] age);
    return (age > 5'(CAR_FD_SPAN_MAX)) ? 0 : CAR_FD_RECIP[age];
  endfunction

  // Equalizer modes
  typedef enum logic [2:0] {
    EQ_HOLD   = 3'd0,
    EQ_WHITEN = 3'd1,
    EQ_CMA    = 3'd2,
    EQ_SAG    = 3'd3,
    EQ_DD     = 3'd4
  } eq_mode_e;

  // Restart initialization of the taps
  typedef enum logic [1:0] {
    INIT_CENTER = 2'd0,
    INIT_KEEP_H = 2'd1,
    INIT_KEEP_V = 2'd2,
    INIT_AUTO   = 2'd3
  } init_mode_e;

  // Adaptation arithmetic
  localparam int ADAPT_ERR_W = 26;
  localparam int ADAPT_EPS_W = 18;
  localparam int ADAPT_EPS_GAIN = 16;
  localparam int ADAPT_CMA_Q_SHIFT = 10;
  localparam int ADAPT_CMA_SHIFT = 12;
  localparam int ADAPT_PROD_SHIFT = 8;
  localparam int ADAPT_ERR_DEPTH = 2 ** $clog2(D_ADAPT + 1);
  localparam int ADAPT_SYM_DEPTH = 8;
  localparam int ADAPT_SYM_IDX_W = $clog2(ADAPT_SYM_DEPTH);
  localparam int ADAPT_CTRL_DEPTH = 16;
  localparam int ADAPT_CTRL_IDX_W = $clog2(ADAPT_CTRL_DEPTH);
  localparam int ADAPT_TAG_W = 8;
  localparam int ENERGY_SHIFT = 14;
  localparam int ENERGY_W = 24;
  localparam int ENERGY_WALK_W = $clog2(NLANE);

  typedef struct packed {
    logic signed [ADAPT_ERR_W-1:0] re;
    logic signed [ADAPT_ERR_W-1:0] im;
  } adapt_err_t;

  typedef struct packed {
    logic signed [ADAPT_EPS_W-1:0] re;
    logic signed [ADAPT_EPS_W-1:0] im;
  } eps_t;

  // Update lanes of the equalizer: scaled error, regressor sample and tap accumulator
  localparam int ADAPT_LANE_EPS_W = 17;
  localparam int ADAPT_LANE_X_W = 12;
  localparam int ADAPT_LANE_ACC_W = 26;
  localparam int ADAPT_LANE_SHIFT = 7;

  typedef struct packed {
    logic signed [ADAPT_LANE_EPS_W-1:0] re;
    logic signed [ADAPT_LANE_EPS_W-1:0] im;
  } lane_eps_t;

  typedef struct packed {
    logic signed [ADAPT_LANE_X_W-1:0] re;
    logic signed [ADAPT_LANE_X_W-1:0] im;
  } lane_x_t;

  // Radix-4 digits of the eps factors that the update lanes multiply by
  localparam int ADAPT_FACTOR_W = ADAPT_LANE_EPS_W + 1;
  localparam int ADAPT_DIGITS = (ADAPT_FACTOR_W + 1) / 2;

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } booth_t;

  // Factors of one output: eps.re, eps.re + eps.im and eps.im - eps.re
  typedef struct packed {
    booth_t [ADAPT_DIGITS-1:0] shared;
    booth_t [ADAPT_DIGITS-1:0] re_term;
    booth_t [ADAPT_DIGITS-1:0] im_term;
  } eps_digits_t;

  // Operation of an update lane on one tap
  typedef enum logic [1:0] {
    LANE_NONE   = 2'd0,
    LANE_UPDATE = 2'd1,
    LANE_ZERO   = 2'd2
  } lane_op_e;

  // CMA radius E|s|^4 / E|s|^2 per order, rounded
  localparam int CMA_R2[6] = '{4193408, 5542733, 5791648, 5846743, 5804136, 5812045};

  // Decision feedback
  localparam int DFE_TAPS = 16;
  localparam int DFE_IDX_W = $clog2(DFE_TAPS);
  localparam int D_DFE = 4;
  localparam int DFE_LATENCY = 8;
  localparam int DFE_SOFT_SHIFT = 4;

  localparam int DFE_FB_W = 13;

  // Product of an 18-bit factor and a feedback value, in two parts split at bit 7 of the value
  localparam int DFE_MUL_LO_W = 7;
  localparam int DFE_PART_HI_W = TAP_W + DFE_FB_W - DFE_MUL_LO_W;
  localparam int DFE_PART_LO_W = TAP_W + DFE_MUL_LO_W + 1;
  localparam int DFE_PROD_W = TAP_W + DFE_FB_W + 1;

  typedef struct packed {
    logic signed [DFE_PART_HI_W-1:0] high;
    logic signed [DFE_PART_LO_W-1:0] low;
  } dfe_part_t;

  function automatic dfe_part_t dfe_multiply(input tap_t factor,
                                             input logic signed [DFE_FB_W-1:0] value);
    dfe_part_t part;
    part.high = DFE_PART_HI_W'(factor) * DFE_PART_HI_W'($signed(value[DFE_FB_W-1:DFE_MUL_LO_W]));
    part.low  = DFE_PART_LO_W'(factor) * DFE_PART_LO_W'($signed({1'b0, value[DFE_MUL_LO_W-1:0]}));
    return part;
  endfunction

  function automatic logic signed [DFE_PROD_W-1:0] dfe_combine(input dfe_part_t part);
    return (DFE_PROD_W'(part.high) <<< DFE_MUL_LO_W) + DFE_PROD_W'(part.low);
  endfunction

  localparam int DFE_HIST = 32;
  localparam int DFE_HIST_W = $clog2(DFE_HIST);
  localparam int DFE_LEN_W = $clog2(DFE_TAPS) + 1;
  localparam int DFE_SUM_W = 40;

  typedef logic signed [DFE_SUM_W-1:0] dfe_sum_t;

  // Fed-back value, in the units of z
  typedef struct packed {
    logic signed [DFE_FB_W-1:0] re;
    logic signed [DFE_FB_W-1:0] im;
  } dfe_fb_t;

  typedef enum logic [1:0] {
    DFE_OFF  = 2'd0,
    DFE_SOFT = 2'd1,
    DFE_HARD = 2'd2
  } dfe_mode_e;

  typedef struct packed {
    logic [1:0] mode_hold;
    logic [1:0] mode_cma;
    logic [1:0] mode_sag;
    logic [1:0] mode_dd;
    logic [1:0] mode_track;
    logic [1:0] fallback;
    logic [1:0] freeze;
    step_t step_soft;
    step_t step_hard;
    step_t step_track;
    logic guard_en;
    logic [3:0] guard_win;
    logic [3:0] guard_loss;
    logic [15:0] guard_trip;
    logic [23:0] guard_dwell;
  } cfg_dfe_t;

  // Tap window paths of the feedback taps, H and V
  localparam logic [TAP_PATH_W-1:0] TAP_PATH_DFE_H = 3'd4;
  localparam logic [TAP_PATH_W-1:0] TAP_PATH_DFE_V = 3'd5;

  // Tap snapshot: equalizer taps, then the feedback taps, four per slot
  localparam int SNAP_WORDS = NPATH * NTAPS + NPOL * DFE_TAPS;
  localparam int SNAP_SLOTS = SNAP_WORDS / FOLD;
  localparam int SNAP_COPY_SLOTS = SNAP_WORDS / FOLD;
  localparam int SNAP_SLOT_W = $clog2(SNAP_SLOTS);

  // Symbol of the decision-feedback section with its committed settings
  typedef struct packed {
    logic [DFE_HIST_W-1:0] count;
    order_t order;
    logic [3:0] leak_shift;
    logic hold;
    logic track;
    logic restart;
    dfe_mode_e sched;
    cfg_dfe_t cfg;
  } dfe_sym_t;

  // Acquisition sequencer states
  typedef enum logic [3:0] {
    ACQ_IDLE    = 4'd0,
    ACQ_SETTLE  = 4'd1,
    ACQ_WHITEN  = 4'd2,
    ACQ_CMA     = 4'd3,
    ACQ_SAG     = 4'd4,
    ACQ_DD      = 4'd5,
    ACQ_LOCKED  = 4'd6,
    ACQ_HOLDOFF = 4'd7
  } acq_state_e;

  // Acquisition sequencer
  localparam int ACQ_DELAY = 32;
  localparam int ACQ_WIN_MIN = 5;
  localparam int ACQ_HIST = 32;
  localparam int ACQ_METRIC_W = 24;
  localparam int ACQ_TERM_W = 16;
  localparam int ACQ_CORR_W = 17;
  localparam int ACQ_COUNT_W = 4;
  localparam int ACQ_LIST_W = 3;

  // CMA step gears and the carrier gain set chosen per slot
  localparam int ACQ_GEARS = 4;
  localparam int ACQ_GEAR_W = $clog2(ACQ_GEARS);

  typedef enum logic [1:0] {
    CAR_SET_HOST  = 2'd0,
    CAR_SET_PULL  = 2'd1,
    CAR_SET_LOW   = 2'd2,
    CAR_SET_TRACK = 2'd3
  } car_set_e;

  // Centre tap value of a sequencer restart, in units of 1.0
  typedef logic [1:0] acq_gain_t;
  localparam acq_gain_t ACQ_GAIN_ONE = 2'd1;

  // Ring grid and excess kurtosis per order, see the sequencer specification
  localparam int ACQ_RING_G[6] = '{16773632, 3359232, 798848, 197192, 48672, 12168};
  localparam int ACQ_RING_B[6] = '{4193408, 839808, 199712, 49298, 12168, 3042};
  localparam int ACQ_RING_RINV[6] = '{256, 1278, 5376, 21780, 88243, 352972};
  localparam int ACQ_RING_J[6] = '{0, 2, 12, 56, 240, 992};
  localparam int ACQ_KURT_X[6] = '{0, 20972, 24966, 25906, 26138, 26195};

  // MSE threshold scale per order in units of 2^-16, the squared level spacing relative to 64-QAM
  localparam int ACQ_MSE_SCALE_W = 17;
  localparam int ACQ_MSE_SCALE[6] = '{65536, 65536, 65536, 16177, 3993, 998};

  // Committed configuration, one sub-structure per unit
  typedef struct packed {
    logic dc_en;
    logic [3:0] dc_shift;
    logic iq_en;
    logic iq_ovr;
    logic [3:0] iq_step;
    logic signed [15:0] iq_gain_ovr;
    logic signed [15:0] iq_phase_ovr;
    logic agc_en;
    logic agc_freeze;
    logic agc_freeze_locked;
    logic [3:0] agc_win;
    logic [3:0] agc_step;
    logic [25:0] agc_target;
    logic [3:0] agc_step_track;
    logic [3:0] agc_win_track;
    logic [3:0] iq_step_track;
    logic [3:0] dc_shift_track;
  } cfg_front_t;

  typedef struct packed {
    logic [31:0] inc;
    logic loop_en;
    logic freeze;
    step_t kp;
    step_t ki;
    logic [3:0] narrow_steps;
    logic [15:0] narrow_period;
  } cfg_timing_t;

  typedef struct packed {
    eq_mode_e mode;
    logic [TAP_IDX_W-1:0] center;
    logic [5:0] decim_m1;
    logic [3:0] leak_shift;
    logic [3:0] freeze;
    init_mode_e init_mode;
    step_t step_whiten;
    step_t step_cma;
    step_t step_sag;
    step_t step_dd;
    step_t step_track;
    logic cma_y;
  } cfg_adapt_t;

  typedef struct packed {
    logic loop_en;
    logic freeze;
    logic fd_en;
    step_t kp;
    step_t ki;
    step_t kf;
    logic [7:0] fd_span;
    logic [7:0] fd_ring_tol;
    logic signed [23:0] freq_init;
    logic dd_weight;
    step_t kp_track;
    step_t ki_track;
    step_t kf_low;
    logic fe_en;
    logic [1:0] fe_last;
    logic [15:0] fe_start;
    car_fe_stage_t [CAR_FE_STAGES-1:0] fe_stage;
  } cfg_carrier_t;

  typedef struct packed {
    order_t order;
    logic [5:0][15:0] llr_scale;
  } cfg_slicer_t;

  typedef struct packed {
    logic auto_retry;
    logic seq_en;
    logic [3:0] max_restarts;
    logic [3:0] metric_win;
    logic [3:0] lock_windows;
    logic [3:0] loss_windows;
    logic [23:0] t_settle;
    logic [23:0] t_whiten;
    logic [23:0] t_cma;
    logic [23:0] t_sag;
    logic [23:0] t_dd;
    logic [23:0] t_holdoff;
    logic [23:0] mse_lock;
    logic [23:0] mse_loss;
    logic [23:0] mse_dd;
    logic [23:0] disp_open;
    logic [15:0] kurt_frac;
    logic [15:0] line_frac;
    logic [15:0] det_frac;
    logic [7:0][TAP_IDX_W-1:0] center_list;
    logic gear_en;
    logic car_sched;
    step_t [ACQ_GEARS-1:0] step_gear;
    logic [ACQ_GEARS-2:0][23:0] disp_gear;
  } cfg_acq_t;

  typedef struct packed {
    logic [3:0] mer_win;
    logic cap_pol;
    logic [1:0] cap_point;
  } cfg_mon_t;

  typedef struct packed {
    logic trim_en;
    logic [23:0] trim_thresh;
    logic [23:0] release_mse;
    logic [23:0] probe_interval;
    logic [3:0] retrim_windows;
    logic [23:0] restore_thresh;
    logic [3:0] trim_hold;
    logic [3:0] trim_step;
    logic [2:0] trim_rise;
  } cfg_pwr_t;

  typedef struct packed {
    cfg_front_t front;
    cfg_timing_t timing;
    cfg_adapt_t adapt;
    cfg_carrier_t carrier;
    cfg_slicer_t slicer;
    cfg_acq_t acq;
    cfg_mon_t mon;
    cfg_pwr_t pwr;
    cfg_dfe_t dfe;
  } cfg_t;

  // Status read by hd_regs, two polarizations in every build
  typedef struct packed {
    logic [1:0][15:0] agc_gain;
    logic [1:0][15:0] iq_gain;
    logic [1:0][15:0] iq_phase;
    logic [1:0][25:0] agc_power;
    logic [31:0] tim_integ;
    logic [1:0][23:0] car_freq;
    logic [1:0][15:0] car_phase;
    logic [1:0][OUT_ADDR_W:0] out_level;
    logic [1:0] lock;
    acq_state_e acq_state;
    logic [3:0] acq_restarts;
    logic [1:0][23:0] acq_mse;
    logic [1:0][23:0] acq_disp;
    logic [1:0][15:0] mer;
    logic [1:0][31:0] mer_err;
    logic [1:0][31:0] mer_sig;
    logic cap_busy;
    logic [3:0][15:0] trim;
    logic [3:0][15:0][23:0] bank_energy;
    logic [1:0][1:0] dfe_mode;
    logic [1:0] dfe_fallback;
    logic [1:0][3:0] dfe_trips;
  } status_t;

  // Hardware events that set interrupt bits, one-cycle pulses
  typedef struct packed {
    logic acq_fail;
    logic capture_done;
    logic snapshot_done;
  } hw_event_t;

  // Saturation and overflow points, one counter each
  localparam int SAT_IN_GAP_H = 0;
  localparam int SAT_IN_GAP_V = 1;
  localparam int SAT_FRONT_DC_H = 2;
  localparam int SAT_FRONT_DC_V = 3;
  localparam int SAT_FRONT_IQ_H = 4;
  localparam int SAT_FRONT_IQ_V = 5;
  localparam int SAT_FRONT_AGC_H = 6;
  localparam int SAT_FRONT_AGC_V = 7;
  localparam int SAT_TIM_NCO = 8;
  localparam int SAT_TIM_LOOP = 9;
  localparam int SAT_FARROW_H = 10;
  localparam int SAT_FARROW_V = 11;
  localparam int SAT_FEQ_H = 12;
  localparam int SAT_FEQ_V = 13;
  localparam int SAT_TAP_HH = 14;
  localparam int SAT_TAP_HV = 15;
  localparam int SAT_TAP_VH = 16;
  localparam int SAT_TAP_VV = 17;
  localparam int SAT_ERR_H = 18;
  localparam int SAT_ERR_V = 19;
  localparam int SAT_CAR_ROT_H = 20;
  localparam int SAT_CAR_ROT_V = 21;
  localparam int SAT_CAR_LOOP_H = 22;
  localparam int SAT_CAR_LOOP_V = 23;
  localparam int SAT_LLR_H = 24;
  localparam int SAT_LLR_V = 25;
  localparam int SAT_ACQ_METRIC_H = 26;
  localparam int SAT_ACQ_METRIC_V = 27;
  localparam int SAT_MER_H = 28;
  localparam int SAT_MER_V = 29;
  localparam int OVF_OUT_H = 30;
  localparam int OVF_OUT_V = 31;
  localparam int SAT_DEC_ERR_H = 32;
  localparam int SAT_DEC_ERR_V = 33;
  localparam int SAT_UPD_ERR_H = 34;
  localparam int SAT_UPD_ERR_V = 35;
  localparam int SAT_CAR_FD_H = 36;
  localparam int SAT_CAR_FD_V = 37;
  localparam int SAT_DFE_H = 38;
  localparam int SAT_DFE_V = 39;
  localparam int SAT_DFE_TAP_H = 40;
  localparam int SAT_DFE_TAP_V = 41;
  localparam int DFE_GUARD_H = 42;
  localparam int DFE_GUARD_V = 43;
  localparam int SAT_CAR_FE_H = 44;
  localparam int SAT_CAR_FE_V = 45;

  localparam int NSAT = 46;

  // Register map, byte offsets
  localparam int APB_ADDR_W = 12;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_COMMIT = 12'h010;
  localparam logic [11:0] REG_COMMIT_COUNT = 12'h014;
  localparam logic [11:0] REG_COMMIT_DONE = 12'h018;
  localparam logic [11:0] REG_ACTION_COUNT = 12'h01C;
  localparam logic [11:0] REG_SYMBOL_COUNT = 12'h020;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h024;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h028;
  localparam logic [11:0] REG_SAT_SUMMARY = 12'h02C;
  localparam logic [11:0] REG_SAT_SUMMARY_HI = 12'h030;

  localparam logic [11:0] REG_FRONT_CTRL = 12'h040;
  localparam logic [11:0] REG_AGC_TARGET = 12'h044;
  localparam logic [11:0] REG_IQ_GAIN_OVR = 12'h048;
  localparam logic [11:0] REG_IQ_PHASE_OVR = 12'h04C;
  localparam logic [11:0] REG_AGC_GAIN = 12'h050;
  localparam logic [11:0] REG_IQ_GAIN = 12'h058;
  localparam logic [11:0] REG_IQ_PHASE = 12'h060;
  localparam logic [11:0] REG_AGC_POWER = 12'h068;
  localparam logic [11:0] REG_FRONT_TRACK = 12'h070;

  localparam logic [11:0] REG_TIM_CTRL = 12'h080;
  localparam logic [11:0] REG_TIM_INC = 12'h084;
  localparam logic [11:0] REG_TIM_INTEG = 12'h088;
  localparam logic [11:0] REG_TIM_NARROW_STEPS = 12'h08C;
  localparam logic [11:0] REG_TIM_NARROW_PERIOD = 12'h090;

  localparam logic [11:0] REG_EQ_CTRL = 12'h100;
  localparam logic [11:0] REG_EQ_FREEZE = 12'h104;
  localparam logic [11:0] REG_STEP_WHITEN = 12'h108;
  localparam logic [11:0] REG_STEP_CMA = 12'h10C;
  localparam logic [11:0] REG_STEP_SAG = 12'h110;
  localparam logic [11:0] REG_STEP_DD = 12'h114;
  localparam logic [11:0] REG_STEP_TRACK = 12'h118;
  localparam logic [11:0] REG_TAP_ADDR = 12'h120;
  localparam logic [11:0] REG_TAP_DATA_I = 12'h124;
  localparam logic [11:0] REG_TAP_DATA_Q = 12'h128;
  localparam logic [11:0] REG_BANK_ENERGY = 12'h12C;

  localparam logic [11:0] REG_CAR_CTRL = 12'h180;
  localparam logic [11:0] REG_CAR_GAIN = 12'h184;
  localparam logic [11:0] REG_CAR_FD = 12'h188;
  localparam logic [11:0] REG_CAR_FREQ_INIT = 12'h18C;
  localparam logic [11:0] REG_CAR_FREQ = 12'h190;
  localparam logic [11:0] REG_CAR_PHASE = 12'h198;
  localparam logic [11:0] REG_CAR_TRACK = 12'h1A0;
  localparam logic [11:0] REG_CAR_KF_LOW = 12'h1A4;
  localparam logic [11:0] REG_CAR_FE = 12'h1A8;
  localparam logic [11:0] REG_CAR_FE_STAGES = 12'h1AC;

  localparam logic [11:0] REG_ORDER = 12'h1C0;
  localparam logic [11:0] REG_LLR_SCALE = 12'h1C4;

  localparam logic [11:0] REG_ACQ_CTRL = 12'h200;
  localparam logic [11:0] REG_ACQ_T_SETTLE = 12'h204;
  localparam logic [11:0] REG_ACQ_T_WHITEN = 12'h208;
  localparam logic [11:0] REG_ACQ_T_CMA = 12'h20C;
  localparam logic [11:0] REG_ACQ_T_SAG = 12'h210;
  localparam logic [11:0] REG_ACQ_T_DD = 12'h214;
  localparam logic [11:0] REG_ACQ_T_HOLDOFF = 12'h218;
  localparam logic [11:0] REG_ACQ_MSE_LOCK = 12'h21C;
  localparam logic [11:0] REG_ACQ_MSE_LOSS = 12'h220;
  localparam logic [11:0] REG_ACQ_DISP_OPEN = 12'h224;
  localparam logic [11:0] REG_ACQ_KURT_FRAC = 12'h228;
  localparam logic [11:0] REG_ACQ_LINE_FRAC = 12'h22C;
  localparam logic [11:0] REG_ACQ_DET_FRAC = 12'h230;
  localparam logic [11:0] REG_ACQ_CENTER0 = 12'h234;
  localparam logic [11:0] REG_ACQ_CENTER1 = 12'h238;
  localparam logic [11:0] REG_ACQ_STATUS = 12'h240;
  localparam logic [11:0] REG_ACQ_MSE = 12'h244;
  localparam logic [11:0] REG_ACQ_DISP = 12'h24C;
  localparam logic [11:0] REG_ACQ_MSE_DD = 12'h258;
  localparam logic [11:0] REG_ACQ_SCHED = 12'h25C;
  localparam logic [11:0] REG_ACQ_STEP_GEAR0 = 12'h260;
  localparam logic [11:0] REG_ACQ_STEP_GEAR1 = 12'h264;
  localparam logic [11:0] REG_ACQ_DISP_GEAR0 = 12'h268;
  localparam logic [11:0] REG_ACQ_DISP_GEAR1 = 12'h26C;
  localparam logic [11:0] REG_ACQ_DISP_GEAR2 = 12'h270;

  localparam logic [11:0] REG_MON_CTRL = 12'h280;
  localparam logic [11:0] REG_MER = 12'h284;
  localparam logic [11:0] REG_MER_ERR = 12'h28C;
  localparam logic [11:0] REG_MER_SIG = 12'h294;
  localparam logic [11:0] REG_CAP_ADDR = 12'h2A0;
  localparam logic [11:0] REG_CAP_DATA_LO = 12'h2A4;
  localparam logic [11:0] REG_CAP_DATA_HI = 12'h2A8;
  localparam logic [11:0] REG_CAP_STATUS = 12'h2AC;

  localparam logic [11:0] REG_PWR_CTRL = 12'h2C0;
  localparam logic [11:0] REG_TRIM_THRESH = 12'h2C4;
  localparam logic [11:0] REG_RELEASE_MSE = 12'h2C8;
  localparam logic [11:0] REG_PROBE_INTERVAL = 12'h2CC;
  localparam logic [11:0] REG_RESTORE_THRESH = 12'h2D0;
  localparam logic [11:0] REG_TRIM_PACE = 12'h2D4;
  localparam logic [11:0] REG_TRIM_MASK = 12'h2E0;

  localparam logic [11:0] REG_OUT_LEVEL = 12'h300;

  localparam logic [11:0] REG_DFE_CTRL = 12'h340;
  localparam logic [11:0] REG_DFE_STEP_SOFT = 12'h344;
  localparam logic [11:0] REG_DFE_STEP_HARD = 12'h348;
  localparam logic [11:0] REG_DFE_STEP_TRACK = 12'h34C;
  localparam logic [11:0] REG_DFE_GUARD = 12'h350;
  localparam logic [11:0] REG_DFE_DWELL = 12'h354;
  localparam logic [11:0] REG_DFE_STATUS = 12'h358;

  localparam logic [11:0] REG_SAT_COUNT = 12'h400;

  // Shadowed register of a register set: offset, writable bits and reset word
  typedef struct packed {
    logic [APB_ADDR_W-1:0] offset;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_entry_t;

  localparam logic [31:0] ID_VALUE = 32'h4844_0001;

  // Control register bits, all but IDLE act once and read as zero
  localparam int CTRL_START = 0;
  localparam int CTRL_STOP = 1;
  localparam int CTRL_SRST = 2;
  localparam int CTRL_IDLE = 3;
  localparam int CTRL_CAPTURE = 4;
  localparam int CTRL_SNAPSHOT = 5;
  localparam int CTRL_RESTART = 6;

  // Interrupt bits
  localparam int IRQ_OVF_H = 0;
  localparam int IRQ_OVF_V = 1;
  localparam int IRQ_COMMIT_DONE = 2;
  localparam int IRQ_COMMIT_LATE = 3;
  localparam int IRQ_LOCK = 4;
  localparam int IRQ_LOSS = 5;
  localparam int IRQ_ACQ_FAIL = 6;
  localparam int IRQ_CAPTURE_DONE = 7;
  localparam int IRQ_SNAPSHOT_DONE = 8;
  localparam int IRQ_SAT = 9;
  localparam int IRQ_GUARD = 10;
  localparam int NIRQ = 11;

  // Software reset length, long enough for every gate to open and every unit to reload
  localparam int SRST_CYCLES = 8;

  // Helpers
  function automatic int bits_per_axis(input order_t order);
    return int'(order) + 1;
  endfunction

endpackage
