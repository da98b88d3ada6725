module lgn_agc
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type cplx_t = lgn_pkg::cplx_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  agc_cfg_t cfg,
  input  logic sample_valid,
  input  cplx_t sample,
  input  logic freeze,
  input  logic step_enable,
  output logic [GAIN_W-1:0] gain_code,
  output logic gain_update,
  output logic [GAIN_W-1:0] tag,
  output logic blank
);

  assign gain_code = '0;
  assign gain_update = '0;
  assign tag = '0;
  assign blank = '0;

endmodule
