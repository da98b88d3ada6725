module lgn_agc_freeze_check
  import lgn_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              freeze,
    input logic [GAIN_W-1:0] gain_code
);

  // the reset in disable iff is not a synchronous use of rst_n
  /* verilator lint_off SYNCASYNCNET */
  a_gain_held_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) freeze && $past(
      freeze
  ) |-> $stable(
      gain_code
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule
