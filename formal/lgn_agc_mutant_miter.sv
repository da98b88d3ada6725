module lgn_agc_mutant_miter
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

  logic [GAIN_W-1:0] gain_code[2];
  logic gain_update[2];
  logic [GAIN_W-1:0] tag[2];
  logic blank[2];
  logic level_valid[2];
  logic [AGC_LEVEL_W-1:0] level[2];
  logic [AGC_LEVEL_W-1:0] peak[2];

  lgn_agc #(
      .CFG(Cfg)
  ) u_design (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .cfg         (cfg),
      .sample_valid(sample_valid),
      .sample      (sample),
      .freeze      (freeze),
      .step_enable (step_enable),
      .gain_code   (gain_code[0]),
      .gain_update (gain_update[0]),
      .tag         (tag[0]),
      .blank       (blank[0]),
      .level_valid (level_valid[0]),
      .level       (level[0]),
      .peak        (peak[0])
  );

  lgn_agc_mutant #(
      .CFG(Cfg)
  ) u_mutant (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .cfg         (cfg),
      .sample_valid(sample_valid),
      .sample      (sample),
      .freeze      (freeze),
      .step_enable (step_enable),
      .gain_code   (gain_code[1]),
      .gain_update (gain_update[1]),
      .tag         (tag[1]),
      .blank       (blank[1]),
      .level_valid (level_valid[1]),
      .level       (level[1]),
      .peak        (peak[1])
  );

  // reset in the first clock, free afterwards
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // samples at least four clocks apart
  logic [1:0] since_sample;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_sample <= '1;
    else if (sample_valid) since_sample <= '0;
    else if (since_sample != '1) since_sample <= since_sample + 1'b1;
  end
  always_comb if (rst_n && since_sample != '1) assume (!sample_valid);

  // outputs
  always_comb begin
    a_gain_code : assert (gain_code[0] == gain_code[1]);
    a_gain_update : assert (gain_update[0] == gain_update[1]);
    a_tag : assert (tag[0] == tag[1]);
    a_blank : assert (blank[0] == blank[1]);
    a_level_valid : assert (level_valid[0] == level_valid[1]);
    a_level : assert (level[0] == level[1]);
    a_peak : assert (peak[0] == peak[1]);
  end

  // pending may differ only while the first update is due and no attack is pending
  always_comb begin
    a_pending :
    assert (u_design.pending == u_mutant.pending ||
        (u_design.init_pending && u_mutant.init_pending &&
         !u_design.pending_attack && !u_mutant.pending_attack));
  end

  // registers with a reset stay equal
  `define SAME(name) assert (u_design.name == u_mutant.name);

  always_comb begin
    `SAME(attack_count)
    `SAME(attack_log2_held)
    `SAME(blank)
    `SAME(code)
    `SAME(decay_count)
    `SAME(decay_log2_held)
    `SAME(delay_left)
    `SAME(gain_update)
    `SAME(init_pending)
    `SAME(pending_attack)
    `SAME(pending_code)
    `SAME(power_valid)
    `SAME(settle_left)
    `SAME(square_valid)
    `SAME(tag_pending)
    `SAME(tag_code)
    `SAME(tag_next)
    `SAME(u_attack_level.carry)
    `SAME(u_attack_level.clip_any)
    `SAME(u_attack_level.close_add)
    `SAME(u_attack_level.close_carry)
    `SAME(u_attack_level.close_log2)
    `SAME(u_attack_level.level_valid)
    `SAME(u_attack_level.stage_log2)
    `SAME(u_attack_level.stage_mant)
    `SAME(u_attack_level.stage_msb)
    `SAME(u_attack_level.sum_high)
    `SAME(u_attack_level.sum_low)
    `SAME(u_decay_level.carry)
    `SAME(u_decay_level.clip_any)
    `SAME(u_decay_level.close_add)
    `SAME(u_decay_level.close_carry)
    `SAME(u_decay_level.close_log2)
    `SAME(u_decay_level.level_valid)
    `SAME(u_decay_level.stage_log2)
    `SAME(u_decay_level.stage_mant)
    `SAME(u_decay_level.stage_msb)
    `SAME(u_decay_level.sum_high)
    `SAME(u_decay_level.sum_low)
    `SAME(u_peak_level.carry)
    `SAME(u_peak_level.clip_any)
    `SAME(u_peak_level.close_add)
    `SAME(u_peak_level.close_carry)
    `SAME(u_peak_level.close_log2)
    `SAME(u_peak_level.level_valid)
    `SAME(u_peak_level.peak)
    `SAME(u_peak_level.stage_log2)
    `SAME(u_peak_level.stage_mant)
    `SAME(u_peak_level.stage_msb)
    `SAME(u_peak_level.sum_high)
    `SAME(u_peak_level.sum_low)
  end

  // registers without a reset start equal, which is assumed, and stay equal
  `define HELD(name) \
    if (!started) assume (u_design.name == u_mutant.name); \
    else assert (u_design.name == u_mutant.name);

  always_comb begin
    `HELD(power)
    `HELD(power_attack_last)
    `HELD(power_attack_log2)
    `HELD(power_clip)
    `HELD(power_decay_last)
    `HELD(power_decay_log2)
    `HELD(square_attack_last)
    `HELD(square_attack_log2)
    `HELD(square_clip)
    `HELD(square_decay_last)
    `HELD(square_decay_log2)
    `HELD(square_im)
    `HELD(square_re)
    `HELD(level)
    `HELD(u_attack_level.clip_q)
    `HELD(u_attack_level.level)
    `HELD(u_attack_level.level_clipped)
    `HELD(u_attack_level.log2_q)
    `HELD(u_attack_level.log2_value)
    `HELD(u_attack_level.mant_q)
    `HELD(u_attack_level.msb_m)
    `HELD(u_attack_level.msb_q)
    `HELD(u_attack_level.sum_q)
    `HELD(u_decay_level.clip_q)
    `HELD(u_decay_level.level)
    `HELD(u_decay_level.level_clipped)
    `HELD(u_decay_level.log2_q)
    `HELD(u_decay_level.log2_value)
    `HELD(u_decay_level.mant_q)
    `HELD(u_decay_level.msb_m)
    `HELD(u_decay_level.msb_q)
    `HELD(u_decay_level.sum_q)
    `HELD(u_peak_level.clip_q)
    `HELD(u_peak_level.level)
    `HELD(u_peak_level.level_clipped)
    `HELD(u_peak_level.log2_q)
    `HELD(u_peak_level.log2_value)
    `HELD(u_peak_level.mant_q)
    `HELD(u_peak_level.msb_m)
    `HELD(u_peak_level.msb_q)
    `HELD(u_peak_level.sum_q)
    `HELD(peak)
  end

  `undef SAME
  `undef HELD

endmodule
