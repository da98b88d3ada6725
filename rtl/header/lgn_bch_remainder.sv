module lgn_bch_remainder
  import lgn_bch_tables_pkg::*;
  import lgn_bch_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              init,
    input  logic              data_valid,
    input  logic [BYTE_W-1:0] data,
    output gf_t               remainder [NUM_MINPOLY]
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < NUM_MINPOLY; j++) remainder[j] <= '0;
    end else if (init) begin
      for (int j = 0; j < NUM_MINPOLY; j++) remainder[j] <= '0;
    end else if (data_valid) begin
      for (int j = 0; j < NUM_MINPOLY; j++) begin
        remainder[j] <= remainder_step(remainder[j], data, BCH_MINPOLY[j]);
      end
    end
  end

`ifndef SYNTHESIS
  // assertions
  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(init && data_valid));
`endif

endmodule
