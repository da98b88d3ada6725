module lgn_reest_update
  import lgn_pkg::*;
  import lgn_demap_pkg::TANH_W;
  import lgn_demap_pkg::soft_level;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    localparam int unsigned NA = CFG.num_ant,
    localparam int unsigned ADDR_W = $clog2(CFG.n_max)
) (
    input  logic                                    clk,
    // the assertions sample rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                    clear,
    input  logic                                    in_valid,
    input  logic        [CARRIER_W-1:0]             in_carrier,
    input  logic                                    in_last,
    input  logic                                    in_bank,
    input  logic                                    in_pilot,
    input  logic                                    in_pilot_bit,
    input  const_e                                  in_constellation,
    input  guard_e                                  in_guard,
    input  logic        [LLR_LANES-1:0][ LLR_W-1:0] in_llr,
    input  cplx_t                                   in_expected,
    input  cplx_t       [       NA-1:0]             in_y,
    input  logic signed [       NA-1:0][ EXP_W-1:0] in_y_exponent,
    input  chan_t       [       NA-1:0]             in_h,
    input  logic signed [    EXP_W-1:0]             in_h_exponent,
    input  logic        [       NA-1:0][NVAR_W-1:0] pass_noise_var,
    output logic                                    wr_valid,
    output logic                                    wr_bank,
    output logic        [   ADDR_W-1:0]             wr_addr,
    output chan_t       [       NA-1:0]             wr_h,
    output logic signed [    EXP_W-1:0]             wr_exponent,
    output logic        [       NA-1:0][NVAR_W-1:0] next_noise_var,
    output logic                                    next_valid
);

  localparam int unsigned ALIGN_W = EXP_W + 1;
  localparam int unsigned SQUARE_W = 2 * DATA_W;
  localparam int unsigned PROD_W = 2 * DATA_W;
  localparam int unsigned BYTE_PROD_W = DATA_W + 8;
  localparam int unsigned LEVEL_E_W = 16;
  localparam int unsigned SUM_E_W = LEVEL_E_W + 1;
  localparam int unsigned LEVEL_P_W = SUM_E_W + 8;
  localparam int unsigned ENERGY_W = 14;
  localparam int unsigned WEIGHT_W = 14;
  localparam int unsigned MAX_LEFT = 16;
  localparam int unsigned MAX_RIGHT = 40;
  localparam int unsigned ALIGN_POINT = 3;
  localparam int unsigned WIDE_W = PROD_W + MAX_LEFT + 2;
  localparam int unsigned U_W = 30;
  localparam int unsigned WH_W = WEIGHT_W + CH_W + 1;
  localparam int unsigned TERM_W = 31;
  localparam int unsigned PILOT_W = 21;
  localparam int unsigned STAGES = 7;
  localparam int unsigned POWER_W = SQUARE_W - 15;
  localparam int unsigned TRIG_W = 16;

  localparam logic signed [DATA_W-1:0] PILOT_LEVEL = DATA_W'(10923);
  localparam logic [ENERGY_W-1:0] PILOT_ENERGY = ENERGY_W'(1820);
  localparam logic [ENERGY_W-1:0] UNIT_ENERGY = ENERGY_W'(1024);
  localparam logic [15:0] ENERGY_16QAM = 16'd26215;
  localparam logic [15:0] ENERGY_64QAM = 16'd6242;
  localparam logic signed [WIDE_W-1:0] U_MAX = WIDE_W'((1 << (U_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] U_MIN = -WIDE_W'(1 << (U_W - 1));

  typedef logic signed [ALIGN_W-1:0] align_t;
  typedef logic signed [TANH_W-1:0] tanh_t;

  typedef struct packed {
    logic [CARRIER_W-1:0]    carrier;
    logic                    last;
    logic                    bank;
    logic                    pilot;
    logic signed [EXP_W-1:0] exponent;
    guard_e                  guard;
  } meta_t;

  typedef struct packed {
    logic signed [TERM_W-1:0] im;
    logic signed [TERM_W-1:0] re;
  } term_t;

  typedef struct packed {
    logic signed [PILOT_W-1:0] im;
    logic signed [PILOT_W-1:0] re;
  } pilot_t;

  typedef struct packed {
    logic signed [U_W-1:0] im;
    logic signed [U_W-1:0] re;
  } virtual_t;

  typedef struct packed {
    term_t [NA-1:0]     n;
    virtual_t [NA-1:0]  u;
    pilot_t [NA-1:0]    g;
    logic [POWER_W-1:0] p;
    logic [POWER_W:0]   d;
  } tap_t;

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
    meta[1].pilot    <= in_pilot;
    meta[1].exponent <= in_h_exponent;
    meta[1].guard    <= in_guard;
    for (int s = 2; s <= STAGES; s++) meta[s] <= meta[s-1];
  end

  // soft symbol and lane values
  cplx_t           s1_xi;
  tanh_t           s1_first         [        2];
  tanh_t           s1_second        [        2];
  const_e          s1_constellation;
  cplx_t  [NA-1:0] s1_y;
  chan_t  [NA-1:0] s1_h;
  align_t [NA-1:0] s1_align;
  tanh_t           lane             [LLR_LANES];

  always_comb begin
    for (int l = 0; l < LLR_LANES; l++) lane[l] = soft_level(in_llr[l]);
  end

  always_ff @(posedge clk) begin
    if (in_pilot) begin
      s1_xi.re <= in_pilot_bit ? -PILOT_LEVEL : PILOT_LEVEL;
      s1_xi.im <= '0;
    end else begin
      s1_xi <= in_expected;
    end
    s1_constellation <= in_constellation;
    if (in_constellation == CONST_64QAM) begin
      s1_first  <= '{lane[1], lane[4]};
      s1_second <= '{lane[2], lane[5]};
    end else begin
      s1_first  <= '{lane[1], lane[3]};
      s1_second <= '{tanh_t'(0), tanh_t'(0)};
    end
    for (int a = 0; a < NA; a++) begin
      s1_y[a]     <= in_y[a];
      s1_h[a]     <= in_h[a];
      s1_align[a] <= align_t'($signed(in_y_exponent[a])) - align_t'(in_h_exponent);
    end
  end

  // squares, level energies, and conjugate products by the bytes of xi
  function automatic logic signed [LEVEL_E_W-1:0] level_energy(const_e c, tanh_t first,
                                                               tanh_t second);
    logic signed [2*TANH_W-1:0] product;
    product = (2 * TANH_W)'(first) * (2 * TANH_W)'(second);
    if (c == CONST_64QAM) begin
      return LEVEL_E_W'(5376) + (LEVEL_E_W'(first) <<< 4) + (LEVEL_E_W'(second) <<< 2)
             + LEVEL_E_W'(product >>> 5);
    end
    return LEVEL_E_W'(1280) + (LEVEL_E_W'(first) <<< 2);
  endfunction

  logic        [   SQUARE_W-1:0] s2_square_re;
  logic        [   SQUARE_W-1:0] s2_square_im;
  logic        [    SUM_E_W-1:0] s2_level_sum;
  logic signed [  LEVEL_E_W-1:0] level_re;
  logic signed [  LEVEL_E_W-1:0] level_im;
  const_e                        s2_constellation;
  logic signed [BYTE_PROD_W-1:0] s2_rr_high       [NA];
  logic signed [BYTE_PROD_W-1:0] s2_rr_low        [NA];
  logic signed [BYTE_PROD_W-1:0] s2_ii_high       [NA];
  logic signed [BYTE_PROD_W-1:0] s2_ii_low        [NA];
  logic signed [BYTE_PROD_W-1:0] s2_ir_high       [NA];
  logic signed [BYTE_PROD_W-1:0] s2_ir_low        [NA];
  logic signed [BYTE_PROD_W-1:0] s2_ri_high       [NA];
  logic signed [BYTE_PROD_W-1:0] s2_ri_low        [NA];
  chan_t       [         NA-1:0] s2_h;
  align_t      [         NA-1:0] s2_align;

  assign level_re = level_energy(s1_constellation, s1_first[0], s1_second[0]);
  assign level_im = level_energy(s1_constellation, s1_first[1], s1_second[1]);

  always_ff @(posedge clk) begin
    s2_square_re <= SQUARE_W'(s1_xi.re * s1_xi.re);
    s2_square_im <= SQUARE_W'(s1_xi.im * s1_xi.im);
    s2_level_sum <= SUM_E_W'(level_re) + SUM_E_W'(level_im);
    s2_constellation <= s1_constellation;
    for (int a = 0; a < NA; a++) begin
      s2_rr_high[a] <= s1_y[a].re * $signed(s1_xi.re[DATA_W-1:8]);
      s2_rr_low[a]  <= s1_y[a].re * $signed({1'b0, s1_xi.re[7:0]});
      s2_ii_high[a] <= s1_y[a].im * $signed(s1_xi.im[DATA_W-1:8]);
      s2_ii_low[a]  <= s1_y[a].im * $signed({1'b0, s1_xi.im[7:0]});
      s2_ir_high[a] <= s1_y[a].im * $signed(s1_xi.re[DATA_W-1:8]);
      s2_ir_low[a]  <= s1_y[a].im * $signed({1'b0, s1_xi.re[7:0]});
      s2_ri_high[a] <= s1_y[a].re * $signed(s1_xi.im[DATA_W-1:8]);
      s2_ri_low[a]  <= s1_y[a].re * $signed({1'b0, s1_xi.im[7:0]});
    end
    s2_h     <= s1_h;
    s2_align <= s1_align;
  end

  // power and conjugate product sums, and the level sum by the bytes of its scale
  function automatic logic [15:0] level_scale(const_e c);
    return (c == CONST_64QAM) ? ENERGY_64QAM : ENERGY_16QAM;
  endfunction

  logic        [  POWER_W-1:0] s3_power;
  logic        [LEVEL_P_W-1:0] s3_level_high;
  logic        [LEVEL_P_W-1:0] s3_level_low;
  const_e                      s3_constellation;
  logic signed [     PROD_W:0] s3_t_re          [NA];
  logic signed [     PROD_W:0] s3_t_im          [NA];
  chan_t       [       NA-1:0] s3_h;
  align_t      [       NA-1:0] s3_align;

  always_ff @(posedge clk) begin
    s3_power <= POWER_W'(((SQUARE_W + 1)'(s2_square_re) + (SQUARE_W + 1)'(s2_square_im)) >> 16);
    s3_level_high <= LEVEL_P_W'(s2_level_sum) * LEVEL_P_W'(level_scale(s2_constellation) >> 8);
    s3_level_low <= LEVEL_P_W'(s2_level_sum) * LEVEL_P_W'(level_scale(s2_constellation) & 16'hff);
    s3_constellation <= s2_constellation;
    for (int a = 0; a < NA; a++) begin
      s3_t_re[a] <= ((PROD_W + 1)'(s2_rr_high[a]) <<< 8) + (PROD_W + 1)'(s2_rr_low[a])
                    + ((PROD_W + 1)'(s2_ii_high[a]) <<< 8) + (PROD_W + 1)'(s2_ii_low[a]);
      s3_t_im[a] <= ((PROD_W + 1)'(s2_ir_high[a]) <<< 8) + (PROD_W + 1)'(s2_ir_low[a])
                    - ((PROD_W + 1)'(s2_ri_high[a]) <<< 8) - (PROD_W + 1)'(s2_ri_low[a]);
    end
    s3_h     <= s2_h;
    s3_align <= s2_align;
  end

  // expected energy, and alignment to the estimate's exponent without the rounding bit
  function automatic logic signed [WIDE_W-1:0] align_value(logic signed [PROD_W:0] value,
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

  logic        [ENERGY_W-1:0] s4_energy;
  logic        [ POWER_W-1:0] s4_power;
  logic signed [  WIDE_W-1:0] s4_v_re        [NA];
  logic signed [  WIDE_W-1:0] s4_v_im        [NA];
  chan_t       [      NA-1:0] s4_h;
  logic        [SUM_E_W+15:0] energy_product;

  assign energy_product = ((SUM_E_W + 16)'(s3_level_high) << 8) + (SUM_E_W + 16)'(s3_level_low);

  always_ff @(posedge clk) begin
    if (meta[3].pilot) s4_energy <= PILOT_ENERGY;
    else if ((s3_constellation == CONST_16QAM) || (s3_constellation == CONST_64QAM))
      s4_energy <= ENERGY_W'(energy_product >> 16);
    else s4_energy <= UNIT_ENERGY;
    s4_power <= s3_power;
    for (int a = 0; a < NA; a++) begin
      s4_v_re[a] <= align_value(s3_t_re[a], s3_align[a]);
      s4_v_im[a] <= align_value(s3_t_im[a], s3_align[a]);
    end
    s4_h <= s3_h;
  end

  // weights, rounding and saturation of the aligned product
  // the limits are read from the value before rounding to keep the increment
  // short, and the largest value wraps to the lower limit as the wide sum did
  function automatic logic signed [U_W-1:0] round_clamp(logic signed [WIDE_W-1:0] value);
    logic                  negative;
    logic [WIDE_W-U_W-2:0] upper;
    logic [       U_W-1:0] lower;
    logic                  top;
    logic                  next_to_top;
    negative    = value[WIDE_W-1];
    upper       = value[WIDE_W-2:U_W];
    lower       = value[U_W-1:0];
    top         = (&upper) && (&lower);
    next_to_top = (&upper[WIDE_W-U_W-2:1]) && !upper[0] && (&lower);
    if (!negative && ((|upper) || (&lower)) && !top) return U_W'(U_MAX);
    if ((negative && !(&upper) && !next_to_top) || (!negative && top)) return U_W'(U_MIN);
    return value[U_W:1] + U_W'(value[0]);
  endfunction

  logic        [WEIGHT_W-1:0] s5_weight;
  logic        [   POWER_W:0] s5_den;
  logic        [ POWER_W-1:0] s5_power;
  logic signed [     U_W-1:0] s5_u_re   [NA];
  logic signed [     U_W-1:0] s5_u_im   [NA];
  chan_t       [      NA-1:0] s5_h;
  logic        [WEIGHT_W-1:0] weight;

  assign weight = (POWER_W'(s4_energy) > s4_power) ? WEIGHT_W'(UNIT_ENERGY + s4_energy - ENERGY_W'(s4_power))
                                                 : WEIGHT_W'(UNIT_ENERGY);

  always_ff @(posedge clk) begin
    s5_weight <= weight;
    s5_den    <= (POWER_W + 1)'(weight) + (POWER_W + 1)'(s4_power);
    s5_power  <= s4_power;
    for (int a = 0; a < NA; a++) begin
      s5_u_re[a] <= round_clamp(s4_v_re[a]);
      s5_u_im[a] <= round_clamp(s4_v_im[a]);
    end
    s5_h <= s4_h;
  end

  // prior products and the pilot's own value
  function automatic logic signed [PILOT_W-1:0] pilot_value(logic signed [U_W-1:0] u);
    logic signed [U_W+4:0] scaled;
    scaled = ((U_W + 5)'(u) <<< 3) + (U_W + 5)'(u) + (U_W + 5)'(1 << 13);
    return PILOT_W'(scaled >>> 14);
  endfunction

  logic        [  POWER_W:0] s6_den;
  logic        [POWER_W-1:0] s6_power;
  logic signed [    U_W-1:0] s6_u_re  [NA];
  logic signed [    U_W-1:0] s6_u_im  [NA];
  logic signed [   WH_W-1:0] s6_wh_re [NA];
  logic signed [   WH_W-1:0] s6_wh_im [NA];
  pilot_t      [     NA-1:0] s6_g;

  always_ff @(posedge clk) begin
    s6_den   <= s5_den;
    s6_power <= s5_power;
    for (int a = 0; a < NA; a++) begin
      s6_u_re[a]  <= s5_u_re[a];
      s6_u_im[a]  <= s5_u_im[a];
      s6_wh_re[a] <= WH_W'(s5_h[a].re) * $signed(WH_W'({1'b0, s5_weight}));
      s6_wh_im[a] <= WH_W'(s5_h[a].im) * $signed(WH_W'({1'b0, s5_weight}));
      s6_g[a].re  <= pilot_value(s5_u_re[a]);
      s6_g[a].im  <= pilot_value(s5_u_im[a]);
    end
  end

  // numerator term
  tap_t s7_tap;

  always_ff @(posedge clk) begin
    s7_tap.d <= s6_den;
    s7_tap.p <= s6_power;
    s7_tap.g <= s6_g;
    for (int a = 0; a < NA; a++) begin
      s7_tap.n[a].re <= TERM_W'(s6_u_re[a]) + TERM_W'(s6_wh_re[a]);
      s7_tap.n[a].im <= TERM_W'(s6_u_im[a]) + TERM_W'(s6_wh_im[a]);
      s7_tap.u[a].re <= s6_u_re[a];
      s7_tap.u[a].im <= s6_u_im[a];
    end
  end

  // window over carriers: newest, centre and oldest terms
  logic  flush;
  tap_t  tap_new;
  tap_t  tap_centre;
  // the pilot value is taken from the centre only
  /* verilator lint_off UNUSEDSIGNAL */
  tap_t  tap_old;
  /* verilator lint_on UNUSEDSIGNAL */
  meta_t meta_new;
  meta_t meta_centre;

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
      tap_new  <= s7_tap;
      meta_new <= meta[STAGES];
      if (meta[STAGES].carrier == '0) begin
        tap_centre  <= s7_tap;
        tap_old     <= s7_tap;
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
  localparam int unsigned OUT_STAGES = 10;

  logic                window_out;
  logic [OUT_STAGES:1] out_valid;

  assign window_out = flush || (valid[STAGES] && (meta[STAGES].carrier != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else if (clear) begin
      out_valid <= '0;
    end else begin
      out_valid <= {out_valid[OUT_STAGES-1:1], window_out};
    end
  end

  assign wr_valid = out_valid[OUT_STAGES];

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

  logic centre_edge;

  assign centre_edge = (meta_centre.carrier == '0) || meta_centre.last;

  // smoothed numerator over the denominator, written back to the bank
  logic wr_last;

  lgn_reest_solve #(
      .CFG    (CFG),
      .TERM_W (TERM_W),
      .POWER_W(POWER_W)
  ) u_solve (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (out_valid[OUT_STAGES-1:1]),
      .in_old       (tap_old.n),
      .in_new       (tap_new.n),
      .in_centre    (tap_centre.n),
      .in_den_old   (tap_old.d),
      .in_den_new   (tap_new.d),
      .in_den_centre(tap_centre.d),
      .in_edge      (centre_edge),
      .in_carrier   (meta_centre.carrier),
      .in_last      (meta_centre.last),
      .in_bank      (meta_centre.bank),
      .in_exponent  (meta_centre.exponent),
      .in_cos       (turn_cos(meta_centre.guard)),
      .in_sin       (turn_sin(meta_centre.guard)),
      .wr_h         (wr_h),
      .wr_bank      (wr_bank),
      .wr_addr      (wr_addr),
      .wr_exponent  (wr_exponent),
      .wr_last      (wr_last)
  );

  // the neighbours' virtual pilots alone against the pilot's own value, and
  // the next pass's noise variance
  virtual_t [NA-1:0] error_old;
  virtual_t [NA-1:0] error_new;
  pilot_t   [NA-1:0] error_pilot;

  assign error_old   = tap_old.u;
  assign error_new   = tap_new.u;
  assign error_pilot = tap_centre.g;

  lgn_reest_error #(
      .CFG    (CFG),
      .U_W    (U_W),
      .POWER_W(POWER_W),
      .G_W    (PILOT_W)
  ) u_error (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .in_valid      (out_valid[1]),
      .in_first      (meta_centre.carrier == '0),
      .in_interior   (meta_centre.pilot && !centre_edge),
      .in_old        (error_old),
      .in_new        (error_new),
      .in_power_old  (tap_old.p),
      .in_power_new  (tap_new.p),
      .in_pilot      (error_pilot),
      .in_cos        (turn_cos(meta_centre.guard)),
      .in_sin        (turn_sin(meta_centre.guard)),
      .write_last    (wr_valid && wr_last),
      .pass_noise_var(pass_noise_var),
      .next_noise_var(next_noise_var),
      .next_valid    (next_valid)
  );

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
  a_soft_power_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid[4] |-> s4_power < POWER_W'(4096));
`endif

endmodule
