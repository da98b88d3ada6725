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
  localparam int unsigned PART_W = SUM_W + TRIG_HALF + 1;
  localparam int unsigned TURN_W = SUM_W + TRIG_W + 1;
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

  // turn products, as two partial products of the bytes of the sine and cosine
  function automatic logic signed [PART_W-1:0] part(logic signed [SUM_W-1:0] value,
                                                    logic [TRIG_HALF-1:0] factor);
    return PART_W'(value) * $signed(PART_W'({1'b0, factor}));
  endfunction

  logic signed [PART_W-1:0] v2_bc_re[NA][2];
  logic signed [PART_W-1:0] v2_bc_im[NA][2];
  logic signed [PART_W-1:0] v2_ds_re[NA][2];
  logic signed [PART_W-1:0] v2_ds_im[NA][2];

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      v2_bc_re[a][1] <= part(b_re[a], v1_cos[TRIG_W-1:TRIG_HALF]);
      v2_bc_re[a][0] <= part(b_re[a], v1_cos[TRIG_HALF-1:0]);
      v2_bc_im[a][1] <= part(b_im[a], v1_cos[TRIG_W-1:TRIG_HALF]);
      v2_bc_im[a][0] <= part(b_im[a], v1_cos[TRIG_HALF-1:0]);
      v2_ds_re[a][1] <= part(d_re[a], v1_sin[TRIG_W-1:TRIG_HALF]);
      v2_ds_re[a][0] <= part(d_re[a], v1_sin[TRIG_HALF-1:0]);
      v2_ds_im[a][1] <= part(d_im[a], v1_sin[TRIG_W-1:TRIG_HALF]);
      v2_ds_im[a][0] <= part(d_im[a], v1_sin[TRIG_HALF-1:0]);
    end
  end

  function automatic logic signed [TURN_W-1:0] join_parts(logic signed [PART_W-1:0] high,
                                                          logic signed [PART_W-1:0] low);
    return (TURN_W'(high) <<< TRIG_HALF) + TURN_W'(low);
  endfunction

  logic signed [TURN_W-1:0] v3_bc_re[NA];
  logic signed [TURN_W-1:0] v3_bc_im[NA];
  logic signed [TURN_W-1:0] v3_ds_re[NA];
  logic signed [TURN_W-1:0] v3_ds_im[NA];

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      v3_bc_re[a] <= join_parts(v2_bc_re[a][1], v2_bc_re[a][0]);
      v3_bc_im[a] <= join_parts(v2_bc_im[a][1], v2_bc_im[a][0]);
      v3_ds_re[a] <= join_parts(v2_ds_re[a][1], v2_ds_re[a][0]);
      v3_ds_im[a] <= join_parts(v2_ds_im[a][1], v2_ds_im[a][0]);
    end
  end

  // rounded turned sum
  logic signed [A_W-1:0] v4_a_re[NA];
  logic signed [A_W-1:0] v4_a_im[NA];

  always_ff @(posedge clk) begin
    for (int a = 0; a < NA; a++) begin
      v4_a_re[a] <= A_W'((v3_bc_re[a] - v3_ds_im[a] + TURN_W'(1 << 14)) >>> 15);
      v4_a_im[a] <= A_W'((v3_bc_im[a] + v3_ds_re[a] + TURN_W'(1 << 14)) >>> 15);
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
      e1_sum_re[a] <= v4_a_re[a];
      e1_sum_im[a] <= v4_a_im[a];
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
