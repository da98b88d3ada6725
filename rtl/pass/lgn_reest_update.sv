module lgn_reest_update
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    localparam int unsigned NA = CFG.num_ant,
    localparam int unsigned ADDR_W = $clog2(CFG.n_max),
    localparam int unsigned REL_W = 8
) (
    input  logic                                   clk,
    // the assertions sample rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                   clear,
    input  logic                                   in_valid,
    input  logic        [CARRIER_W-1:0]            in_carrier,
    input  logic                                   in_last,
    input  logic                                   in_bank,
    input  logic                                   in_pilot,
    input  logic                                   in_pilot_bit,
    input  const_e                                 in_constellation,
    input  guard_e                                 in_guard,
    input  logic        [LLR_LANES-1:0][LLR_W-1:0] in_llr,
    input  logic        [    REL_W-1:0]            in_reliability,
    input  cplx_t       [       NA-1:0]            in_y,
    input  logic signed [       NA-1:0][EXP_W-1:0] in_y_exponent,
    input  chan_t       [       NA-1:0]            in_h,
    input  logic signed [    EXP_W-1:0]            in_h_exponent,
    output logic                                   wr_valid,
    output logic                                   wr_bank,
    output logic        [   ADDR_W-1:0]            wr_addr,
    output chan_t       [       NA-1:0]            wr_h,
    output logic signed [    EXP_W-1:0]            wr_exponent,
    output logic                                   wr_last
);

  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned ALIGN_W = EXP_W + 1;
  localparam int unsigned PROD_W = DATA_W + LEVEL_W;
  localparam int unsigned SCALED_W = PROD_W + RECIP_W;
  localparam int unsigned MAX_LEFT = 18;
  localparam int unsigned MAX_RIGHT = 40;
  localparam int unsigned ALIGN_POINT = 14;
  localparam int unsigned WIDE_W = SCALED_W + MAX_LEFT + 1;
  localparam int unsigned VP_W = 18;
  localparam int unsigned DIFF_W = VP_W + 1;
  localparam int unsigned WPROD_W = DIFF_W + WEIGHT_W;
  localparam int unsigned MERGE_W = 19;
  localparam int unsigned MERGE_SHIFT = 9;
  localparam int unsigned STAGES = 9;
  localparam int unsigned SHARE_W = 9;
  localparam int unsigned SUM_W = MERGE_W + 1;
  localparam int unsigned TRIG_W = 16;
  localparam int unsigned TURN_W = SUM_W + TRIG_W + 1;

  localparam logic [RECIP_W-1:0] PILOT_RECIP = RECIP_W'(12288);
  localparam logic [WEIGHT_W-1:0] FULL_WEIGHT = WEIGHT_W'(256);
  localparam logic [SHARE_W-1:0] PILOT_SHARE = SHARE_W'(328);
  localparam logic signed [WIDE_W-1:0] VP_MAX = WIDE_W'((1 << (VP_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] VP_MIN = -WIDE_W'(1 << (VP_W - 1));
  localparam logic signed [TURN_W-1:0] H_MAX = TURN_W'(32767);
  localparam logic signed [TURN_W-1:0] H_MIN = -TURN_W'(32768);

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [ALIGN_W-1:0] align_t;

  typedef struct packed {
    logic [CARRIER_W-1:0]    carrier;
    logic                    last;
    logic                    bank;
    logic signed [EXP_W-1:0] exponent;
    guard_e                  guard;
  } meta_t;

  typedef struct packed {
    logic [CARRIER_W-1:0]    carrier;
    logic                    last;
    logic                    bank;
    logic signed [EXP_W-1:0] exponent;
  } write_meta_t;

  typedef struct packed {
    logic signed [MERGE_W-1:0] im;
    logic signed [MERGE_W-1:0] re;
  } merged_t;

  // level index 0 to 3 for abs(l) = 1, 3, 5, 7
  function automatic logic [1:0] level_index(const_e c, logic first_neg, logic second_neg);
    case (c)
      CONST_16QAM: return first_neg ? 2'd0 : 2'd1;
      CONST_64QAM: return first_neg ? (second_neg ? 2'd1 : 2'd0) : (second_neg ? 2'd2 : 2'd3);
      default:     return 2'd0;
    endcase
  endfunction

  // round(2^14 / (a E)), E = l_i^2 + l_q^2
  function automatic logic [RECIP_W-1:0] recip(const_e c, logic [1:0] index_i, logic [1:0] index_q);
    logic [1:0] low;
    logic [1:0] high;
    low  = (index_i < index_q) ? index_i : index_q;
    high = (index_i < index_q) ? index_q : index_i;
    case (c)
      CONST_QPSK: return RECIP_W'(11585);
      CONST_16QAM: begin
        case ({
          low, high
        })
          4'b00_00: return RECIP_W'(25905);
          4'b00_01: return RECIP_W'(5181);
          default:  return RECIP_W'(2878);
        endcase
      end
      CONST_64QAM: begin
        case ({
          low, high
        })
          4'b00_00: return RECIP_W'(53090);
          4'b00_01: return RECIP_W'(10618);
          4'b01_01: return RECIP_W'(5899);
          4'b00_10: return RECIP_W'(4084);
          4'b01_10: return RECIP_W'(3123);
          4'b00_11, 4'b10_10: return RECIP_W'(2124);
          4'b01_11: return RECIP_W'(1831);
          4'b10_11: return RECIP_W'(1435);
          default: return RECIP_W'(1083);
        endcase
      end
      default: return RECIP_W'(16384);
    endcase
  endfunction

  // round(512 e / (1 + e)) for the point's energy e = a^2 E, 256 at e = 1
  function automatic logic [SHARE_W-1:0] share(const_e c, logic [1:0] index_i, logic [1:0] index_q);
    logic [1:0] low;
    logic [1:0] high;
    low  = (index_i < index_q) ? index_i : index_q;
    high = (index_i < index_q) ? index_q : index_i;
    case (c)
      CONST_16QAM: begin
        case ({
          low, high
        })
          4'b00_00: return SHARE_W'(85);
          4'b00_01: return SHARE_W'(256);
          default:  return SHARE_W'(329);
        endcase
      end
      CONST_64QAM: begin
        case ({
          low, high
        })
          4'b00_00: return SHARE_W'(23);
          4'b00_01: return SHARE_W'(98);
          4'b01_01: return SHARE_W'(154);
          4'b00_10: return SHARE_W'(196);
          4'b01_10: return SHARE_W'(229);
          4'b00_11, 4'b10_10: return SHARE_W'(278);
          4'b01_11: return SHARE_W'(297);
          4'b10_11: return SHARE_W'(327);
          default: return SHARE_W'(358);
        endcase
      end
      default: return SHARE_W'(256);
    endcase
  endfunction

  function automatic level_t signed_level(logic negative, logic [1:0] index);
    level_t magnitude;
    magnitude = level_t'({index, 1'b1});
    return negative ? -magnitude : magnitude;
  endfunction

  logic  [STAGES:1] valid;
  meta_t            meta  [1:STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (clear) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    meta[1].carrier  <= in_carrier;
    meta[1].last     <= in_last;
    meta[1].bank     <= in_bank;
    meta[1].exponent <= in_h_exponent;
    meta[1].guard    <= in_guard;
    for (int s = 2; s <= STAGES; s++) meta[s] <= meta[s-1];
  end

  // decision, reciprocal and weight
  logic                  sign_i;
  logic                  sign_q;
  logic   [         1:0] index_i;
  logic   [         1:0] index_q;
  level_t                s1_level_i;
  level_t                s1_level_q;
  logic   [ RECIP_W-1:0] s1_recip;
  logic   [WEIGHT_W-1:0] s1_weight;
  logic   [ SHARE_W-1:0] s1_share;
  cplx_t  [      NA-1:0] s1_y;
  chan_t  [      NA-1:0] s1_h;
  align_t [      NA-1:0] s1_align;

  always_comb begin
    sign_i  = in_llr[0][LLR_W-1];
    sign_q  = 1'b0;
    index_i = 2'd0;
    index_q = 2'd0;
    case (in_constellation)
      CONST_QPSK: sign_q = in_llr[1][LLR_W-1];
      CONST_16QAM: begin
        sign_q  = in_llr[2][LLR_W-1];
        index_i = level_index(CONST_16QAM, in_llr[1][LLR_W-1], 1'b0);
        index_q = level_index(CONST_16QAM, in_llr[3][LLR_W-1], 1'b0);
      end
      CONST_64QAM: begin
        sign_q  = in_llr[3][LLR_W-1];
        index_i = level_index(CONST_64QAM, in_llr[1][LLR_W-1], in_llr[2][LLR_W-1]);
        index_q = level_index(CONST_64QAM, in_llr[4][LLR_W-1], in_llr[5][LLR_W-1]);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (in_pilot) begin
      s1_level_i <= in_pilot_bit ? -level_t'(1) : level_t'(1);
      s1_level_q <= '0;
      s1_recip   <= PILOT_RECIP;
      s1_weight  <= FULL_WEIGHT;
      s1_share   <= PILOT_SHARE;
    end else begin
      s1_level_i <= signed_level(sign_i, index_i);
      s1_level_q <= (in_constellation == CONST_BPSK) ? '0 : signed_level(sign_q, index_q);
      s1_recip   <= recip(in_constellation, index_i, index_q);
      s1_weight  <= WEIGHT_W'(in_reliability);
      s1_share   <= share(in_constellation, index_i, index_q);
    end
    for (int a = 0; a < NA; a++) begin
      s1_y[a]     <= in_y[a];
      s1_h[a]     <= in_h[a];
      s1_align[a] <= align_t'($signed(in_y_exponent[a])) - align_t'(in_h_exponent);
    end
  end

  // conjugate product with the decided levels
  logic signed [  PROD_W-1:0] s2_t_re   [NA];
  logic signed [  PROD_W-1:0] s2_t_im   [NA];
  logic        [ RECIP_W-1:0] s2_recip;
  logic        [WEIGHT_W-1:0] s2_weight;
  chan_t       [      NA-1:0] s2_h;
  align_t      [      NA-1:0] s2_align;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      s2_t_re[a] <= PROD_W'(s1_y[a].re) * PROD_W'(s1_level_i)
                    + PROD_W'(s1_y[a].im) * PROD_W'(s1_level_q);
      s2_t_im[a] <= PROD_W'(s1_y[a].im) * PROD_W'(s1_level_i)
                    - PROD_W'(s1_y[a].re) * PROD_W'(s1_level_q);
    end
    s2_recip  <= s1_recip;
    s2_weight <= WEIGHT_W'((18'(s1_weight) * 18'(s1_share)) >> 8);
    s2_h      <= s1_h;
    s2_align  <= s1_align;
  end

  // reciprocal of the point's energy, as two partial products of its bytes
  localparam int unsigned HALF_W = RECIP_W / 2;

  logic signed [PROD_W+HALF_W:0] s3p_high_re[NA];
  logic signed [PROD_W+HALF_W:0] s3p_high_im[NA];
  logic signed [PROD_W+HALF_W:0] s3p_low_re [NA];
  logic signed [PROD_W+HALF_W:0] s3p_low_im [NA];
  logic        [   WEIGHT_W-1:0] s3p_weight;
  chan_t       [         NA-1:0] s3p_h;
  align_t      [         NA-1:0] s3p_align;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      s3p_high_re[a] <= (PROD_W + HALF_W + 1)'(s2_t_re[a]) * $signed(
          (PROD_W + HALF_W + 1)'({1'b0, s2_recip[RECIP_W-1:HALF_W]})
      );
      s3p_high_im[a] <= (PROD_W + HALF_W + 1)'(s2_t_im[a]) * $signed(
          (PROD_W + HALF_W + 1)'({1'b0, s2_recip[RECIP_W-1:HALF_W]})
      );
      s3p_low_re[a] <= (PROD_W + HALF_W + 1)'(s2_t_re[a]) * $signed(
          (PROD_W + HALF_W + 1)'({1'b0, s2_recip[HALF_W-1:0]})
      );
      s3p_low_im[a] <= (PROD_W + HALF_W + 1)'(s2_t_im[a]) * $signed(
          (PROD_W + HALF_W + 1)'({1'b0, s2_recip[HALF_W-1:0]})
      );
    end
    s3p_weight <= s2_weight;
    s3p_h      <= s2_h;
    s3p_align  <= s2_align;
  end

  logic signed [SCALED_W-1:0] s3_u_re   [NA];
  logic signed [SCALED_W-1:0] s3_u_im   [NA];
  logic        [WEIGHT_W-1:0] s3_weight;
  chan_t       [      NA-1:0] s3_h;
  align_t      [      NA-1:0] s3_align;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      s3_u_re[a] <= (SCALED_W'(s3p_high_re[a]) <<< HALF_W) + SCALED_W'(s3p_low_re[a]);
      s3_u_im[a] <= (SCALED_W'(s3p_high_im[a]) <<< HALF_W) + SCALED_W'(s3p_low_im[a]);
    end
    s3_weight <= s3p_weight;
    s3_h      <= s3p_h;
    s3_align  <= s3p_align;
  end

  // alignment to the estimate's exponent, all but the rounding bit
  function automatic logic signed [WIDE_W-1:0] align_value(logic signed [SCALED_W-1:0] value,
                                                           align_t shift);
    logic signed [WIDE_W-1:0] wide;
    int                       amount;
    wide = WIDE_W'(value);
    if (shift >= align_t'(ALIGN_POINT)) begin
      amount = int'(shift) - ALIGN_POINT;
      if (amount > MAX_LEFT) amount = MAX_LEFT;
      return wide <<< (amount + 1);
    end
    amount = ALIGN_POINT - int'(shift);
    if (amount > MAX_RIGHT) amount = MAX_RIGHT;
    return wide >>> (amount - 1);
  endfunction

  logic signed [  WIDE_W-1:0] s4_v_re   [NA];
  logic signed [  WIDE_W-1:0] s4_v_im   [NA];
  logic        [WEIGHT_W-1:0] s4_weight;
  chan_t       [      NA-1:0] s4_h;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      s4_v_re[a] <= align_value(s3_u_re[a], s3_align[a]);
      s4_v_im[a] <= align_value(s3_u_im[a], s3_align[a]);
    end
    s4_weight <= s3_weight;
    s4_h      <= s3_h;
  end

  // rounding and saturation of the virtual pilot
  function automatic logic signed [VP_W-1:0] round_clamp(logic signed [WIDE_W-1:0] value);
    logic signed [WIDE_W-1:0] rounded;
    rounded = (value + WIDE_W'(1)) >>> 1;
    if (rounded > VP_MAX) return VP_W'(VP_MAX);
    if (rounded < VP_MIN) return VP_W'(VP_MIN);
    return VP_W'(rounded);
  endfunction

  logic signed [    VP_W-1:0] s5_g_re   [NA];
  logic signed [    VP_W-1:0] s5_g_im   [NA];
  logic        [WEIGHT_W-1:0] s5_weight;
  chan_t       [      NA-1:0] s5_h;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      s5_g_re[a] <= round_clamp(s4_v_re[a]);
      s5_g_im[a] <= round_clamp(s4_v_im[a]);
    end
    s5_weight <= s4_weight;
    s5_h      <= s4_h;
  end

  // difference to the current estimate
  logic signed [  DIFF_W-1:0] s6_d_re   [NA];
  logic signed [  DIFF_W-1:0] s6_d_im   [NA];
  logic        [WEIGHT_W-1:0] s6_weight;
  chan_t       [      NA-1:0] s6_h;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      s6_d_re[a] <= DIFF_W'(s5_g_re[a]) - DIFF_W'(s5_h[a].re);
      s6_d_im[a] <= DIFF_W'(s5_g_im[a]) - DIFF_W'(s5_h[a].im);
    end
    s6_weight <= s5_weight;
    s6_h      <= s5_h;
  end

  // weighted difference
  logic signed [WPROD_W-1:0] s7_p_re[NA];
  logic signed [WPROD_W-1:0] s7_p_im[NA];
  chan_t       [     NA-1:0] s7_h;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      s7_p_re[a] <= WPROD_W'(s6_d_re[a]) * $signed(WPROD_W'({1'b0, s6_weight}));
      s7_p_im[a] <= WPROD_W'(s6_d_im[a]) * $signed(WPROD_W'({1'b0, s6_weight}));
    end
    s7_h <= s6_h;
  end

  // merge with half the weight
  merged_t [NA-1:0] s8_m;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      s8_m[a].re <= MERGE_W'(s7_h[a].re) + MERGE_W'((s7_p_re[a] + WPROD_W'(256)) >>> MERGE_SHIFT);
      s8_m[a].im <= MERGE_W'(s7_h[a].im) + MERGE_W'((s7_p_im[a] + WPROD_W'(256)) >>> MERGE_SHIFT);
    end
  end

  // window over carriers: newest, centre and oldest merged values
  logic             flush;
  merged_t [NA-1:0] tap_new;
  merged_t [NA-1:0] tap_centre;
  merged_t [NA-1:0] tap_old;
  meta_t            meta_new;
  meta_t            meta_centre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush <= '0;
    end else if (clear) begin
      flush <= 1'b0;
    end else begin
      flush <= valid[STAGES] && meta[STAGES].last;
    end
  end

  // the first carrier fills the whole window, the flush repeats the last one
  always_ff @(posedge clk) begin
    if (valid[STAGES]) begin
      tap_new  <= s8_m;
      meta_new <= meta[STAGES];
      if (meta[STAGES].carrier == '0) begin
        tap_centre  <= s8_m;
        tap_old     <= s8_m;
        meta_centre <= meta[STAGES];
      end else begin
        tap_centre  <= tap_new;
        tap_old     <= tap_centre;
        meta_centre <= meta_new;
      end
    end else if (flush) begin
      tap_centre  <= tap_new;
      tap_old     <= tap_centre;
      meta_centre <= meta_new;
    end
  end

  // output valid through the stages behind the window
  logic       window_out;
  logic [5:1] out_valid;

  assign window_out = flush || (valid[STAGES] && (meta[STAGES].carrier != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else if (clear) begin
      out_valid <= '0;
    end else begin
      out_valid <= {out_valid[4:1], window_out};
    end
  end

  assign wr_valid = out_valid[5];

  // turn of the neighbours by the window's phase step, round(2^15 cos) and round(2^15 sin)
  function automatic logic [TRIG_W-1:0] turn_cos(guard_e guard);
    case (guard)
      GUARD_1_4: return TRIG_W'(32138);
      GUARD_1_8: return TRIG_W'(32610);
      default:   return TRIG_W'(32729);
    endcase
  endfunction

  function automatic logic [TRIG_W-1:0] turn_sin(guard_e guard);
    case (guard)
      GUARD_1_4: return TRIG_W'(6393);
      GUARD_1_8: return TRIG_W'(3212);
      default:   return TRIG_W'(1608);
    endcase
  endfunction

  // sum and difference of the neighbours
  typedef struct packed {
    logic signed [SUM_W-1:0] im;
    logic signed [SUM_W-1:0] re;
  } pair_t;

  logic                     s10_edge;
  pair_t       [    NA-1:0] s10_sum;
  pair_t       [    NA-1:0] s10_diff;
  merged_t     [    NA-1:0] s10_centre;
  write_meta_t              s10_meta;
  logic        [TRIG_W-1:0] s10_cos;
  logic        [TRIG_W-1:0] s10_sin;

  always_ff @(posedge clk) begin
    if (out_valid[1]) begin
      for (int a = 0; a < NA; a++) begin
        s10_sum[a].re  <= SUM_W'(tap_old[a].re) + SUM_W'(tap_new[a].re);
        s10_sum[a].im  <= SUM_W'(tap_old[a].im) + SUM_W'(tap_new[a].im);
        s10_diff[a].re <= SUM_W'(tap_new[a].re) - SUM_W'(tap_old[a].re);
        s10_diff[a].im <= SUM_W'(tap_new[a].im) - SUM_W'(tap_old[a].im);
      end
      s10_edge <= (meta_centre.carrier == '0) || meta_centre.last;
      s10_centre <= tap_centre;
      s10_meta <= '{
          carrier: meta_centre.carrier,
          last: meta_centre.last,
          bank: meta_centre.bank,
          exponent: meta_centre.exponent
      };
      s10_cos <= turn_cos(meta_centre.guard);
      s10_sin <= turn_sin(meta_centre.guard);
    end
  end

  // turn products, as two partial products of the bytes of the sine and cosine
  localparam int unsigned TRIG_HALF = TRIG_W / 2;
  localparam int unsigned PART_W = SUM_W + TRIG_HALF + 1;

  logic signed [PART_W-1:0] s11p_sum_cos_re [NA][2];
  logic signed [PART_W-1:0] s11p_sum_cos_im [NA][2];
  logic signed [PART_W-1:0] s11p_diff_sin_re[NA][2];
  logic signed [PART_W-1:0] s11p_diff_sin_im[NA][2];
  logic                     s11p_edge;
  merged_t     [    NA-1:0] s11p_centre;
  write_meta_t              s11p_meta;

  function automatic logic signed [PART_W-1:0] part(logic signed [SUM_W-1:0] value,
                                                    logic [TRIG_HALF-1:0] factor);
    return PART_W'(value) * $signed(PART_W'({1'b0, factor}));
  endfunction

  always_ff @(posedge clk) begin
    if (out_valid[2]) begin
      for (int a = 0; a < NA; a++) begin
        s11p_sum_cos_re[a][1]  <= part(s10_sum[a].re, s10_cos[TRIG_W-1:TRIG_HALF]);
        s11p_sum_cos_re[a][0]  <= part(s10_sum[a].re, s10_cos[TRIG_HALF-1:0]);
        s11p_sum_cos_im[a][1]  <= part(s10_sum[a].im, s10_cos[TRIG_W-1:TRIG_HALF]);
        s11p_sum_cos_im[a][0]  <= part(s10_sum[a].im, s10_cos[TRIG_HALF-1:0]);
        s11p_diff_sin_re[a][1] <= part(s10_diff[a].re, s10_sin[TRIG_W-1:TRIG_HALF]);
        s11p_diff_sin_re[a][0] <= part(s10_diff[a].re, s10_sin[TRIG_HALF-1:0]);
        s11p_diff_sin_im[a][1] <= part(s10_diff[a].im, s10_sin[TRIG_W-1:TRIG_HALF]);
        s11p_diff_sin_im[a][0] <= part(s10_diff[a].im, s10_sin[TRIG_HALF-1:0]);
      end
      s11p_edge   <= s10_edge;
      s11p_centre <= s10_centre;
      s11p_meta   <= s10_meta;
    end
  end

  logic signed [TURN_W-1:0] s11_sum_cos_re [NA];
  logic signed [TURN_W-1:0] s11_sum_cos_im [NA];
  logic signed [TURN_W-1:0] s11_diff_sin_re[NA];
  logic signed [TURN_W-1:0] s11_diff_sin_im[NA];
  logic                     s11_edge;
  merged_t     [    NA-1:0] s11_centre;
  write_meta_t              s11_meta;

  function automatic logic signed [TURN_W-1:0] join_parts(logic signed [PART_W-1:0] high,
                                                          logic signed [PART_W-1:0] low);
    return (TURN_W'(high) <<< TRIG_HALF) + TURN_W'(low);
  endfunction

  always_ff @(posedge clk) begin
    if (out_valid[3]) begin
      for (int a = 0; a < NA; a++) begin
        s11_sum_cos_re[a]  <= join_parts(s11p_sum_cos_re[a][1], s11p_sum_cos_re[a][0]);
        s11_sum_cos_im[a]  <= join_parts(s11p_sum_cos_im[a][1], s11p_sum_cos_im[a][0]);
        s11_diff_sin_re[a] <= join_parts(s11p_diff_sin_re[a][1], s11p_diff_sin_re[a][0]);
        s11_diff_sin_im[a] <= join_parts(s11p_diff_sin_im[a][1], s11p_diff_sin_im[a][0]);
      end
      s11_edge   <= s11p_edge;
      s11_centre <= s11p_centre;
      s11_meta   <= s11p_meta;
    end
  end

  // half the turned sum, or the edge carrier's own value
  function automatic logic signed [CH_W-1:0] clamp_h(logic signed [TURN_W-1:0] value);
    if (value > H_MAX) return CH_W'(H_MAX);
    if (value < H_MIN) return CH_W'(H_MIN);
    return CH_W'(value);
  endfunction

  logic signed [TURN_W-1:0] mean_re[NA];
  logic signed [TURN_W-1:0] mean_im[NA];

  always_comb begin
    for (int a = 0; a < NA; a++) begin
      mean_re[a] = (s11_sum_cos_re[a] - s11_diff_sin_im[a] + TURN_W'(1 << 15)) >>> 16;
      mean_im[a] = (s11_sum_cos_im[a] + s11_diff_sin_re[a] + TURN_W'(1 << 15)) >>> 16;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid[4]) begin
      for (int a = 0; a < NA; a++) begin
        wr_h[a].re <= s11_edge ? clamp_h(TURN_W'(s11_centre[a].re)) : clamp_h(mean_re[a]);
        wr_h[a].im <= s11_edge ? clamp_h(TURN_W'(s11_centre[a].im)) : clamp_h(mean_im[a]);
      end
      wr_bank     <= s11_meta.bank;
      wr_addr     <= ADDR_W'(s11_meta.carrier);
      wr_exponent <= s11_meta.exponent;
      wr_last     <= s11_meta.last;
    end
  end

`ifndef SYNTHESIS
  // assertions
  logic signed [EXP_W-1:0] pass_exponent;
  logic                    have_centre;

  always_ff @(posedge clk) begin
    if (in_valid && (in_carrier == '0)) pass_exponent <= in_h_exponent;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) have_centre <= 1'b0;
    else if (clear || flush) have_centre <= 1'b0;
    else if (valid[STAGES]) have_centre <= 1'b1;
  end

  a_exponent_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !clear && (in_carrier != '0) |-> in_h_exponent == pass_exponent);
  a_no_carrier_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush && !clear |-> !valid[STAGES]);
  a_carrier_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[STAGES] && !clear && (meta[STAGES].carrier != '0) |-> have_centre
                     && (meta[STAGES].carrier == meta_new.carrier + 1'b1));
  a_single_carrier_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid[STAGES] && !clear |-> !(meta[STAGES].last && (meta[STAGES].carrier == '0)));
  a_weight_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid[1] |-> s1_weight <= FULL_WEIGHT);
`endif

endmodule
