module lgn_pilot_estimator
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type fft_beat_t = lgn_pkg::fft_beat_t,
parameter type fft_job_t = lgn_pkg::fft_job_t,
parameter type fft_done_t = lgn_pkg::fft_done_t,
parameter type chest_req_t = lgn_pkg::chest_req_t,
parameter type chest_beat_t = lgn_pkg::chest_beat_t,
parameter type pilot_report_t = lgn_pkg::pilot_report_t,
parameter type int_cfo_t = lgn_pkg::int_cfo_t,
parameter type xcorr_rsp_t = lgn_pkg::xcorr_rsp_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic time_interp,
  input  logic fft_valid,
  input  fft_beat_t fft,
  input  fft_job_t fft_job,
  input  logic fft_done_valid,
  input  fft_done_t fft_done,
  input  logic int_cfo_valid,
  input  int_cfo_t int_cfo,
  input  logic xcorr_valid,
  input  xcorr_rsp_t xcorr,
  input  logic chest_req_valid,
  output logic chest_req_ready,
  input  chest_req_t chest_req,
  output logic chest_valid,
  input  logic chest_ready,
  output chest_beat_t chest,
  output logic report_valid,
  output pilot_report_t report
);

  assign chest_req_ready = '0;
  assign chest_valid = '0;
  assign chest = '0;
  assign report_valid = '0;
  assign report = '0;

endmodule
