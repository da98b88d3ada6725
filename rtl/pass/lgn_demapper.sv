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

  localparam int unsigned STAGES = 7;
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

  function automatic metric_t weighted(logic [AXIS_W-1:0] t_abs, logic [26:0] p_scaled,
                                       int unsigned k, int unsigned m);
    return metric_t'(k) * metric_t'({1'b0, t_abs}) - metric_t'(m) * metric_t'({1'b0, p_scaled});
  endfunction

  function automatic logic signed [WIDE_W-1:0] scale_metric(metric_t value, shift_t shift);
    logic signed [WIDE_W-1:0] wide;
    int unsigned              amount;
    wide = WIDE_W'(value);
    if (shift >= 0) begin
      amount = (int'(shift) > MAX_LEFT) ? MAX_LEFT : int'(shift);
      return wide <<< amount;
    end
    amount = (-int'(shift) > MAX_RIGHT) ? MAX_RIGHT : -int'(shift);
    return (wide + (WIDE_W'(1) <<< (amount - 1))) >>> amount;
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

  // products with the llr scale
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
  logic   [   U_W-2:0] v_re;
  logic   [   U_W-2:0] v_im;

  assign v_re = s1_u_re[U_W-1] ? (U_W - 1)'(-s1_u_re) : (U_W - 1)'(s1_u_re);
  assign v_im = s1_u_im[U_W-1] ? (U_W - 1)'(-s1_u_im) : (U_W - 1)'(s1_u_im);

  always_ff @(posedge clk) begin
    if (enable) begin
      s2_t_re     <= s1_power * v_re;
      s2_t_im     <= s1_power * v_im;
      s2_v_re     <= v_re;
      s2_v_im     <= v_im;
      s2_neg_re   <= s1_u_re[U_W-1];
      s2_neg_im   <= s1_u_im[U_W-1];
      s2_p_scaled <= {s1_power, 11'd0};
      s2_shift    <= s1_shift;
      s2_const    <= s1_const;
      s2_zero     <= s1_zero;
      s2_csi      <= s1_csi;
    end
  end

  // piecewise max-log metrics, per axis: sign, first and second gray bit
  metric_t axis_metric[2][3];

  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      logic    [AXIS_W-1:0] t;
      logic    [   U_W-2:0] v;
      logic                 negative;
      metric_t              sign_mag;
      t                    = (axis == 0) ? s2_t_re : s2_t_im;
      v                    = (axis == 0) ? s2_v_re : s2_v_im;
      negative             = (axis == 0) ? s2_neg_re : s2_neg_im;
      sign_mag             = weighted(t, s2_p_scaled, 4, 0);
      axis_metric[axis][1] = '0;
      axis_metric[axis][2] = '0;
      case (s2_const)
        CONST_16QAM: begin
          if (v > U_TWO) sign_mag = weighted(t, s2_p_scaled, 8, 8);
          axis_metric[axis][1] = weighted(t, s2_p_scaled, 4, 8);
        end
        CONST_64QAM: begin
          if (v > U_SIX) sign_mag = weighted(t, s2_p_scaled, 16, 48);
          else if (v > U_FOUR) sign_mag = weighted(t, s2_p_scaled, 12, 24);
          else if (v > U_TWO) sign_mag = weighted(t, s2_p_scaled, 8, 8);
          if (v > U_SIX) axis_metric[axis][1] = weighted(t, s2_p_scaled, 8, 40);
          else if (v > U_TWO) axis_metric[axis][1] = weighted(t, s2_p_scaled, 4, 16);
          else axis_metric[axis][1] = weighted(t, s2_p_scaled, 8, 24);
          if (v > U_FOUR) axis_metric[axis][2] = weighted(t, s2_p_scaled, 4, 24);
          else axis_metric[axis][2] = -weighted(t, s2_p_scaled, 4, 8);
        end
        default: ;
      endcase
      axis_metric[axis][0] = negative ? -sign_mag : sign_mag;
    end
  end

  metric_t             s3_metric[LLR_LANES];
  shift_t              s3_shift;
  const_e              s3_const;
  logic                s3_zero;
  logic    [CSI_W-1:0] s3_csi;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int lane = 0; lane < LLR_LANES; lane++) s3_metric[lane] <= '0;
      case (s2_const)
        CONST_16QAM: begin
          s3_metric[0] <= axis_metric[0][0];
          s3_metric[1] <= axis_metric[0][1];
          s3_metric[2] <= axis_metric[1][0];
          s3_metric[3] <= axis_metric[1][1];
        end
        CONST_64QAM: begin
          s3_metric[0] <= axis_metric[0][0];
          s3_metric[1] <= axis_metric[0][1];
          s3_metric[2] <= axis_metric[0][2];
          s3_metric[3] <= axis_metric[1][0];
          s3_metric[4] <= axis_metric[1][1];
          s3_metric[5] <= axis_metric[1][2];
        end
        CONST_QPSK: begin
          s3_metric[0] <= axis_metric[0][0];
          s3_metric[1] <= axis_metric[1][0];
        end
        default: s3_metric[0] <= axis_metric[0][0];
      endcase
      s3_shift <= s2_shift;
      s3_const <= s2_const;
      s3_zero  <= s2_zero;
      s3_csi   <= s2_csi;
    end
  end

  // scale, round and saturate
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
      value = scale_metric(s3_metric[lane], s3_shift);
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
      s4_llr       <= s3_zero ? '0 : llr_next;
      s4_soft      <= s3_zero ? '0 : soft_next;
      s4_saturated <= !s3_zero && |(lane_saturated & lanes_used(s3_const));
      s4_const     <= s3_const;
      s4_zero      <= s3_zero;
      s4_csi       <= s3_zero ? '0 : s3_csi;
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
    reliability_next = '1;
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      logic [REL_W-1:0] strength;
      strength = level[lane][TANH_W-1] ? REL_W'(-level[lane]) : REL_W'(level[lane]);
      if (lanes_used(s4_const) [lane] && strength < reliability_next) reliability_next = strength;
    end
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
