module lgn_freq_recovery
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type burst_beat_t = lgn_pkg::burst_beat_t,
parameter type detect_t = lgn_pkg::detect_t,
parameter type int_cfo_t = lgn_pkg::int_cfo_t,
parameter type pilot_report_t = lgn_pkg::pilot_report_t,
parameter type symbuf_req_t = lgn_pkg::symbuf_req_t,
parameter type symbuf_rsp_t = lgn_pkg::symbuf_rsp_t,
parameter type frame_ctx_t = lgn_pkg::frame_ctx_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic signed [PHASE_W-1:0] cfo_init,
  input  logic [15:0] track_gain,
  input  logic set_valid,
  input  detect_t set,
  input  logic in_valid,
  output logic in_ready,
  input  burst_beat_t in,
  output logic fft_valid,
  input  logic fft_ready,
  output burst_beat_t fft,
  output logic xcorr_valid,
  input  logic xcorr_ready,
  output burst_beat_t xcorr,
  input  logic search_req_valid,
  output logic search_req_ready,
  input  logic [SLOT_W-1:0] search_slot,
  input  frame_ctx_t search_ctx,
  output logic search_done_valid,
  output int_cfo_t search_done,
  output logic rd_valid,
  input  logic rd_ready,
  output symbuf_req_t rd,
  input  logic rsp_valid,
  input  symbuf_rsp_t rsp,
  input  logic track_enable,
  input  logic report_valid,
  input  pilot_report_t report,
  output logic signed [PHASE_W-1:0] cfo
);

  assign in_ready = '0;
  assign fft_valid = '0;
  assign fft = '0;
  assign xcorr_valid = '0;
  assign xcorr = '0;
  assign search_req_ready = '0;
  assign search_done_valid = '0;
  assign search_done = '0;
  assign rd_valid = '0;
  assign rd = '0;
  assign cfo = '0;

endmodule
