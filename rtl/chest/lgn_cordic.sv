module lgn_cordic
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter bit VECTOR = 1'b0,
    parameter int unsigned USER_W = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      in_valid,
    input  cplx_t                     in,
    input  logic signed [ANGLE_W-1:0] in_angle,
    input  logic        [ USER_W-1:0] in_user,
    output logic                      out_valid,
    output cplx_t                     out,
    output logic signed [ANGLE_W-1:0] out_angle,
    output logic        [ USER_W-1:0] out_user
);

  localparam int unsigned STAGES = CORDIC_ITER + 1;
  localparam int unsigned PRODUCT_W = CORDIC_W + CORDIC_GAIN_W + 1;

  typedef logic signed [CORDIC_W-1:0] coord_t;

  logic [STAGES-1:0] valid;
  coord_t [STAGES-1:0] x;
  coord_t [STAGES-1:0] y;
  cordic_angle_t [STAGES-1:0] z;
  logic [STAGES-1:0][USER_W-1:0] user;

  // quadrant fold
  coord_t in_x;
  coord_t in_y;
  coord_t fold_x;
  coord_t fold_y;
  cordic_angle_t fold_z;

  assign in_x = coord_t'(in.re) <<< CORDIC_FRAC;
  assign in_y = coord_t'(in.im) <<< CORDIC_FRAC;

  always_comb begin
    fold_x = in_x;
    fold_y = in_y;
    fold_z = cordic_angle_t'(in_angle);
    if (VECTOR) begin
      if (in_x < 0 && in_y >= 0) begin
        fold_x = in_y;
        fold_y = -in_x;
        fold_z = cordic_angle_t'(QUARTER_TURN);
      end else if (in_x < 0) begin
        fold_x = -in_y;
        fold_y = in_x;
        fold_z = -cordic_angle_t'(QUARTER_TURN);
      end else begin
        fold_z = '0;
      end
    end else begin
      if (cordic_angle_t'(in_angle) > cordic_angle_t'(QUARTER_TURN)) begin
        fold_x = -in_y;
        fold_y = in_x;
        fold_z = cordic_angle_t'(in_angle) - cordic_angle_t'(QUARTER_TURN);
      end else if (cordic_angle_t'(in_angle) < -cordic_angle_t'(QUARTER_TURN)) begin
        fold_x = in_y;
        fold_y = -in_x;
        fold_z = cordic_angle_t'(in_angle) + cordic_angle_t'(QUARTER_TURN);
      end
    end
  end

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (clear) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  // micro-rotations
  always_ff @(posedge clk) begin
    x[0] <= fold_x;
    y[0] <= fold_y;
    z[0] <= fold_z;
    user[0] <= in_user;
    for (int i = 0; i < CORDIC_ITER; i++) begin
      logic turn_left;
      turn_left = VECTOR ? (y[i] < 0) : (z[i] >= 0);
      if (turn_left) begin
        x[i+1] <= x[i] - (y[i] >>> i);
        y[i+1] <= y[i] + (x[i] >>> i);
        z[i+1] <= z[i] - ATAN_TABLE[i];
      end else begin
        x[i+1] <= x[i] + (y[i] >>> i);
        y[i+1] <= y[i] - (x[i] >>> i);
        z[i+1] <= z[i] + ATAN_TABLE[i];
      end
      user[i+1] <= user[i];
    end
  end

  if (VECTOR) begin : g_vector
    assign out_valid = valid[STAGES-1];
    assign out_angle = z[STAGES-1][ANGLE_W-1:0];
    assign out_user = user[STAGES-1];
    assign out = '0;
  end else begin : g_rotate
    // gain correction, the constant split in two bytes over two clocks
    typedef logic signed [PRODUCT_W-1:0] product_t;

    localparam product_t GAIN_HIGH = product_t'(CORDIC_GAIN_INV) >>> 8;
    localparam product_t GAIN_LOW = product_t'(CORDIC_GAIN_INV) & product_t'(255);

    logic [2:0] tail_valid;
    product_t [1:0] high_part;
    product_t [1:0] low_part;
    product_t product_x;
    product_t product_y;
    logic [1:0][USER_W-1:0] tail_user;
    cplx_t result;
    logic [USER_W-1:0] result_user;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_valid <= '0;
      end else if (clear) begin
        tail_valid <= '0;
      end else begin
        tail_valid <= {tail_valid[1:0], valid[STAGES-1]};
      end
    end

    always_ff @(posedge clk) begin
      high_part[0] <= product_t'(x[STAGES-1]) * GAIN_HIGH;
      low_part[0] <= product_t'(x[STAGES-1]) * GAIN_LOW;
      high_part[1] <= product_t'(y[STAGES-1]) * GAIN_HIGH;
      low_part[1] <= product_t'(y[STAGES-1]) * GAIN_LOW;
      tail_user[0] <= user[STAGES-1];

      product_x <= (high_part[0] <<< 8) + low_part[0];
      product_y <= (high_part[1] <<< 8) + low_part[1];
      tail_user[1] <= tail_user[0];

      result.re <= saturate(
          (CH_W + 8)'((product_x + (product_t'(1) <<< (15 + CORDIC_FRAC))) >>> (16 + CORDIC_FRAC))
      );
      result.im <= saturate(
          (CH_W + 8)'((product_y + (product_t'(1) <<< (15 + CORDIC_FRAC))) >>> (16 + CORDIC_FRAC))
      );
      result_user <= tail_user[1];
    end

    assign out_valid = tail_valid[2];
    assign out = result;
    assign out_user = result_user;
    assign out_angle = '0;
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_angle));

endmodule
