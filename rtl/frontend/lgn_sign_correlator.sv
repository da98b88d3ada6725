module lgn_sign_correlator #(
    parameter int unsigned TAPS  = 64,
    parameter int unsigned WIDTH = 16
) (
    input  logic                    clk,
    input  logic                    take,
    input  logic        [ TAPS-1:0] sign_re,
    input  logic        [ TAPS-1:0] sign_im,
    input  logic signed [WIDTH-1:0] sum_ri,
    input  logic signed [WIDTH-1:0] diff_ri,
    output logic signed [WIDTH-1:0] total_re,
    output logic signed [WIDTH-1:0] total_im
);

  logic signed [WIDTH-1:0] term_re   [  TAPS];
  logic signed [WIDTH-1:0] term_im   [  TAPS];
  logic signed [WIDTH-1:0] partial_re[TAPS-1];
  logic signed [WIDTH-1:0] partial_im[TAPS-1];

  // the reference's sign picks one of the four shared combinations
  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      unique case ({
        sign_re[k], sign_im[k]
      })
        2'b00: begin
          term_re[k] = sum_ri;
          term_im[k] = -diff_ri;
        end
        2'b01: begin
          term_re[k] = diff_ri;
          term_im[k] = sum_ri;
        end
        2'b10: begin
          term_re[k] = -diff_ri;
          term_im[k] = -sum_ri;
        end
        default: begin
          term_re[k] = -sum_ri;
          term_im[k] = diff_ri;
        end
      endcase
    end
  end

  // transposed form
  always_ff @(posedge clk) begin
    if (take) begin
      partial_re[0] <= term_re[0];
      partial_im[0] <= term_im[0];
      for (int k = 1; k < TAPS - 1; k++) begin
        partial_re[k] <= partial_re[k-1] + term_re[k];
        partial_im[k] <= partial_im[k-1] + term_im[k];
      end
    end
  end

  assign total_re = partial_re[TAPS-2] + term_re[TAPS-1];
  assign total_im = partial_im[TAPS-2] + term_im[TAPS-1];

`ifndef SYNTHESIS
  if (TAPS < 2) begin : g_too_short
    $error("lgn_sign_correlator: needs two taps or more, got %0d", TAPS);
  end

  reference_known :
  assert property (@(posedge clk) take |-> !$isunknown({sign_re, sign_im}))
  else $error("correlator took a beat against an unknown reference");
`endif

endmodule
