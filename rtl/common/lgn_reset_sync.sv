module lgn_reset_sync (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n,
    output logic rst_early_n
);

  localparam int unsigned Stages = 3;

  // the synchronizer chain is by nature both the data and the reset of its own flops
  // verilator lint_off SYNCASYNCNET
  logic [Stages-1:0] sync;
  // verilator lint_on SYNCASYNCNET

  // assert at once, release after three clock edges
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync <= '0;
    end else begin
      sync <= {sync[Stages-2:0], 1'b1};
    end
  end

  assign rst_out_n   = sync[Stages-1];

  // The stage before the output resets the flops that must be loaded in the clock where
  // rst_out_n releases, so a registered ready can rise in the first clock after the reset.
  // It is the second stage, because the release of the first can resolve in either clock.
  assign rst_early_n = sync[Stages-2];

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  held_in_reset :
  assert property (@(posedge clk) !rst_in_n |=> !rst_out_n);
  released_after_early :
  assert property (@(posedge clk) $rose(rst_out_n) |-> $past(rst_early_n));
  output_follows_early :
  assert property (@(posedge clk) !rst_early_n |-> !rst_out_n);
  early_follows_first :
  assert property (@(posedge clk) $rose(rst_early_n) |-> $past(sync[0]));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
