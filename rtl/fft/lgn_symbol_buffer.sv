module lgn_symbol_buffer
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type fft_beat_t = lgn_pkg::fft_beat_t,
parameter type fft_job_t = lgn_pkg::fft_job_t,
parameter type fft_done_t = lgn_pkg::fft_done_t,
parameter type slot_desc_t = lgn_pkg::slot_desc_t,
parameter type pilot_report_t = lgn_pkg::pilot_report_t,
parameter type symbuf_req_t = lgn_pkg::symbuf_req_t,
parameter type symbuf_rsp_t = lgn_pkg::symbuf_rsp_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic wr_valid,
  input  fft_beat_t wr,
  input  fft_job_t wr_job,
  input  logic done_valid,
  input  fft_done_t done,
  input  logic report_valid,
  input  pilot_report_t report,
  input  logic desc_wr_valid,
  input  logic [SLOT_W-1:0] desc_wr_slot,
  input  slot_desc_t desc_wr,
  output slot_desc_t [NUM_SLOTS-1:0] desc,
  input  logic [NUM_SLOTS-1:0] slot_busy,
  input  logic rd_a_valid,
  output logic rd_a_ready,
  input  symbuf_req_t rd_a,
  output logic rsp_a_valid,
  output symbuf_rsp_t rsp_a,
  input  logic rd_b_valid,
  output logic rd_b_ready,
  input  symbuf_req_t rd_b,
  output logic rsp_b_valid,
  output symbuf_rsp_t rsp_b
);

  assign desc = '0;
  assign rd_a_ready = '0;
  assign rsp_a_valid = '0;
  assign rsp_a = '0;
  assign rd_b_ready = '0;
  assign rsp_b_valid = '0;
  assign rsp_b = '0;

endmodule
