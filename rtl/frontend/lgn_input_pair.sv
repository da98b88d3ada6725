module lgn_input_pair
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type pair_t = lgn_pkg::pair_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic [CFG.num_ant-1:0] s_axis_tvalid,
  output logic [CFG.num_ant-1:0] s_axis_tready,
  input  logic [CFG.num_ant-1:0][IN_TDATA_W-1:0] s_axis_tdata,
  output logic pair_valid,
  output pair_t pair,
  output logic [SIDX_W-1:0] pair_sidx,
  output logic skew_error
);

  assign s_axis_tready = '0;
  assign pair_valid = '0;
  assign pair = '0;
  assign pair_sidx = '0;
  assign skew_error = '0;

endmodule
