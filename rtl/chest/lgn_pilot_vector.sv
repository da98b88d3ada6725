module lgn_pilot_vector
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter int unsigned USER_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic               start,
    input cplx_t              in,
    input logic  [USER_W-1:0] in_user,

    output logic                      done,
    output logic signed [ANGLE_W-1:0] angle,
    output logic        [ USER_W-1:0] out_user
);

  typedef logic signed [CORDIC_W-1:0] coord_t;

  // the step counter reaches 15, so the table is padded to 16 entries
  localparam cordic_angle_t [15:0] ATAN_PADDED = {
    cordic_angle_t'(0), cordic_angle_t'(0), ATAN_TABLE
  };

  logic busy;
  logic [3:0] step;
  coord_t x;
  coord_t y;
  cordic_angle_t z;
  coord_t in_x;
  coord_t in_y;

  assign in_x = coord_t'(in.re) <<< CORDIC_FRAC;
  assign in_y = coord_t'(in.im) <<< CORDIC_FRAC;

  // the vectoring of the pipelined CORDIC, one micro-rotation per clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
      done <= 1'b0;
    end else if (clear) begin
      busy <= 1'b0;
      step <= '0;
      done <= 1'b0;
    end else begin
      done <= busy && step == 4'(CORDIC_ITER - 1);
      if (start) begin
        busy <= 1'b1;
        step <= '0;
      end else if (busy) begin
        step <= step + 1'b1;
        if (step == 4'(CORDIC_ITER - 1)) busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      out_user <= in_user;
      if (in_x < 0 && in_y >= 0) begin
        x <= in_y;
        y <= -in_x;
        z <= cordic_angle_t'(QUARTER_TURN);
      end else if (in_x < 0) begin
        x <= -in_y;
        y <= in_x;
        z <= -cordic_angle_t'(QUARTER_TURN);
      end else begin
        x <= in_x;
        y <= in_y;
        z <= '0;
      end
    end else if (busy) begin
      if (y < 0) begin
        x <= x - (y >>> step);
        y <= y + (x >>> step);
        z <= z - ATAN_PADDED[step];
      end else begin
        x <= x + (y >>> step);
        y <= y - (x >>> step);
        z <= z + ATAN_PADDED[step];
      end
    end
  end

  assign angle = z[ANGLE_W-1:0];

  // checks
  assert property (@(posedge clk) disable iff (!rst_n || clear) start |-> !busy);

endmodule
