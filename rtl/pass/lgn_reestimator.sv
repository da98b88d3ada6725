module lgn_reestimator
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type pass_req_t = lgn_pkg::pass_req_t,
parameter type chest_req_t = lgn_pkg::chest_req_t,
parameter type chest_beat_t = lgn_pkg::chest_beat_t,
parameter type symbuf_req_t = lgn_pkg::symbuf_req_t,
parameter type symbuf_rsp_t = lgn_pkg::symbuf_rsp_t,
parameter type llr_beat_t = lgn_pkg::llr_beat_t,
parameter type hdr_soft_t = lgn_pkg::hdr_soft_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic [PASS_W-1:0] iterations,
  input  logic pass_valid,
  output logic pass_ready,
  input  pass_req_t pass,
  output logic pass_done,
  output logic chest_req_valid,
  input  logic chest_req_ready,
  output chest_req_t chest_req,
  input  logic chest_valid,
  output logic chest_ready,
  input  chest_beat_t chest,
  output logic rd_valid,
  input  logic rd_ready,
  output symbuf_req_t rd,
  input  logic rsp_valid,
  input  symbuf_rsp_t rsp,
  output logic out_valid,
  input  logic out_ready,
  output llr_beat_t out,
  output logic soft_valid,
  input  logic soft_ready,
  output hdr_soft_t soft_bit,
  output logic llr_saturated
);

  assign pass_ready = '0;
  assign pass_done = '0;
  assign chest_req_valid = '0;
  assign chest_req = '0;
  assign chest_ready = '0;
  assign rd_valid = '0;
  assign rd = '0;
  assign out_valid = '0;
  assign out = '0;
  assign soft_valid = '0;
  assign soft_bit = '0;
  assign llr_saturated = '0;

endmodule
