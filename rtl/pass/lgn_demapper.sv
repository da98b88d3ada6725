module lgn_demapper
  import lgn_pkg::*;
#(
    parameter type tag_t = logic,
    localparam int unsigned RHO_MANT_W = 16,
    localparam int unsigned RHO_EXP_W = 10,
    localparam int unsigned REL_W = 8
) (
    input  logic                                    clk,
    // the assertions sample rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                    clear,
    input  logic                                    in_valid,
    output logic                                    in_ready,
    input  cplx_t                                   x,
    input  logic        [RHO_MANT_W-1:0]            rho_mant,
    input  logic signed [ RHO_EXP_W-1:0]            rho_exp,
    input  logic        [     CSI_W-1:0]            in_csi,
    input  logic                                    reliable,
    input  const_e                                  constellation,
    input  logic                                    erase,
    input  tag_t                                    in_tag,
    output logic                                    out_valid,
    input  logic                                    out_ready,
    output logic        [ LLR_LANES-1:0][LLR_W-1:0] llr,
    output logic signed [    SOFT_W-1:0]            soft_value,
    output logic        [     CSI_W-1:0]            csi,
    output logic                                    saturated,
    output cplx_t                                   expected,
    output logic        [     REL_W-1:0]            reliability,
    output tag_t                                    out_tag
);

  localparam int unsigned STAGES = 12;
  localparam int unsigned U_W = 19;
  localparam int unsigned AXIS_W = 34;
  localparam int unsigned METRIC_W = 40;
  localparam int unsigned WIDE_W = 50;
  localparam int unsigned SCALE_SHIFT_W = 10;
  localparam int unsigned LLR_FRAC = 11;
  localparam logic signed [WIDE_W-1:0] LLR_MAX = 31;
  localparam logic signed [WIDE_W-1:0] SOFT_MAX = 127;
  localparam int unsigned MAX_LEFT = 8;
  localparam int unsigned MAX_RIGHT = 40;
  localparam int unsigned TANH_W = 9;
  localparam int unsigned MAG_W = 12;

  localparam logic [U_W-2:0] U_TWO = (U_W - 1)'(4096);
  localparam logic [U_W-2:0] U_FOUR = (U_W - 1)'(8192);
  localparam logic [U_W-2:0] U_SIX = (U_W - 1)'(12288);

  // round(256 tanh(q / 4)), limited to 255
  localparam logic [7:0] TANH_Q[32] = '{
      8'd0,
      8'd63,
      8'd118,
      8'd163,
      8'd195,
      8'd217,
      8'd232,
      8'd241,
      8'd247,
      8'd250,
      8'd253,
      8'd254,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255
  };

  typedef logic signed [METRIC_W-1:0] metric_t;
  typedef logic signed [SCALE_SHIFT_W-1:0] shift_t;

  // per-constellation constants
  function automatic logic [15:0] inv_scale(const_e c);
    case (c)
      CONST_QPSK:  return 16'd5793;
      CONST_16QAM: return 16'd12953;
      CONST_64QAM: return 16'd26545;
      default:     return 16'd4096;
    endcase
  endfunction

  function automatic logic [15:0] power_scale(const_e c);
    case (c)
      CONST_16QAM: return 16'd52429;
      CONST_64QAM: return 16'd49932;
      default:     return 16'd32768;
    endcase
  endfunction

  function automatic shift_t power_exp(const_e c);
    case (c)
      CONST_QPSK:  return 10'sd1;
      CONST_16QAM: return -10'sd2;
      CONST_64QAM: return -10'sd4;
      default:     return 10'sd2;
    endcase
  endfunction

  function automatic logic [13:0] level_scale(const_e c);
    case (c)
      CONST_QPSK:  return 14'd5793;
      CONST_16QAM: return 14'd2591;
      CONST_64QAM: return 14'd1264;
      default:     return 14'd8192;
    endcase
  endfunction

  function automatic logic [LLR_LANES-1:0] lanes_used(const_e c);
    case (c)
      CONST_QPSK:  return 6'b000011;
      CONST_16QAM: return 6'b001111;
      CONST_64QAM: return 6'b111111;
      default:     return 6'b000001;
    endcase
  endfunction

  // the largest scale keeps abs(u) below 2^18, so u needs no saturation
  function automatic logic signed [U_W-1:0] normalize_axis(logic signed [DATA_W-1:0] value,
                                                           logic [15:0] scale);
    logic signed [U_W+11:0] product;
    product = (U_W + 12)'(value) * $signed((U_W + 12)'({1'b0, scale})) + (U_W + 12)'(2048);
    return U_W'(product >>> 12);
  endfunction

  function automatic logic signed [TANH_W-1:0] soft_level(logic [LLR_W-1:0] value);
    logic signed [LLR_W-1:0] q;
    logic        [LLR_W-2:0] magnitude;
    q         = $signed(value);
    magnitude = q[LLR_W-1] ? (LLR_W - 1)'(-q) : (LLR_W - 1)'(q);
    return q[LLR_W-1] ? -$signed({1'b0, TANH_Q[magnitude]}) : $signed({1'b0, TANH_Q[magnitude]});
  endfunction

  logic [STAGES:1] valid;
  tag_t            tag    [STAGES-1];
  logic            enable;

  assign enable    = !valid[STAGES] || out_ready;
  assign in_ready  = enable;
  assign out_valid = valid[STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (clear) begin
      valid <= '0;
    end else if (enable) begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      tag[0] <= in_tag;
      for (int s = 1; s < STAGES - 1; s++) tag[s] <= tag[s-1];
    end
  end

  // normalized axes and llr scale
  logic signed [  U_W-1:0] s1_u_re;
  logic signed [  U_W-1:0] s1_u_im;
  logic        [     15:0] s1_power;
  shift_t                  s1_shift;
  const_e                  s1_const;
  logic                    s1_zero;
  logic        [CSI_W-1:0] s1_csi;
  logic        [     15:0] power_product;

  assign power_product = 16'((32'(rho_mant) * 32'(power_scale(constellation))) >> 16);

  always_ff @(posedge clk) begin
    if (enable) begin
      s1_u_re  <= normalize_axis(x.re, inv_scale(constellation));
      s1_u_im  <= normalize_axis(x.im, inv_scale(constellation));
      s1_power <= power_product;
      s1_shift <= rho_exp + power_exp(constellation) - shift_t'(LLR_FRAC);
      s1_const <= constellation;
      s1_zero  <= erase || !reliable;
      s1_csi   <= in_csi;
    end
  end

  // absolute values
  logic   [  U_W-2:0] s1b_v_re;
  logic   [  U_W-2:0] s1b_v_im;
  logic               s1b_neg_re;
  logic               s1b_neg_im;
  logic   [     15:0] s1b_power;
  shift_t             s1b_shift;
  const_e             s1b_const;
  logic               s1b_zero;
  logic   [CSI_W-1:0] s1b_csi;

  always_ff @(posedge clk) begin
    if (enable) begin
      s1b_v_re   <= s1_u_re[U_W-1] ? (U_W - 1)'(-s1_u_re) : (U_W - 1)'(s1_u_re);
      s1b_v_im   <= s1_u_im[U_W-1] ? (U_W - 1)'(-s1_u_im) : (U_W - 1)'(s1_u_im);
      s1b_neg_re <= s1_u_re[U_W-1];
      s1b_neg_im <= s1_u_im[U_W-1];
      s1b_power  <= s1_power;
      s1b_shift  <= s1_shift;
      s1b_const  <= s1_const;
      s1b_zero   <= s1_zero;
      s1b_csi    <= s1_csi;
    end
  end

  // products with the llr scale, as two partial products of nine bits of v
  localparam int unsigned PART_W = (U_W - 1) / 2;

  logic   [AXIS_W-PART_W-1:0] s2p_high_re;
  logic   [AXIS_W-PART_W-1:0] s2p_high_im;
  logic   [    16+PART_W-1:0] s2p_low_re;
  logic   [    16+PART_W-1:0] s2p_low_im;
  logic   [          U_W-2:0] s2p_v_re;
  logic   [          U_W-2:0] s2p_v_im;
  logic                       s2p_neg_re;
  logic                       s2p_neg_im;
  logic   [             15:0] s2p_power;
  shift_t                     s2p_shift;
  const_e                     s2p_const;
  logic                       s2p_zero;
  logic   [        CSI_W-1:0] s2p_csi;

  always_ff @(posedge clk) begin
    if (enable) begin
      s2p_high_re <= s1b_power * s1b_v_re[U_W-2:PART_W];
      s2p_high_im <= s1b_power * s1b_v_im[U_W-2:PART_W];
      s2p_low_re  <= s1b_power * s1b_v_re[PART_W-1:0];
      s2p_low_im  <= s1b_power * s1b_v_im[PART_W-1:0];
      s2p_v_re    <= s1b_v_re;
      s2p_v_im    <= s1b_v_im;
      s2p_neg_re  <= s1b_neg_re;
      s2p_neg_im  <= s1b_neg_im;
      s2p_power   <= s1b_power;
      s2p_shift   <= s1b_shift;
      s2p_const   <= s1b_const;
      s2p_zero    <= s1b_zero;
      s2p_csi     <= s1b_csi;
    end
  end

  logic   [AXIS_W-1:0] s2_t_re;
  logic   [AXIS_W-1:0] s2_t_im;
  logic   [   U_W-2:0] s2_v_re;
  logic   [   U_W-2:0] s2_v_im;
  logic                s2_neg_re;
  logic                s2_neg_im;
  logic   [      26:0] s2_p_scaled;
  shift_t              s2_shift;
  const_e              s2_const;
  logic                s2_zero;
  logic   [ CSI_W-1:0] s2_csi;

  always_ff @(posedge clk) begin
    if (enable) begin
      s2_t_re     <= (AXIS_W'(s2p_high_re) << PART_W) + AXIS_W'(s2p_low_re);
      s2_t_im     <= (AXIS_W'(s2p_high_im) << PART_W) + AXIS_W'(s2p_low_im);
      s2_v_re     <= s2p_v_re;
      s2_v_im     <= s2p_v_im;
      s2_neg_re   <= s2p_neg_re;
      s2_neg_im   <= s2p_neg_im;
      s2_p_scaled <= {s2p_power, 11'd0};
      s2_shift    <= s2p_shift;
      s2_const    <= s2p_const;
      s2_zero     <= s2p_zero;
      s2_csi      <= s2p_csi;
    end
  end

  // piecewise max-log metrics k t - n P 2^11, per axis: sign, first and second
  // gray bit; the slopes k and offsets n are picked here and subtracted in the
  // next stage
  typedef enum logic [1:0] {
    SLOPE_4  = 2'd0,
    SLOPE_8  = 2'd1,
    SLOPE_12 = 2'd2,
    SLOPE_16 = 2'd3
  } slope_e;

  typedef enum logic [2:0] {
    OFFSET_0  = 3'd0,
    OFFSET_8  = 3'd1,
    OFFSET_16 = 3'd2,
    OFFSET_24 = 3'd3,
    OFFSET_40 = 3'd4,
    OFFSET_48 = 3'd5
  } offset_e;

  // the slope and offset multiples, formed a stage ahead of the choice
  metric_t             s2m_slope  [2] [4];
  metric_t             s2m_offset [6];
  logic    [  U_W-2:0] s2m_v_re;
  logic    [  U_W-2:0] s2m_v_im;
  logic                s2m_neg_re;
  logic                s2m_neg_im;
  shift_t              s2m_shift;
  const_e              s2m_const;
  logic                s2m_zero;
  logic    [CSI_W-1:0] s2m_csi;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int axis = 0; axis < 2; axis++) begin
        metric_t t;
        t = metric_t'({1'b0, (axis == 0) ? s2_t_re : s2_t_im});
        s2m_slope[axis][SLOPE_4]  <= t <<< 2;
        s2m_slope[axis][SLOPE_8]  <= t <<< 3;
        s2m_slope[axis][SLOPE_12] <= (t <<< 3) + (t <<< 2);
        s2m_slope[axis][SLOPE_16] <= t <<< 4;
      end
      s2m_offset[OFFSET_0] <= '0;
      s2m_offset[OFFSET_8] <= metric_t'({1'b0, s2_p_scaled}) <<< 3;
      s2m_offset[OFFSET_16] <= metric_t'({1'b0, s2_p_scaled}) <<< 4;
      s2m_offset[OFFSET_24] <= (metric_t'({1'b0, s2_p_scaled}) <<< 4)
                               + (metric_t'({1'b0, s2_p_scaled}) <<< 3);
      s2m_offset[OFFSET_40] <= (metric_t'({1'b0, s2_p_scaled}) <<< 5)
                               + (metric_t'({1'b0, s2_p_scaled}) <<< 3);
      s2m_offset[OFFSET_48] <= (metric_t'({1'b0, s2_p_scaled}) <<< 5)
                               + (metric_t'({1'b0, s2_p_scaled}) <<< 4);
      s2m_v_re <= s2_v_re;
      s2m_v_im <= s2_v_im;
      s2m_neg_re <= s2_neg_re;
      s2m_neg_im <= s2_neg_im;
      s2m_shift <= s2_shift;
      s2m_const <= s2_const;
      s2m_zero <= s2_zero;
      s2m_csi <= s2_csi;
    end
  end

  slope_e  axis_slope [2][3];
  offset_e axis_offset[2][3];
  logic    axis_negate[2][3];

  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      logic [U_W-2:0] v;
      v = (axis == 0) ? s2m_v_re : s2m_v_im;
      for (int m = 0; m < 3; m++) begin
        axis_slope[axis][m]  = SLOPE_4;
        axis_offset[axis][m] = OFFSET_0;
        axis_negate[axis][m] = 1'b0;
      end
      case (s2m_const)
        CONST_16QAM: begin
          if (v > U_TWO) begin
            axis_slope[axis][0]  = SLOPE_8;
            axis_offset[axis][0] = OFFSET_8;
          end
          axis_offset[axis][1] = OFFSET_8;
        end
        CONST_64QAM: begin
          if (v > U_SIX) begin
            axis_slope[axis][0]  = SLOPE_16;
            axis_offset[axis][0] = OFFSET_48;
          end else if (v > U_FOUR) begin
            axis_slope[axis][0]  = SLOPE_12;
            axis_offset[axis][0] = OFFSET_24;
          end else if (v > U_TWO) begin
            axis_slope[axis][0]  = SLOPE_8;
            axis_offset[axis][0] = OFFSET_8;
          end
          if (v > U_SIX) begin
            axis_slope[axis][1]  = SLOPE_8;
            axis_offset[axis][1] = OFFSET_40;
          end else if (v > U_TWO) begin
            axis_offset[axis][1] = OFFSET_16;
          end else begin
            axis_slope[axis][1]  = SLOPE_8;
            axis_offset[axis][1] = OFFSET_24;
          end
          if (v > U_FOUR) begin
            axis_offset[axis][2] = OFFSET_24;
          end else begin
            axis_offset[axis][2] = OFFSET_8;
            axis_negate[axis][2] = 1'b1;
          end
        end
        default: ;
      endcase
      axis_negate[axis][0] = (axis == 0) ? s2m_neg_re : s2m_neg_im;
    end
  end

  // lanes in the waveform's bit order, unused lanes held at zero
  metric_t             lane_slope [LLR_LANES];
  metric_t             lane_offset[LLR_LANES];
  logic                lane_negate[LLR_LANES];
  metric_t             s3a_slope  [LLR_LANES];
  metric_t             s3a_offset [LLR_LANES];
  logic                s3a_negate [LLR_LANES];
  shift_t              s3a_shift;
  const_e              s3a_const;
  logic                s3a_zero;
  logic    [CSI_W-1:0] s3a_csi;

  function automatic metric_t axis_slope_term(logic axis, logic [1:0] m);
    return s2m_slope[axis][axis_slope[axis][m]];
  endfunction

  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      lane_slope[lane]  = '0;
      lane_offset[lane] = '0;
      lane_negate[lane] = 1'b0;
    end
    for (int axis = 0; axis < 2; axis++) begin
      for (int m = 0; m < 3; m++) begin
        int lane;
        case (s2m_const)
          CONST_16QAM: lane = (m < 2) ? 2 * axis + m : LLR_LANES;
          CONST_64QAM: lane = 3 * axis + m;
          CONST_QPSK:  lane = (m == 0) ? axis : LLR_LANES;
          default:     lane = (m == 0 && axis == 0) ? 0 : LLR_LANES;
        endcase
        if (lane < LLR_LANES) begin
          lane_slope[lane]  = axis_slope_term(1'(axis), 2'(m));
          lane_offset[lane] = s2m_offset[axis_offset[axis][m]];
          lane_negate[lane] = axis_negate[axis][m];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      s3a_slope  <= lane_slope;
      s3a_offset <= lane_offset;
      s3a_negate <= lane_negate;
      s3a_shift  <= s2m_shift;
      s3a_const  <= s2m_const;
      s3a_zero   <= s2m_zero;
      s3a_csi    <= s2m_csi;
    end
  end

  metric_t             s3_metric[LLR_LANES];
  shift_t              s3_shift;
  const_e              s3_const;
  logic                s3_zero;
  logic    [CSI_W-1:0] s3_csi;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        s3_metric[lane] <= s3a_negate[lane] ? s3a_offset[lane] - s3a_slope[lane]
                                            : s3a_slope[lane] - s3a_offset[lane];
      end
      s3_shift <= s3a_shift;
      s3_const <= s3a_const;
      s3_zero  <= s3a_zero;
      s3_csi   <= s3a_csi;
    end
  end

  // scale, all but the rounding bit
  function automatic logic signed [WIDE_W-1:0] shift_metric(metric_t value, shift_t shift);
    logic signed [WIDE_W-1:0] wide;
    int unsigned              amount;
    wide = WIDE_W'(value);
    if (shift >= 0) begin
      amount = (int'(shift) > MAX_LEFT) ? MAX_LEFT : int'(shift);
      return wide <<< (amount + 1);
    end
    amount = (-int'(shift) > MAX_RIGHT) ? MAX_RIGHT : -int'(shift);
    return wide >>> (amount - 1);
  endfunction

  logic signed [WIDE_W-1:0] s4a_value [LLR_LANES];
  const_e                   s4a_const;
  logic                     s4a_zero;
  logic        [ CSI_W-1:0] s4a_csi;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int lane = 0; lane < LLR_LANES; lane++)
      s4a_value[lane] <= shift_metric(s3_metric[lane], s3_shift);
      s4a_const <= s3_const;
      s4a_zero  <= s3_zero;
      s4a_csi   <= s3_csi;
    end
  end

  // round and saturate
  logic        [LLR_LANES-1:0][LLR_W-1:0] s4_llr;
  logic signed [   SOFT_W-1:0]            s4_soft;
  logic                                   s4_saturated;
  const_e                                 s4_const;
  logic                                   s4_zero;
  logic        [    CSI_W-1:0]            s4_csi;
  logic        [LLR_LANES-1:0][LLR_W-1:0] llr_next;
  logic        [LLR_LANES-1:0]            lane_saturated;
  logic signed [   SOFT_W-1:0]            soft_next;

  always_comb begin
    soft_next = '0;
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      logic signed [WIDE_W-1:0] value;
      value = (s4a_value[lane] + WIDE_W'(1)) >>> 1;
      lane_saturated[lane] = (value > LLR_MAX) || (value < -LLR_MAX);
      if (value > LLR_MAX) llr_next[lane] = LLR_W'(LLR_MAX);
      else if (value < -LLR_MAX) llr_next[lane] = LLR_W'(-LLR_MAX);
      else llr_next[lane] = LLR_W'(value);
      if (lane == 0) begin
        if (value > SOFT_MAX) soft_next = SOFT_W'(SOFT_MAX);
        else if (value < -SOFT_MAX) soft_next = SOFT_W'(-SOFT_MAX);
        else soft_next = SOFT_W'(value);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      s4_llr       <= s4a_zero ? '0 : llr_next;
      s4_soft      <= s4a_zero ? '0 : soft_next;
      s4_saturated <= !s4a_zero && |(lane_saturated & lanes_used(s4a_const));
      s4_const     <= s4a_const;
      s4_zero      <= s4a_zero;
      s4_csi       <= s4a_zero ? '0 : s4a_csi;
    end
  end

  // expected symbol, level magnitudes
  logic signed [   TANH_W-1:0]            s5_sign_re;
  logic signed [   TANH_W-1:0]            s5_sign_im;
  logic        [    MAG_W-1:0]            s5_mag_re;
  logic        [    MAG_W-1:0]            s5_mag_im;
  logic        [    REL_W-1:0]            s5_reliability;
  logic        [         13:0]            s5_level;
  logic        [LLR_LANES-1:0][LLR_W-1:0] s5_llr;
  logic signed [   SOFT_W-1:0]            s5_soft;
  logic                                   s5_saturated;
  logic        [    CSI_W-1:0]            s5_csi;
  logic signed [   TANH_W-1:0]            level            [LLR_LANES];
  logic        [    REL_W-1:0]            reliability_next;
  logic        [    LLR_W-2:0]            lane_magnitude   [LLR_LANES];
  logic        [    LLR_W-2:0]            pair_min         [        3];
  logic        [    LLR_W-2:0]            quad_min;
  logic        [    LLR_W-2:0]            weakest;

  function automatic logic [MAG_W-1:0] magnitude(const_e c, logic signed [TANH_W-1:0] first,
                                                 logic signed [TANH_W-1:0] second);
    logic signed [2*TANH_W+2:0] product;
    case (c)
      CONST_16QAM: return MAG_W'(512 + int'(first));
      CONST_64QAM: begin
        product = (2 * TANH_W + 3)'(first) * ((2 * TANH_W + 3)'(11'sd512) + (2 * TANH_W + 3)'(second));
        return MAG_W'(1024 + 32'(product >>> 8));
      end
      default: return MAG_W'(256);
    endcase
  endfunction

  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) level[lane] = soft_level(s4_llr[lane]);
    // the table rises with the magnitude, so the weakest lane is found first
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      logic signed [LLR_W-1:0] q;
      q = $signed(s4_llr[lane]);
      lane_magnitude[lane] = !lanes_used(s4_const) [lane] ?
          '1 : (q[LLR_W-1] ? (LLR_W - 1)'(-q) : (LLR_W - 1)'(q));
    end
    pair_min[0] = (lane_magnitude[1] < lane_magnitude[0]) ? lane_magnitude[1] : lane_magnitude[0];
    pair_min[1] = (lane_magnitude[3] < lane_magnitude[2]) ? lane_magnitude[3] : lane_magnitude[2];
    pair_min[2] = (lane_magnitude[5] < lane_magnitude[4]) ? lane_magnitude[5] : lane_magnitude[4];
    quad_min = (pair_min[1] < pair_min[0]) ? pair_min[1] : pair_min[0];
    weakest = (pair_min[2] < quad_min) ? pair_min[2] : quad_min;
    reliability_next = TANH_Q[weakest];
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      s5_level       <= level_scale(s4_const);
      s5_llr         <= s4_llr;
      s5_soft        <= s4_soft;
      s5_saturated   <= s4_saturated;
      s5_csi         <= s4_csi;
      s5_reliability <= s4_zero ? '0 : reliability_next;
      case (s4_const)
        CONST_16QAM: begin
          s5_sign_re <= level[0];
          s5_sign_im <= level[2];
          s5_mag_re  <= magnitude(s4_const, level[1], '0);
          s5_mag_im  <= magnitude(s4_const, level[3], '0);
        end
        CONST_64QAM: begin
          s5_sign_re <= level[0];
          s5_sign_im <= level[3];
          s5_mag_re  <= magnitude(s4_const, level[1], level[2]);
          s5_mag_im  <= magnitude(s4_const, level[4], level[5]);
        end
        CONST_QPSK: begin
          s5_sign_re <= level[0];
          s5_sign_im <= level[1];
          s5_mag_re  <= magnitude(s4_const, '0, '0);
          s5_mag_im  <= magnitude(s4_const, '0, '0);
        end
        default: begin
          s5_sign_re <= level[0];
          s5_sign_im <= '0;
          s5_mag_re  <= magnitude(s4_const, '0, '0);
          s5_mag_im  <= magnitude(s4_const, '0, '0);
        end
      endcase
    end
  end

  // expected symbol, sign times magnitude
  logic signed [TANH_W+MAG_W:0]            s6_prod_re;
  logic signed [TANH_W+MAG_W:0]            s6_prod_im;
  logic        [          13:0]            s6_level;
  logic        [ LLR_LANES-1:0][LLR_W-1:0] s6_llr;
  logic signed [    SOFT_W-1:0]            s6_soft;
  logic                                    s6_saturated;
  logic        [     CSI_W-1:0]            s6_csi;
  logic        [     REL_W-1:0]            s6_reliability;

  always_ff @(posedge clk) begin
    if (enable) begin
      s6_prod_re     <= s5_sign_re * $signed({1'b0, s5_mag_re});
      s6_prod_im     <= s5_sign_im * $signed({1'b0, s5_mag_im});
      s6_level       <= s5_level;
      s6_llr         <= s5_llr;
      s6_soft        <= s5_soft;
      s6_saturated   <= s5_saturated;
      s6_csi         <= s5_csi;
      s6_reliability <= s5_reliability;
    end
  end

  // expected symbol, level scale
  logic signed [TANH_W+MAG_W+15:0] level_re;
  logic signed [TANH_W+MAG_W+15:0] level_im;

  assign level_re = s6_prod_re * $signed({1'b0, s6_level});
  assign level_im = s6_prod_im * $signed({1'b0, s6_level});

  always_ff @(posedge clk) begin
    if (enable) begin
      expected.re <= DATA_W'(level_re >>> 16);
      expected.im <= DATA_W'(level_im >>> 16);
      llr         <= s6_llr;
      soft_value  <= s6_soft;
      saturated   <= s6_saturated;
      csi         <= s6_csi;
      reliability <= s6_reliability;
      out_tag     <= tag[STAGES-2];
    end
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !clear |=> out_valid && $stable(
      llr
  ) && $stable(
      soft_value
  ) && $stable(
      expected
  ));
  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> in_ready);
  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (llr[0] != 6'b100000) && (llr[1] != 6'b100000) && (llr[2] != 6'b100000)
                  && (llr[3] != 6'b100000) && (llr[4] != 6'b100000) && (llr[5] != 6'b100000));

endmodule
