module lgn_sample_buffer
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type pair_t = lgn_pkg::pair_t,
parameter type burst_req_t = lgn_pkg::burst_req_t,
parameter type burst_beat_t = lgn_pkg::burst_beat_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic wr_valid,
  input  pair_t wr_pair,
  input  logic [SIDX_W-1:0] wr_sidx,
  input  logic [LOG2N_W-1:0] log2n,
  output logic tap_valid,
  output pair_t tap_cur,
  output pair_t tap_half,
  output pair_t tap_full,
  output logic [SIDX_W-1:0] tap_sidx,
  input  logic burst_req_valid,
  output logic burst_req_ready,
  input  burst_req_t burst_req,
  output logic burst_valid,
  input  logic burst_ready,
  output burst_beat_t burst,
  output logic overrun
);

  assign tap_valid = '0;
  assign tap_cur = '0;
  assign tap_half = '0;
  assign tap_full = '0;
  assign tap_sidx = '0;
  assign burst_req_ready = '0;
  assign burst_valid = '0;
  assign burst = '0;
  assign overrun = '0;

endmodule
