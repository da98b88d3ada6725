module lgn_pilot_phasor
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                      start,
    input logic signed [ANGLE_W-1:0] angle,

    output logic  done,
    output cplx_t phasor
);

  typedef logic signed [CORDIC_W-1:0] coord_t;
  typedef logic signed [CORDIC_W+CORDIC_GAIN_W:0] gain_product_t;

  // the step counter reaches 15, so the table is padded to 16 entries
  localparam cordic_angle_t [15:0] ATAN_PADDED = {
    cordic_angle_t'(0), cordic_angle_t'(0), ATAN_TABLE
  };

  typedef enum logic [2:0] {
    PHASOR_IDLE,
    PHASOR_TURN,
    PHASOR_GAIN,
    PHASOR_SUM,
    PHASOR_ROUND
  } phasor_state_e;

  phasor_state_e state;
  logic [3:0] step;
  coord_t x;
  coord_t y;
  cordic_angle_t z;
  gain_product_t product_x;
  gain_product_t product_y;
  gain_product_t upper_x;
  gain_product_t upper_y;
  gain_product_t lower_x;
  gain_product_t lower_y;

  // the gain constant in two bytes, one narrow product each
  localparam gain_product_t GAIN_HIGH = gain_product_t'(CORDIC_GAIN_INV) >>> 8;
  localparam gain_product_t GAIN_LOW = gain_product_t'(CORDIC_GAIN_INV) & gain_product_t'(255);

  // the unit vector turned by the angle, as the pipelined rotator would turn it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PHASOR_IDLE;
      step  <= '0;
      done  <= 1'b0;
    end else if (clear) begin
      state <= PHASOR_IDLE;
      done  <= 1'b0;
    end else begin
      done <= state == PHASOR_ROUND;
      unique case (state)
        PHASOR_IDLE: begin
          step <= '0;
          if (start) state <= PHASOR_TURN;
        end
        PHASOR_TURN: begin
          step <= step + 1'b1;
          if (step == 4'(CORDIC_ITER - 1)) state <= PHASOR_GAIN;
        end
        PHASOR_GAIN: state <= PHASOR_SUM;
        PHASOR_SUM: state <= PHASOR_ROUND;
        PHASOR_ROUND: state <= PHASOR_IDLE;
        default: state <= PHASOR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (state)
      PHASOR_IDLE: begin
        if (cordic_angle_t'(angle) > cordic_angle_t'(QUARTER_TURN)) begin
          x <= '0;
          y <= coord_t'(PHASOR_ONE) <<< CORDIC_FRAC;
          z <= cordic_angle_t'(angle) - cordic_angle_t'(QUARTER_TURN);
        end else if (cordic_angle_t'(angle) < -cordic_angle_t'(QUARTER_TURN)) begin
          x <= '0;
          y <= -(coord_t'(PHASOR_ONE) <<< CORDIC_FRAC);
          z <= cordic_angle_t'(angle) + cordic_angle_t'(QUARTER_TURN);
        end else begin
          x <= coord_t'(PHASOR_ONE) <<< CORDIC_FRAC;
          y <= '0;
          z <= cordic_angle_t'(angle);
        end
      end
      PHASOR_TURN: begin
        if (z >= 0) begin
          x <= x - (y >>> step);
          y <= y + (x >>> step);
          z <= z - ATAN_PADDED[step];
        end else begin
          x <= x + (y >>> step);
          y <= y - (x >>> step);
          z <= z + ATAN_PADDED[step];
        end
      end
      PHASOR_SUM: begin
        product_x <= (upper_x <<< 8) + lower_x;
        product_y <= (upper_y <<< 8) + lower_y;
      end
      PHASOR_ROUND: begin
        phasor.re <= saturate(
            (CH_W + 8)'((product_x + (gain_product_t'(1) <<< (15 + CORDIC_FRAC))
                                           ) >>> (16 + CORDIC_FRAC))
        );
        phasor.im <= saturate(
            (CH_W + 8)'((product_y + (gain_product_t'(1) <<< (15 + CORDIC_FRAC))
                                           ) >>> (16 + CORDIC_FRAC))
        );
      end
      default: ;
    endcase
  end

  // The gain products are formed in every clock, to keep the state out of their paths.
  // x and y hold still from PHASOR_GAIN on, so PHASOR_SUM finds the right ones.
  always_ff @(posedge clk) begin
    upper_x <= gain_product_t'(x) * GAIN_HIGH;
    lower_x <= gain_product_t'(x) * GAIN_LOW;
    upper_y <= gain_product_t'(y) * GAIN_HIGH;
    lower_y <= gain_product_t'(y) * GAIN_LOW;
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n || clear) start |-> state == PHASOR_IDLE);
  assert property (@(posedge clk) disable iff (!rst_n || clear) start |-> !$isunknown(angle));

endmodule
