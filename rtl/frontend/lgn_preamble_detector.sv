module lgn_preamble_detector
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type pair_t = lgn_pkg::pair_t,
parameter type detect_t = lgn_pkg::detect_t,
parameter type xcorr_req_t = lgn_pkg::xcorr_req_t,
parameter type xcorr_rsp_t = lgn_pkg::xcorr_rsp_t,
parameter type burst_req_t = lgn_pkg::burst_req_t,
parameter type burst_beat_t = lgn_pkg::burst_beat_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  det_cfg_t cfg,
  input  logic enable,
  input  logic [LOG2N_W-1:0] log2n,
  input  logic blank,
  input  logic tap_valid,
  input  pair_t tap_cur,
  input  pair_t tap_half,
  input  pair_t tap_full,
  input  logic [SIDX_W-1:0] tap_sidx,
  output logic det_valid,
  input  logic det_ready,
  output detect_t det,
  input  logic xcorr_req_valid,
  output logic xcorr_req_ready,
  input  xcorr_req_t xcorr_req,
  output logic xcorr_rsp_valid,
  output xcorr_rsp_t xcorr_rsp,
  output logic burst_req_valid,
  input  logic burst_req_ready,
  output burst_req_t burst_req,
  input  logic burst_valid,
  output logic burst_ready,
  input  burst_beat_t burst
);

  assign det_valid = '0;
  assign det = '0;
  assign xcorr_req_ready = '0;
  assign xcorr_rsp_valid = '0;
  assign xcorr_rsp = '0;
  assign burst_req_valid = '0;
  assign burst_req = '0;
  assign burst_ready = '0;

endmodule
