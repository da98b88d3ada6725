package lgn_pilot_pkg;

  import lgn_pkg::*;

  localparam int unsigned PILOT_SEQ_LEN = 1024;
  localparam int unsigned PREAMBLE_SEQ_LEN = 512;

  // block exponent, kept signed inside packed arrays
  typedef logic signed [EXP_W-1:0] exponent_t;

  // value of one estimate in the pilot memory
  localparam int unsigned ENTRY_W = 2 * CH_W;

  // cordic
  localparam int unsigned CORDIC_ITER = 14;
  localparam int unsigned CORDIC_FRAC = 2;
  localparam int unsigned CORDIC_W = DATA_W + 2 + CORDIC_FRAC;
  localparam int unsigned CORDIC_GAIN_INV = 39797;
  localparam int unsigned CORDIC_GAIN_W = 17;
  localparam int signed QUARTER_TURN = 2 ** (ANGLE_W - 2);

  typedef logic signed [ANGLE_W:0] cordic_angle_t;
  typedef cordic_angle_t [CORDIC_ITER-1:0] atan_table_t;

  // round(atan(2^-i) * 2^15 / pi)
  localparam atan_table_t ATAN_TABLE = '{
      17'sd1,
      17'sd3,
      17'sd5,
      17'sd10,
      17'sd20,
      17'sd41,
      17'sd81,
      17'sd163,
      17'sd326,
      17'sd651,
      17'sd1297,
      17'sd2555,
      17'sd4836,
      17'sd8192
  };

  // least-squares scales, Q15
  localparam int unsigned SCALE_W = 16;
  localparam logic [SCALE_W-1:0] PILOT_SCALE = 16'd24576;
  localparam logic [SCALE_W-1:0] SEED_SCALE = 16'd23170;

  // frequency interpolation weight, round(w36 * 2^14 / 36), padded to a power of two
  localparam int unsigned WEIGHT_W = 15;
  localparam int unsigned WEIGHT_FRAC = 14;
  localparam int unsigned WEIGHT_STEPS = 36;
  localparam int unsigned WEIGHT_ENTRIES = 64;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef weight_t [WEIGHT_ENTRIES-1:0] weight_table_t;

  localparam weight_table_t WEIGHT_TABLE = '{
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd0,
      15'd15929,
      15'd15474,
      15'd15019,
      15'd14564,
      15'd14108,
      15'd13653,
      15'd13198,
      15'd12743,
      15'd12288,
      15'd11833,
      15'd11378,
      15'd10923,
      15'd10468,
      15'd10012,
      15'd9557,
      15'd9102,
      15'd8647,
      15'd8192,
      15'd7737,
      15'd7282,
      15'd6827,
      15'd6372,
      15'd5916,
      15'd5461,
      15'd5006,
      15'd4551,
      15'd4096,
      15'd3641,
      15'd3186,
      15'd2731,
      15'd2276,
      15'd1820,
      15'd1365,
      15'd910,
      15'd455,
      15'd0
  };

  // round(256 * log2(1 + f / 16))
  typedef logic [7:0] log_frac_t;
  typedef log_frac_t [15:0] log_table_t;

  localparam log_table_t LOG2_TABLE = '{
      8'd244,
      8'd232,
      8'd220,
      8'd207,
      8'd193,
      8'd179,
      8'd165,
      8'd150,
      8'd134,
      8'd118,
      8'd100,
      8'd82,
      8'd63,
      8'd44,
      8'd22,
      8'd0
  };

  // 256 * log2(32 / 27) and 256 * 10 * log10(2)
  localparam int unsigned RESIDUAL_LOG2 = 63;
  localparam int unsigned DB_PER_LOG2 = 771;

  // noise scale, round(2^16 * 32 / (27 * count)) over the residual count
  localparam int unsigned NV_SCALE_W = 17;

  function automatic logic [NV_SCALE_W-1:0] noise_scale(logic [LOG2N_W-1:0] log2n,
                                                        logic phase_zero);
    logic [NV_SCALE_W-1:0] scale;
    unique case (log2n)
      4'd6: scale = phase_zero ? 17'd77672 : 17'd38836;
      4'd7: scale = phase_zero ? 17'd15534 : 17'd12945;
      4'd8: scale = phase_zero ? 17'd5975 : 17'd5548;
      4'd9: scale = phase_zero ? 17'd2678 : 17'd2589;
      4'd10: scale = phase_zero ? 17'd1273 : 17'd1253;
      default: scale = '0;
    endcase
    return scale;
  endfunction

  // the time residual holds the noise of two pilots, 4/3 of the frequency
  // residual's, so its log is taken down by round(256 log2(4/3)) and its scale is
  // round(2^16 * 8 / (9 * count))
  localparam int unsigned TIME_RESIDUAL_LOG2 = 106;
  localparam int unsigned TIME_MARGIN_LOG2 = 256;
  localparam int unsigned CHANGE_SCALE_LOG2 = 406;
  localparam int unsigned CHANGE_FLOOR_LOG2 = 2048;

  function automatic logic [NV_SCALE_W-1:0] time_noise_scale(logic [LOG2N_W-1:0] log2n,
                                                             logic phase_zero);
    logic [NV_SCALE_W-1:0] scale;
    unique case (log2n)
      4'd6: scale = phase_zero ? 17'd58254 : 17'd29127;
      4'd7: scale = phase_zero ? 17'd11651 : 17'd9709;
      4'd8: scale = phase_zero ? 17'd4481 : 17'd4161;
      4'd9: scale = phase_zero ? 17'd2009 : 17'd1942;
      4'd10: scale = phase_zero ? 17'd955 : 17'd940;
      default: scale = '0;
    endcase
    return scale;
  endfunction

  // pilot memory bookkeeping, per bank
  localparam int unsigned TAG_W = SYM_W + 2;
  localparam int unsigned SPAN_W = 5;
  localparam int unsigned NUM_PHASES = 4;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned HISTORY_SPAN = 4;

  typedef logic signed [TAG_W-1:0] tag_t;

  // levels of the choice of time interpolation, log2 in 1/256
  localparam int unsigned LEVEL_W = 16;
  localparam int unsigned TERM_W = LEVEL_W + 2;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // round(256 log2(v)) of the squared error of each linear-mode case
  function automatic term_t hold_term(logic [3:0] span);
    unique case (span)
      4'd1: return -term_t'(1024);
      4'd2: return -term_t'(512);
      4'd3: return -term_t'(212);
      4'd4: return term_t'(0);
      4'd5: return term_t'(165);
      4'd6: return term_t'(300);
      4'd7: return term_t'(413);
      default: return term_t'(512);
    endcase
  endfunction

  function automatic term_t interp_term(logic wide, logic [2:0] offset);
    if (!wide) return offset == 3'd2 ? -term_t'(1536) : -term_t'(1748);
    unique case (offset)
      3'd1, 3'd7: return -term_t'(1123);
      3'd2, 3'd6: return -term_t'(724);
      3'd3, 3'd5: return -term_t'(560);
      default: return -term_t'(512);
    endcase
  endfunction

  function automatic term_t extrap_term(logic [1:0] offset);
    unique case (offset)
      2'd1: return -term_t'(1371);
      2'd2: return -term_t'(724);
      default: return -term_t'(311);
    endcase
  endfunction

  // frequency only needs a flat preamble estimate and a clear lead over linear; the
  // deviation over 24 carriers is 16 times the one over 12 on a short echo
  localparam int signed FREQ_GATE = -512;
  localparam int signed FREQ_MARGIN = 256;
  localparam int signed WIDE_TO_NEAR = 1024;
  localparam int signed NEAR_TO_ERROR = 768;
  localparam int signed JITTER_OFFSET = 6834;

  // round(256 log2(1 - 2^-(g/256))) at the middle of each step of 32 in g
  typedef logic signed [11:0] log_sub_t;
  typedef log_sub_t [63:0] log_sub_table_t;

  localparam log_sub_table_t LOG_SUB_TABLE = '{
      -12'sd2,
      -12'sd2,
      -12'sd2,
      -12'sd2,
      -12'sd2,
      -12'sd2,
      -12'sd3,
      -12'sd3,
      -12'sd3,
      -12'sd3,
      -12'sd4,
      -12'sd4,
      -12'sd4,
      -12'sd5,
      -12'sd5,
      -12'sd6,
      -12'sd6,
      -12'sd7,
      -12'sd7,
      -12'sd8,
      -12'sd9,
      -12'sd9,
      -12'sd10,
      -12'sd11,
      -12'sd12,
      -12'sd13,
      -12'sd15,
      -12'sd16,
      -12'sd17,
      -12'sd19,
      -12'sd21,
      -12'sd23,
      -12'sd25,
      -12'sd27,
      -12'sd30,
      -12'sd33,
      -12'sd36,
      -12'sd39,
      -12'sd43,
      -12'sd47,
      -12'sd52,
      -12'sd57,
      -12'sd62,
      -12'sd68,
      -12'sd75,
      -12'sd83,
      -12'sd92,
      -12'sd101,
      -12'sd112,
      -12'sd124,
      -12'sd137,
      -12'sd153,
      -12'sd170,
      -12'sd190,
      -12'sd214,
      -12'sd241,
      -12'sd273,
      -12'sd311,
      -12'sd358,
      -12'sd418,
      -12'sd495,
      -12'sd604,
      -12'sd777,
      -12'sd1167
  };

  // round(256 log2(16 / 15)) restores the curvature that the near residual holds
  localparam int signed CURVE_RESTORE = 24;
  localparam int signed CURVE_NONE = -32768;

  // round(16 * 2^((16 i + 8) / 256)), the mantissa of 2^(V / 256)
  typedef logic [4:0] curve_factor_t;
  typedef curve_factor_t [15:0] curve_table_t;

  localparam curve_table_t CURVE_TABLE = '{
      5'd31,
      5'd30,
      5'd29,
      5'd27,
      5'd26,
      5'd25,
      5'd24,
      5'd23,
      5'd22,
      5'd21,
      5'd20,
      5'd19,
      5'd19,
      5'd18,
      5'd17,
      5'd16
  };

  typedef logic [SPAN_W-1:0] span_t;

  typedef struct packed {
    tag_t [NUM_PHASES-1:0][1:0] tag;
    logic [NUM_PHASES-1:0][1:0] seed;
    logic [NUM_PHASES-1:0] newest;
    logic signed [NUM_PHASES-1:0][ANGLE_W-1:0] newest_cpe;
    logic signed [HISTORY-1:0][ANGLE_W-1:0] advance;
    logic [HISTORY-1:0] advance_ok;
    tag_t reported;
    logic signed [ANGLE_W-1:0] rate;
    logic jump_valid;
    tag_t jump_sym;
    logic signed [ANGLE_W-1:0] jump_angle;
    logic freq_flat;
    level_t freq_level;
    level_t curve_level;
    logic cut_valid;
    logic [SYM_W-1:0] cut_sym;
    logic level_step;
    level_t time_level;
    level_t residual_level;
    logic time_valid;
  } book_t;

  // the book is passed whole, and these read a few fields of it
  // verilator lint_off UNUSEDSIGNAL

  // the seed, or the signaling pilots of a frame whose input level stepped, which no data
  // symbol takes
  function automatic logic kept_out(book_t book, logic [1:0] phase, logic entry, logic data);
    return book.seed[phase][entry] ||
        (data && book.level_step && phase == 2'd0 && book.tag[phase][entry] == '0);
  endfunction

  // the seed stands for the preamble, one symbol period before symbol 0
  function automatic tag_t entry_time(book_t book, logic [1:0] phase, logic entry);
    return book.seed[phase][entry] ? -tag_t'(1) : book.tag[phase][entry];
  endfunction

  // symbol periods from an earlier time, clamped to the span field
  function automatic span_t span_of(tag_t later, tag_t earlier);
    tag_t difference;
    difference = later - earlier;
    if (difference < 0) return '0;
    if (difference > tag_t'(2 ** SPAN_W - 1)) return '1;
    return SPAN_W'(difference);
  endfunction

  // a pilot older than the frame's last phase jump is turned by the jump's angle
  function automatic logic behind_jump(book_t book, tag_t when, tag_t now);
    return book.jump_valid && when < book.jump_sym && book.jump_sym <= now;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // round(2^16 / span) for the common phase advance per symbol
  localparam int unsigned RATE_SCALE_W = 18;
  typedef logic signed [RATE_SCALE_W-1:0] rate_scale_t;

  function automatic rate_scale_t rate_scale(span_t span);
    unique case (span)
      5'd0, 5'd1: return 18'sd65536;
      5'd2: return 18'sd32768;
      5'd3: return 18'sd21845;
      5'd4: return 18'sd16384;
      5'd5: return 18'sd13107;
      5'd6: return 18'sd10923;
      5'd7: return 18'sd9362;
      5'd8: return 18'sd8192;
      5'd9: return 18'sd7282;
      5'd10: return 18'sd6554;
      5'd11: return 18'sd5958;
      5'd12: return 18'sd5461;
      5'd13: return 18'sd5041;
      5'd14: return 18'sd4681;
      5'd15: return 18'sd4369;
      default: return 18'sd4096;
    endcase
  endfunction

  // round(256 log2(1 + 2^-(d/256))) at the middle of each step of 32 in d
  typedef logic [7:0] log_add_t;
  typedef log_add_t [63:0] log_add_table_t;

  localparam log_add_table_t LOG_ADD_TABLE = '{
      8'd2,
      8'd2,
      8'd2,
      8'd2,
      8'd2,
      8'd2,
      8'd3,
      8'd3,
      8'd3,
      8'd3,
      8'd4,
      8'd4,
      8'd4,
      8'd5,
      8'd5,
      8'd5,
      8'd6,
      8'd7,
      8'd7,
      8'd8,
      8'd8,
      8'd9,
      8'd10,
      8'd11,
      8'd12,
      8'd13,
      8'd14,
      8'd15,
      8'd17,
      8'd18,
      8'd20,
      8'd21,
      8'd23,
      8'd25,
      8'd28,
      8'd30,
      8'd33,
      8'd35,
      8'd38,
      8'd42,
      8'd45,
      8'd49,
      8'd53,
      8'd58,
      8'd63,
      8'd68,
      8'd73,
      8'd79,
      8'd86,
      8'd93,
      8'd100,
      8'd108,
      8'd116,
      8'd125,
      8'd134,
      8'd144,
      8'd155,
      8'd166,
      8'd178,
      8'd191,
      8'd204,
      8'd218,
      8'd233,
      8'd248
  };

  // the interpolator turns held pilots by a phasor of this gain
  localparam int signed PHASOR_ONE = 32767;

  // time weight in eighths, up to 14 for extrapolation past the newest pilot
  localparam int unsigned TIME_WEIGHT_W = 4;

  // delay drift per carrier and symbol period in 1/1024 of an angle step, and the
  // drift of an entry's age, kept modulo 2^26 as only theta = (k G) >> 10 is used
  localparam int unsigned DRIFT_W = 24;
  localparam int unsigned DRIFT_FRAC = 10;
  localparam int unsigned DRIFT_TURN_W = ANGLE_W + DRIFT_FRAC;
  localparam int unsigned DRIFT_LEVEL_W = 3;
  typedef logic signed [DRIFT_W-1:0] drift_t;
  typedef logic [DRIFT_TURN_W-1:0] drift_turn_t;

  typedef struct packed {
    logic prev_entry;
    logic use_next;
    logic [TIME_WEIGHT_W-1:0] weight;
    logic rotate;
    logic skip;
    cplx_t phasor;
    drift_turn_t drift_prev;
    drift_turn_t drift_next;
  } phase_plan_t;

  // pilot sequence w[c], generator x^11 + x^2 + 1 from all ones
  function automatic logic [PILOT_SEQ_LEN-1:0] pilot_sequence();
    logic [10:0] state;
    logic [PILOT_SEQ_LEN-1:0] seq;
    state = '1;
    for (int c = 0; c < PILOT_SEQ_LEN; c++) begin
      seq[c] = state[10];
      state  = {state[9:0], state[10] ^ state[1]};
    end
    return seq;
  endfunction

  // preamble sequence p[c/2], generator x^9 + x^4 + 1 from all ones
  function automatic logic [PREAMBLE_SEQ_LEN-1:0] preamble_sequence();
    logic [8:0] state;
    logic [PREAMBLE_SEQ_LEN-1:0] seq;
    state = '1;
    for (int i = 0; i < PREAMBLE_SEQ_LEN; i++) begin
      seq[i] = state[8];
      state  = {state[7:0], state[8] ^ state[3]};
    end
    return seq;
  endfunction

  localparam logic [PILOT_SEQ_LEN-1:0] PILOT_SEQ = pilot_sequence();
  localparam logic [PREAMBLE_SEQ_LEN-1:0] PREAMBLE_SEQ = preamble_sequence();

  // floor(c / 3) for c below 1024, by a reciprocal product
  function automatic logic [CARRIER_W-1:0] third(logic [CARRIER_W-1:0] c);
    logic [CARRIER_W+10:0] product;
    product = {11'd0, c} * 21'd683;
    return CARRIER_W'(product >> 11);
  endfunction

  // saturate a wider signed value to a channel word
  function automatic logic signed [CH_W-1:0] saturate(logic signed [CH_W+7:0] value);
    if (value > (CH_W + 8)'(2 ** (CH_W - 1) - 1)) return CH_W'(2 ** (CH_W - 1) - 1);
    if (value < -(CH_W + 8)'(2 ** (CH_W - 1) - 1)) return -CH_W'(2 ** (CH_W - 1) - 1);
    return value[CH_W-1:0];
  endfunction

  // per-symbol report datapath
  localparam int unsigned REPORT_ACC_W = 44;
  localparam int unsigned REPORT_POS_W = $clog2(REPORT_ACC_W);
  // the residuals of near full-scale pilots turned by up to 45 degrees reach
  // about +-79,000, so operands carry two bits above the pilot width
  localparam int unsigned REPORT_OPERAND_W = CH_W + 2;
  localparam int unsigned REPORT_PROD_W = 2 * REPORT_OPERAND_W + 1;
  localparam int unsigned REPORT_SUM_W = REPORT_PROD_W + 1;

  typedef logic signed [REPORT_OPERAND_W-1:0] report_operand_t;
  typedef logic signed [REPORT_SUM_W-1:0] report_sum_t;
  typedef logic signed [REPORT_ACC_W-1:0] report_acc_t;

  typedef enum logic [3:0] {
    OP_CPE,
    OP_SLOPE,
    OP_STEP,
    OP_DOWN,
    OP_UP,
    OP_OLD,
    OP_TIME,
    OP_SIGNAL,
    OP_NOISE
  } report_op_e;

  function automatic logic [REPORT_POS_W-1:0] top_bit(logic [REPORT_ACC_W-1:0] value);
    logic [REPORT_POS_W-1:0] position;
    position = '0;
    for (int i = 0; i < REPORT_ACC_W; i++) if (value[i]) position = REPORT_POS_W'(i);
    return position;
  endfunction

endpackage
