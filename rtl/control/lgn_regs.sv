module lgn_regs
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type rx_cfg_t = lgn_pkg::rx_cfg_t,
parameter type rx_status_t = lgn_pkg::rx_status_t,
parameter type hdr_result_t = lgn_pkg::hdr_result_t,
parameter type event_t = lgn_pkg::event_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic psel,
  input  logic penable,
  input  logic pwrite,
  input  logic [APB_ADDR_W-1:0] paddr,
  input  logic [APB_DATA_W-1:0] pwdata,
  input  logic [APB_DATA_W/8-1:0] pstrb,
  input  logic [2:0] pprot,
  output logic pready,
  output logic [APB_DATA_W-1:0] prdata,
  output logic pslverr,
  output rx_cfg_t cfg,
  output logic clear_req,
  input  rx_status_t status,
  input  logic hdr_valid,
  input  hdr_result_t hdr,
  input  logic [NUM_COUNTERS-1:0] cnt_inc,
  input  logic event_valid,
  input  event_t event_entry,
  output logic irq
);

  assign pready = '0;
  assign prdata = '0;
  assign pslverr = '0;
  assign cfg = '0;
  assign clear_req = '0;
  assign irq = '0;

endmodule
