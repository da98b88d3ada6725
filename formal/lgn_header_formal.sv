module lgn_header_formal
  import lgn_pkg::*;
#(
    parameter int unsigned LOG2N = 5
) (
    input logic   clk,
    input logic   rst_n,
    input logic   clear,
    input logic   start,
    input guard_e guard
);

  frame_ctx_t ctx;
  logic soft_ready;
  hdr_soft_t soft_bit;
  logic result_valid;
  hdr_result_t result;

  always_comb begin
    ctx = '0;
    ctx.log2n = LOG2N_W'(LOG2N);
    ctx.guard = guard;
  end

  assign soft_bit = '0;

  lgn_header_decoder u_decoder (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .start       (start),
      .ctx         (ctx),
      .soft_valid  (1'b0),
      .soft_ready  (soft_ready),
      .soft_bit    (soft_bit),
      .result_valid(result_valid),
      .result      (result)
  );

  // one reset at the start
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // the locator and root search are cut to free values in the proof
  always_comb assume (u_decoder.degree <= lgn_bch_pkg::DEGREE_W'(lgn_bch_pkg::BCH_T));

  // fails at the first clock in which a result can come
`ifdef HEADER_FIRST
  always_comb if (rst_n) a_no_result : assert (!result_valid);
`endif

endmodule
