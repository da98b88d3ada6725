// Bound into the pass pipeline for MER runs only, so that the equalized
// symbols can be compared with the floating-point receiver.
module lgn_mer_probe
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
    input cplx_t                 x,
    input logic                  reliable
);

  import "DPI-C" function longint lgn_model_now();

  int    file = 0;
  string path;

  initial begin
    if ($value$plusargs("mer_log=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $error("cannot open %s", path);
    end
  end

  // one line per data carrier of a final pass, with the radio's sample index
  always @(posedge clk) begin
    if (file != 0 && rst_n && fire && final_pass && !signaling && !pilot) begin
      $fwrite(file, "%0d %0d %0d %0d %0d %0d %0d\n", frame_start, sym, carrier, $signed(x.re),
              $signed(x.im), reliable, lgn_model_now());
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule

module lgn_mer_bind;

  bind lgn_reestimator lgn_mer_probe u_mer_probe (
      .clk        (clk),
      .rst_n      (rst_n),
      .fire       (comb_valid && comb_ready),
      .final_pass (comb_tag.beat.final_pass),
      .signaling  (comb_tag.beat.signaling),
      .pilot      (comb_tag.beat.pilot),
      .frame_start(comb_tag.beat.frame_start),
      .sym        (comb_tag.beat.sym),
      .carrier    (comb_tag.beat.carrier),
      .x          (comb_x),
      .reliable   (comb_reliable)
  );

endmodule
