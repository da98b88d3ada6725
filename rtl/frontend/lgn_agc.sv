module lgn_agc
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type cplx_t = lgn_pkg::cplx_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input agc_cfg_t cfg,
    input logic sample_valid,
    input cplx_t sample,
    input logic freeze,
    input logic step_enable,
    output logic [GAIN_W-1:0] gain_code,
    output logic gain_update,
    output logic [GAIN_W-1:0] tag,
    output logic blank,
    output logic level_valid,
    output logic [AGC_LEVEL_W-1:0] level,
    output logic [AGC_LEVEL_W-1:0] peak
);

  localparam int unsigned InW = CFG.in_w;
  localparam int unsigned SquareW = 2 * InW - 1;
  localparam int unsigned PowerW = 2 * InW;
  localparam int unsigned FullScaleLog2 = 2 * InW - 2;
  localparam int unsigned WindowLog2W = 4;
  localparam int unsigned CountW = (1 << WindowLog2W);
  localparam int unsigned LevelW = 16;
  localparam int unsigned ExcessW = LevelW + 2;
  localparam int unsigned ClipW = InW + 1;
  localparam int unsigned SettleW = $bits(cfg.settle);
  localparam int unsigned DelayW = $bits(cfg.delay);
  localparam logic [GAIN_W-1:0] MaxCode = '1;
  localparam int signed MaxLevel = (1 << AGC_LEVEL_W) - 1;

  // dead band around the target in quarter decibels, wider above it because attack windows are short
  localparam int signed AttackMargin = 12;
  localparam int signed DecayMargin = 6;

  // settling and tag tracking
  logic [GAIN_W-1:0] code;
  logic init_pending;
  logic tag_pending;
  logic [GAIN_W-1:0] tag_code;
  logic [GAIN_W-1:0] tag_next;
  logic [DelayW-1:0] delay_left;
  logic [SettleW-1:0] settle_left;
  logic fire;
  logic [GAIN_W-1:0] fire_code;
  logic pending;
  logic pending_attack;
  logic [GAIN_W-1:0] pending_code;
  logic measure;
  logic flush;

  assign tag = (tag_pending && delay_left == '0) ? tag_next : tag_code;
  assign flush = clear || fire || gain_update;
  assign measure = sample_valid && !flush && !(blank && settle_left != '0) &&
      !(tag_pending && delay_left != '0);

  // window counters
  logic [CountW-1:0] attack_count;
  logic [CountW-1:0] decay_count;
  logic [WindowLog2W-1:0] attack_log2_held;
  logic [WindowLog2W-1:0] decay_log2_held;
  logic [WindowLog2W-1:0] attack_log2;
  logic [WindowLog2W-1:0] decay_log2;
  logic attack_last;
  logic decay_last;

  assign attack_log2 = (attack_count == '0) ? cfg.window_log2[3:0] : attack_log2_held;
  assign decay_log2  = (decay_count == '0) ? cfg.window_log2[7:4] : decay_log2_held;
  assign attack_last = (attack_count == (CountW'(1) << attack_log2) - 1'b1);
  assign decay_last  = (decay_count == (CountW'(1) << decay_log2) - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attack_count <= '0;
      decay_count <= '0;
      attack_log2_held <= '0;
      decay_log2_held <= '0;
    end else if (flush) begin
      attack_count <= '0;
      decay_count  <= '0;
    end else if (measure) begin
      attack_log2_held <= attack_log2;
      decay_log2_held <= decay_log2;
      attack_count <= attack_last ? '0 : attack_count + 1'b1;
      decay_count <= decay_last ? '0 : decay_count + 1'b1;
    end
  end

  // squares and clip test
  logic signed [InW-1:0] re;
  logic signed [InW-1:0] im;
  logic signed [ClipW-1:0] clip_high;
  logic signed [ClipW-1:0] clip_low;
  logic clip_now;
  logic square_valid;
  logic [SquareW-1:0] square_re;
  logic [SquareW-1:0] square_im;
  logic square_clip;
  logic square_attack_last;
  logic square_decay_last;
  logic [WindowLog2W-1:0] square_attack_log2;
  logic [WindowLog2W-1:0] square_decay_log2;

  assign re = sample.re[InW-1:0];
  assign im = sample.im[InW-1:0];
  assign clip_high = ClipW'({cfg.clip_level, (InW - 8)'(0)});
  assign clip_low = -clip_high;
  assign clip_now = (cfg.clip_level != '0) &&
      (ClipW'(re) >= clip_high || ClipW'(re) <= clip_low ||
       ClipW'(im) >= clip_high || ClipW'(im) <= clip_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
    end else begin
      square_valid <= measure;
    end
  end

  always_ff @(posedge clk) begin
    if (measure) begin
      square_re <= SquareW'(re * re);
      square_im <= SquareW'(im * im);
      square_clip <= clip_now;
      square_attack_last <= attack_last;
      square_decay_last <= decay_last;
      square_attack_log2 <= attack_log2;
      square_decay_log2 <= decay_log2;
    end
  end

  // instantaneous power
  logic power_valid;
  logic [PowerW-1:0] power;
  logic power_clip;
  logic power_attack_last;
  logic power_decay_last;
  logic [WindowLog2W-1:0] power_attack_log2;
  logic [WindowLog2W-1:0] power_decay_log2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid <= 1'b0;
    end else begin
      power_valid <= square_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid) begin
      power <= PowerW'(square_re) + PowerW'(square_im);
      power_clip <= square_clip;
      power_attack_last <= square_attack_last;
      power_decay_last <= square_decay_last;
      power_attack_log2 <= square_attack_log2;
      power_decay_log2 <= square_decay_log2;
    end
  end

  // window levels
  logic attack_valid;
  logic signed [LevelW-1:0] attack_level;
  logic attack_clipped;
  logic decay_valid;
  logic signed [LevelW-1:0] decay_level;
  logic decay_clipped;
  // the peak shares the attack window's strobe and clip flag
  // verilator lint_off UNUSEDSIGNAL
  logic peak_valid;
  logic peak_clipped;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [LevelW-1:0] peak_level;

  lgn_agc_level #(
      .POWER_W        (PowerW),
      .FULL_SCALE_LOG2(FullScaleLog2),
      .WINDOW_LOG2_W  (WindowLog2W),
      .LEVEL_W        (LevelW)
  ) u_attack_level (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .power_valid  (power_valid),
      .power        (power),
      .clipped      (power_clip),
      .window_last  (power_attack_last),
      .window_log2  (power_attack_log2),
      .level_valid  (attack_valid),
      .level        (attack_level),
      .level_clipped(attack_clipped)
  );

  lgn_agc_level #(
      .POWER_W        (PowerW),
      .FULL_SCALE_LOG2(FullScaleLog2),
      .WINDOW_LOG2_W  (WindowLog2W),
      .LEVEL_W        (LevelW)
  ) u_decay_level (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .power_valid  (power_valid),
      .power        (power),
      .clipped      (power_clip),
      .window_last  (power_decay_last),
      .window_log2  (power_decay_log2),
      .level_valid  (decay_valid),
      .level        (decay_level),
      .level_clipped(decay_clipped)
  );

  lgn_agc_level #(
      .POWER_W        (PowerW),
      .FULL_SCALE_LOG2(FullScaleLog2),
      .WINDOW_LOG2_W  (WindowLog2W),
      .LEVEL_W        (LevelW),
      .PEAK           (1'b1)
  ) u_peak_level (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .power_valid  (power_valid),
      .power        (power),
      .clipped      (power_clip),
      .window_last  (power_attack_last),
      .window_log2  ('0),
      .level_valid  (peak_valid),
      .level        (peak_level),
      .level_clipped(peak_clipped)
  );

  // decisions
  logic signed [ExcessW-1:0] attack_excess;
  logic signed [ExcessW-1:0] decay_deficit;
  logic signed [ExcessW-1:0] attack_db;
  logic signed [ExcessW-1:0] decay_db;
  logic signed [ExcessW-1:0] attack_step;
  logic signed [ExcessW-1:0] attack_result;
  logic signed [ExcessW-1:0] decay_step;
  logic signed [ExcessW-1:0] decay_result;
  logic [GAIN_W-1:0] attack_code;
  logic [GAIN_W-1:0] decay_code;
  logic attack_hit;
  logic decay_hit;

  // target and steps act a clock late, which keeps cfg off the decision path
  logic [7:0] target_held;
  logic [3:0] attack_step_held;
  logic [3:0] decay_step_held;

  always_ff @(posedge clk) begin
    target_held      <= cfg.target;
    attack_step_held <= cfg.attack_step;
    decay_step_held  <= cfg.decay_step;
  end

  assign attack_excess = ExcessW'(attack_level) + ExcessW'(signed'({1'b0, target_held}));
  assign decay_deficit = -(ExcessW'(decay_level) + ExcessW'(signed'({1'b0, target_held})));
  assign attack_db = (attack_excess + ExcessW'(2)) >>> 2;
  assign decay_db = (decay_deficit + ExcessW'(2)) >>> 2;

  always_comb begin
    attack_step = '0;
    if (attack_clipped) begin
      attack_step = ExcessW'(signed'({1'b0, attack_step_held}));
      if (attack_db > attack_step) begin
        attack_step = attack_db;
      end
    end else if (attack_excess > ExcessW'(AttackMargin)) begin
      attack_step = attack_db;
    end
    attack_result = ExcessW'(signed'({1'b0, code})) - attack_step;
    attack_code = (attack_result < 0) ? '0 : GAIN_W'(attack_result);
    attack_hit = attack_code != code;
  end

  always_comb begin
    decay_step = '0;
    if (!decay_clipped && decay_deficit > ExcessW'(DecayMargin)) begin
      decay_step = ExcessW'(signed'({1'b0, decay_step_held}));
      if (decay_db < decay_step) begin
        decay_step = decay_db;
      end
    end
    decay_result = ExcessW'(signed'({1'b0, code})) + decay_step;
    decay_code = (decay_result > ExcessW'(signed'({1'b0, MaxCode}))) ? MaxCode : GAIN_W'(decay_result);
    decay_hit = decay_code != code;
  end

  // pending update, the newest window wins and an attack outranks a decay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      pending_attack <= 1'b0;
      pending_code <= '0;
    end else if (flush) begin
      pending <= 1'b0;
      pending_attack <= 1'b0;
    end else begin
      if (attack_valid && attack_hit) begin
        pending <= 1'b1;
        pending_attack <= 1'b1;
        pending_code <= attack_code;
      end else if (decay_valid && !(pending && pending_attack && !attack_valid)) begin
        pending <= decay_hit;
        pending_attack <= 1'b0;
        pending_code <= decay_code;
      end else if (attack_valid && pending_attack) begin
        pending <= 1'b0;
        pending_attack <= 1'b0;
      end
    end
  end

  // update, decided one clock ahead of the registered strobe
  assign fire = (init_pending || pending) && step_enable && !freeze && !clear && !tag_pending &&
      !gain_update;
  assign fire_code = init_pending ? cfg.init_gain : pending_code;
  assign gain_code = code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code <= '0;
      init_pending <= 1'b1;
      gain_update <= 1'b0;
    end else begin
      gain_update <= fire;
      if (fire) begin
        code <= fire_code;
        init_pending <= 1'b0;
      end else if (clear) begin
        init_pending <= 1'b1;
      end
    end
  end

  // clear leaves this tracking running because the gain stage is outside the block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_code <= '0;
      tag_next <= '0;
      tag_pending <= 1'b0;
      delay_left <= '0;
      blank <= 1'b0;
      settle_left <= '0;
    end else if (gain_update) begin
      tag_next <= code;
      tag_pending <= 1'b1;
      delay_left <= cfg.delay;
      blank <= (cfg.settle != '0);
      settle_left <= cfg.settle;
    end else if (sample_valid) begin
      if (tag_pending) begin
        if (delay_left == '0) begin
          tag_code <= tag_next;
          tag_pending <= 1'b0;
        end else begin
          delay_left <= delay_left - 1'b1;
        end
      end
      if (blank) begin
        if (settle_left == '0) begin
          blank <= 1'b0;
        end else begin
          settle_left <= settle_left - 1'b1;
        end
      end
    end
  end

  // attack window level and peak for the lock supervisor
  logic signed [LevelW-1:0] level_below;
  logic signed [LevelW-1:0] peak_below;

  assign level_below = -attack_level;
  assign peak_below  = -peak_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid <= 1'b0;
    end else begin
      level_valid <= attack_valid && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (attack_valid) begin
      if (level_below < 0) begin
        level <= '0;
      end else if (level_below > LevelW'(MaxLevel)) begin
        level <= '1;
      end else begin
        level <= AGC_LEVEL_W'(level_below);
      end
      if (peak_below < 0) begin
        peak <= '0;
      end else if (peak_below > LevelW'(MaxLevel)) begin
        peak <= '1;
      end else begin
        peak <= AGC_LEVEL_W'(peak_below);
      end
    end
  end

`ifndef SYNTHESIS
  logic [3:0] since_sample;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_sample <= '1;
    end else if (sample_valid) begin
      since_sample <= '0;
    end else if (since_sample != '1) begin
      since_sample <= since_sample + 1'b1;
    end
  end

  a_no_update_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) freeze |=> !gain_update)
  else $error("gain update after a frozen clock");

  a_update_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) !step_enable || clear |=> !gain_update)
  else $error("gain update without step enable");

  a_code_held :
  assert property (@(posedge clk) disable iff (!rst_n) !gain_update |-> $stable(gain_code))
  else $error("gain code moved without an update");

  a_one_change_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) gain_update |-> !tag_pending)
  else $error("gain update before the previous one reached the tag");

  a_blank_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) gain_update && cfg.settle != '0 |=> blank)
  else $error("no blanking after an update");

  a_peak_with_level :
  assert property (@(posedge clk) disable iff (!rst_n) peak_valid == attack_valid)
  else $error("peak and level windows out of step");

  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sample_valid |-> since_sample >= 3)
  else $error("samples closer than four clocks");
`endif

endmodule
