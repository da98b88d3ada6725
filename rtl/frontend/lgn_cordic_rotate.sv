module lgn_cordic_rotate
  import lgn_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                advance,
    input  logic                in_valid,
    input  cplx_t               in_sample,
    input  logic  [PHASE_W-1:0] in_phase,
    input  logic  [ SIDE_W-1:0] in_side,
    output logic                out_valid,
    output cplx_t               out_sample,
    output logic  [ SIDE_W-1:0] out_side
);

  localparam int unsigned ITER = 18;
  localparam int unsigned FRAC_W = 6;
  localparam int unsigned XY_W = DATA_W + 2 + FRAC_W;
  localparam int unsigned Z_W = 25;
  localparam int unsigned GAIN_W_C = 19;
  localparam int unsigned GAIN_FRAC = 18;
  localparam int unsigned LATENCY = ITER + 3;

  // 1/K for 18 iterations, 0.607253 x 2^18
  localparam logic signed [GAIN_W_C-1:0] GAIN_COMP = 19'sd159188;

  // atan(2^-i) in units of 2^-26 cycle
  localparam logic signed [Z_W-1:0] ATAN_TABLE[ITER] = '{
      25'sd8388608,
      25'sd4952084,
      25'sd2616545,
      25'sd1328199,
      25'sd666677,
      25'sd333664,
      25'sd166872,
      25'sd83441,
      25'sd41721,
      25'sd20861,
      25'sd10430,
      25'sd5215,
      25'sd2608,
      25'sd1304,
      25'sd652,
      25'sd326,
      25'sd163,
      25'sd81
  };

  localparam logic signed [XY_W-1:0] OUT_MAX = XY_W'((1 << (DATA_W - 1)) - 1);
  localparam logic signed [XY_W-1:0] OUT_MIN = -XY_W'(1 << (DATA_W - 1));

  logic signed [   XY_W-1:0] x_stage     [ ITER+1];
  logic signed [   XY_W-1:0] y_stage     [ ITER+1];
  logic signed [    Z_W-1:0] z_stage     [ ITER+1];
  logic        [LATENCY-1:0] valid_stage;
  logic        [ SIDE_W-1:0] side_stage  [LATENCY];

  // quadrant and residual
  logic        [PHASE_W-1:0] angle;
  logic        [        1:0] quadrant;
  logic        [PHASE_W-1:0] residual;
  logic signed [   XY_W-1:0] x_in;
  logic signed [   XY_W-1:0] y_in;

  always_comb begin
    angle    = -in_phase;
    quadrant = angle[PHASE_W-1-:2] + 2'(angle[PHASE_W-3]);
    residual = angle - {quadrant, {(PHASE_W - 2) {1'b0}}};
    x_in     = XY_W'(in_sample.re) <<< FRAC_W;
    y_in     = XY_W'(in_sample.im) <<< FRAC_W;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      z_stage[0] <= Z_W'($signed(residual) >>> (PHASE_W - 26));
      unique case (quadrant)
        2'd0: begin
          x_stage[0] <= x_in;
          y_stage[0] <= y_in;
        end
        2'd1: begin
          x_stage[0] <= -y_in;
          y_stage[0] <= x_in;
        end
        2'd2: begin
          x_stage[0] <= -x_in;
          y_stage[0] <= -y_in;
        end
        default: begin
          x_stage[0] <= y_in;
          y_stage[0] <= -x_in;
        end
      endcase
    end
  end

  // micro-rotations
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge clk) begin
      if (advance) begin
        if (!z_stage[i][Z_W-1]) begin
          x_stage[i+1] <= x_stage[i] - (y_stage[i] >>> i);
          y_stage[i+1] <= y_stage[i] + (x_stage[i] >>> i);
          z_stage[i+1] <= z_stage[i] - ATAN_TABLE[i];
        end else begin
          x_stage[i+1] <= x_stage[i] + (y_stage[i] >>> i);
          y_stage[i+1] <= y_stage[i] - (x_stage[i] >>> i);
          z_stage[i+1] <= z_stage[i] + ATAN_TABLE[i];
        end
      end
    end
  end

  // gain compensation, rounding and saturation
  // The gain is applied as a product by its upper bits and one by its low
  // GAIN_SPLIT bits with the rounding constant, joined in the output clock. Only
  // the low product's bits above GAIN_SPLIT reach the join, which gives the
  // same floor as the whole product.
  localparam int unsigned GAIN_SPLIT = 9;
  localparam int unsigned PART_W = XY_W + GAIN_W_C - GAIN_SPLIT + 1;
  localparam int unsigned SUM_W = PART_W + 1;
  localparam int unsigned ROUND_SHIFT = FRAC_W + GAIN_FRAC;
  localparam logic signed [PART_W-1:0] GAIN_HIGH = PART_W'(GAIN_COMP >>> GAIN_SPLIT);
  localparam logic signed [PART_W-1:0] GAIN_LOW = PART_W'(GAIN_COMP & ((1 << GAIN_SPLIT) - 1));
  localparam logic signed [PART_W-1:0] ROUND_HALF = PART_W'(1) <<< (ROUND_SHIFT - 1);

  logic signed [PART_W-1:0] x_high;
  logic signed [PART_W-1:0] x_low;
  logic signed [PART_W-1:0] y_high;
  logic signed [PART_W-1:0] y_low;

  always_ff @(posedge clk) begin
    if (advance) begin
      x_high <= PART_W'(x_stage[ITER]) * GAIN_HIGH;
      x_low  <= PART_W'(x_stage[ITER]) * GAIN_LOW + ROUND_HALF;
      y_high <= PART_W'(y_stage[ITER]) * GAIN_HIGH;
      y_low  <= PART_W'(y_stage[ITER]) * GAIN_LOW + ROUND_HALF;
    end
  end

  function automatic logic signed [DATA_W-1:0] round_sat(logic signed [PART_W-1:0] high,
                                                         logic signed [PART_W-1:0] low);
    logic signed [SUM_W-1:0] rounded;
    rounded = (SUM_W'(high) + SUM_W'(low >>> GAIN_SPLIT)) >>> (ROUND_SHIFT - GAIN_SPLIT);
    if (rounded > SUM_W'(OUT_MAX)) return OUT_MAX[DATA_W-1:0];
    if (rounded < SUM_W'(OUT_MIN)) return OUT_MIN[DATA_W-1:0];
    return rounded[DATA_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (advance) begin
      out_sample.re <= round_sat(x_high, x_low);
      out_sample.im <= round_sat(y_high, y_low);
    end
  end

  // valid and sideband
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_stage <= '0;
    end else if (clear) begin
      valid_stage <= '0;
    end else if (advance) begin
      valid_stage <= {valid_stage[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      side_stage[0] <= in_side;
      for (int i = 1; i < LATENCY; i++) begin
        side_stage[i] <= side_stage[i-1];
      end
    end
  end

  assign out_valid = valid_stage[LATENCY-1];
  assign out_side  = side_stage[LATENCY-1];

endmodule
