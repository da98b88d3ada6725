module lgn_demapper
  import lgn_pkg::*;
  import lgn_demap_pkg::*;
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

  // metrics, scale and saturation
  logic        [LLR_LANES-1:0][LLR_W-1:0] s4_llr;
  logic signed [   SOFT_W-1:0]            s4_soft;
  logic                                   s4_saturated;
  const_e                                 s4_const;
  logic                                   s4_zero;
  logic        [    CSI_W-1:0]            s4_csi;

  lgn_demap_metric u_metric (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .s2_t_re     (s2_t_re),
      .s2_t_im     (s2_t_im),
      .s2_v_re     (s2_v_re),
      .s2_v_im     (s2_v_im),
      .s2_neg_re   (s2_neg_re),
      .s2_neg_im   (s2_neg_im),
      .s2_p_scaled (s2_p_scaled),
      .s2_shift    (s2_shift),
      .s2_const    (s2_const),
      .s2_zero     (s2_zero),
      .s2_csi      (s2_csi),
      .s4_llr      (s4_llr),
      .s4_soft     (s4_soft),
      .s4_saturated(s4_saturated),
      .s4_const    (s4_const),
      .s4_zero     (s4_zero),
      .s4_csi      (s4_csi)
  );

  // expected symbol and reliability, and the output register
  lgn_demap_expected #(
      .tag_t(tag_t),
      .REL_W(REL_W)
  ) u_expected (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .s4_llr      (s4_llr),
      .s4_soft     (s4_soft),
      .s4_saturated(s4_saturated),
      .s4_const    (s4_const),
      .s4_zero     (s4_zero),
      .s4_csi      (s4_csi),
      .s4_tag      (tag[STAGES-2]),
      .llr         (llr),
      .soft_value  (soft_value),
      .csi         (csi),
      .saturated   (saturated),
      .expected    (expected),
      .reliability (reliability),
      .out_tag     (out_tag)
  );

`ifndef SYNTHESIS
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

`endif

endmodule
