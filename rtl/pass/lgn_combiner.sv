module lgn_combiner
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type tag_t = logic,
    localparam int unsigned RHO_MANT_W = 16,
    localparam int unsigned RHO_EXP_W = 10
) (
    input  logic                                      clk,
    // the assertions sample rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                      clear,
    input  logic                                      in_valid,
    output logic                                      in_ready,
    input  cplx_t       [CFG.num_ant-1:0]             y,
    input  logic        [CFG.num_ant-1:0][ EXP_W-1:0] y_exponent,
    input  chan_t       [CFG.num_ant-1:0]             h,
    input  logic        [      EXP_W-1:0]             h_exponent,
    input  logic        [CFG.num_ant-1:0][NVAR_W-1:0] noise_var,
    input  tag_t                                      in_tag,
    output logic                                      out_valid,
    input  logic                                      out_ready,
    output cplx_t                                     x,
    output logic        [ RHO_MANT_W-1:0]             rho_mant,
    output logic signed [  RHO_EXP_W-1:0]             rho_exp,
    output logic        [      CSI_W-1:0]             csi,
    output logic                                      reliable,
    output tag_t                                      out_tag
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned STAGES = 17;
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned ALIGN_W = 10;
  localparam int unsigned PROD_W = 33;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned RHO_SUM_W = 33;
  localparam int unsigned LEAD_W = 6;
  localparam int unsigned NUMER_W = 18;
  localparam int unsigned MAX_RIGHT_SHIFT = 40;
  localparam int unsigned MAX_LEFT_SHIFT = 20;
  localparam int signed FLOOR_LOG2 = -6;
  localparam int signed CSI_OFFSET = 8;
  localparam int unsigned NOISE_UNIT_LOG4 = 4;

  // round(2^15 / sqrt((1 + (2i + 1) / 128) 2^e)), index {e, i}
  localparam logic [SCALE_W-1:0] INV_SQRT[128] = '{
      16'd32641,
      16'd32391,
      16'd32146,
      16'd31907,
      16'd31673,
      16'd31445,
      16'd31221,
      16'd31002,
      16'd30787,
      16'd30577,
      16'd30371,
      16'd30169,
      16'd29972,
      16'd29778,
      16'd29587,
      16'd29401,
      16'd29217,
      16'd29038,
      16'd28861,
      16'd28688,
      16'd28518,
      16'd28350,
      16'd28186,
      16'd28024,
      16'd27866,
      16'd27709,
      16'd27556,
      16'd27405,
      16'd27256,
      16'd27110,
      16'd26966,
      16'd26825,
      16'd26686,
      16'd26548,
      16'd26413,
      16'd26280,
      16'd26149,
      16'd26020,
      16'd25893,
      16'd25767,
      16'd25644,
      16'd25522,
      16'd25402,
      16'd25283,
      16'd25167,
      16'd25051,
      16'd24938,
      16'd24826,
      16'd24715,
      16'd24606,
      16'd24498,
      16'd24392,
      16'd24287,
      16'd24184,
      16'd24081,
      16'd23980,
      16'd23881,
      16'd23782,
      16'd23685,
      16'd23589,
      16'd23494,
      16'd23400,
      16'd23307,
      16'd23216,
      16'd23080,
      16'd22904,
      16'd22731,
      16'd22562,
      16'd22396,
      16'd22235,
      16'd22077,
      16'd21922,
      16'd21770,
      16'd21621,
      16'd21476,
      16'd21333,
      16'd21193,
      16'd21056,
      16'd20921,
      16'd20789,
      16'd20660,
      16'd20533,
      16'd20408,
      16'd20285,
      16'd20165,
      16'd20047,
      16'd19930,
      16'd19816,
      16'd19704,
      16'd19594,
      16'd19485,
      16'd19378,
      16'd19273,
      16'd19170,
      16'd19068,
      16'd18968,
      16'd18870,
      16'd18773,
      16'd18677,
      16'd18583,
      16'd18490,
      16'd18399,
      16'd18309,
      16'd18220,
      16'd18133,
      16'd18047,
      16'd17962,
      16'd17878,
      16'd17795,
      16'd17714,
      16'd17634,
      16'd17554,
      16'd17476,
      16'd17399,
      16'd17323,
      16'd17248,
      16'd17174,
      16'd17100,
      16'd17028,
      16'd16957,
      16'd16886,
      16'd16817,
      16'd16748,
      16'd16680,
      16'd16613,
      16'd16546,
      16'd16481,
      16'd16416
  };

  typedef logic signed [ALIGN_W-1:0] align_t;

  function automatic logic signed [DATA_W-1:0] scale_round(logic signed [DATA_W-1:0] value,
                                                           logic [SCALE_W-1:0] scale);
    logic signed [DATA_W+SCALE_W:0] product;
    product = value * $signed({1'b0, scale}) + (1 <<< (SCALE_W - 2));
    return DATA_W'(product >>> (SCALE_W - 1));
  endfunction

  function automatic logic signed [NUMER_W-1:0] saturate_numer(
      logic signed [SUM_W+MAX_LEFT_SHIFT-1:0] value);
    if (value > (2 ** (NUMER_W - 1)) - 1) return NUMER_W'((2 ** (NUMER_W - 1)) - 1);
    if (value < -(2 ** (NUMER_W - 1))) return NUMER_W'(-(2 ** (NUMER_W - 1)));
    return NUMER_W'(value);
  endfunction

  function automatic logic signed [NUMER_W-1:0] align_numer(logic signed [SUM_W-1:0] value,
                                                            align_t shift);
    logic signed [SUM_W+MAX_LEFT_SHIFT-1:0] wide;
    wide = (SUM_W + MAX_LEFT_SHIFT)'(value);
    if (shift >= 0) begin
      wide = wide <<< ((int'(shift) > MAX_LEFT_SHIFT) ? MAX_LEFT_SHIFT : int'(shift));
    end else begin
      wide = wide >>> ((-int'(shift) > MAX_RIGHT_SHIFT) ? MAX_RIGHT_SHIFT : -int'(shift));
    end
    return saturate_numer(wide);
  endfunction

  function automatic logic signed [DATA_W-1:0] round_quotient(
      logic signed [NUMER_W+RHO_MANT_W:0] value);
    logic signed [NUMER_W+RHO_MANT_W:0] rounded;
    rounded = (value + (1 <<< (RHO_MANT_W - 1))) >>> RHO_MANT_W;
    if (rounded > 32767) return 16'sh7fff;
    if (rounded < -32768) return 16'sh8000;
    return DATA_W'(rounded);
  endfunction

  logic [STAGES:1] valid;
  tag_t            tag    [STAGES-1];
  logic            enable;

  assign enable   = !valid[STAGES] || out_ready;
  assign in_ready = enable;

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

  // noise scale lookup
  cplx_t                s1_y      [NA];
  chan_t                s1_h      [NA];
  logic   [SCALE_W-1:0] s1_scale  [NA];
  align_t               s1_h_shift[NA];
  align_t               s1_y_shift[NA];
  logic   [ NVAR_W-1:0] noise_norm[NA];
  logic   [        3:0] noise_lead[NA];

  // a zero noise variance is taken as one LSB
  always_comb begin
    for (int a = 0; a < NA; a++) begin
      logic [NVAR_W-1:0] noise;
      noise = (noise_var[a] == '0) ? NVAR_W'(1) : noise_var[a];
      noise_lead[a] = '0;
      for (int b = 0; b < NVAR_W; b++) if (noise[b]) noise_lead[a] = 4'(b);
      noise_norm[a] = noise << (4'(NVAR_W - 1) - noise_lead[a]);
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int a = 0; a < NA; a++) begin
        s1_y[a] <= y[a];
        s1_h[a] <= h[a];
        s1_scale[a] <= INV_SQRT[{noise_lead[a][0], noise_norm[a][14:9]}];
        s1_h_shift[a] <= -align_t'(noise_lead[a][3:1]) - align_t'(NOISE_UNIT_LOG4);
        s1_y_shift[a] <= align_t'($signed(y_exponent[a])) - align_t'($signed(h_exponent));
      end
    end
  end

  // scale by one over sigma
  cplx_t  s2_y      [NA];
  chan_t  s2_h      [NA];
  align_t s2_h_shift[NA];
  align_t s2_y_shift[NA];

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int a = 0; a < NA; a++) begin
        s2_y[a].re    <= scale_round(s1_y[a].re, s1_scale[a]);
        s2_y[a].im    <= scale_round(s1_y[a].im, s1_scale[a]);
        s2_h[a].re    <= scale_round(s1_h[a].re, s1_scale[a]);
        s2_h[a].im    <= scale_round(s1_h[a].im, s1_scale[a]);
        s2_h_shift[a] <= s1_h_shift[a];
        s2_y_shift[a] <= s1_y_shift[a];
      end
    end
  end

  // normalize the scaled estimate, so that a weak or empty antenna never sets the alignment
  cplx_t        norm_y        [NA];
  chan_t        norm_h        [NA];
  align_t       norm_power_exp[NA];
  align_t       norm_prod_exp [NA];
  logic         norm_zero     [NA];
  logic   [3:0] estimate_shift[NA];

  function automatic logic [3:0] sign_bits(logic signed [CH_W-1:0] value);
    logic [3:0] count;
    logic       found;
    count = '0;
    found = 1'b0;
    for (int b = CH_W - 2; b >= 0; b--) begin
      if (value[b] != value[CH_W-1]) found = 1'b1;
      else if (!found) count = count + 1'b1;
    end
    return count;
  endfunction

  always_comb begin
    for (int a = 0; a < NA; a++) begin
      logic [3:0] re_bits;
      logic [3:0] im_bits;
      re_bits           = sign_bits(s2_h[a].re);
      im_bits           = sign_bits(s2_h[a].im);
      estimate_shift[a] = (re_bits < im_bits) ? re_bits : im_bits;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int a = 0; a < NA; a++) begin
        norm_y[a] <= s2_y[a];
        norm_h[a].re <= s2_h[a].re <<< estimate_shift[a];
        norm_h[a].im <= s2_h[a].im <<< estimate_shift[a];
        norm_zero[a] <= (s2_h[a] == '0);
        norm_power_exp[a] <= (s2_h_shift[a] - align_t'(estimate_shift[a])) <<< 1;
        norm_prod_exp[a]  <= ((s2_h_shift[a] - align_t'(estimate_shift[a])) <<< 1) + s2_y_shift[a]
                             + align_t'(estimate_shift[a]);
      end
    end
  end

  // products and exponent alignment. The products with y are taken by its upper
  // and low byte and summed in the next stage.
  localparam int unsigned BYTE_PROD_W = DATA_W + 8;

  logic signed [BYTE_PROD_W-1:0] s3_rr_high   [NA];
  logic signed [BYTE_PROD_W-1:0] s3_rr_low    [NA];
  logic signed [BYTE_PROD_W-1:0] s3_ii_high   [NA];
  logic signed [BYTE_PROD_W-1:0] s3_ii_low    [NA];
  logic signed [BYTE_PROD_W-1:0] s3_ri_high   [NA];
  logic signed [BYTE_PROD_W-1:0] s3_ri_low    [NA];
  logic signed [BYTE_PROD_W-1:0] s3_ir_high   [NA];
  logic signed [BYTE_PROD_W-1:0] s3_ir_low    [NA];
  logic signed [   2*DATA_W-1:0] s3_hr2       [NA];
  logic signed [   2*DATA_W-1:0] s3_hi2       [NA];
  align_t                        s3_q_shift   [NA];
  align_t                        s3_p_shift   [NA];
  align_t                        s3_power_exp;
  align_t                        s3_quot_exp;
  align_t                        power_max;
  align_t                        prod_max;
  logic                          any_antenna;

  always_comb begin
    power_max   = '0;
    prod_max    = '0;
    any_antenna = 1'b0;
    for (int a = 0; a < NA; a++) begin
      if (!norm_zero[a]) begin
        if (!any_antenna || norm_power_exp[a] > power_max) power_max = norm_power_exp[a];
        if (!any_antenna || norm_prod_exp[a] > prod_max) prod_max = norm_prod_exp[a];
        any_antenna = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int a = 0; a < NA; a++) begin
        s3_rr_high[a] <= norm_h[a].re * $signed(norm_y[a].re[DATA_W-1:8]);
        s3_rr_low[a]  <= norm_h[a].re * $signed({1'b0, norm_y[a].re[7:0]});
        s3_ii_high[a] <= norm_h[a].im * $signed(norm_y[a].im[DATA_W-1:8]);
        s3_ii_low[a]  <= norm_h[a].im * $signed({1'b0, norm_y[a].im[7:0]});
        s3_ri_high[a] <= norm_h[a].re * $signed(norm_y[a].im[DATA_W-1:8]);
        s3_ri_low[a]  <= norm_h[a].re * $signed({1'b0, norm_y[a].im[7:0]});
        s3_ir_high[a] <= norm_h[a].im * $signed(norm_y[a].re[DATA_W-1:8]);
        s3_ir_low[a]  <= norm_h[a].im * $signed({1'b0, norm_y[a].re[7:0]});
        s3_hr2[a]     <= norm_h[a].re * norm_h[a].re;
        s3_hi2[a]     <= norm_h[a].im * norm_h[a].im;
        s3_q_shift[a] <= norm_zero[a] ? '0 : power_max - norm_power_exp[a];
        s3_p_shift[a] <= norm_zero[a] ? '0 : prod_max - norm_prod_exp[a];
      end
      s3_power_exp <= power_max;
      s3_quot_exp  <= prod_max - power_max;
    end
  end

  // conj(h) y and |h|^2 per antenna
  logic signed [ PROD_W-1:0] s4_p_re      [NA];
  logic signed [ PROD_W-1:0] s4_p_im      [NA];
  logic        [POWER_W-1:0] s4_q         [NA];
  align_t                    s4_q_shift   [NA];
  align_t                    s4_p_shift   [NA];
  align_t                    s4_power_exp;
  align_t                    s4_quot_exp;

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int a = 0; a < NA; a++) begin
        s4_p_re[a] <= (PROD_W'(s3_rr_high[a]) <<< 8) + PROD_W'(s3_rr_low[a])
                      + (PROD_W'(s3_ii_high[a]) <<< 8) + PROD_W'(s3_ii_low[a]);
        s4_p_im[a] <= (PROD_W'(s3_ri_high[a]) <<< 8) + PROD_W'(s3_ri_low[a])
                      - (PROD_W'(s3_ir_high[a]) <<< 8) - PROD_W'(s3_ir_low[a]);
        s4_q[a] <= POWER_W'(s3_hr2[a]) + POWER_W'(s3_hi2[a]);
        s4_q_shift[a] <= s3_q_shift[a];
        s4_p_shift[a] <= s3_p_shift[a];
      end
      s4_power_exp <= s3_power_exp;
      s4_quot_exp  <= s3_quot_exp;
    end
  end

  // align antennas to the strongest exponent
  logic signed [ PROD_W-1:0] s5_p_re      [NA];
  logic signed [ PROD_W-1:0] s5_p_im      [NA];
  logic        [POWER_W-1:0] s5_q         [NA];
  align_t                    s5_power_exp;
  align_t                    s5_quot_exp;

  function automatic int unsigned clamp_shift(align_t shift);
    return (int'(shift) > MAX_RIGHT_SHIFT) ? MAX_RIGHT_SHIFT : int'(shift);
  endfunction

  always_ff @(posedge clk) begin
    if (enable) begin
      for (int a = 0; a < NA; a++) begin
        s5_p_re[a] <= s4_p_re[a] >>> clamp_shift(s4_p_shift[a]);
        s5_p_im[a] <= s4_p_im[a] >>> clamp_shift(s4_p_shift[a]);
        s5_q[a]    <= s4_q[a] >> clamp_shift(s4_q_shift[a]);
      end
      s5_power_exp <= s4_power_exp;
      s5_quot_exp  <= s4_quot_exp;
    end
  end

  // antenna sums
  logic signed [    SUM_W-1:0] s6_z_re;
  logic signed [    SUM_W-1:0] s6_z_im;
  logic        [RHO_SUM_W-1:0] s6_rho;
  align_t                      s6_power_exp;
  align_t                      s6_quot_exp;
  logic signed [    SUM_W-1:0] z_re_sum;
  logic signed [    SUM_W-1:0] z_im_sum;
  logic        [RHO_SUM_W-1:0] rho_sum;

  always_comb begin
    z_re_sum = '0;
    z_im_sum = '0;
    rho_sum  = '0;
    for (int a = 0; a < NA; a++) begin
      z_re_sum += SUM_W'(s5_p_re[a]);
      z_im_sum += SUM_W'(s5_p_im[a]);
      rho_sum += RHO_SUM_W'(s5_q[a]);
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      s6_z_re      <= z_re_sum;
      s6_z_im      <= z_im_sum;
      s6_rho       <= rho_sum;
      s6_power_exp <= s5_power_exp;
      s6_quot_exp  <= s5_quot_exp;
    end
  end

  // leading one of the power sum
  logic signed [    SUM_W-1:0] s7_z_re;
  logic signed [    SUM_W-1:0] s7_z_im;
  logic        [RHO_SUM_W-1:0] s7_rho;
  logic        [   LEAD_W-1:0] s7_lead;
  logic                        s7_zero;
  align_t                      s7_power_exp;
  align_t                      s7_quot_exp;
  logic        [   LEAD_W-1:0] lead;

  always_comb begin
    lead = '0;
    for (int b = 0; b < RHO_SUM_W; b++) begin
      if (s6_rho[b]) lead = LEAD_W'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      s7_z_re      <= s6_z_re;
      s7_z_im      <= s6_z_im;
      s7_rho       <= s6_rho;
      s7_lead      <= lead;
      s7_zero      <= (s6_rho == '0);
      s7_power_exp <= s6_power_exp;
      s7_quot_exp  <= s6_quot_exp;
    end
  end

  // normalize, floor and csi
  align_t                  norm_shift;
  align_t                  log2_rho;
  align_t                  numer_shift;
  logic   [RHO_MANT_W-1:0] mant;
  logic                    floor_ok;
  int                      csi_level;

  always_comb begin
    norm_shift  = align_t'(s7_lead) - align_t'(RHO_MANT_W - 1);
    log2_rho    = align_t'(s7_lead) + s7_power_exp;
    numer_shift = s7_quot_exp - norm_shift - align_t'(4);
    if (norm_shift >= 0) mant = RHO_MANT_W'(s7_rho >> norm_shift);
    else mant = RHO_MANT_W'(s7_rho << -norm_shift);
    floor_ok  = !s7_zero && (log2_rho >= align_t'(FLOOR_LOG2));
    csi_level = 8 * (int'(log2_rho) + CSI_OFFSET) + int'(mant[14:12]);
  end

  // the numerator waits a stage for its shift amount
  logic signed [     SUM_W-1:0] s7b_z_re;
  logic signed [     SUM_W-1:0] s7b_z_im;
  align_t                       s7b_numer_shift;
  logic        [RHO_MANT_W-1:0] s7b_mant;
  logic signed [ RHO_EXP_W-1:0] s7b_exp;
  logic        [     CSI_W-1:0] s7b_csi;
  logic                         s7b_reliable;

  always_ff @(posedge clk) begin
    if (enable) begin
      s7b_z_re        <= s7_z_re;
      s7b_z_im        <= s7_z_im;
      s7b_numer_shift <= numer_shift;
      // an unreliable carrier still feeds the reciprocal a normalized mantissa
      s7b_mant        <= floor_ok ? mant : '1;
      s7b_exp         <= RHO_EXP_W'(norm_shift + s7_power_exp);
      s7b_reliable    <= floor_ok;
      if (!floor_ok) s7b_csi <= '0;
      else if (csi_level > 255) s7b_csi <= 8'd255;
      else if (csi_level < 1) s7b_csi <= 8'd1;
      else s7b_csi <= csi_level[CSI_W-1:0];
    end
  end

  logic signed [   NUMER_W-1:0] s8_w_re;
  logic signed [   NUMER_W-1:0] s8_w_im;
  logic        [RHO_MANT_W-1:0] s8_mant;
  logic signed [ RHO_EXP_W-1:0] s8_exp;
  logic        [     CSI_W-1:0] s8_csi;
  logic                         s8_reliable;

  always_ff @(posedge clk) begin
    if (enable) begin
      s8_w_re     <= align_numer(s7b_z_re, s7b_numer_shift);
      s8_w_im     <= align_numer(s7b_z_im, s7b_numer_shift);
      s8_mant     <= s7b_mant;
      s8_exp      <= s7b_exp;
      s8_reliable <= s7b_reliable;
      s8_csi      <= s7b_csi;
    end
  end

  // reciprocal of the power mantissa
  logic        [RHO_MANT_W-1:0] recip;
  logic signed [   NUMER_W-1:0] s9_w_re;
  logic signed [   NUMER_W-1:0] s9_w_im;
  logic signed [   NUMER_W-1:0] s10_w_re;
  logic signed [   NUMER_W-1:0] s10_w_im;
  logic signed [   NUMER_W-1:0] s11_w_re;
  logic signed [   NUMER_W-1:0] s11_w_im;
  logic signed [   NUMER_W-1:0] s11b_w_re;
  logic signed [   NUMER_W-1:0] s11b_w_im;
  logic        [RHO_MANT_W-1:0] rho_mant_pipe[9:12];
  logic signed [ RHO_EXP_W-1:0] rho_exp_pipe [9:12];
  logic        [     CSI_W-1:0] csi_pipe     [9:12];
  logic                         reliable_pipe[9:12];

  lgn_recip u_recip (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .mant  (s8_mant),
      .recip (recip)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      s9_w_re          <= s8_w_re;
      s9_w_im          <= s8_w_im;
      s10_w_re         <= s9_w_re;
      s10_w_im         <= s9_w_im;
      s11_w_re         <= s10_w_re;
      s11_w_im         <= s10_w_im;
      s11b_w_re        <= s11_w_re;
      s11b_w_im        <= s11_w_im;
      rho_mant_pipe[9] <= s8_mant;
      rho_exp_pipe[9]  <= s8_exp;
      csi_pipe[9]      <= s8_csi;
      reliable_pipe[9] <= s8_reliable;
      for (int s = 10; s <= 12; s++) begin
        rho_mant_pipe[s] <= rho_mant_pipe[s-1];
        rho_exp_pipe[s]  <= rho_exp_pipe[s-1];
        csi_pipe[s]      <= csi_pipe[s-1];
        reliable_pipe[s] <= reliable_pipe[s-1];
      end
    end
  end

  // quotient, as two partial products of the bytes of the reciprocal
  localparam int unsigned QUOT_W = NUMER_W + RHO_MANT_W + 1;
  localparam int unsigned BYTE_W = RHO_MANT_W / 2;

  logic signed [NUMER_W+BYTE_W:0] s12p_q_re     [2];
  logic signed [NUMER_W+BYTE_W:0] s12p_q_im     [2];
  logic        [  RHO_MANT_W-1:0] s12p_mant;
  logic signed [   RHO_EXP_W-1:0] s12p_exp;
  logic        [       CSI_W-1:0] s12p_csi;
  logic                           s12p_reliable;

  always_ff @(posedge clk) begin
    if (enable) begin
      s12p_q_re[1]  <= s11b_w_re * $signed({1'b0, recip[RHO_MANT_W-1:BYTE_W]});
      s12p_q_re[0]  <= s11b_w_re * $signed({1'b0, recip[BYTE_W-1:0]});
      s12p_q_im[1]  <= s11b_w_im * $signed({1'b0, recip[RHO_MANT_W-1:BYTE_W]});
      s12p_q_im[0]  <= s11b_w_im * $signed({1'b0, recip[BYTE_W-1:0]});
      s12p_mant     <= rho_mant_pipe[12];
      s12p_exp      <= rho_exp_pipe[12];
      s12p_csi      <= csi_pipe[12];
      s12p_reliable <= reliable_pipe[12];
    end
  end

  logic signed [    QUOT_W-1:0] s12_q_re;
  logic signed [    QUOT_W-1:0] s12_q_im;
  logic        [RHO_MANT_W-1:0] s12_mant;
  logic signed [ RHO_EXP_W-1:0] s12_exp;
  logic        [     CSI_W-1:0] s12_csi;
  logic                         s12_reliable;

  always_ff @(posedge clk) begin
    if (enable) begin
      s12_q_re     <= (QUOT_W'(s12p_q_re[1]) <<< BYTE_W) + QUOT_W'(s12p_q_re[0]);
      s12_q_im     <= (QUOT_W'(s12p_q_im[1]) <<< BYTE_W) + QUOT_W'(s12p_q_im[0]);
      s12_mant     <= s12p_mant;
      s12_exp      <= s12p_exp;
      s12_csi      <= s12p_csi;
      s12_reliable <= s12p_reliable;
    end
  end

  // rounding and output
  always_ff @(posedge clk) begin
    if (enable) begin
      x.re     <= s12_reliable ? round_quotient(s12_q_re) : '0;
      x.im     <= s12_reliable ? round_quotient(s12_q_im) : '0;
      rho_mant <= s12_mant;
      rho_exp  <= s12_exp;
      csi      <= s12_csi;
      reliable <= s12_reliable;
      out_tag  <= tag[STAGES-2];
    end
  end

  assign out_valid = valid[STAGES];

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !clear |=> out_valid && $stable(
      x
  ) && $stable(
      csi
  ) && $stable(
      reliable
  ));
  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> in_ready);
  a_unreliable_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !reliable |-> (csi == '0) && (x == '0));

endmodule
