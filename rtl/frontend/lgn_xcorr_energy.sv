module lgn_xcorr_energy #(
    parameter int unsigned SPAN   = 64,
    parameter int unsigned TERM_W = 25,
    parameter int unsigned RUN_W  = 31
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    input  logic              take,
    input  logic [TERM_W-1:0] term,
    output logic [ RUN_W-1:0] run
);

  localparam int unsigned FILL_W = $clog2(SPAN) + 1;

  logic [TERM_W-1:0] line[SPAN];
  logic [FILL_W-1:0] fill;
  logic step;
  logic signed [TERM_W:0] delta;

  // Running sum over the last SPAN beats of the pass, each beat's term kept for its
  // removal. The change of a beat is formed first and added in the next clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill  <= '0;
      run   <= '0;
      step  <= 1'b0;
      delta <= '0;
    end else if (restart) begin
      fill <= '0;
      run  <= '0;
      step <= 1'b0;
    end else begin
      step <= take;
      if (take) begin
        if (fill == FILL_W'(SPAN)) begin
          delta <= $signed({1'b0, term}) - $signed({1'b0, line[SPAN-1]});
        end else begin
          delta <= $signed({1'b0, term});
          fill  <= fill + 1'b1;
        end
      end
      if (step) begin
        run <= run + RUN_W'(delta);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      line[0] <= term;
      for (int k = 1; k < SPAN; k++) begin
        line[k] <= line[k-1];
      end
    end
  end

`ifndef SYNTHESIS
  a_fill_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fill) <= SPAN);
`endif

endmodule
