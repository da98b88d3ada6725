module lgn_demap_expected
  import lgn_pkg::*;
  import lgn_demap_pkg::*;
#(
    parameter type tag_t = logic,
    parameter int unsigned REL_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic        [LLR_LANES-1:0][LLR_W-1:0] s4_llr,
    input logic signed [   SOFT_W-1:0]            s4_soft,
    input logic                                   s4_saturated,
    input const_e                                 s4_const,
    input logic                                   s4_zero,
    input logic        [    CSI_W-1:0]            s4_csi,
    input tag_t                                   s4_tag,

    output logic        [LLR_LANES-1:0][LLR_W-1:0] llr,
    output logic signed [   SOFT_W-1:0]            soft_value,
    output logic        [    CSI_W-1:0]            csi,
    output logic                                   saturated,
    output cplx_t                                  expected,
    output logic        [    REL_W-1:0]            reliability,
    output tag_t                                   out_tag
);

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
      out_tag     <= s4_tag;
    end
  end

`ifndef SYNTHESIS
  a_erased_unreliable :
  assert property (@(posedge clk) disable iff (!rst_n) enable && s4_zero |=> s5_reliability == '0);
`endif

endmodule
