module lgn_pilot_timing
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                      report_valid,
    input logic        [  SYM_W-1:0] report_sym,
    input logic                      report_bad,
    input logic signed [ANGLE_W-1:0] report_slope,
    input logic        [LOG2N_W-1:0] report_log2n,
    input logic                      report_final,

    output logic move_valid,
    output logic move_later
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

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) move_valid |=> !move_valid);

endmodule
