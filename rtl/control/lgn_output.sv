module lgn_output
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type llr_beat_t = lgn_pkg::llr_beat_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic in_valid,
  output logic in_ready,
  input  llr_beat_t in,
  input  logic [LOG2N_W-1:0] frame_log2n,
  input  logic close_req,
  input  end_status_e close_status,
  output logic close_done,
  output logic frame_open,
  output logic frame_sent,
  output logic m_axis_tvalid,
  input  logic m_axis_tready,
  output logic [OUT_TDATA_W-1:0] m_axis_tdata,
  output logic [OUT_TUSER_W-1:0] m_axis_tuser,
  output logic m_axis_tlast
);

  assign in_ready = '0;
  assign close_done = '0;
  assign frame_open = '0;
  assign frame_sent = '0;
  assign m_axis_tvalid = '0;
  assign m_axis_tdata = '0;
  assign m_axis_tuser = '0;
  assign m_axis_tlast = '0;

endmodule
