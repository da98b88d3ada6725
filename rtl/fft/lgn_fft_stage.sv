module lgn_fft_stage
  import lgn_pkg::*;
#(
    parameter int unsigned LOG2_N_MAX = 10,
    parameter int unsigned LOG2_DELAY = 0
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

  localparam int unsigned Delay = 2 ** LOG2_DELAY;
  localparam int unsigned PosW = LOG2_N_MAX + 1;
  localparam int unsigned SumW = DATA_W + 2;
  localparam int unsigned ElemW = 2 * DATA_W + 1;

  typedef logic signed [SumW-1:0] wide_t;

  logic [PosW-1:0] count;
  logic [PosW-1:0] position;
  logic armed;
  logic active;
  logic lone;
  logic role_active;
  logic role_lone;
  logic [PosW-1:0] next_count;
  logic turn;
  logic rotate;
  logic [3:0] halving;
  logic second_half;

  wide_t a_re;
  wide_t a_im;
  wide_t b_re;
  wide_t b_im;
  cplx_t sum;
  cplx_t diff;
  logic sum_sat;
  logic diff_sat;
  logic [3:0] part_sat;

  cplx_t stored_data;
  logic stored_sat;
  cplx_t next_out;
  logic next_sat;
  cplx_t feed_data;
  logic feed_sat;

  // Stage role for this frame size, registered for the datapath. The size
  // only changes while the pipeline is empty, several clocks before a new
  // block reaches a stage. The halving flag is kept once per butterfly
  // output, because one flop would drive the carry in and the shift select
  // of all four adders.
  assign active = LOG2N_W'(LOG2_DELAY) < log2n;
  assign lone   = log2n[0] && (LOG2N_W'(LOG2_DELAY + 1) == log2n);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role_active <= 1'b0;
      role_lone   <= 1'b0;
      halving     <= '0;
    end else begin
      role_active <= active;
      role_lone   <= lone;
      halving     <= {4{(LOG2_DELAY % 2 == 1) || lone}};
    end
  end

  assign position = in_mark ? '0 : count;
  assign second_half = position[LOG2_DELAY];
  assign next_count = position + PosW'(1);

  // the -j select is decoded from the next count a clock early, so that only
  // the block marker is left in front of the adders
  assign rotate = (LOG2_DELAY % 2 == 0) && !role_lone && !in_mark && turn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      turn  <= 1'b0;
      armed <= 1'b0;
    end else if (clear) begin
      count <= '0;
      turn  <= 1'b0;
      armed <= 1'b0;
    end else if (advance) begin
      count <= next_count;
      turn  <= next_count[LOG2_DELAY+1] && next_count[LOG2_DELAY];
      if (in_mark && role_active) begin
        armed <= 1'b1;
      end else if (position == PosW'(Delay)) begin
        armed <= 1'b0;
      end
    end
  end

  // butterfly, with -j on the lower input where the radix-2^2 split asks for it
  assign a_re = wide_t'(stored_data.re);
  assign a_im = wide_t'(stored_data.im);
  assign b_re = rotate ? wide_t'(in_data.im) : wide_t'(in_data.re);
  assign b_im = rotate ? -wide_t'(in_data.re) : wide_t'(in_data.im);

  // the rounding one of a halving part enters its adder as the carry in
  function automatic logic [DATA_W:0] fit(wide_t value, logic halve);
    wide_t shifted;
    logic over;
    logic signed [DATA_W-1:0] result;
    shifted = halve ? value >>> 1 : value;
    over = (shifted > wide_t'(2 ** (DATA_W - 1) - 1)) || (shifted < -wide_t'(2 ** (DATA_W - 1)));
    if (over) begin
      result = shifted[SumW-1] ? {1'b1, {(DATA_W - 1) {1'b0}}} : {1'b0, {(DATA_W - 1) {1'b1}}};
    end else begin
      result = shifted[DATA_W-1:0];
    end
    return {over, result};
  endfunction

  assign {part_sat[0], sum.re} = fit(a_re + b_re + wide_t'(halving[0]), halving[0]);
  assign {part_sat[1], sum.im} = fit(a_im + b_im + wide_t'(halving[1]), halving[1]);
  assign {part_sat[2], diff.re} = fit(a_re - b_re + wide_t'(halving[2]), halving[2]);
  assign {part_sat[3], diff.im} = fit(a_im - b_im + wide_t'(halving[3]), halving[3]);
  assign sum_sat = stored_sat || in_sat || part_sat[0] || part_sat[1];
  assign diff_sat = stored_sat || in_sat || part_sat[2] || part_sat[3];

  // first half fills the line and empties the previous differences
  always_comb begin
    if (!role_active) begin
      next_out  = in_data;
      next_sat  = in_sat;
      feed_data = in_data;
      feed_sat  = in_sat;
    end else if (!second_half) begin
      next_out  = stored_data;
      next_sat  = stored_sat;
      feed_data = in_data;
      feed_sat  = in_sat;
    end else begin
      next_out  = sum;
      next_sat  = sum_sat;
      feed_data = diff;
      feed_sat  = diff_sat;
    end
  end

  lgn_fft_delay #(
      .DEPTH(Delay),
      .WIDTH(ElemW)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .din    ({feed_sat, feed_data}),
      .dout   ({stored_sat, stored_data})
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      out_data <= next_out;
      out_sat  <= next_sat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_mark <= 1'b0;
    end else if (clear) begin
      out_mark <= 1'b0;
    end else if (advance) begin
      out_mark <= role_active ? (armed && !in_mark && position == PosW'(Delay)) : in_mark;
    end
  end

`ifndef SYNTHESIS
  // the reset only disables the assertions here, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  mark_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || clear) advance && in_mark && role_active |-> !armed)
  else $error("block marker arrived before the previous one left the stage");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
