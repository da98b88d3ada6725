module lgn_reest_error
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter int unsigned U_W = 30,
    parameter int unsigned POWER_W = 17,
    parameter int unsigned G_W = 21,
    localparam int unsigned NA = CFG.num_ant,
    localparam int unsigned TRIG_W = 16
) (
    input  logic                           clk,
    // the assertions sample rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           clear,
    input  logic                           in_valid,
    input  logic                           in_first,
    input  logic                           in_interior,
    input  logic [     NA-1:0][ 2*U_W-1:0] in_old,
    input  logic [     NA-1:0][ 2*U_W-1:0] in_new,
    input  logic [POWER_W-1:0]             in_power_old,
    input  logic [POWER_W-1:0]             in_power_new,
    input  logic [     NA-1:0][ 2*G_W-1:0] in_pilot,
    input  logic [ TRIG_W-1:0]             in_cos,
    input  logic [ TRIG_W-1:0]             in_sin,
    input  logic                           write_last,
    input  logic [     NA-1:0][NVAR_W-1:0] pass_noise_var,
    output logic [     NA-1:0][NVAR_W-1:0] next_noise_var,
    output logic                           next_valid
);

  localparam int unsigned SUM_W = U_W + 1;
  localparam int unsigned Q_W = POWER_W + 1;
  localparam int unsigned TRIG_HALF = TRIG_W / 2;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned HIGH_W = SUM_W - HALF_W + TRIG_HALF + 1;
  localparam int unsigned LOW_W = HALF_W + TRIG_HALF;
  localparam int unsigned UPPER_W = HIGH_W + TRIG_HALF + 1;
  localparam int unsigned LOWER_W = HALF_W + TRIG_W + 1;
  localparam int unsigned SPLIT_W = LOWER_W + 1;
  localparam int unsigned A_W = SUM_W + 1;
  localparam int unsigned PROD_W = Q_W + G_W + 1;
  localparam int unsigned DIFF_W = PROD_W + 1;
  localparam int unsigned E_W = 16;
  localparam int unsigned SQUARE_W = 2 * E_W;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned WEIGHT_SUM_W = 34;
  localparam int unsigned LEAD_W = 6;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned MEAN_W = ACC_W + RECIP_W;
  localparam int unsigned STAGES = 7;
  localparam logic signed [DIFF_W-11:0] E_MAX = (DIFF_W - 10)'(32767);
  localparam logic signed [DIFF_W-11:0] E_MIN = -(DIFF_W - 10)'(32768);
  localparam logic [NVAR_W-1:0] NVAR_MAX = '1;

  typedef logic signed [E_W-1:0] error_t;

  typedef struct packed {
    logic                     first;
    logic                     interior;
    logic [Q_W-1:0]           power;
    logic [NA-1:0][2*G_W-1:0] pilot;
  } meta_t;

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
    meta[1].first    <= in_first;
    meta[1].interior <= in_interior;
    meta[1].power    <= Q_W'(in_power_old) + Q_W'(in_power_new);
    meta[1].pilot    <= in_pilot;
    for (int s = 2; s <= STAGES; s++) meta[s] <= meta[s-1];
  end

  // sum and difference of the neighbours' virtual pilots
  logic signed [ SUM_W-1:0] b_re   [NA];
  logic signed [ SUM_W-1:0] b_im   [NA];
  logic signed [ SUM_W-1:0] d_re   [NA];
  logic signed [ SUM_W-1:0] d_im   [NA];
  logic        [TRIG_W-1:0] v1_cos;
  logic        [TRIG_W-1:0] v1_sin;

  always_ff @(posedge clk) begin
    v1_cos <= in_cos;
    v1_sin <= in_sin;
    for (int a = 0; a < NA; a++) begin
      b_re[a] <= SUM_W'($signed(in_old[a][U_W-1:0])) + SUM_W'($signed(in_new[a][U_W-1:0]));
      b_im[a] <= SUM_W'($signed(in_old[a][2*U_W-1:U_W])) + SUM_W'($signed(in_new[a][2*U_W-1:U_W]));
      d_re[a] <= SUM_W'($signed(in_new[a][U_W-1:0])) - SUM_W'($signed(in_old[a][U_W-1:0]));
      d_im[a] <= SUM_W'($signed(in_new[a][2*U_W-1:U_W])) - SUM_W'($signed(in_old[a][2*U_W-1:U_W]));
    end
  end

  // turn products, as partial products of the halves of each value and the
  // bytes of the sine and cosine
  typedef struct packed {
    logic signed [HIGH_W-1:0] high_high;
    logic signed [HIGH_W-1:0] high_low;
    logic [LOW_W-1:0]         low_high;
    logic [LOW_W-1:0]         low_low;
  } parts_t;

  function automatic parts_t split_product(logic signed [SUM_W-1:0] value,
                                           logic [TRIG_W-1:0] factor);
    logic signed [SUM_W-HALF_W-1:0] upper;
    logic        [        HALF_W:0] lower;
    logic signed [     TRIG_HALF:0] factor_high;
    logic signed [     TRIG_HALF:0] factor_low;
    parts_t                         parts;
    upper           = $signed(value[SUM_W-1:HALF_W]);
    lower           = {1'b0, value[HALF_W-1:0]};
    factor_high     = $signed({1'b0, factor[TRIG_W-1:TRIG_HALF]});
    factor_low      = $signed({1'b0, factor[TRIG_HALF-1:0]});
    parts.high_high = HIGH_W'(upper) * HIGH_W'(factor_high);
    parts.high_low  = HIGH_W'(upper) * HIGH_W'(factor_low);
    parts.low_high  = LOW_W'(lower) * LOW_W'(factor_high);
    parts.low_low   = LOW_W'(lower) * LOW_W'(factor_low);
    return parts;
  endfunction

  parts_t v2_bc_re[NA];
  parts_t v2_bc_im[NA];
  parts_t v2_ds_re[NA];
  parts_t v2_ds_im[NA];

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      v2_bc_re[a] <= split_product(b_re[a], v1_cos);
      v2_bc_im[a] <= split_product(b_im[a], v1_cos);
      v2_ds_re[a] <= split_product(d_re[a], v1_sin);
      v2_ds_im[a] <= split_product(d_im[a], v1_sin);
    end
  end

  // each product as an upper part in units of 2^HALF_W and a lower part
  typedef struct packed {
    logic signed [UPPER_W-1:0] upper;
    logic [LOWER_W-1:0]        lower;
  } product_t;

  function automatic product_t join_parts(parts_t parts, logic [LOWER_W-1:0] offset);
    product_t product;
    product.upper = (UPPER_W'(parts.high_high) <<< TRIG_HALF) + UPPER_W'(parts.high_low);
    product.lower = (LOWER_W'(parts.low_high) << TRIG_HALF) + LOWER_W'(parts.low_low) + offset;
    return product;
  endfunction

  product_t v3_bc_re[NA];
  product_t v3_bc_im[NA];
  product_t v3_ds_re[NA];
  product_t v3_ds_im[NA];

  // the rounding constant of the turn rides on the lower part of the cosine product
  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      v3_bc_re[a] <= join_parts(v2_bc_re[a], LOWER_W'(1 << 14));
      v3_bc_im[a] <= join_parts(v2_bc_im[a], LOWER_W'(1 << 14));
      v3_ds_re[a] <= join_parts(v2_ds_re[a], '0);
      v3_ds_im[a] <= join_parts(v2_ds_im[a], '0);
    end
  end

  // turned sum as upper and lower parts, joined and rounded with the pilot's product
  typedef struct packed {
    logic signed [A_W:0]       upper;
    logic signed [SPLIT_W-1:0] lower;
  } turned_t;

  function automatic logic signed [A_W-1:0] turned(turned_t value);
    return A_W'(value.upper <<< (HALF_W - 15)) + A_W'(value.lower >>> 15);
  endfunction

  turned_t v4_a_re[NA];
  turned_t v4_a_im[NA];

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      v4_a_re[a].upper <= (A_W + 1)'(v3_bc_re[a].upper) - (A_W + 1)'(v3_ds_im[a].upper);
      v4_a_re[a].lower <= SPLIT_W'(v3_bc_re[a].lower) - SPLIT_W'(v3_ds_im[a].lower);
      v4_a_im[a].upper <= (A_W + 1)'(v3_bc_im[a].upper) + (A_W + 1)'(v3_ds_re[a].upper);
      v4_a_im[a].lower <= SPLIT_W'(v3_bc_im[a].lower) + SPLIT_W'(v3_ds_re[a].lower);
    end
  end

  // pilot's own value scaled by the neighbours' power
  logic signed [   A_W-1:0] e1_sum_re   [NA];
  logic signed [   A_W-1:0] e1_sum_im   [NA];
  logic signed [PROD_W-1:0] e1_scaled_re[NA];
  logic signed [PROD_W-1:0] e1_scaled_im[NA];
  logic [WEIGHT_SUM_W-1:0]  e1_weight;

  always_ff @(posedge clk) begin
    e1_weight <= WEIGHT_SUM_W'((2 * Q_W)'(meta[4].power) * (2 * Q_W)'(meta[4].power));
    for (int a = 0; a < NA; a++) begin
      e1_sum_re[a] <= turned(v4_a_re[a]);
      e1_sum_im[a] <= turned(v4_a_im[a]);
      e1_scaled_re[a] <= PROD_W'($signed(
          meta[4].pilot[a][G_W-1:0]
      )) * $signed(
          PROD_W'({1'b0, meta[4].power})
      );
      e1_scaled_im[a] <= PROD_W'($signed(
          meta[4].pilot[a][2*G_W-1:G_W]
      )) * $signed(
          PROD_W'({1'b0, meta[4].power})
      );
    end
  end

  // difference in LSB of h and energy units, saturated
  function automatic error_t clamp_error(logic signed [A_W-1:0] sum,
                                         logic signed [PROD_W-1:0] scaled);
    logic signed [ DIFF_W-1:0] diff;
    logic signed [DIFF_W-11:0] reduced;
    diff    = DIFF_W'(sum) - DIFF_W'(scaled);
    reduced = (DIFF_W - 10)'(diff >>> 10);
    if (reduced > E_MAX) return E_W'(E_MAX);
    if (reduced < E_MIN) return E_W'(E_MIN);
    return E_W'(reduced);
  endfunction

  error_t                    e2_re     [NA];
  error_t                    e2_im     [NA];
  logic   [WEIGHT_SUM_W-1:0] e2_weight;

  always_ff @(posedge clk) begin
    e2_weight <= e1_weight;
    for (int a = 0; a < NA; a++) begin
      e2_re[a] <= clamp_error(e1_sum_re[a], e1_scaled_re[a]);
      e2_im[a] <= clamp_error(e1_sum_im[a], e1_scaled_im[a]);
    end
  end

  // squared magnitude
  logic [      SQUARE_W:0] e3_power  [NA];
  logic [WEIGHT_SUM_W-1:0] e3_weight;

  always_ff @(posedge clk) begin
    e3_weight <= e2_weight;
    for (int a = 0; a < NA; a++) begin
      e3_power[a] <= (SQUARE_W + 1)'(SQUARE_W'(e2_re[a] * e2_re[a]))
                     + (SQUARE_W + 1)'(SQUARE_W'(e2_im[a] * e2_im[a]));
    end
  end

  // sums over the interior pilots, restarted by the pass's first carrier
  logic [       ACC_W-1:0] error_sum  [NA];
  logic [WEIGHT_SUM_W-1:0] weight_sum;

  always_ff @(posedge clk) begin
    if (valid[STAGES]) begin
      if (meta[STAGES].first) begin
        weight_sum <= '0;
        for (int a = 0; a < NA; a++) error_sum[a] <= '0;
      end else if (meta[STAGES].interior) begin
        weight_sum <= weight_sum + e3_weight;
        for (int a = 0; a < NA; a++) error_sum[a] <= error_sum[a] + ACC_W'(e3_power[a]);
      end
    end
  end

  // reciprocal of the weight sum from its normalized mantissa
  logic [LEAD_W-1:0] weight_lead;
  logic [RECIP_W-1:0] weight_mant;
  logic [RECIP_W-1:0] weight_recip;
  logic [LEAD_W-1:0] lead_delay[4];

  always_comb begin
    weight_lead = '0;
    for (int b = 0; b < WEIGHT_SUM_W; b++) if (weight_sum[b]) weight_lead = LEAD_W'(b);
    weight_mant = RECIP_W'({weight_sum, 15'b0} >> weight_lead);
  end

  lgn_recip u_recip (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .mant  (weight_mant),
      .recip (weight_recip)
  );

  always_ff @(posedge clk) begin
    lead_delay[0] <= weight_lead;
    for (int s = 1; s < 4; s++) lead_delay[s] <= lead_delay[s-1];
  end

  // weighted mean in the noise variance's unit
  logic [MEAN_W-1:0] mean_product[NA];
  logic [LEAD_W-1:0] mean_lead;
  logic              mean_empty;
  logic [NVAR_W-1:0] mean_error  [NA];
  logic [NVAR_W-1:0] next_var    [NA];

  always_ff @(posedge clk) begin
    mean_lead  <= lead_delay[3];
    mean_empty <= weight_sum == '0;
    for (int a = 0; a < NA; a++) mean_product[a] <= MEAN_W'(error_sum[a]) * MEAN_W'(weight_recip);
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      logic [MEAN_W-1:0] mean;
      mean = mean_product[a] >> (mean_lead + LEAD_W'(4));
      if (mean_empty) mean_error[a] <= '0;
      else mean_error[a] <= (mean > MEAN_W'(NVAR_MAX)) ? NVAR_MAX : NVAR_W'(mean);
    end
  end

  // noise variance of the next pass, the error less one pilot's noise
  always_comb begin
    for (int a = 0; a < NA; a++) begin
      logic [NVAR_W+4:0] nine;
      logic [  NVAR_W:0] total;
      logic [NVAR_W-1:0] pilot_noise;
      nine        = ((NVAR_W + 5)'(pass_noise_var[a]) << 3) + (NVAR_W + 5)'(pass_noise_var[a]);
      pilot_noise = NVAR_W'(nine >> 4);
      total       = (NVAR_W + 1)'(pass_noise_var[a]);
      if (mean_error[a] > pilot_noise) total = total + (NVAR_W + 1)'(mean_error[a] - pilot_noise);
      next_var[a] = total[NVAR_W] ? NVAR_MAX : total[NVAR_W-1:0];
    end
  end

  // the last interior pilot can be three carriers before the last one, so the
  // variance is taken five clocks after the last write, when its sums have
  // passed the reciprocal
  logic [5:1] last_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen      <= '0;
      next_noise_var <= '0;
      next_valid     <= 1'b0;
    end else if (clear) begin
      last_seen  <= '0;
      next_valid <= 1'b0;
    end else begin
      last_seen  <= {last_seen[4:1], write_last};
      next_valid <= last_seen[5];
      if (last_seen[5]) begin
        for (int a = 0; a < NA; a++) next_noise_var[a] <= next_var[a];
      end
    end
  end

`ifndef SYNTHESIS
  // assertions
  logic [3:0] since_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_sum <= '1;
    else if (valid[STAGES] && (meta[STAGES].first || meta[STAGES].interior)) since_sum <= '0;
    else if (since_sum != '1) since_sum <= since_sum + 1'b1;
  end

  a_error_settled :
  assert property (@(posedge clk) disable iff (!rst_n) last_seen[5] && !clear |-> since_sum >= 4'd7);
  a_power_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid[1] |-> meta[1].power < Q_W'(1 << 13));
`endif

endmodule
