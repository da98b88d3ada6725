module lgn_preamble_detector
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type pair_t = lgn_pkg::pair_t,
    parameter type detect_t = lgn_pkg::detect_t,
    parameter type xcorr_req_t = lgn_pkg::xcorr_req_t,
    parameter type xcorr_rsp_t = lgn_pkg::xcorr_rsp_t,
    parameter type burst_req_t = lgn_pkg::burst_req_t,
    parameter type burst_beat_t = lgn_pkg::burst_beat_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input det_cfg_t cfg,
    input logic enable,
    input logic [LOG2N_W-1:0] log2n,
    input guard_e guard,
    input logic blank,
    input logic [7:0] agc_target,
    input logic tap_valid,
    input pair_t tap_cur,
    input pair_t tap_half,
    input pair_t tap_full,
    input logic [SIDX_W-1:0] tap_sidx,
    input logic [LOG2N_W-1:0] tap_log2n,
    output logic busy,
    output logic det_valid,
    input logic det_ready,
    output detect_t det,
    input logic xcorr_req_valid,
    output logic xcorr_req_ready,
    input xcorr_req_t xcorr_req,
    output logic xcorr_rsp_valid,
    output xcorr_rsp_t xcorr_rsp,
    output logic burst_req_valid,
    input logic burst_req_ready,
    output burst_req_t burst_req,
    input logic burst_valid,
    output logic burst_ready,
    input burst_beat_t burst
);

  localparam int unsigned L_MAX = log2_n_max(CFG);
  localparam int unsigned ACC_W = 2 * CFG.in_w + L_MAX + 1;
  localparam int unsigned RUN_W = L_MAX + 2;
  localparam int unsigned SUM_W = ACC_W + RUN_W;
  localparam int unsigned VEC_W = 18;
  localparam int unsigned VEC_SHIFT_W = $clog2(SUM_W);
  localparam int unsigned OFFSET_W = RUN_W + 2;
  localparam int unsigned HALF_W = SIDX_W / 2;
  localparam int unsigned SIDE_W = SIDX_W + OFFSET_W + HALVES_W;
  localparam int unsigned HALVES_POWER_W = 36;
  localparam int unsigned HALVES_ENERGY_W = 17;

  // sample limit about 3 to 9 dB above the rms of one part at the AGC target, one
  // halving of the full scale per 6 dB of target
  logic [3:0] limit_shift;

  always_comb begin
    limit_shift = '0;
    for (int step = 1; step <= 10; step++) begin
      if (agc_target >= 8'(24 * step)) limit_shift = 4'(step);
    end
  end

  // autocorrelation metric
  logic                              metric_valid;
  logic                              metric_above;
  logic                              metric_full;
  logic                              metric_blank;
  logic signed [          ACC_W-1:0] metric_re;
  logic signed [          ACC_W-1:0] metric_im;
  logic        [         SIDX_W-1:0] metric_sidx;
  logic                              halves_valid;
  logic        [ HALVES_POWER_W-1:0] halves_power;
  logic        [HALVES_ENERGY_W-1:0] halves_r1;
  logic        [HALVES_ENERGY_W-1:0] halves_r2;
  logic        [         SIDX_W-1:0] halves_sidx;

  lgn_autocorr #(
      .CFG   (CFG),
      .pair_t(pair_t)
  ) u_autocorr (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .log2n       (log2n),
      .threshold   (cfg.threshold),
      .limit_shift (limit_shift),
      .blank       (blank),
      .tap_valid   (tap_valid),
      .tap_cur     (tap_cur),
      .tap_half    (tap_half),
      .tap_full    (tap_full),
      .tap_sidx    (tap_sidx),
      .tap_log2n   (tap_log2n),
      .metric_valid(metric_valid),
      .metric_above(metric_above),
      .metric_full (metric_full),
      .metric_blank(metric_blank),
      .metric_re   (metric_re),
      .metric_im   (metric_im),
      .metric_sidx (metric_sidx),
      .halves_valid(halves_valid),
      .halves_power(halves_power),
      .halves_r1   (halves_r1),
      .halves_r2   (halves_r2),
      .halves_sidx (halves_sidx)
  );

  // halves of every window and the check of a refined position
  logic                      level_valid;
  logic       [HALVES_W-1:0] level;
  logic                      xc_raw_valid;
  xcorr_rsp_t                xc_raw;
  xcorr_rsp_t                xc_held;
  logic       [ LOG2N_W-1:0] check_log2n;
  logic       [  SIDX_W-1:0] check_shift;
  logic       [HALVES_W-1:0] check_best;
  logic                      halves_done;
  logic                      halves_known;
  logic                      halves_whole;
  logic       [HALVES_W-1:0] halves_level;

  lgn_halves #(
      .POWER_W (HALVES_POWER_W),
      .ENERGY_W(HALVES_ENERGY_W)
  ) u_halves (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .log2n         (log2n),
      .in_valid      (halves_valid),
      .in_power      (halves_power),
      .in_r1         (halves_r1),
      .in_r2         (halves_r2),
      .in_sidx       (halves_sidx),
      .level_valid   (level_valid),
      .level         (level),
      .check_valid   (xc_raw_valid),
      .check_position(xc_raw.position),
      .check_log2n   (check_log2n),
      .check_shift   (check_shift),
      .check_best    (check_best),
      .result_valid  (halves_done),
      .result_known  (halves_known),
      .result_whole  (halves_whole),
      .result_level  (halves_level)
  );

  // One request is in flight at a time, so its size and run best wait here for the response.
  always_ff @(posedge clk) begin
    if (xcorr_req_valid && xcorr_req_ready) begin
      check_log2n <= xcorr_req.ctx.log2n;
      check_shift <= (SIDX_W'(1) << xcorr_req.ctx.log2n) >> (3 + int'(xcorr_req.ctx.guard));
      check_best  <= xcorr_req.halves_best;
    end
    if (xc_raw_valid) begin
      xc_held <= xc_raw;
    end
  end

  always_comb begin
    xcorr_rsp              = xc_held;
    xcorr_rsp.halves_known = xc_held.ok && halves_known;
    xcorr_rsp.halves_whole = xc_held.ok && halves_whole;
    xcorr_rsp.halves_level = xc_held.ok ? halves_level : '1;
  end

  assign xcorr_rsp_valid = halves_done;

  // plateau: a run of samples above the threshold
  logic                       in_run;
  logic        [  SIDX_W-1:0] run_start;
  logic        [   RUN_W-1:0] run_len;
  logic        [HALVES_W-1:0] run_best;
  logic signed [   SUM_W-1:0] run_re;
  logic signed [   SUM_W-1:0] run_im;
  logic        [ LOG2N_W-1:0] log2n_q;
  logic                       active;
  logic                       run_end;
  logic        [   RUN_W-1:0] plateau_min;
  logic        [   RUN_W-1:0] hold_limit;
  logic                       det_pending;
  logic                       unbroken;
  logic                       run_cut;
  logic                       run_sample;
  logic        [   RUN_W-1:0] run_since_best;
  logic                       run_best_early;

  assign active      = metric_above && metric_full && enable;
  assign run_sample  = metric_valid && active && (in_run || !metric_blank);
  assign plateau_min = (cfg.plateau_min == '0) ? RUN_W'(1) : RUN_W'(cfg.plateau_min);
  assign run_end     = metric_valid && !active && in_run && enable && (run_len >= plateau_min);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log2n_q <= '0;
    end else begin
      log2n_q <= log2n;
    end
  end

  // every valid metric since the restart above the threshold, blanked or not
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unbroken <= 1'b1;
    end else if (clear || (log2n != log2n_q)) begin
      unbroken <= 1'b1;
    end else if (metric_valid && metric_full && !metric_above) begin
      unbroken <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run    <= 1'b0;
      run_start <= '0;
      run_len   <= '0;
      run_best  <= '0;
      run_cut   <= 1'b0;
      run_since_best <= '0;
      run_best_early <= 1'b0;
    end else if (clear || !enable || (log2n != log2n_q)) begin
      in_run  <= 1'b0;
      run_len <= '0;
    end else if (metric_valid) begin
      // a blanked sample starts no run but carries one on
      if (active && (in_run || !metric_blank)) begin
        if (!in_run) begin
          in_run    <= 1'b1;
          run_start <= metric_sidx;
          run_len   <= RUN_W'(1);
          run_best  <= level;
          run_cut   <= unbroken;
          run_since_best <= '0;
          run_best_early <= 1'b1;
        end else begin
          if (run_len != '1) run_len <= run_len + 1'b1;
          if (level < run_best) begin
            run_best <= level;
            run_since_best <= '0;
            run_best_early <= run_len < ((RUN_W'(1) << log2n) >> 4);
          end else if (run_since_best != '1) begin
            run_since_best <= run_since_best + 1'b1;
          end
        end
      end else begin
        in_run <= 1'b0;
      end
    end
  end

  // fractional cfo from the strongest sample of the run
  localparam int unsigned MANT_W = 17;
  localparam int unsigned PEAK_SHIFT_W = $clog2(ACC_W);
  localparam int unsigned POWER_W = 2 * MANT_W + 1;

  typedef struct packed {
    logic                    first;
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } peak_cand_t;

  typedef struct packed {
    logic [PEAK_SHIFT_W-1:0] shift;
    logic [POWER_W-1:0]      power;
  } peak_power_t;

  logic                           abs_valid;
  logic                           mant_valid;
  logic                           square_valid;
  logic                           power_valid;
  peak_cand_t                     abs_cand;
  peak_cand_t                     mant_cand;
  peak_cand_t                     square_cand;
  peak_cand_t                     power_cand;
  logic        [       ACC_W-1:0] abs_re;
  logic        [       ACC_W-1:0] abs_im;
  logic        [       ACC_W-1:0] abs_or;
  logic        [PEAK_SHIFT_W-1:0] abs_shift;
  logic        [      MANT_W-1:0] mant_re;
  logic        [      MANT_W-1:0] mant_im;
  logic        [PEAK_SHIFT_W-1:0] mant_shift;
  logic        [    2*MANT_W-1:0] square_re;
  logic        [    2*MANT_W-1:0] square_im;
  logic        [PEAK_SHIFT_W-1:0] square_shift;
  peak_power_t                    cand_power;
  peak_power_t                    peak_power;
  logic                           stronger;

  // |P|^2 as a 17-bit mantissa pair and a shift, like the threshold test
  assign abs_or = abs_re | abs_im;

  always_comb begin
    abs_shift = '0;
    for (int b = MANT_W; b < ACC_W; b++) begin
      if (abs_or[b]) abs_shift = PEAK_SHIFT_W'(b - MANT_W + 1);
    end
  end

  // With 17-bit mantissas a power is below 2^35, and at least 2^32 once the shift is nonzero,
  // so a shift two or more above the other always means the larger power.
  always_comb begin
    if (cand_power.shift == peak_power.shift) begin
      stronger = cand_power.power > peak_power.power;
    end else if (cand_power.shift == peak_power.shift + 1'b1) begin
      stronger = {cand_power.power, 2'b00} > {2'b00, peak_power.power};
    end else if (peak_power.shift == cand_power.shift + 1'b1) begin
      stronger = {2'b00, cand_power.power} > {peak_power.power, 2'b00};
    end else begin
      stronger = cand_power.shift > peak_power.shift;
    end
  end

  // Five stages, which finish before the next tap set arrives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_valid    <= 1'b0;
      mant_valid   <= 1'b0;
      square_valid <= 1'b0;
      power_valid  <= 1'b0;
      abs_cand     <= '0;
      mant_cand    <= '0;
      square_cand  <= '0;
      power_cand   <= '0;
      abs_re       <= '0;
      abs_im       <= '0;
      mant_re      <= '0;
      mant_im      <= '0;
      mant_shift   <= '0;
      square_re    <= '0;
      square_im    <= '0;
      square_shift <= '0;
      cand_power   <= '0;
      peak_power   <= '0;
      run_re       <= '0;
      run_im       <= '0;
    end else if (clear || !enable || (log2n != log2n_q)) begin
      abs_valid    <= 1'b0;
      mant_valid   <= 1'b0;
      square_valid <= 1'b0;
      power_valid  <= 1'b0;
      peak_power   <= '0;
      run_re       <= '0;
      run_im       <= '0;
    end else begin
      abs_valid <= metric_valid && active && (in_run || !metric_blank);
      if (metric_valid) begin
        abs_cand.first <= !in_run;
        abs_cand.re    <= metric_re;
        abs_cand.im    <= metric_im;
        abs_re         <= metric_re[ACC_W-1] ? -metric_re : metric_re;
        abs_im         <= metric_im[ACC_W-1] ? -metric_im : metric_im;
      end

      mant_valid <= abs_valid;
      if (abs_valid) begin
        mant_cand  <= abs_cand;
        mant_re    <= MANT_W'(abs_re >> abs_shift);
        mant_im    <= MANT_W'(abs_im >> abs_shift);
        mant_shift <= abs_shift;
      end

      square_valid <= mant_valid;
      if (mant_valid) begin
        square_cand  <= mant_cand;
        square_re    <= mant_re * mant_re;
        square_im    <= mant_im * mant_im;
        square_shift <= mant_shift;
      end

      power_valid <= square_valid;
      if (square_valid) begin
        power_cand       <= square_cand;
        cand_power.power <= POWER_W'(square_re) + POWER_W'(square_im);
        cand_power.shift <= square_shift;
      end

      if (power_valid && (power_cand.first || stronger)) begin
        peak_power <= cand_power;
        run_re     <= SUM_W'(power_cand.re);
        run_im     <= SUM_W'(power_cand.im);
      end
    end
  end

  // Coarse position: run centre less N - 1, moved N/64 later. It is formed over four
  // stages: the run's split at run end, the offset from the start with the vectoring input,
  // and the 32-bit sum in two halves after the vectoring.
  logic [RUN_W-1:0] run_cap;
  logic run_long;
  logic [RUN_W-1:0] used_len;
  logic signed [OFFSET_W-1:0] position_adjust;

  // 1 - t / rho in 1/256 for k = 0 to 63, at (2k + 0.5) / 32 in log2 of rho / t
  // verilog_format: off
  localparam logic [63:0][7:0] CUT_FRACTION = {
    8'd239, 8'd239, 8'd238, 8'd237, 8'd236, 8'd235, 8'd235, 8'd234,
    8'd233, 8'd232, 8'd231, 8'd229, 8'd228, 8'd227, 8'd226, 8'd224,
    8'd223, 8'd221, 8'd220, 8'd218, 8'd217, 8'd215, 8'd213, 8'd211,
    8'd209, 8'd207, 8'd205, 8'd203, 8'd200, 8'd198, 8'd195, 8'd193,
    8'd190, 8'd187, 8'd184, 8'd181, 8'd177, 8'd174, 8'd170, 8'd166,
    8'd163, 8'd158, 8'd154, 8'd150, 8'd145, 8'd140, 8'd135, 8'd129,
    8'd124, 8'd118, 8'd112, 8'd105, 8'd99, 8'd92, 8'd85, 8'd77,
    8'd69, 8'd61, 8'd52, 8'd43, 8'd34, 8'd24, 8'd13, 8'd3
  };
  // verilog_format: on

  // 32 log2(2^(x / 32) - 1) for x = 0 to 127, x = 0 taken as 0.5
  // verilog_format: off
  localparam logic signed [127:0][8:0] CUT_SLOPE = {
    9'sd124, 9'sd123, 9'sd122, 9'sd121, 9'sd120, 9'sd119, 9'sd118, 9'sd116,
    9'sd115, 9'sd114, 9'sd113, 9'sd112, 9'sd111, 9'sd110, 9'sd109, 9'sd108,
    9'sd107, 9'sd106, 9'sd104, 9'sd103, 9'sd102, 9'sd101, 9'sd100, 9'sd99,
    9'sd98, 9'sd97, 9'sd96, 9'sd94, 9'sd93, 9'sd92, 9'sd91, 9'sd90,
    9'sd89, 9'sd88, 9'sd86, 9'sd85, 9'sd84, 9'sd83, 9'sd82, 9'sd81,
    9'sd79, 9'sd78, 9'sd77, 9'sd76, 9'sd75, 9'sd73, 9'sd72, 9'sd71,
    9'sd70, 9'sd69, 9'sd67, 9'sd66, 9'sd65, 9'sd64, 9'sd62, 9'sd61,
    9'sd60, 9'sd59, 9'sd57, 9'sd56, 9'sd55, 9'sd53, 9'sd52, 9'sd51,
    9'sd49, 9'sd48, 9'sd47, 9'sd45, 9'sd44, 9'sd43, 9'sd41, 9'sd40,
    9'sd38, 9'sd37, 9'sd35, 9'sd34, 9'sd32, 9'sd31, 9'sd29, 9'sd28,
    9'sd26, 9'sd25, 9'sd23, 9'sd22, 9'sd20, 9'sd18, 9'sd17, 9'sd15,
    9'sd13, 9'sd11, 9'sd10, 9'sd8, 9'sd6, 9'sd4, 9'sd2, 9'sd0,
    -9'sd2, -9'sd4, -9'sd6, -9'sd8, -9'sd11, -9'sd13, -9'sd15, -9'sd18,
    -9'sd20, -9'sd23, -9'sd25, -9'sd28, -9'sd31, -9'sd34, -9'sd37, -9'sd41,
    -9'sd44, -9'sd48, -9'sd52, -9'sd56, -9'sd61, -9'sd66, -9'sd71, -9'sd77,
    -9'sd84, -9'sd91, -9'sd100, -9'sd111, -9'sd125, -9'sd144, -9'sd176, -9'sd209
  };
  // verilog_format: on

  // log2 of the threshold and of the run's best metric above it, in 1/32
  logic [8:0] threshold_log;
  logic [8:0] threshold_lead;
  logic signed [10:0] cut_excess;
  logic [8:0] span_log;
  logic signed [10:0] level_index;
  logic signed [10:0] slope_index;
  logic [5:0] cut_index;
  logic [7:0] cut_fraction;
  logic [RUN_W-1:0] cut_half;
  logic [RUN_W-1:0] cut_guard;
  logic [RUN_W-1:0] cut_len;

  always_comb begin
    int unsigned msb;
    // only the five bits below the leading one are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [7:0] normalized;
    /* verilator lint_on UNUSEDSIGNAL */
    msb = 0;
    for (int b = 1; b < 8; b++) begin
      if (cfg.threshold[b]) msb = b;
    end
    normalized = cfg.threshold << (7 - msb);
    threshold_log =
        9'((12'(2048) - 12'(256 * msb) - 12'(log2_frac(normalized[6-:LOG_MANT_W]))) >> 3);
  end

  // threshold taken with every run sample, as run_best
  always_ff @(posedge clk) begin
    if (run_sample) threshold_lead <= threshold_log;
  end

  // The distance follows the run registers over five clocks and is read at run end, which
  // comes at least eight clocks after their last change because tap sets are that far apart.
  always_ff @(posedge clk) begin
    logic [RUN_W:0] span;
    // only the five bits below the leading one are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RUN_W:0] span_norm;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [6:0] excess_clamped;
    logic [8:0] slope_entry;
    logic signed [10:0] estimate;
    int unsigned msb;

    // excess and span logarithm
    cut_excess <= 11'(threshold_lead) - 11'(run_best);
    span = (RUN_W + 1)'(run_since_best) + 1'b1;
    msb  = 0;
    for (int b = 1; b <= RUN_W; b++) begin
      if (span[b]) msb = b;
    end
    span_norm = span << (RUN_W - msb);
    span_log <= 9'(32 * msb) + 9'(log2_frac(span_norm[RUN_W-1-:LOG_MANT_W]) >> 3);

    // rho from level and slope
    if (cut_excess < 0) excess_clamped = '0;
    else if (cut_excess > 11'sd127) excess_clamped = '1;
    else excess_clamped = 7'(cut_excess);
    level_index <= cut_excess - 11'sd4;
    slope_entry = CUT_SLOPE[excess_clamped];
    slope_index <= {{2{slope_entry[8]}}, slope_entry} + 11'(32 * (int'(log2n) - 1)) -
        {2'b00, span_log};

    // larger estimate
    estimate = (run_best_early && (slope_index > level_index)) ? slope_index : level_index;
    if (estimate < 0) cut_index <= '0;
    else if (estimate > 11'sd127) cut_index <= '1;
    else cut_index <= 6'(estimate >>> 1);

    cut_fraction <= CUT_FRACTION[cut_index];
    cut_half <= RUN_W'(((RUN_W + 8)'(cut_fraction) << log2n) >> 9) +
        RUN_W'((RUN_W'(1) << log2n) >> 6);
  end

  // A run longer than 5N/4 has merged with correlated signal before the preamble, and a cut
  // run may have begun before the sums were valid. Both are placed by their last samples,
  // next to the signaling symbol, so the excess over the used length may be negative. The
  // used length of a cut run is even and places it G/2 + D before its last window.
  assign run_cap   = (RUN_W'(1) << log2n) + ((RUN_W'(1) << log2n) >> 2);
  assign cut_guard = (RUN_W'(1) << log2n) >> (2 + guard);
  assign cut_len   = (cut_half << 1) + cut_guard;
  assign run_long  = run_len > run_cap;

  always_comb begin
    if (run_cut) begin
      used_len = cut_len;
    end else if (run_long) begin
      used_len = run_cap;
    end else begin
      used_len = run_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_adjust <= '0;
    end else begin
      position_adjust <= OFFSET_W'((32'(1) << log2n) >> 6) - OFFSET_W'((32'(1) << log2n) - 1);
    end
  end

  // run peak scaled to the vectoring width
  logic                          norm_valid;
  logic        [     SIDX_W-1:0] norm_start;
  logic signed [   OFFSET_W-1:0] norm_excess;
  logic        [      RUN_W-1:0] norm_half;
  logic        [   HALVES_W-1:0] norm_best;
  logic signed [      SUM_W-1:0] norm_re;
  logic signed [      SUM_W-1:0] norm_im;
  logic        [VEC_SHIFT_W-1:0] norm_shift;
  logic                          vec_in_valid;
  logic signed [      VEC_W-1:0] vec_in_re;
  logic signed [      VEC_W-1:0] vec_in_im;
  logic        [     SIDE_W-1:0] vec_in_side;

  always_comb begin
    logic [SUM_W-1:0] magnitude;
    magnitude  = (norm_re[SUM_W-1] ? ~norm_re : norm_re) | (norm_im[SUM_W-1] ? ~norm_im : norm_im);
    norm_shift = '0;
    for (int b = VEC_W - 1; b < SUM_W; b++) begin
      if (magnitude[b]) norm_shift = VEC_SHIFT_W'(b - VEC_W + 2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid   <= 1'b0;
      vec_in_valid <= 1'b0;
    end else if (clear) begin
      norm_valid   <= 1'b0;
      vec_in_valid <= 1'b0;
    end else begin
      norm_valid   <= run_end;
      vec_in_valid <= norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (run_end) begin
      norm_start  <= run_start;
      norm_excess <= OFFSET_W'(run_len) - OFFSET_W'(used_len);
      norm_half   <= (used_len - 1'b1) >> 1;
      norm_best   <= run_best;
      norm_re     <= run_re;
      norm_im     <= run_im;
    end
    vec_in_re   <= VEC_W'(norm_re >>> norm_shift);
    vec_in_im   <= VEC_W'(norm_im >>> norm_shift);
    vec_in_side <= {norm_start, norm_excess + OFFSET_W'(norm_half) + position_adjust, norm_best};
  end

  // fractional cfo from the angle of the run peak
  logic                      vec_out_valid;
  logic signed [ANGLE_W-1:0] vec_out_angle;
  logic        [ SIDE_W-1:0] vec_out_side;

  lgn_cordic_vector #(
      .IN_W(VEC_W)
  ) u_vector (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (vec_in_valid),
      .in_re    (vec_in_re),
      .in_im    (vec_in_im),
      .out_valid(vec_out_valid),
      .out_angle(vec_out_angle)
  );

  // At most two detections are in the vectoring at once, because run ends are at least two
  // samples apart, so their positions wait in a two-entry queue beside it.
  logic side_ready;
  logic side_valid;
  // the queue never fills, which a_side_room checks, so its level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] side_count;
  /* verilator lint_on UNUSEDSIGNAL */

  lgn_fifo #(
      .T    (logic [SIDE_W-1:0]),
      .DEPTH(2)
  ) u_side_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (vec_in_valid),
      .in_ready (side_ready),
      .in       (vec_in_side),
      .out_valid(side_valid),
      .out_ready(vec_out_valid),
      .out      (vec_out_side),
      .count    (side_count)
  );

  // position: low half with its carry, then the high half
  logic                       low_valid;
  logic        [  HALF_W-1:0] low_sum;
  logic                       low_carry;
  logic        [  HALF_W-1:0] low_high;
  logic                       low_negative;
  logic signed [ ANGLE_W-1:0] low_angle;
  logic                       found_valid;
  detect_t                    found;
  logic        [  SIDX_W-1:0] side_start;
  logic signed [OFFSET_W-1:0] side_offset;
  logic        [HALVES_W-1:0] side_best;
  logic        [HALVES_W-1:0] low_best;
  logic        [  HALF_W-1:0] offset_low;

  assign {side_start, side_offset, side_best} = vec_out_side;
  assign offset_low = HALF_W'(side_offset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid   <= 1'b0;
      found_valid <= 1'b0;
    end else if (clear) begin
      low_valid   <= 1'b0;
      found_valid <= 1'b0;
    end else begin
      low_valid   <= vec_out_valid;
      found_valid <= low_valid;
    end
  end

  always_ff @(posedge clk) begin
    {low_carry, low_sum} <= {1'b0, side_start[HALF_W-1:0]} + {1'b0, offset_low};
    low_high             <= side_start[SIDX_W-1:HALF_W];
    low_negative         <= side_offset < 0;
    low_angle            <= vec_out_angle;
    low_best             <= side_best;
    found.position       <= {low_high + (low_negative ? '1 : '0) + HALF_W'(low_carry), low_sum};
    found.frac_cfo       <= low_angle;
    found.halves_best    <= low_best;
  end

  // Agc hold: a run shorter than 2N, then its detection until it reaches the fifo. The limit
  // takes the registered size, so that log2n does not pass straight to busy.
  assign hold_limit = RUN_W'(1) << (log2n_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_pending <= 1'b0;
    end else if (clear) begin
      det_pending <= 1'b0;
    end else if (run_end) begin
      det_pending <= 1'b1;
    end else if (found_valid) begin
      det_pending <= 1'b0;
    end
  end

  assign busy = (in_run && (run_len < hold_limit)) || det_pending;

  // detections wait here for the sequencer, a detection into a full fifo is dropped
  logic fifo_full;

  lgn_det_fifo #(
      .item_t(detect_t),
      .DEPTH (4)
  ) u_det_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (found_valid),
      .push_data(found),
      .full     (fifo_full),
      .pop_valid(det_valid),
      .pop_ready(det_ready),
      .pop_data (det)
  );

  // cross-correlation
  lgn_xcorr #(
      .CFG         (CFG),
      .xcorr_req_t (xcorr_req_t),
      .xcorr_rsp_t (xcorr_rsp_t),
      .burst_req_t (burst_req_t),
      .burst_beat_t(burst_beat_t)
  ) u_xcorr (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .threshold      (cfg.xcorr_threshold),
      .window         (cfg.xcorr_window),
      .req_valid      (xcorr_req_valid),
      .req_ready      (xcorr_req_ready),
      .req            (xcorr_req),
      .rsp_valid      (xc_raw_valid),
      .rsp            (xc_raw),
      .burst_req_valid(burst_req_valid),
      .burst_req_ready(burst_req_ready),
      .burst_req      (burst_req),
      .burst_valid    (burst_valid),
      .burst_ready    (burst_ready),
      .burst          (burst)
  );

`ifndef SYNTHESIS
  // the reset in disable iff is not a synchronous use of rst_n
  /* verilator lint_off SYNCASYNCNET */
  a_no_detect_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) run_end |-> enable);
  a_peak_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_end |-> !abs_valid && !mant_valid && !square_valid && !power_valid);
  c_detection_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) found_valid && fifo_full);
  a_side_room :
  assert property (@(posedge clk) disable iff (!rst_n) vec_in_valid |-> side_ready);
  a_side_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) vec_out_valid |-> side_valid);
  a_level_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) metric_valid && metric_full |-> level_valid);
  a_run_counted :
  assert property (@(posedge clk) disable iff (!rst_n) in_run |-> run_len != '0);
  a_cut_guard :
  assert property (@(posedge clk) disable iff (!rst_n) run_end && run_cut |-> guard != GUARD_RSVD);
  a_cut_len_in_cap :
  assert property (@(posedge clk) disable iff (!rst_n) run_end && run_cut |-> cut_len <= run_cap);
  c_cut_run_end :
  cover property (@(posedge clk) disable iff (!rst_n) run_end && run_cut && guard == GUARD_1_4);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
