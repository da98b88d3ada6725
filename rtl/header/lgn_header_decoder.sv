module lgn_header_decoder
  import lgn_pkg::*;
#(
parameter type hdr_soft_t = lgn_pkg::hdr_soft_t,
parameter type hdr_result_t = lgn_pkg::hdr_result_t,
parameter type frame_ctx_t = lgn_pkg::frame_ctx_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic start,
  input  frame_ctx_t ctx,
  input  logic soft_valid,
  output logic soft_ready,
  input  hdr_soft_t soft_bit,
  output logic result_valid,
  output hdr_result_t result
);

  assign soft_ready = '0;
  assign result_valid = '0;
  assign result = '0;

endmodule
