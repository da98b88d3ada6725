module lgn_xcorr
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type xcorr_req_t = lgn_pkg::xcorr_req_t,
    parameter type xcorr_rsp_t = lgn_pkg::xcorr_rsp_t,
    parameter type burst_req_t = lgn_pkg::burst_req_t,
    parameter type burst_beat_t = lgn_pkg::burst_beat_t
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic        [7:0] threshold,
    input  logic        [7:0] window,
    input  logic              req_valid,
    output logic              req_ready,
    input  xcorr_req_t        req,
    output logic              rsp_valid,
    output xcorr_rsp_t        rsp,
    output logic              burst_req_valid,
    input  logic              burst_req_ready,
    output burst_req_t        burst_req,
    input  logic              burst_valid,
    output logic              burst_ready,
    // only the sample, tag, first and last flags and the destination are used from a beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  burst_beat_t       burst
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned IN_W = CFG.in_w;
  localparam int unsigned REF_LEN = 64;
  localparam int unsigned X_W = (IN_W < 16) ? IN_W + 1 : 16;
  localparam int unsigned Y_W = IN_W + 4;
  localparam int unsigned PROD_W = X_W + 17;
  localparam int unsigned CORR_W = Y_W + 7;
  localparam int unsigned TRUNC = (CORR_W > 18) ? CORR_W - 18 : 0;
  localparam int unsigned TR_W = CORR_W - TRUNC;
  localparam int unsigned POW_W = 2 * TR_W;
  localparam int unsigned COMB_W = POW_W + 1;
  localparam int unsigned BEAT_ENERGY_W = 2 * Y_W + 1;
  localparam int unsigned ENERGY_SHIFT = 2 * TRUNC + 1;
  localparam int unsigned REF_LOG2 = $clog2(REF_LEN);
  localparam int unsigned TERM_SHIFT = (ENERGY_SHIFT > REF_LOG2) ? ENERGY_SHIFT - REF_LOG2 : 0;
  localparam int unsigned TERM_W = BEAT_ENERGY_W - TERM_SHIFT;
  localparam int unsigned RUN_W = TERM_W + REF_LOG2;
  localparam int unsigned ENERGY_W = RUN_W - (ENERGY_SHIFT - TERM_SHIFT);
  localparam int unsigned SUM_ENERGY_W = ENERGY_W + 1;
  localparam int unsigned SGN_CORR_W = REF_LOG2 + 3;
  localparam int unsigned SGN_POW_W = 2 * REF_LOG2 + 3;
  localparam int unsigned SGN_COMB_W = SGN_POW_W + 1;
  localparam int unsigned STORE_W = SGN_POW_W + POW_W + ENERGY_W;
  localparam int unsigned CAND_W = 8;
  localparam int unsigned BEAT_W = 10;
  localparam int unsigned DRAIN_CLOCKS = 14;
  localparam int unsigned LOG_W = 16;
  localparam int signed OFFSET_MIN = -(1 <<< (XCORR_OFFSET_W - 1));
  localparam int signed OFFSET_MAX = (1 <<< (XCORR_OFFSET_W - 1)) - 1;

  // log2(12 x 2) in 1/256: six times the mean power of an uncorrelated input
  // of the same energy, with the energy kept 2 TRUNC + 1 bits short
  localparam logic signed [LOG_W-1:0] OkLog = 16'sd1174;
  localparam logic signed [LOG_W-1:0] FirstLog = 16'sd1430;
  localparam logic signed [LOG_W-1:0] NoLog = {1'b1, {(LOG_W - 1) {1'b0}}};

  // An uncorrelated sign input gives a mean power of 4 REF_LEN per antenna. The bias moves
  // it to log2(4), the uncorrelated level of the linear ratio, so both share the threshold.
  localparam logic signed [LOG_W-1:0] SignBias = LOG_W'(256 * ($clog2(4 * REF_LEN * NA) - 2));

  typedef enum logic [2:0] {
    S_IDLE,
    S_REQ,
    S_RUN,
    S_DRAIN,
    S_THRESH,
    S_CHECK,
    S_RSP
  } state_e;

  typedef enum logic [1:0] {
    PASS_STORE,
    PASS_PEAK,
    PASS_FIRST
  } pass_e;

  typedef struct packed {
    logic signed [CORR_W-1:0] im;
    logic signed [CORR_W-1:0] re;
  } corr_t;

  typedef struct packed {
    logic signed [SGN_CORR_W-1:0] im;
    logic signed [SGN_CORR_W-1:0] re;
  } sgn_corr_t;

  state_e state;
  pass_e pass;
  logic [3:0] drain_count;
  // the run's best level serves the halves check beside this unit
  /* verilator lint_off UNUSEDSIGNAL */
  xcorr_req_t req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CAND_W-1:0] cand_count;
  logic signed [XCORR_OFFSET_W-1:0] first_offset;
  logic [LOG2N_W-1:0] burst_log2len;
  logic [REF_LEN-1:0] sign_re;
  logic [REF_LEN-1:0] sign_im;
  logic [7:0] threshold_q;

  // window placement
  logic [CAND_W-1:0] cand_req;
  logic signed [XCORR_OFFSET_W-1:0] offset_start;
  logic [LOG2N_W-1:0] log2len_req;
  logic [BEAT_W-1:0] lead_req;
  logic [BEAT_W-1:0] lead;
  logic [BEAT_W-1:0] guard_req;
  logic [BEAT_W-1:0] guard_q;
  logic [SIDX_W-1:0] window_first;
  logic [SIDX_W-1:0] skip_dist;
  logic [CAND_W-1:0] skip_req;

  always_comb begin
    int signed n_len;
    int signed guard_samples;
    int signed span;
    cand_req      = (window == '0) ? CAND_W'(1) : window;
    n_len         = 1 <<< req.ctx.log2n;
    guard_samples = n_len >>> (2 + int'(req.ctx.guard));
    guard_req     = BEAT_W'(guard_samples);
    offset_start  = XCORR_OFFSET_W'((guard_samples >>> 1) - (int'(cand_req) >>> 1));
    span          = int'(cand_req) + REF_LEN - 1;
    if (span <= 64) log2len_req = 4'd6;
    else if (span <= 128) log2len_req = 4'd7;
    else if (span <= 256) log2len_req = 4'd8;
    else log2len_req = 4'd9;
    lead_req = (BEAT_W'(1) << log2len_req) - BEAT_W'(span);
  end

  // Candidates before the first buffered sample are left out and their beats join the lead.
  // The sequencer never asks for a position before it, so fewer than W are left out.
  assign window_first = req.position + SIDX_W'(offset_start);
  assign skip_dist = req.first_sidx - window_first;
  assign skip_req = (req.first_live && !after_or_at(
      window_first, req.first_sidx
  )) ? CAND_W'(skip_dist) : '0;

  lgn_preamble_ref_rom #(
      .REF_LEN(REF_LEN)
  ) u_ref_rom (
      .log2n  (req_q.ctx.log2n),
      .sign_re(sign_re),
      .sign_im(sign_im)
  );

  // control
  logic beat_take;
  logic peak_found;
  logic signed [LOG_W-1:0] peak;
  logic signed [LOG_W-1:0] first_level;
  logic [CAND_W-1:0] peak_index;
  logic [CAND_W-1:0] first_from;
  logic [CAND_W-1:0] near_from;
  logic signed [LOG_W-1:0] threshold_log;
  logic first_found;
  logic [CAND_W-1:0] first_index;
  logic ok_q;

  // log2 of the first-path fraction, threshold / 256
  always_comb begin
    int unsigned msb;
    // only the bits just below the leading one are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [7:0] normalized;
    /* verilator lint_on UNUSEDSIGNAL */
    msb = 0;
    for (int b = 1; b < 8; b++) begin
      if (threshold_q[b]) msb = b;
    end
    normalized = threshold_q << (7 - msb);
    threshold_log = LOG_W'(256 * msb) + LOG_W'(log2_frac(normalized[6-:LOG_MANT_W])) -
        LOG_W'(256 * 8);
  end

  assign beat_take   = burst_valid && burst_ready;
  assign req_ready   = (state == S_IDLE);
  assign burst_ready = (state == S_RUN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= S_IDLE;
      pass          <= PASS_STORE;
      drain_count   <= '0;
      req_q         <= '0;
      cand_count    <= '0;
      first_offset  <= '0;
      lead          <= '0;
      burst_log2len <= '0;
      threshold_q   <= '0;
      first_level   <= '0;
      first_from    <= '0;
      near_from     <= '0;
      guard_q       <= '0;
      ok_q          <= 1'b0;
    end else if (clear) begin
      state       <= S_IDLE;
      pass        <= PASS_STORE;
      drain_count <= '0;
      ok_q        <= 1'b0;
    end else begin
      unique case (state)
        S_IDLE: begin
          if (req_valid) begin
            req_q         <= req;
            cand_count    <= cand_req - skip_req;
            first_offset  <= offset_start + XCORR_OFFSET_W'(skip_req);
            burst_log2len <= log2len_req;
            lead          <= lead_req + BEAT_W'(skip_req);
            guard_q       <= guard_req;
            threshold_q   <= threshold;
            pass          <= (NA > 1) ? PASS_STORE : PASS_PEAK;
            state         <= S_REQ;
          end
        end
        S_REQ: begin
          if (burst_req_ready) state <= S_RUN;
        end
        S_RUN: begin
          if (beat_take && burst.last) begin
            drain_count <= '0;
            state       <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          drain_count <= drain_count + 1'b1;
          if (drain_count == 4'(DRAIN_CLOCKS)) begin
            if (pass == PASS_STORE) begin
              pass  <= PASS_PEAK;
              state <= S_REQ;
            end else if (pass == PASS_PEAK) begin
              state <= S_THRESH;
            end else begin
              state <= S_CHECK;
            end
          end
        end
        S_THRESH: begin
          first_level <= (threshold_q == '0) ? NoLog : peak + threshold_log;
          first_from  <= ({2'b00, peak_index} > guard_q) ? CAND_W'({2'b00, peak_index} - guard_q) : '0;
          near_from   <= ({2'b00, peak_index} > (guard_q >> 1)) ?
              CAND_W'({2'b00, peak_index} - (guard_q >> 1)) : '0;
          pass <= PASS_FIRST;
          state <= S_REQ;
        end
        S_CHECK: begin
          ok_q  <= first_found && peak_found && (peak >= OkLog);
          state <= S_RSP;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // burst requests
  always_comb begin
    burst_req_valid   = (state == S_REQ);
    burst_req         = '0;
    burst_req.start   = req_q.position + SIDX_W'(first_offset) - SIDX_W'(lead);
    burst_req.log2len = burst_log2len;
    burst_req.ant     = (pass == PASS_STORE) ? 1'b0 : 1'(NA - 1);
    burst_req.dest    = DEST_XCORR;
  end

  // gain tag compensation against the beat at p + d0
  logic [3:0] tag_shift;
  logic [15:0] tag_mantissa;
  logic [3:0] ref_shift;
  logic [BEAT_W-1:0] beats_in;
  logic ref_beat;

  assign ref_beat = beat_take && (beats_in == lead);

  lgn_fft_gain_rom u_gain_rom (
      .code    (burst.tag),
      .shift   (tag_shift),
      .mantissa(tag_mantissa)
  );

  logic comp1_valid;
  logic signed [X_W-1:0] comp1_re;
  logic signed [X_W-1:0] comp1_im;
  logic [15:0] comp1_mantissa;
  logic [3:0] comp1_shift;
  logic [3:0] comp1_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp1_valid <= 1'b0;
      ref_shift   <= '0;
      beats_in    <= '0;
    end else begin
      comp1_valid <= !clear && beat_take;
      if (ref_beat) ref_shift <= tag_shift;
      if (clear || (state == S_REQ)) begin
        beats_in <= '0;
      end else if (beat_take) begin
        beats_in <= beats_in + 1'b1;
      end
    end
  end

  // the rotator can carry a full-scale corner past IN_W bits, so one more bit is kept
  always_ff @(posedge clk) begin
    comp1_re       <= X_W'(burst.sample.re);
    comp1_im       <= X_W'(burst.sample.im);
    comp1_mantissa <= tag_mantissa;
    comp1_shift    <= tag_shift;
    comp1_ref      <= ref_beat ? tag_shift : ref_shift;
  end

  logic comp2_valid;
  logic signed [PROD_W-1:0] comp2_re;
  logic signed [PROD_W-1:0] comp2_im;
  logic [4:0] comp2_shift;
  logic [PROD_W:0] comp2_round;
  logic [4:0] comp1_total;

  assign comp1_total = 5'd15 + 5'(comp1_shift) - 5'(comp1_ref);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp2_valid <= 1'b0;
    end else begin
      comp2_valid <= !clear && comp1_valid;
    end
  end

  always_ff @(posedge clk) begin
    comp2_re    <= PROD_W'(comp1_re * $signed({1'b0, comp1_mantissa}));
    comp2_im    <= PROD_W'(comp1_im * $signed({1'b0, comp1_mantissa}));
    comp2_shift <= comp1_total;
    comp2_round <= (PROD_W + 1)'(1) << (comp1_total - 5'd1);
  end

  // rounding add, with its one-hot term decoded a clock earlier, then the shift
  // and saturation in the next clock
  logic comp3_valid;
  logic signed [PROD_W:0] comp3_re;
  logic signed [PROD_W:0] comp3_im;
  logic [4:0] comp3_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp3_valid <= 1'b0;
    end else begin
      comp3_valid <= !clear && comp2_valid;
    end
  end

  always_ff @(posedge clk) begin
    comp3_re    <= (PROD_W + 1)'(comp2_re) + comp2_round;
    comp3_im    <= (PROD_W + 1)'(comp2_im) + comp2_round;
    comp3_shift <= comp2_shift;
  end

  function automatic logic signed [Y_W-1:0] shift_saturate(logic signed [PROD_W:0] value,
                                                           logic [4:0] shift);
    logic signed [PROD_W:0] shifted;
    shifted = value >>> shift;
    if (shifted > (PROD_W + 1)'((1 <<< (Y_W - 1)) - 1)) return {1'b0, {(Y_W - 1) {1'b1}}};
    if (shifted < -(PROD_W + 1)'(1 <<< (Y_W - 1))) return {1'b1, {(Y_W - 1) {1'b0}}};
    return Y_W'(shifted);
  endfunction

  logic corr_take;
  logic signed [Y_W-1:0] x_re;
  logic signed [Y_W-1:0] x_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_take <= 1'b0;
    end else begin
      corr_take <= !clear && comp3_valid;
    end
  end

  always_ff @(posedge clk) begin
    x_re <= shift_saturate(comp3_re, comp3_shift);
    x_im <= shift_saturate(comp3_im, comp3_shift);
  end

  // sign correlator against the stored reference
  logic signed [BEAT_W:0] beat_index;
  logic signed [CORR_W-1:0] sum_ri;
  logic signed [CORR_W-1:0] diff_ri;
  corr_t corr_total;

  assign sum_ri  = CORR_W'(x_re) + CORR_W'(x_im);
  assign diff_ri = CORR_W'(x_re) - CORR_W'(x_im);

  lgn_sign_correlator #(
      .TAPS (REF_LEN),
      .WIDTH(CORR_W)
  ) u_linear (
      .clk     (clk),
      .take    (corr_take),
      .sign_re (sign_re),
      .sign_im (sign_im),
      .sum_ri  (sum_ri),
      .diff_ri (diff_ri),
      .total_re(corr_total.re),
      .total_im(corr_total.im)
  );

  // The same correlation on the signs of the beat, which a level step inside the span
  // cannot weaken. Zero counts as positive.
  logic signed [SGN_CORR_W-1:0] sgn_sum_ri;
  logic signed [SGN_CORR_W-1:0] sgn_diff_ri;
  sgn_corr_t sgn_total;

  always_comb begin
    unique case ({
      x_re[Y_W-1], x_im[Y_W-1]
    })
      2'b00: begin
        sgn_sum_ri  = SGN_CORR_W'(2);
        sgn_diff_ri = '0;
      end
      2'b01: begin
        sgn_sum_ri  = '0;
        sgn_diff_ri = SGN_CORR_W'(2);
      end
      2'b10: begin
        sgn_sum_ri  = '0;
        sgn_diff_ri = -SGN_CORR_W'(2);
      end
      default: begin
        sgn_sum_ri  = -SGN_CORR_W'(2);
        sgn_diff_ri = '0;
      end
    endcase
  end

  lgn_sign_correlator #(
      .TAPS (REF_LEN),
      .WIDTH(SGN_CORR_W)
  ) u_sign (
      .clk     (clk),
      .take    (corr_take),
      .sign_re (sign_re),
      .sign_im (sign_im),
      .sum_ri  (sgn_sum_ri),
      .diff_ri (sgn_diff_ri),
      .total_re(sgn_total.re),
      .total_im(sgn_total.im)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (clear || (state == S_IDLE) || (state == S_REQ)) begin
      beat_index <= -$signed({1'b0, lead});
    end else if (corr_take) begin
      beat_index <= beat_index + 1'b1;
    end
  end

  // c1: candidate output and beat energy
  //
  // Lead beats are kept out of the span energy, because a lead beat from a pair never
  // written is unknown in simulation, and an unknown term stays in the running sum after
  // its removal.
  logic valid_c1;
  logic energy_c1;
  corr_t corr_c1;
  sgn_corr_t sgn_c1;
  logic [CAND_W-1:0] index_c1;
  logic [BEAT_ENERGY_W-1:0] beat_energy;
  logic cand_now;

  localparam logic signed [BEAT_W:0] FILL_BEATS = (BEAT_W + 1)'(REF_LEN - 1);

  logic signed [BEAT_W:0] cand_end;

  assign cand_end = FILL_BEATS + $signed((BEAT_W + 1)'(cand_count));
  assign cand_now = (beat_index >= FILL_BEATS) && (beat_index < cand_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1  <= 1'b0;
      energy_c1 <= 1'b0;
    end else begin
      valid_c1  <= !clear && corr_take && cand_now;
      energy_c1 <= !clear && corr_take && (beat_index >= 0);
    end
  end

  always_ff @(posedge clk) begin
    corr_c1     <= corr_total;
    sgn_c1      <= sgn_total;
    index_c1    <= CAND_W'(beat_index - FILL_BEATS);
    beat_energy <= BEAT_ENERGY_W'(x_re * x_re) + BEAT_ENERGY_W'(x_im * x_im);
  end

  // c2: squares, and the energy of the reference span ending at the same beat
  logic valid_c2;
  logic [CAND_W-1:0] index_c2;
  logic signed [TR_W-1:0] trunc_re;
  logic signed [TR_W-1:0] trunc_im;
  logic [POW_W-1:0] square_re;
  logic [POW_W-1:0] square_im;
  logic [POW_W-1:0] power_c2;
  logic [SGN_POW_W-1:0] sgn_square_re;
  logic [SGN_POW_W-1:0] sgn_square_im;
  logic [TERM_W-1:0] energy_term;
  logic [RUN_W-1:0] energy_run;

  assign trunc_re = TR_W'(corr_c1.re >>> TRUNC);
  assign trunc_im = TR_W'(corr_c1.im >>> TRUNC);
  assign energy_term = TERM_W'(beat_energy >> TERM_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
    end else begin
      valid_c2 <= !clear && valid_c1;
    end
  end

  always_ff @(posedge clk) begin
    index_c2 <= index_c1;
    square_re <= POW_W'(trunc_re * trunc_re);
    square_im <= POW_W'(trunc_im * trunc_im);
    sgn_square_re <= SGN_POW_W'(sgn_c1.re * sgn_c1.re);
    sgn_square_im <= SGN_POW_W'(sgn_c1.im * sgn_c1.im);
  end

  assign power_c2 = square_re + square_im;

  // running energy of the reference span
  lgn_xcorr_energy #(
      .SPAN  (REF_LEN),
      .TERM_W(TERM_W),
      .RUN_W (RUN_W)
  ) u_energy (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(clear || (state == S_REQ)),
      .take   (energy_c1),
      .term   (energy_term),
      .run    (energy_run)
  );

  // c2b: power held while the energy of the same span is summed
  logic valid_c2b;
  logic [CAND_W-1:0] index_c2b;
  logic [POW_W-1:0] power_c2b;
  logic [SGN_POW_W-1:0] sgn_power_c2b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2b <= 1'b0;
    end else begin
      valid_c2b <= !clear && valid_c2;
    end
  end

  always_ff @(posedge clk) begin
    index_c2b <= index_c2;
    power_c2b <= power_c2;
    sgn_power_c2b <= sgn_square_re + sgn_square_im;
  end

  // c3: own power and energy, stored antenna 0 values read
  logic valid_c3;
  logic [CAND_W-1:0] index_c3;
  logic [POW_W-1:0] power_c3;
  logic [ENERGY_W-1:0] energy_c3;
  logic [POW_W-1:0] stored_power;
  logic [ENERGY_W-1:0] stored_energy;
  logic [SGN_POW_W-1:0] sgn_power_c3;
  logic [SGN_POW_W-1:0] stored_sgn_power;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c3 <= 1'b0;
    end else begin
      valid_c3 <= !clear && valid_c2b;
    end
  end

  always_ff @(posedge clk) begin
    index_c3 <= index_c2b;
    power_c3 <= power_c2b;
    energy_c3 <= ENERGY_W'(energy_run >> (ENERGY_SHIFT - TERM_SHIFT));
    sgn_power_c3 <= sgn_power_c2b;
  end

  // antenna 0 power and energy kept for the combination
  if (NA > 1) begin : g_store
    logic ram_ce;
    logic ram_we;
    logic [CAND_W-1:0] ram_addr;
    logic [STORE_W-1:0] ram_rdata;

    always_comb begin
      if (pass == PASS_STORE) begin
        ram_ce   = valid_c3;
        ram_we   = 1'b1;
        ram_addr = index_c3;
      end else begin
        ram_ce   = valid_c2b;
        ram_we   = 1'b0;
        ram_addr = index_c2b;
      end
    end

    lgn_ram_sp #(
        .WORDS(1 << CAND_W),
        .WIDTH(STORE_W)
    ) u_power_ram (
        .clk  (clk),
        .ce   (ram_ce),
        .we   (ram_we),
        .addr (ram_addr),
        .wmask('1),
        .wdata({sgn_power_c3, energy_c3, power_c3}),
        .rdata(ram_rdata)
    );

    assign stored_power = ram_rdata[POW_W-1:0];
    assign stored_energy = ram_rdata[POW_W+ENERGY_W-1:POW_W];
    assign stored_sgn_power = ram_rdata[STORE_W-1:POW_W+ENERGY_W];
  end else begin : g_no_store
    assign stored_power = '0;
    assign stored_energy = '0;
    assign stored_sgn_power = '0;
  end

  // c4 to c8: combination with antenna 0, logarithms of the ratios and the score
  logic valid_c8;
  logic [CAND_W-1:0] index_c8;
  logic signed [LOG_W-1:0] score_c8;

  lgn_xcorr_score #(
      .POW_W       (POW_W),
      .ENERGY_W    (ENERGY_W),
      .SGN_POW_W   (SGN_POW_W),
      .COMB_W      (COMB_W),
      .SUM_ENERGY_W(SUM_ENERGY_W),
      .SGN_COMB_W  (SGN_COMB_W),
      .CAND_W      (CAND_W),
      .LOG_W       (LOG_W),
      .SignBias    (SignBias)
  ) u_score (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .valid_c3        (valid_c3),
      .combine         (pass != PASS_STORE),
      .index_c3        (index_c3),
      .power_c3        (power_c3),
      .energy_c3       (energy_c3),
      .sgn_power_c3    (sgn_power_c3),
      .stored_power    (stored_power),
      .stored_energy   (stored_energy),
      .stored_sgn_power(stored_sgn_power),
      .valid_c8        (valid_c8),
      .index_c8        (index_c8),
      .score_c8        (score_c8)
  );

  // c9: peak, then the earliest candidate above the fraction of it and at most G before it.
  // A path more than G/2 ahead of the peak must also reach twice the acceptance margin,
  // because at 0 dB noise and sidelobe candidates reach the acceptance level itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak        <= NoLog;
      peak_found  <= 1'b0;
      first_found <= 1'b0;
      first_index <= '0;
      peak_index  <= '0;
    end else if (clear || (state == S_IDLE)) begin
      peak        <= NoLog;
      peak_found  <= 1'b0;
      first_found <= 1'b0;
      first_index <= '0;
      peak_index  <= '0;
    end else if (valid_c8) begin
      if (pass == PASS_PEAK) begin
        peak_found <= 1'b1;
        if (score_c8 > peak) begin
          peak       <= score_c8;
          peak_index <= index_c8;
        end
      end else if (!first_found && (index_c8 >= first_from) && ((index_c8 == peak_index) ||
                   ((score_c8 >= first_level) &&
                    (score_c8 >= ((index_c8 >= near_from) ? OkLog : FirstLog))))) begin
        first_found <= 1'b1;
        first_index <= index_c8;
      end
    end
  end

  // response
  logic signed [XCORR_OFFSET_W:0] offset_sum;

  assign offset_sum = (XCORR_OFFSET_W + 1)'(first_offset) +
      (XCORR_OFFSET_W + 1)'({1'b0, first_index});

  always_comb begin
    rsp_valid    = (state == S_RSP);
    rsp          = '0;
    rsp.ok       = ok_q;
    rsp.offset   = XCORR_OFFSET_W'(offset_sum);
    rsp.position = req_q.position + SIDX_W'(offset_sum);
  end

`ifndef SYNTHESIS
  a_beat_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid && burst_ready |-> burst.dest == DEST_XCORR);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      burst_req_valid && !burst_req_ready && !clear |=> burst_req_valid && $stable(
      burst_req
  ));
  a_first_after_peak :
  assert property (@(posedge clk) disable iff (!rst_n) first_found |-> peak_found);
  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp.ok |-> int'(offset_sum) <= OFFSET_MAX && int'(offset_sum) >= OFFSET_MIN);
  a_position_buffered :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      req_valid && req_ready && req.first_live |-> after_or_at(
      req.position, req.first_sidx
  ));
  a_skip_below_window :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      req_valid && req_ready |-> skip_dist < SIDX_W'(cand_req) || skip_req == '0);
`endif

endmodule
