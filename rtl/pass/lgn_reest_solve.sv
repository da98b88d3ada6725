module lgn_reest_solve
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter int unsigned TERM_W = 31,
    parameter int unsigned POWER_W = 17,
    localparam int unsigned NA = CFG.num_ant,
    localparam int unsigned ADDR_W = $clog2(CFG.n_max),
    localparam int unsigned TRIG_W = 16,
    localparam int unsigned STEPS = 9
) (
    input  logic                                      clk,
    // the assertions sample rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [      STEPS:1]               step,
    input  logic        [       NA-1:0][2*TERM_W-1:0] in_old,
    input  logic        [       NA-1:0][2*TERM_W-1:0] in_new,
    input  logic        [       NA-1:0][2*TERM_W-1:0] in_centre,
    input  logic        [    POWER_W:0]               in_den_old,
    input  logic        [    POWER_W:0]               in_den_new,
    input  logic        [    POWER_W:0]               in_den_centre,
    input  logic                                      in_edge,
    input  logic        [CARRIER_W-1:0]               in_carrier,
    input  logic                                      in_last,
    input  logic                                      in_bank,
    input  logic signed [    EXP_W-1:0]               in_exponent,
    input  logic        [   TRIG_W-1:0]               in_cos,
    input  logic        [   TRIG_W-1:0]               in_sin,
    output chan_t       [       NA-1:0]               wr_h,
    output logic                                      wr_bank,
    output logic        [   ADDR_W-1:0]               wr_addr,
    output logic signed [    EXP_W-1:0]               wr_exponent,
    output logic                                      wr_last
);

  localparam int unsigned DEN_W = POWER_W + 2;
  localparam int unsigned TRIG_HALF = TRIG_W / 2;
  localparam int unsigned PAIR_W = TERM_W + 1;
  localparam int unsigned PAIR_HALF = PAIR_W / 2;
  localparam int unsigned HIGH_W = PAIR_HALF + TRIG_HALF + 1;
  localparam int unsigned LOW_W = PAIR_HALF + TRIG_HALF;
  localparam int unsigned UPPER_W = HIGH_W + TRIG_HALF + 1;
  localparam int unsigned LOWER_W = PAIR_HALF + TRIG_W + 1;
  localparam int unsigned SPLIT_W = LOWER_W + 1;
  localparam int unsigned NUM_W = 34;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned RECIP_HALF = RECIP_W / 2;
  localparam int unsigned NUM_HALF = NUM_W / 2;
  localparam int unsigned QHIGH_W = NUM_HALF + RECIP_HALF + 2;
  localparam int unsigned QLOW_W = NUM_HALF + RECIP_HALF + 1;
  localparam int unsigned QUPPER_W = NUM_HALF + RECIP_W + 1;
  localparam int unsigned QLOWER_W = NUM_HALF + RECIP_W;
  localparam int unsigned SCALED_W = QUPPER_W + NUM_HALF - 15 + 1;
  localparam int unsigned LEAD_W = 5;

  localparam logic signed [CH_W-1:0] H_MAX = CH_W'(32767);
  localparam logic signed [CH_W-1:0] H_MIN = -CH_W'(32768);

  typedef struct packed {
    logic signed [TERM_W-1:0] im;
    logic signed [TERM_W-1:0] re;
  } term_t;

  typedef struct packed {
    logic [CARRIER_W-1:0]    carrier;
    logic                    last;
    logic                    bank;
    logic signed [EXP_W-1:0] exponent;
  } write_meta_t;

  term_t [NA-1:0] old_term;
  term_t [NA-1:0] new_term;
  term_t [NA-1:0] centre_term;

  assign old_term    = in_old;
  assign new_term    = in_new;
  assign centre_term = in_centre;

  typedef struct packed {
    logic signed [PAIR_W-1:0] im;
    logic signed [PAIR_W-1:0] re;
  } pair_t;

  // sum and difference of the neighbours, and the denominator
  logic                     w1_edge;
  pair_t       [    NA-1:0] w1_sum;
  pair_t       [    NA-1:0] w1_diff;
  term_t       [    NA-1:0] w1_centre;
  logic        [ DEN_W-1:0] w1_den;
  write_meta_t              w1_meta;
  logic        [TRIG_W-1:0] w1_cos;
  logic        [TRIG_W-1:0] w1_sin;


  always_ff @(posedge clk) begin
    if (step[1]) begin
      for (int a = 0; a < NA; a++) begin
        w1_sum[a].re  <= PAIR_W'(old_term[a].re) + PAIR_W'(new_term[a].re);
        w1_sum[a].im  <= PAIR_W'(old_term[a].im) + PAIR_W'(new_term[a].im);
        w1_diff[a].re <= PAIR_W'(new_term[a].re) - PAIR_W'(old_term[a].re);
        w1_diff[a].im <= PAIR_W'(new_term[a].im) - PAIR_W'(old_term[a].im);
      end
      w1_edge <= in_edge;
      w1_centre <= centre_term;
      w1_den <= in_edge ? DEN_W'(in_den_centre) : DEN_W'(in_den_old) + DEN_W'(in_den_new);
      w1_meta <= '{carrier: in_carrier, last: in_last, bank: in_bank, exponent: in_exponent};
      w1_cos <= in_cos;
      w1_sin <= in_sin;
    end
  end

  // normalized denominator into the reciprocal
  logic [ LEAD_W-1:0] den_lead;
  logic [RECIP_W-1:0] den_mant;
  logic [RECIP_W-1:0] recip;

  always_comb begin
    den_lead = '0;
    for (int b = 0; b < DEN_W; b++) if (w1_den[b]) den_lead = LEAD_W'(b);
    den_mant = RECIP_W'({w1_den, 15'b0} >> den_lead);
  end

  lgn_recip u_recip (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .mant  (den_mant),
      .recip (recip)
  );

  // turn products, as partial products of the halves of each value and the
  // bytes of the sine and cosine
  typedef struct packed {
    logic signed [HIGH_W-1:0] high_high;
    logic signed [HIGH_W-1:0] high_low;
    logic [LOW_W-1:0]         low_high;
    logic [LOW_W-1:0]         low_low;
  } parts_t;

  typedef struct packed {
    parts_t sum_cos_re;
    parts_t sum_cos_im;
    parts_t diff_sin_re;
    parts_t diff_sin_im;
  } turn_parts_t;

  function automatic parts_t split_product(logic signed [PAIR_W-1:0] value,
                                           logic [TRIG_W-1:0] factor);
    logic signed [PAIR_HALF:0] upper;
    logic        [PAIR_HALF:0] lower;
    logic signed [TRIG_HALF:0] factor_high;
    logic signed [TRIG_HALF:0] factor_low;
    parts_t                    parts;
    upper           = $signed({value[PAIR_W-1], value[PAIR_W-1:PAIR_HALF]});
    lower           = {1'b0, value[PAIR_HALF-1:0]};
    factor_high     = $signed({1'b0, factor[TRIG_W-1:TRIG_HALF]});
    factor_low      = $signed({1'b0, factor[TRIG_HALF-1:0]});
    parts.high_high = HIGH_W'(upper) * HIGH_W'(factor_high);
    parts.high_low  = HIGH_W'(upper) * HIGH_W'(factor_low);
    parts.low_high  = LOW_W'(lower) * LOW_W'(factor_high);
    parts.low_low   = LOW_W'(lower) * LOW_W'(factor_low);
    return parts;
  endfunction

  turn_parts_t [    NA-1:0] w2_parts;
  logic                     w2_edge;
  term_t       [    NA-1:0] w2_centre;
  logic        [LEAD_W-1:0] w2_lead;
  write_meta_t              w2_meta;

  always_ff @(posedge clk) begin
    if (step[2]) begin
      for (int a = 0; a < NA; a++) begin
        w2_parts[a].sum_cos_re  <= split_product(w1_sum[a].re, w1_cos);
        w2_parts[a].sum_cos_im  <= split_product(w1_sum[a].im, w1_cos);
        w2_parts[a].diff_sin_re <= split_product(w1_diff[a].re, w1_sin);
        w2_parts[a].diff_sin_im <= split_product(w1_diff[a].im, w1_sin);
      end
      w2_edge   <= w1_edge;
      w2_centre <= w1_centre;
      w2_lead   <= den_lead;
      w2_meta   <= w1_meta;
    end
  end

  // each product as an upper part in units of 2^PAIR_HALF and a lower part
  typedef struct packed {
    logic signed [UPPER_W-1:0] upper;
    logic [LOWER_W-1:0]        lower;
  } product_t;

  typedef struct packed {
    product_t sum_cos_re;
    product_t sum_cos_im;
    product_t diff_sin_re;
    product_t diff_sin_im;
  } turn_products_t;

  function automatic product_t join_parts(parts_t parts, logic [LOWER_W-1:0] offset);
    product_t product;
    product.upper = (UPPER_W'(parts.high_high) <<< TRIG_HALF) + UPPER_W'(parts.high_low);
    product.lower = (LOWER_W'(parts.low_high) << TRIG_HALF) + LOWER_W'(parts.low_low) + offset;
    return product;
  endfunction

  turn_products_t [    NA-1:0] w3_products;
  logic                        w3_edge;
  term_t          [    NA-1:0] w3_centre;
  logic           [LEAD_W-1:0] w3_lead;
  write_meta_t                 w3_meta;

  // the rounding constant of the turn rides on the lower part of the cosine product
  always_ff @(posedge clk) begin
    if (step[3]) begin
      for (int a = 0; a < NA; a++) begin
        w3_products[a].sum_cos_re  <= join_parts(w2_parts[a].sum_cos_re, LOWER_W'(1 << 14));
        w3_products[a].sum_cos_im  <= join_parts(w2_parts[a].sum_cos_im, LOWER_W'(1 << 14));
        w3_products[a].diff_sin_re <= join_parts(w2_parts[a].diff_sin_re, '0);
        w3_products[a].diff_sin_im <= join_parts(w2_parts[a].diff_sin_im, '0);
      end
      w3_edge   <= w2_edge;
      w3_centre <= w2_centre;
      w3_lead   <= w2_lead;
      w3_meta   <= w2_meta;
    end
  end

  // turned sum, as upper and lower parts
  typedef struct packed {
    logic signed [NUM_W-1:0]   upper;
    logic signed [SPLIT_W-1:0] lower;
  } turned_t;

  turned_t     [    NA-1:0] w4_re;
  turned_t     [    NA-1:0] w4_im;
  logic                     w4_edge;
  term_t       [    NA-1:0] w4_centre;
  logic        [LEAD_W-1:0] w4_lead;
  write_meta_t              w4_meta;

  always_ff @(posedge clk) begin
    if (step[4]) begin
      for (int a = 0; a < NA; a++) begin
        w4_re[a].upper <= NUM_W'(w3_products[a].sum_cos_re.upper)
                          - NUM_W'(w3_products[a].diff_sin_im.upper);
        w4_re[a].lower <= SPLIT_W'(w3_products[a].sum_cos_re.lower)
                          - SPLIT_W'(w3_products[a].diff_sin_im.lower);
        w4_im[a].upper <= NUM_W'(w3_products[a].sum_cos_im.upper)
                          + NUM_W'(w3_products[a].diff_sin_re.upper);
        w4_im[a].lower <= SPLIT_W'(w3_products[a].sum_cos_im.lower)
                          + SPLIT_W'(w3_products[a].diff_sin_re.lower);
      end
      w4_edge   <= w3_edge;
      w4_centre <= w3_centre;
      w4_lead   <= w3_lead;
      w4_meta   <= w3_meta;
    end
  end

  // numerator, the turned sum or the edge carrier's own term
  typedef struct packed {
    logic signed [NUM_W-1:0] im;
    logic signed [NUM_W-1:0] re;
  } num_t;

  function automatic logic signed [NUM_W-1:0] turned(turned_t value);
    return (value.upper <<< (PAIR_HALF - 15)) + NUM_W'(value.lower >>> 15);
  endfunction

  num_t        [    NA-1:0] w5_num;
  logic        [LEAD_W-1:0] w5_lead;
  write_meta_t              w5_meta;

  always_ff @(posedge clk) begin
    if (step[5]) begin
      for (int a = 0; a < NA; a++) begin
        w5_num[a].re <= w4_edge ? NUM_W'(w4_centre[a].re) : turned(w4_re[a]);
        w5_num[a].im <= w4_edge ? NUM_W'(w4_centre[a].im) : turned(w4_im[a]);
      end
      w5_lead <= w4_lead;
      w5_meta <= w4_meta;
    end
  end

  // quotient, as partial products of the halves of the numerator and the bytes
  // of the reciprocal
  typedef struct packed {
    logic signed [QHIGH_W-1:0] high_high;
    logic signed [QHIGH_W-1:0] high_low;
    logic [QLOW_W-1:0]         low_high;
    logic [QLOW_W-1:0]         low_low;
  } quotient_parts_t;

  function automatic quotient_parts_t quotient_split(logic signed [NUM_W-1:0] value,
                                                     logic [RECIP_W-1:0] factor);
    logic signed     [NUM_HALF-1:0] upper;
    logic            [  NUM_HALF:0] lower;
    logic signed     [RECIP_HALF:0] factor_high;
    logic signed     [RECIP_HALF:0] factor_low;
    quotient_parts_t                parts;
    upper           = $signed(value[NUM_W-1:NUM_HALF]);
    lower           = {1'b0, value[NUM_HALF-1:0]};
    factor_high     = $signed({1'b0, factor[RECIP_W-1:RECIP_HALF]});
    factor_low      = $signed({1'b0, factor[RECIP_HALF-1:0]});
    parts.high_high = QHIGH_W'(upper) * QHIGH_W'(factor_high);
    parts.high_low  = QHIGH_W'(upper) * QHIGH_W'(factor_low);
    parts.low_high  = QLOW_W'(lower) * QLOW_W'(factor_high);
    parts.low_low   = QLOW_W'(lower) * QLOW_W'(factor_low);
    return parts;
  endfunction

  quotient_parts_t [    NA-1:0] w6_re;
  quotient_parts_t [    NA-1:0] w6_im;
  logic            [LEAD_W-1:0] w6_lead;
  write_meta_t                  w6_meta;

  always_ff @(posedge clk) begin
    if (step[6]) begin
      for (int a = 0; a < NA; a++) begin
        w6_re[a] <= quotient_split(w5_num[a].re, recip);
        w6_im[a] <= quotient_split(w5_num[a].im, recip);
      end
      w6_lead <= w5_lead;
      w6_meta <= w5_meta;
    end
  end

  // upper part in units of 2^NUM_HALF and lower part of each quotient
  typedef struct packed {
    logic signed [QUPPER_W-1:0] upper;
    logic [QLOWER_W-1:0]        lower;
  } quotient_t;

  function automatic quotient_t quotient_join(quotient_parts_t parts);
    quotient_t quotient;
    quotient.upper = (QUPPER_W'(parts.high_high) <<< RECIP_HALF) + QUPPER_W'(parts.high_low);
    quotient.lower = (QLOWER_W'(parts.low_high) << RECIP_HALF) + QLOWER_W'(parts.low_low);
    return quotient;
  endfunction

  quotient_t   [    NA-1:0] w7_re;
  quotient_t   [    NA-1:0] w7_im;
  logic        [LEAD_W-1:0] w7_lead;
  write_meta_t              w7_meta;

  always_ff @(posedge clk) begin
    if (step[7]) begin
      for (int a = 0; a < NA; a++) begin
        w7_re[a] <= quotient_join(w6_re[a]);
        w7_im[a] <= quotient_join(w6_im[a]);
      end
      w7_lead <= w6_lead;
      w7_meta <= w6_meta;
    end
  end

  // quotient over 2^15, exact as the rounding shift is 16 or more
  function automatic logic signed [SCALED_W-1:0] quotient_scaled(quotient_t quotient);
    return (SCALED_W'(quotient.upper) <<< (NUM_HALF - 15)) + SCALED_W'(quotient.lower >> 15);
  endfunction

  logic signed [SCALED_W-1:0] w8_re   [NA];
  logic signed [SCALED_W-1:0] w8_im   [NA];
  logic        [  LEAD_W-1:0] w8_lead;
  write_meta_t                w8_meta;

  always_ff @(posedge clk) begin
    if (step[8]) begin
      for (int a = 0; a < NA; a++) begin
        w8_re[a] <= quotient_scaled(w7_re[a]);
        w8_im[a] <= quotient_scaled(w7_im[a]);
      end
      w8_lead <= w7_lead;
      w8_meta <= w7_meta;
    end
  end

  // rounding by 2^(1 + L) and saturation, with the limits read from the value
  // before rounding
  function automatic logic signed [CH_W-1:0] scale_clamp(logic signed [SCALED_W-1:0] value,
                                                         logic [LEAD_W-1:0] lead);
    logic signed [     SCALED_W-1:0] shifted;
    logic                            negative;
    logic        [SCALED_W-CH_W-2:0] upper;
    logic        [         CH_W-1:0] lower;
    shifted  = value >>> lead;
    negative = shifted[SCALED_W-1];
    upper    = shifted[SCALED_W-2:CH_W];
    lower    = shifted[CH_W-1:0];
    if (!negative && ((|upper) || (&lower))) return CH_W'(H_MAX);
    if (negative && !(&upper) && !((&upper[SCALED_W-CH_W-2:1]) && !upper[0] && (&lower)))
      return CH_W'(H_MIN);
    return shifted[CH_W:1] + CH_W'(shifted[0]);
  endfunction

  always_ff @(posedge clk) begin
    if (step[9]) begin
      for (int a = 0; a < NA; a++) begin
        wr_h[a].re <= scale_clamp(w8_re[a], w8_lead);
        wr_h[a].im <= scale_clamp(w8_im[a], w8_lead);
      end
      wr_bank     <= w8_meta.bank;
      wr_addr     <= ADDR_W'(w8_meta.carrier);
      wr_exponent <= w8_meta.exponent;
      wr_last     <= w8_meta.last;
    end
  end

`ifndef SYNTHESIS
  // assertions
  a_denominator_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    step[2] |-> (w1_den >= DEN_W'(1024)) && (w1_den < DEN_W'(1 << 13)));
`endif

endmodule
