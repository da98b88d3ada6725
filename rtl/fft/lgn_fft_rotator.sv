module lgn_fft_rotator
  import lgn_pkg::*;
#(
    parameter int unsigned LOG2_N_MAX = 10,
    parameter int unsigned LOG2_DELAY = 2
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                advance,
    input  logic  [LOG2N_W-1:0] log2n,
    input  cplx_t               in_data,
    input  logic                in_sat,
    input  logic                in_mark,
    output cplx_t               out_data,
    output logic                out_sat,
    output logic                out_mark
);

  localparam int unsigned PosW = LOG2_N_MAX + 1;
  localparam int unsigned ExpoW = LOG2_DELAY + 2;
  localparam int unsigned TwFrac = 14;
  localparam int unsigned ProdW = 2 * DATA_W;
  localparam int unsigned AccW = ProdW + 1;
  localparam int unsigned LowW = DATA_W / 2;
  localparam int unsigned Latency = 4;
  localparam int unsigned LoneShift = LOG2_N_MAX - LOG2_DELAY - 1;
  localparam int unsigned PairShift = (LOG2_N_MAX >= LOG2_DELAY + 2) ? LOG2_N_MAX - LOG2_DELAY - 2 : 0;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [AccW-1:0] acc_t;

  // one product in two halves of the twiddle, the signed upper and the unsigned lower
  typedef struct packed {
    logic signed [DATA_W+LowW-1:0] high;
    logic signed [DATA_W+LowW:0]   low;
  } split_t;

  logic [PosW-1:0] count;
  logic [PosW-1:0] position;
  logic active;
  logic lone;
  logic [LOG2_DELAY-1:0] low;
  logic [1:0] upper;
  // the top bit is unused at the largest stage of an odd-sized build, which only runs as the lone stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ExpoW-1:0] power;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOG2_N_MAX-1:0] index;
  cplx_t twiddle;

  cplx_t held_data;
  cplx_t held_twiddle;
  split_t part_rr;
  split_t part_ii;
  split_t part_ri;
  split_t part_ir;
  logic split_sat;
  prod_t prod_rr;
  prod_t prod_ii;
  prod_t prod_ri;
  prod_t prod_ir;
  acc_t acc_re;
  acc_t acc_im;
  logic [1:0] part_sat;
  cplx_t rotated;
  logic held_sat;
  logic prod_sat;
  logic [Latency-1:0] mark_pipe;

  assign active = LOG2N_W'(LOG2_DELAY) < log2n;
  assign lone = log2n[0] && (LOG2N_W'(LOG2_DELAY + 1) == log2n);
  assign position = in_mark ? '0 : count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= '0;
    end else if (advance) begin
      count <= position + PosW'(1);
    end
  end

  // twiddle power n3 (k1 + 2 k2) after a radix-2^2 pair, n k1 after the lone stage
  assign low = position[LOG2_DELAY-1:0];
  assign upper = lone ? {1'b0, position[LOG2_DELAY]} : {position[LOG2_DELAY], position[LOG2_DELAY+1]};

  always_comb begin
    unique case (upper)
      2'd0: power = '0;
      2'd1: power = ExpoW'(low);
      2'd2: power = ExpoW'(low) << 1;
      default: power = (ExpoW'(low) << 1) + ExpoW'(low);
    endcase
  end

  // table index is the power in units of 2 pi / N_MAX
  always_comb begin
    if (!active) begin
      index = '0;
    end else if (lone) begin
      index = LOG2_N_MAX'(power) << LoneShift;
    end else begin
      index = LOG2_N_MAX'(power) << PairShift;
    end
  end

  lgn_fft_twiddle_rom #(
      .LOG2_N_MAX(LOG2_N_MAX)
  ) u_rom (
      .index  (index),
      .twiddle(twiddle)
  );

  function automatic split_t split_product(logic signed [DATA_W-1:0] data,
                                           logic signed [DATA_W-1:0] factor);
    split_t result;
    result.high = data * $signed(factor[DATA_W-1:LowW]);
    result.low  = data * $signed({1'b0, factor[LowW-1:0]});
    return result;
  endfunction

  function automatic prod_t join_product(split_t value);
    return (prod_t'(value.high) <<< LowW) + prod_t'(value.low);
  endfunction

  // table read, half products, whole products, then sum with rounding and saturation
  always_ff @(posedge clk) begin
    if (advance) begin
      held_data    <= in_data;
      held_twiddle <= twiddle;
      held_sat     <= in_sat;
      part_rr      <= split_product(held_data.re, held_twiddle.re);
      part_ii      <= split_product(held_data.im, held_twiddle.im);
      part_ri      <= split_product(held_data.re, held_twiddle.im);
      part_ir      <= split_product(held_data.im, held_twiddle.re);
      split_sat    <= held_sat;
      prod_rr      <= join_product(part_rr);
      prod_ii      <= join_product(part_ii);
      prod_ri      <= join_product(part_ri);
      prod_ir      <= join_product(part_ir);
      prod_sat     <= split_sat;
      out_data     <= rotated;
      out_sat      <= prod_sat || part_sat[0] || part_sat[1];
    end
  end

  assign acc_re = acc_t'(prod_rr) - acc_t'(prod_ii) + acc_t'(2 ** (TwFrac - 1));
  assign acc_im = acc_t'(prod_ri) + acc_t'(prod_ir) + acc_t'(2 ** (TwFrac - 1));

  function automatic logic [DATA_W:0] fit(acc_t value);
    acc_t shifted;
    logic over;
    shifted = value >>> TwFrac;
    over = (shifted > acc_t'(2 ** (DATA_W - 1) - 1)) || (shifted < -acc_t'(2 ** (DATA_W - 1)));
    if (over) begin
      return {1'b1, shifted[AccW-1], {(DATA_W - 1) {!shifted[AccW-1]}}};
    end
    return {1'b0, shifted[DATA_W-1:0]};
  endfunction

  assign {part_sat[0], rotated.re} = fit(acc_re);
  assign {part_sat[1], rotated.im} = fit(acc_im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_pipe <= '0;
    end else if (clear) begin
      mark_pipe <= '0;
    end else if (advance) begin
      mark_pipe <= {mark_pipe[Latency-2:0], in_mark};
    end
  end

  assign out_mark = mark_pipe[Latency-1];

`ifndef SYNTHESIS
  // the reset only disables the assertions here, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> !$isunknown(
      {clear, in_mark, log2n}
  ))
  else $error("rotator advanced with unknown control");

  size_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> log2n <= LOG2N_W'(LOG2_N_MAX))
  else $error("transform size above the build's maximum");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
