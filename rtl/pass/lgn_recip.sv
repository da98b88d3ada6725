module lgn_recip (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,
    input  logic [15:0] mant,
    output logic [15:0] recip
);

  localparam int unsigned SEED_BITS = 6;

  // round(2^16 / (1 + (i + 0.5) / 64))
  localparam logic [15:0] SEED[64] = '{
      16'd65028,
      16'd64035,
      16'd63072,
      16'd62138,
      16'd61231,
      16'd60350,
      16'd59494,
      16'd58662,
      16'd57852,
      16'd57065,
      16'd56299,
      16'd55554,
      16'd54828,
      16'd54120,
      16'd53431,
      16'd52759,
      16'd52103,
      16'd51464,
      16'd50840,
      16'd50231,
      16'd49637,
      16'd49056,
      16'd48489,
      16'd47935,
      16'd47393,
      16'd46864,
      16'd46346,
      16'd45839,
      16'd45344,
      16'd44859,
      16'd44384,
      16'd43919,
      16'd43464,
      16'd43019,
      16'd42582,
      16'd42154,
      16'd41734,
      16'd41323,
      16'd40920,
      16'd40525,
      16'd40137,
      16'd39756,
      16'd39383,
      16'd39017,
      16'd38657,
      16'd38304,
      16'd37958,
      16'd37617,
      16'd37283,
      16'd36954,
      16'd36631,
      16'd36314,
      16'd36003,
      16'd35696,
      16'd35395,
      16'd35099,
      16'd34808,
      16'd34521,
      16'd34239,
      16'd33962,
      16'd33689,
      16'd33421,
      16'd33157,
      16'd32897
  };

  logic [15:0] mant_seed;
  logic [15:0] seed;
  logic [15:0] seed_newton;
  logic [31:0] product;
  logic [15:0] correction;
  logic [31:0] refined;

  // seed lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mant_seed <= '0;
      seed      <= '0;
    end else if (enable) begin
      mant_seed <= mant;
      seed      <= SEED[mant[14-:SEED_BITS]];
    end
  end

  // newton step, first product
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product     <= '0;
      seed_newton <= '0;
    end else if (enable) begin
      product     <= mant_seed * seed;
      seed_newton <= seed;
    end
  end

  // newton step, correction
  logic [15:0] correction_held;
  logic [15:0] seed_refine;

  assign correction = 16'((33'h1_0000_0000 - {1'b0, product}) >> 16);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correction_held <= '0;
      seed_refine     <= '0;
    end else if (enable) begin
      correction_held <= correction;
      seed_refine     <= seed_newton;
    end
  end

  // newton step, second product
  assign refined = (seed_refine * correction_held) >> 15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip <= '0;
    end else if (enable) begin
      recip <= (refined[31:16] != '0) ? 16'hffff : refined[15:0];
    end
  end

endmodule
