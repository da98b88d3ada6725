module lgn_pilot_timing
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic seed_valid,
    input logic seed_bank,

    input logic                      report_valid,
    input logic                      report_bank,
    input logic        [  SYM_W-1:0] report_sym,
    input logic                      report_bad,
    input logic signed [ANGLE_W-1:0] report_slope,
    input logic        [LOG2N_W-1:0] report_log2n,
    input logic                      report_final,

    output logic move_valid,
    output logic move_later,

    output drift_t [1:0] drift_rate,
    output logic         drift_busy
);

  // delay in 1/256 sample, from slope * N / (12 * 2^16), with 1/12 as 5461 / 2^16
  localparam int unsigned TWELFTH = 5461;
  localparam int unsigned DELAY_W = 16;
  localparam int unsigned PRODUCT_W = ANGLE_W + 14;
  localparam int signed HALF_SAMPLE = 128;
  localparam int unsigned FILTER_SHIFT = 3;

  typedef logic signed [DELAY_W-1:0] delay_t;

  logic active;
  logic signed [ANGLE_W-1:0] slope_ref;
  delay_t estimate;
  delay_t requested;
  logic [4:0] valid;
  logic [LOG2N_W-1:0] log2n;
  logic final_symbol;
  logic signed [ANGLE_W-1:0] change;
  logic signed [PRODUCT_W-1:0] product;
  delay_t delay;
  delay_t error;

  logic take;
  logic reference;

  // the signaling symbol, or the first good symbol after it, sets the reference
  assign take = report_valid && !report_bad;
  assign reference = report_sym == '0 || !active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      slope_ref <= '0;
      valid <= '0;
    end else if (clear) begin
      active <= 1'b0;
      valid  <= '0;
    end else begin
      valid <= {valid[3:0], take && !reference};
      if (report_valid && report_sym == '0) active <= !report_bad;
      else if (take) active <= 1'b1;
      if (take && reference) slope_ref <= report_slope;
    end
  end

  // the slope is measured in the reference window, so window moves do not reach it
  always_ff @(posedge clk) begin
    if (take) begin
      change <= report_slope - slope_ref;
      log2n <= report_log2n;
      final_symbol <= report_final;
    end
    product <= -(PRODUCT_W'(change) * PRODUCT_W'(TWELFTH));
    delay   <= DELAY_W'(product >>> (24 - 32'(log2n)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate <= '0;
      requested <= '0;
      move_valid <= 1'b0;
      move_later <= 1'b0;
      error <= '0;
    end else if (clear) begin
      estimate   <= '0;
      requested  <= '0;
      move_valid <= 1'b0;
    end else begin
      move_valid <= 1'b0;
      if (take && reference) begin
        estimate  <= '0;
        requested <= '0;
      end else if (valid[2]) begin
        estimate <= estimate + ((delay - estimate) >>> FILTER_SHIFT);
      end
      error <= estimate - (requested <<< 8);
      if (valid[4] && !final_symbol) begin
        if (error > delay_t'(HALF_SAMPLE)) begin
          move_valid <= 1'b1;
          move_later <= 1'b1;
          requested  <= requested + 1'b1;
        end else if (error < -delay_t'(HALF_SAMPLE)) begin
          move_valid <= 1'b1;
          move_later <= 1'b0;
          requested  <= requested - 1'b1;
        end
      end
    end
  end

  // Delay drift per carrier from the change of the slope since the frame's reference,
  // one rate per bank so that a new frame's reports never reach the streams of the frame
  // before. A rate of span 8 to 128 is taken when it lies between the bounds and it and
  // the rate of the span before each lie within a quarter of the one before them. A
  // delay that wanders under fading seldom passes over three spans, and then the rate
  // is 0.
  localparam int unsigned DRIFT_PRODUCT_W = ANGLE_W + 15;
  localparam int unsigned DRIFT_CHECK_LEVEL = 1;
  localparam int unsigned DRIFT_FIRST_LEVEL = 2;
  localparam int unsigned DRIFT_LAST_LEVEL = 7;
  localparam int signed DRIFT_FLOOR = 512;
  localparam int signed DRIFT_BOUND = 5120;

  typedef logic signed [DRIFT_W:0] drift_wide_t;

  logic [SYM_W-1:0] sym_ref;
  logic [SYM_W-1:0] span;
  logic span_ok;
  logic [DRIFT_LEVEL_W-1:0] span_level;
  logic drift_take;
  logic drift_pending;
  logic product_valid;
  logic drift_bank;
  logic signed [ANGLE_W-1:0] drift_change;
  logic [DRIFT_LEVEL_W-1:0] drift_shift;
  logic signed [DRIFT_PRODUCT_W-1:0] drift_product;
  logic signed [DRIFT_PRODUCT_W-1:0] product_held;
  logic [DRIFT_LEVEL_W-1:0] product_shift;
  logic product_bank;
  logic candidate_valid;
  logic candidate_bank;
  logic candidate_check;
  drift_t candidate;
  logic previous_valid;
  drift_t previous;
  drift_wide_t candidate_size;
  drift_wide_t candidate_step;
  logic candidate_ok;
  logic size_valid;
  logic size_first;
  logic size_check;
  logic candidate_agrees;
  logic previous_agreed;
  drift_wide_t size_held;
  drift_wide_t step_held;
  logic size_bank;
  drift_t size_rate;
  logic gate_valid;
  logic gate_ok;
  logic gate_bank;
  drift_t gate_rate;

  always_comb begin
    span = report_sym - sym_ref;
    span_ok = 1'b0;
    span_level = '0;
    for (int l = DRIFT_CHECK_LEVEL; l <= DRIFT_LAST_LEVEL; l++) begin
      if (span == SYM_W'(1 << l)) begin
        span_ok = 1'b1;
        span_level = DRIFT_LEVEL_W'(l);
      end
    end
    drift_take = take && !reference && span_ok;
  end

  assign drift_product = DRIFT_PRODUCT_W'(drift_change) * DRIFT_PRODUCT_W'(TWELFTH) +
      (DRIFT_PRODUCT_W'(1) <<< (5 + 32'(drift_shift)));

  always_comb begin
    drift_wide_t difference;
    candidate_size = candidate < 0 ? -drift_wide_t'(candidate) : drift_wide_t'(candidate);
    difference = drift_wide_t'(candidate) - drift_wide_t'(previous);
    candidate_step = difference < 0 ? -difference : difference;
    candidate_agrees = size_first && step_held <= (size_held >>> 2);
    candidate_ok = candidate_agrees && previous_agreed &&
        size_held >= drift_wide_t'(DRIFT_FLOOR) && size_held < drift_wide_t'(DRIFT_BOUND);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_ref <= '0;
      drift_pending <= 1'b0;
      product_valid <= 1'b0;
      candidate_valid <= 1'b0;
      size_valid <= 1'b0;
      gate_valid <= 1'b0;
      previous_valid <= 1'b0;
      previous_agreed <= 1'b0;
      drift_rate <= '0;
    end else if (clear) begin
      drift_pending <= 1'b0;
      product_valid <= 1'b0;
      candidate_valid <= 1'b0;
      size_valid <= 1'b0;
      gate_valid <= 1'b0;
      previous_valid <= 1'b0;
      previous_agreed <= 1'b0;
      drift_rate <= '0;
    end else begin
      drift_pending <= drift_take;
      product_valid <= drift_pending;
      candidate_valid <= product_valid;
      size_valid <= candidate_valid;
      gate_valid <= size_valid && !size_check;
      if (take && reference) begin
        sym_ref <= report_sym;
        previous_valid <= 1'b0;
        previous_agreed <= 1'b0;
      end else begin
        if (candidate_valid) previous_valid <= 1'b1;
        if (size_valid) previous_agreed <= candidate_agrees;
      end
      if (gate_valid) drift_rate[gate_bank] <= gate_ok ? gate_rate : '0;
      if (seed_valid) drift_rate[seed_bank] <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (drift_take) begin
      drift_change <= report_slope - slope_ref;
      drift_shift  <= span_level;
      drift_bank   <= report_bank;
    end
    if (drift_pending) begin
      product_held  <= drift_product;
      product_shift <= drift_shift;
      product_bank  <= drift_bank;
    end
    if (product_valid) begin
      candidate <= drift_t'(product_held >>> (6 + 32'(product_shift)));
      candidate_bank <= product_bank;
      candidate_check <= product_shift < DRIFT_LEVEL_W'(DRIFT_FIRST_LEVEL);
    end
    if (candidate_valid) begin
      previous   <= candidate;
      size_first <= previous_valid;
      size_check <= candidate_check;
      size_held  <= candidate_size;
      step_held  <= candidate_step;
      size_bank  <= candidate_bank;
      size_rate  <= candidate;
    end
    if (size_valid) begin
      gate_ok   <= candidate_ok;
      gate_bank <= size_bank;
      gate_rate <= size_rate;
    end
  end

  // a request waits while a report is on its way into the rate
  assign drift_busy = drift_take || drift_pending || product_valid || candidate_valid ||
      size_valid || gate_valid;

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) move_valid |=> !move_valid);

endmodule
