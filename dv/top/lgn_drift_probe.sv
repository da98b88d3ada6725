// Equalized data carriers of the final pass, recorded for the drift tests
// when they set lgn_drift_pkg::enable.
package lgn_drift_pkg;

  typedef struct {
    bit  frame_start;
    int  sym;
    int  carrier;
    real re;
    real im;
  } point_t;

  // equalizer output scale, as in the floating-point comparison
  localparam real EQ_SCALE = 2048.0;

  bit enable = 1'b0;
  point_t points[$];

endpackage

module lgn_drift_probe
  import lgn_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fire,
    input logic                  final_pass,
    input logic                  signaling,
    input logic                  pilot,
    input logic                  frame_start,
    input logic  [    SYM_W-1:0] sym,
    input logic  [CARRIER_W-1:0] carrier,
    input cplx_t                 x
);

  always @(posedge clk) begin
    if (lgn_drift_pkg::enable && rst_n && fire && final_pass && !signaling && !pilot)
      lgn_drift_pkg::points.push_back('{frame_start: frame_start, sym: int'(sym),
                                      carrier: int'(carrier),
                                      re: real'($signed(x.re)) / lgn_drift_pkg::EQ_SCALE,
                                      im: real'($signed(x.im)) / lgn_drift_pkg::EQ_SCALE});
  end

endmodule
