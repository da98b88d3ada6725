module lgn_agc_formal
  import lgn_pkg::*;
#(
    parameter int unsigned IN_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input agc_cfg_t cfg,
    input logic sample_valid,
    input cplx_t sample,
    input logic freeze,
    input logic step_enable
);

  localparam lgn_cfg_t Cfg = '{num_ant: 1, n_max: 32, in_w: IN_W};

  logic [GAIN_W-1:0] gain_code;
  logic gain_update;
  logic [GAIN_W-1:0] tag;
  logic blank;
  logic level_valid;
  logic [AGC_LEVEL_W-1:0] level;
  logic [AGC_LEVEL_W-1:0] peak;

  lgn_agc #(
      .CFG(Cfg)
  ) u_agc (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .cfg         (cfg),
      .sample_valid(sample_valid),
      .sample      (sample),
      .freeze      (freeze),
      .step_enable (step_enable),
      .gain_code   (gain_code),
      .gain_update (gain_update),
      .tag         (tag),
      .blank       (blank),
      .level_valid (level_valid),
      .level       (level),
      .peak        (peak)
  );

  // reset in the first clock, free afterwards
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // samples at least four clocks apart, as the unit requires
  logic [1:0] since_sample;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_sample <= '1;
    else if (sample_valid) since_sample <= '0;
    else if (since_sample != '1) since_sample <= since_sample + 1'b1;
  end
  always_comb if (rst_n && since_sample != '1) assume (!sample_valid);

  // frozen window
  logic frozen_before;
  logic [GAIN_W-1:0] gain_before;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_before <= 1'b0;
      gain_before   <= '0;
    end else begin
      frozen_before <= freeze;
      gain_before   <= gain_code;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_no_update_frozen : assert (!(frozen_before && gain_update));
      a_gain_held_frozen : assert (!(freeze && frozen_before) || gain_code == gain_before);
    end
  end

endmodule
