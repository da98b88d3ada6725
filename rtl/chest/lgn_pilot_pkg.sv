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

endpackage
