module lgn_fft
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type fft_job_t = lgn_pkg::fft_job_t,
parameter type burst_req_t = lgn_pkg::burst_req_t,
parameter type burst_beat_t = lgn_pkg::burst_beat_t,
parameter type fft_beat_t = lgn_pkg::fft_beat_t,
parameter type fft_done_t = lgn_pkg::fft_done_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic job_valid,
  output logic job_ready,
  input  fft_job_t job,
  output logic burst_req_valid,
  input  logic burst_req_ready,
  output burst_req_t burst_req,
  input  logic in_valid,
  output logic in_ready,
  input  burst_beat_t in,
  output logic out_valid,
  output fft_beat_t out,
  output fft_job_t out_job,
  output logic done_valid,
  output fft_done_t done,
  output logic saturated
);

  assign job_ready = '0;
  assign burst_req_valid = '0;
  assign burst_req = '0;
  assign in_ready = '0;
  assign out_valid = '0;
  assign out = '0;
  assign out_job = '0;
  assign done_valid = '0;
  assign done = '0;
  assign saturated = '0;

endmodule
