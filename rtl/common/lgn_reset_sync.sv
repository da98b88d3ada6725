module lgn_reset_sync
  import lgn_pkg::*;
(
  input  logic clk,
  input  logic rst_in_n,
  output logic rst_out_n
);

  assign rst_out_n = '0;

endmodule
