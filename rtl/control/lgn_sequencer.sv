module lgn_sequencer
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type rx_cfg_t = lgn_pkg::rx_cfg_t,
parameter type detect_t = lgn_pkg::detect_t,
parameter type xcorr_req_t = lgn_pkg::xcorr_req_t,
parameter type xcorr_rsp_t = lgn_pkg::xcorr_rsp_t,
parameter type int_cfo_t = lgn_pkg::int_cfo_t,
parameter type fft_job_t = lgn_pkg::fft_job_t,
parameter type fft_done_t = lgn_pkg::fft_done_t,
parameter type slot_desc_t = lgn_pkg::slot_desc_t,
parameter type pass_req_t = lgn_pkg::pass_req_t,
parameter type hdr_result_t = lgn_pkg::hdr_result_t,
parameter type frame_ctx_t = lgn_pkg::frame_ctx_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear_req,
  output logic clear,
  input  rx_cfg_t cfg,
  output logic cfg_error,
  input  logic pair_valid,
  input  logic [SIDX_W-1:0] pair_sidx,
  output logic [LOG2N_W-1:0] search_log2n,
  output logic det_enable,
  input  logic det_valid,
  output logic det_ready,
  input  detect_t det,
  output logic cfo_set_valid,
  output detect_t cfo_set,
  output logic search_req_valid,
  input  logic search_req_ready,
  output logic [SLOT_W-1:0] search_slot,
  output frame_ctx_t search_ctx,
  input  logic search_done_valid,
  input  int_cfo_t search_done,
  output logic xcorr_req_valid,
  input  logic xcorr_req_ready,
  output xcorr_req_t xcorr_req,
  input  logic xcorr_rsp_valid,
  input  xcorr_rsp_t xcorr_rsp,
  output logic track_enable,
  output logic job_valid,
  input  logic job_ready,
  output fft_job_t job,
  input  logic fft_done_valid,
  input  fft_done_t fft_done,
  input  logic overrun,
  output logic desc_wr_valid,
  output logic [SLOT_W-1:0] desc_wr_slot,
  output slot_desc_t desc_wr,
  input  slot_desc_t [NUM_SLOTS-1:0] desc,
  output logic [NUM_SLOTS-1:0] slot_busy,
  output logic pass_valid,
  input  logic pass_ready,
  output pass_req_t pass,
  input  logic pass_done,
  output logic hdr_start,
  output frame_ctx_t hdr_ctx,
  input  logic hdr_valid,
  input  hdr_result_t hdr,
  input  lock_state_e lock_state,
  input  logic erase,
  input  logic search,
  input  logic skew_error,
  output logic agc_freeze,
  output logic agc_step_enable,
  output logic [LOG2N_W-1:0] out_log2n,
  output logic close_req,
  output end_status_e close_status,
  input  logic close_done,
  input  logic frame_open,
  output logic frame_start,
  output logic frame_end,
  output logic false_alarm,
  output logic cut,
  output logic [NUM_COUNTERS-1:0] cnt_inc
);

  assign clear = '0;
  assign cfg_error = '0;
  assign search_log2n = '0;
  assign det_enable = '0;
  assign det_ready = '0;
  assign cfo_set_valid = '0;
  assign cfo_set = '0;
  assign search_req_valid = '0;
  assign search_slot = '0;
  assign search_ctx = '0;
  assign xcorr_req_valid = '0;
  assign xcorr_req = '0;
  assign track_enable = '0;
  assign job_valid = '0;
  assign job = '0;
  assign desc_wr_valid = '0;
  assign desc_wr_slot = '0;
  assign desc_wr = '0;
  assign slot_busy = '0;
  assign pass_valid = '0;
  assign pass = '0;
  assign hdr_start = '0;
  assign hdr_ctx = '0;
  assign agc_freeze = '0;
  assign agc_step_enable = '0;
  assign out_log2n = '0;
  assign close_req = '0;
  assign close_status = END_NORMAL;
  assign frame_start = '0;
  assign frame_end = '0;
  assign false_alarm = '0;
  assign cut = '0;
  assign cnt_inc = '0;

endmodule
