module lgn_cordic_vector
  import lgn_pkg::*;
#(
    parameter int unsigned IN_W = 18
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_re,
    input  logic signed [   IN_W-1:0] in_im,
    output logic                      out_valid,
    output logic signed [ANGLE_W-1:0] out_angle
);

  localparam int unsigned ITER = 16;
  localparam int unsigned XY_W = IN_W + 2;
  localparam int unsigned Z_FRAC = 4;
  localparam int unsigned Z_W = ANGLE_W + Z_FRAC + 1;
  localparam int unsigned LATENCY = ITER + 2;

  // atan(2^-i) with pi = 2^19
  localparam logic signed [Z_W-1:0] ATAN_TABLE[ITER] = '{
      21'sd131072,
      21'sd77376,
      21'sd40884,
      21'sd20753,
      21'sd10417,
      21'sd5213,
      21'sd2607,
      21'sd1304,
      21'sd652,
      21'sd326,
      21'sd163,
      21'sd81,
      21'sd41,
      21'sd20,
      21'sd10,
      21'sd5
  };

  localparam logic signed [Z_W-1:0] HALF_TURN = Z_W'(1) <<< (ANGLE_W + Z_FRAC - 1);

  logic signed [   XY_W-1:0] x_stage     [ITER+1];
  logic signed [   XY_W-1:0] y_stage     [ITER+1];
  logic signed [    Z_W-1:0] z_stage     [ITER+1];
  logic        [LATENCY-1:0] valid_stage;

  // left half plane turned by pi
  always_ff @(posedge clk) begin
    if (in_re < 0) begin
      x_stage[0] <= -XY_W'(in_re);
      y_stage[0] <= -XY_W'(in_im);
      z_stage[0] <= HALF_TURN;
    end else begin
      x_stage[0] <= XY_W'(in_re);
      y_stage[0] <= XY_W'(in_im);
      z_stage[0] <= '0;
    end
  end

  // micro-rotations toward the real axis
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge clk) begin
      if (!y_stage[i][XY_W-1]) begin
        x_stage[i+1] <= x_stage[i] + (y_stage[i] >>> i);
        y_stage[i+1] <= y_stage[i] - (x_stage[i] >>> i);
        z_stage[i+1] <= z_stage[i] + ATAN_TABLE[i];
      end else begin
        x_stage[i+1] <= x_stage[i] - (y_stage[i] >>> i);
        y_stage[i+1] <= y_stage[i] + (x_stage[i] >>> i);
        z_stage[i+1] <= z_stage[i] - ATAN_TABLE[i];
      end
    end
  end

  // round to the angle width, wrapping at pi
  always_ff @(posedge clk) begin
    out_angle <= ANGLE_W'((z_stage[ITER] + Z_W'(1 << (Z_FRAC - 1))) >>> Z_FRAC);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_stage <= '0;
    end else if (clear) begin
      valid_stage <= '0;
    end else begin
      valid_stage <= {valid_stage[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_stage[LATENCY-1];

endmodule
