module lgn_demap_metric
  import lgn_pkg::*;
  import lgn_demap_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic   [AXIS_W-1:0] s2_t_re,
    input logic   [AXIS_W-1:0] s2_t_im,
    input logic   [   U_W-2:0] s2_v_re,
    input logic   [   U_W-2:0] s2_v_im,
    input logic                s2_neg_re,
    input logic                s2_neg_im,
    input logic   [      26:0] s2_p_scaled,
    input shift_t              s2_shift,
    input const_e              s2_const,
    input logic                s2_zero,
    input logic   [ CSI_W-1:0] s2_csi,

    output logic        [LLR_LANES-1:0][LLR_W-1:0] s4_llr,
    output logic signed [   SOFT_W-1:0]            s4_soft,
    output logic                                   s4_saturated,
    output const_e                                 s4_const,
    output logic                                   s4_zero,
    output logic        [    CSI_W-1:0]            s4_csi
);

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

  // the slope and offset multiples, formed a stage ahead of the choice. Three
  // times t is added in halves, and the carry of the low half is added to the
  // high half where the slopes are chosen.
  localparam int unsigned TRIPLE_W = AXIS_W + 2;
  localparam int unsigned TRIPLE_LOW_W = TRIPLE_W / 2;
  localparam int unsigned TRIPLE_HIGH_W = TRIPLE_W - TRIPLE_LOW_W;

  logic    [       AXIS_W-1:0] s2m_t          [2];
  logic    [   TRIPLE_LOW_W:0] s2m_triple_low [2];
  logic    [TRIPLE_HIGH_W-1:0] s2m_triple_high[2];
  metric_t                     s2m_offset     [6];
  logic    [          U_W-2:0] s2m_v_re;
  logic    [          U_W-2:0] s2m_v_im;
  logic                        s2m_neg_re;
  logic                        s2m_neg_im;
  shift_t                      s2m_shift;
  const_e                      s2m_const;
  logic                        s2m_zero;
  logic    [        CSI_W-1:0] s2m_csi;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int axis = 0; axis < 2; axis++) begin
        logic [TRIPLE_W-1:0] t;
        logic [TRIPLE_W-1:0] t2;
        t  = TRIPLE_W'((axis == 0) ? s2_t_re : s2_t_im);
        t2 = t << 1;
        s2m_t[axis] <= AXIS_W'(t);
        s2m_triple_low[axis] <= (TRIPLE_LOW_W + 1)'(t[TRIPLE_LOW_W-1:0])
                                + (TRIPLE_LOW_W + 1)'(t2[TRIPLE_LOW_W-1:0]);
        s2m_triple_high[axis] <= t[TRIPLE_W-1:TRIPLE_LOW_W] + t2[TRIPLE_W-1:TRIPLE_LOW_W];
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

  function automatic metric_t offset_choice(offset_e n);
    case (n)
      OFFSET_8:  return s2m_offset[OFFSET_8];
      OFFSET_16: return s2m_offset[OFFSET_16];
      OFFSET_24: return s2m_offset[OFFSET_24];
      OFFSET_40: return s2m_offset[OFFSET_40];
      OFFSET_48: return s2m_offset[OFFSET_48];
      default:   return '0;
    endcase
  endfunction

  metric_t s2m_slope[2][4];

  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      logic [TRIPLE_W-1:0] triple;
      triple = {
        s2m_triple_high[axis] + TRIPLE_HIGH_W'(s2m_triple_low[axis][TRIPLE_LOW_W]),
        s2m_triple_low[axis][TRIPLE_LOW_W-1:0]
      };
      s2m_slope[axis][SLOPE_4] = metric_t'(s2m_t[axis]) <<< 2;
      s2m_slope[axis][SLOPE_8] = metric_t'(s2m_t[axis]) <<< 3;
      s2m_slope[axis][SLOPE_12] = metric_t'(triple) <<< 2;
      s2m_slope[axis][SLOPE_16] = metric_t'(s2m_t[axis]) <<< 4;
    end
  end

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
          lane_offset[lane] = offset_choice(axis_offset[axis][m]);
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

`ifndef SYNTHESIS
  a_erased_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    enable && s4a_zero |=> s4_llr == '0 && s4_soft == '0 && !s4_saturated && s4_csi == '0);
`endif

endmodule
