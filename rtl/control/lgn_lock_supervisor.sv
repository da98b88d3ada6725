module lgn_lock_supervisor
  import lgn_pkg::*;
#(
  parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
parameter type lock_cfg_t = lgn_pkg::lock_cfg_t,
parameter type pilot_report_t = lgn_pkg::pilot_report_t,
parameter type hdr_result_t = lgn_pkg::hdr_result_t,
parameter type event_t = lgn_pkg::event_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  lock_cfg_t cfg,
  input  logic frame_start,
  input  logic frame_end,
  input  logic false_alarm,
  input  logic cut,
  input  logic cfg_error,
  input  logic skew_error,
  input  logic hdr_valid,
  input  hdr_result_t hdr,
  input  logic report_valid,
  input  pilot_report_t report,
  output lock_state_e lock_state,
  output logic erase,
  output logic search,
  output logic [NUM_COUNTERS-1:0] cnt_inc,
  output logic event_valid,
  output event_t event_entry
);

  assign lock_state = LOCK_SEARCHING;
  assign erase = '0;
  assign search = '0;
  assign cnt_inc = '0;
  assign event_valid = '0;
  assign event_entry = '0;

endmodule
