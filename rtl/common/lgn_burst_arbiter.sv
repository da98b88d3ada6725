module lgn_burst_arbiter
  import lgn_pkg::*;
#(
parameter type burst_req_t = lgn_pkg::burst_req_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic a_valid,
  output logic a_ready,
  input  burst_req_t a_req,
  input  logic b_valid,
  output logic b_ready,
  input  burst_req_t b_req,
  output logic out_valid,
  input  logic out_ready,
  output burst_req_t out_req
);

  assign a_ready = '0;
  assign b_ready = '0;
  assign out_valid = '0;
  assign out_req = '0;

endmodule
