`timescale 1ns / 1ps

module tb_pilot_estimator #(
    parameter int NUM_ANT = 2,
    parameter int N_MAX = 1024,
    parameter int IN_W = 12
);
  import lgn_pkg::*;

  localparam lgn_cfg_t CFG = '{num_ant: NUM_ANT, n_max: N_MAX, in_w: IN_W};
  localparam int NA = CFG.num_ant;
  localparam real PI = 3.14159265358979323846;
  localparam longint WATCHDOG = 3_000_000;
  localparam int MAX_N = 1024;
  localparam int MAX_SYM = 48;

  // interpolation tables of the specification
  localparam int ATAN[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

  typedef struct {
    int re;
    int im;
  } icplx_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic [TIME_INTERP_W-1:0] time_interp = TIME_INTERP_W'(1);
  logic [NVAR_W-1:0] snr_low = 16'h0600;
  logic [ANGLE_W-1:0] phase_jump = 16'h2000;
  logic window_move_valid;
  logic window_move_later;
  logic fft_valid = 1'b0;
  fft_beat_t fft = '0;
  fft_job_t fft_job = '0;
  logic fft_done_valid = 1'b0;
  fft_done_t fft_done = '0;
  logic int_cfo_valid = 1'b0;
  int_cfo_t int_cfo = '0;
  logic xcorr_valid = 1'b0;
  xcorr_rsp_t xcorr = '0;
  logic cut_valid = 1'b0;
  logic cut_bank = 1'b0;
  logic [SYM_W-1:0] cut_sym = '0;
  logic chest_req_valid = 1'b0;
  logic chest_req_ready;
  chest_req_t chest_req = '0;
  logic chest_valid;
  logic chest_ready = 1'b0;
  chest_beat_t chest;
  logic report_valid;
  pilot_report_t report;
  longint cycle = 0;

  always #6.25 clk = !clk;

  lgn_pilot_estimator #(
      .CFG           (CFG),
      .fft_beat_t    (fft_beat_t),
      .fft_job_t     (fft_job_t),
      .fft_done_t    (fft_done_t),
      .chest_req_t   (chest_req_t),
      .chest_beat_t  (chest_beat_t),
      .pilot_report_t(pilot_report_t),
      .int_cfo_t     (int_cfo_t),
      .xcorr_rsp_t   (xcorr_rsp_t)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .time_interp      (time_interp),
      .snr_low          (snr_low),
      .phase_jump       (phase_jump),
      .fft_valid        (fft_valid),
      .fft              (fft),
      .fft_job          (fft_job),
      .fft_done_valid   (fft_done_valid),
      .fft_done         (fft_done),
      .int_cfo_valid    (int_cfo_valid),
      .int_cfo          (int_cfo),
      .xcorr_valid      (xcorr_valid),
      .xcorr            (xcorr),
      .cut_valid        (cut_valid),
      .cut_bank         (cut_bank),
      .cut_sym          (cut_sym),
      .level_step       (1'b0),
      .level_step_bank  (1'b0),
      .chest_req_valid  (chest_req_valid),
      .chest_req_ready  (chest_req_ready),
      .chest_req        (chest_req),
      .chest_valid      (chest_valid),
      .chest_ready      (chest_ready),
      .chest            (chest),
      .report_valid     (report_valid),
      .report           (report),
      .window_move_valid(window_move_valid),
      .window_move_later(window_move_later)
  );

  // result bookkeeping
  int errors = 0;
  string first_error = "";
  int beats_checked = 0;
  int streams_checked = 0;
  int phases_extrapolated = 0;
  int holds_corrected = 0;
  int wide_terms = 0;

  function automatic void fail(string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors < 20) $display("ERROR %0t %s", $time, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL pilot_estimator watchdog");
      $error("watchdog");
      $finish;
    end
  end

  // waveform sequences
  bit pilot_seq[1024];
  bit preamble_seq[512];

  function automatic void make_sequences();
    bit [10:0] w;
    bit [ 8:0] p;
    w = '1;
    for (int c = 0; c < 1024; c++) begin
      pilot_seq[c] = w[10];
      w = {w[9:0], w[10] ^ w[1]};
    end
    p = '1;
    for (int i = 0; i < 512; i++) begin
      preamble_seq[i] = p[8];
      p = {p[7:0], p[8] ^ p[3]};
    end
  endfunction

  function automatic int bitrev(int value, int bits);
    int result = 0;
    for (int b = 0; b < bits; b++) if (value & (1 << b)) result |= 1 << (bits - 1 - b);
    return result;
  endfunction

  function automatic int wrap(int value, int n);
    int result = value % n;
    if (result < 0) result += n;
    return result;
  endfunction

  // channel: up to three paths per antenna and a common doppler phase per symbol
  int num_paths;
  real path_delay[3];
  real path_re[MAX_ANT][3];
  real path_im[MAX_ANT][3];
  real doppler;
  real path_doppler[3] = '{0.0, 0.0, 0.0};
  real amplitude;
  real noise_sigma;
  real antenna_gain[MAX_ANT] = '{1.0, 1.0};
  int jump_sym = -1;
  real jump_phase = 0.0;
  real drift = 0.0;
  bit noise_only[MAX_SYM];

  function automatic void channel(int ant, int k, int sym, int n, output real hr, output real hi);
    real phase;
    hr = 0.0;
    hi = 0.0;
    for (int p = 0; p < num_paths; p++) begin
      phase = -2.0 * PI * k * path_delay[p] / n + path_doppler[p] * sym;
      hr += path_re[ant][p] * $cos(phase) - path_im[ant][p] * $sin(phase);
      hi += path_re[ant][p] * $sin(phase) + path_im[ant][p] * $cos(phase);
    end
    phase = doppler * sym;
    if (jump_sym >= 0 && sym >= jump_sym) phase += jump_phase;
    // the useful part of symbol sym arrives drift * (sym + 1) samples late
    phase -= 2.0 * PI * k * drift * (sym + 1) / n;
    rotate_real(hr, hi, phase);
    hr *= antenna_gain[ant];
    hi *= antenna_gain[ant];
  endfunction

  function automatic void rotate_real(inout real re, inout real im, input real phase);
    real t;
    t  = re * $cos(phase) - im * $sin(phase);
    im = re * $sin(phase) + im * $cos(phase);
    re = t;
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic bit fits17(longint value);
    return value >= -65536 && value <= 65535;
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = ($urandom % 1000000 + 1) / 1000001.0;
    u2 = ($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int to_word(real value);
    int result;
    result = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (result > 32767) result = 32767;
    if (result < -32768) result = -32768;
    return result;
  endfunction

  // reference model of the pilot memory, written from the specification
  icplx_t model_column[2][MAX_N/4][2][MAX_ANT];
  icplx_t model_edge[2][4][2][MAX_ANT];
  icplx_t model_preamble[MAX_N/2][MAX_ANT];
  int model_pre_exp[MAX_ANT];
  int model_ref[2];

  // antennas left out of the frame in each bank, as the last job sent to it gives them
  bit [MAX_ANT-1:0] model_off[2];

  function automatic icplx_t stored(bit bank, int j, int entry, int ant);
    icplx_t zero = '{0, 0};
    return model_off[bank][ant] ? zero : model_column[bank][j][entry][ant];
  endfunction

  function automatic icplx_t stored_edge(bit bank, int phase, int side, int ant);
    icplx_t zero = '{0, 0};
    return model_off[bank][ant] ? zero : model_edge[bank][phase][side][ant];
  endfunction

  // bookkeeping of the pilot memory, per bank
  typedef struct {
    int tag[4][2];
    bit seed[4][2];
    bit newest[4];
    int newest_cpe[4];
    int advance[8];
    bit advance_ok[8];
    int reported;
    int rate;
    bit jump_valid;
    int jump_sym;
    int jump_angle;
    bit freq_flat;
    int freq_level;
    int curve_level;
    int time_level;
    int residual_level;
    bit time_valid;
    bit cut_valid;
    int cut_sym;
  } book_model_t;

  book_model_t model_book[2];

  function automatic void book_reset(bit bank);
    for (int p = 0; p < 4; p++) begin
      for (int e = 0; e < 2; e++) begin
        model_book[bank].tag[p][e]  = 0;
        model_book[bank].seed[p][e] = 1'b0;
      end
      model_book[bank].newest[p] = 1'b0;
      model_book[bank].newest_cpe[p] = 0;
    end
    for (int k = 0; k < 8; k++) begin
      model_book[bank].advance[k] = 0;
      model_book[bank].advance_ok[k] = 1'b0;
    end
    model_book[bank].reported = 255;
    model_book[bank].rate = 0;
    model_book[bank].jump_valid = 1'b0;
    model_book[bank].jump_sym = 0;
    model_book[bank].jump_angle = 0;
    model_book[bank].freq_flat = 1'b0;
    model_book[bank].freq_level = 0;
    model_book[bank].curve_level = 0;
    model_book[bank].time_level = 0;
    model_book[bank].residual_level = 0;
    model_book[bank].time_valid = 1'b0;
    model_book[bank].cut_valid = 1'b0;
    model_book[bank].cut_sym = 0;
  endfunction

  function automatic void book_seed(bit bank);
    int time_level;
    int residual_level;
    bit time_valid;
    time_level = model_book[bank].time_level;
    residual_level = model_book[bank].residual_level;
    time_valid = model_book[bank].time_valid;
    book_reset(bank);
    model_book[bank].time_level = time_level;
    model_book[bank].residual_level = residual_level;
    model_book[bank].time_valid = time_valid;
    for (int p = 0; p < 4; p++) begin
      model_book[bank].tag[p][0]  = p - 8;
      model_book[bank].tag[p][1]  = p - 4;
      model_book[bank].seed[p][1] = 1'b1;
      model_book[bank].newest[p]  = 1'b1;
    end
    model_book[bank].reported = -1;
  endfunction

  function automatic int entry_time(bit bank, int phase, bit entry);
    return model_book[bank].seed[phase][entry] ? -1 : model_book[bank].tag[phase][entry];
  endfunction

  function automatic int span_of(int later, int earlier);
    int d = later - earlier;
    return d < 0 ? 0 : (d > 31 ? 31 : d);
  endfunction

  function automatic bit behind_jump(bit bank, int when, int now);
    return model_book[bank].jump_valid && when < model_book[bank].jump_sym &&
        model_book[bank].jump_sym <= now;
  endfunction

  function automatic int wrap16(longint value);
    longint v = value & 65535;
    return v >= 32768 ? int'(v - 65536) : int'(v);
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32767) return -32767;
    return int'(value);
  endfunction

  function automatic icplx_t least_squares(icplx_t y, bit negate, int scale);
    icplx_t v;
    v.re = int'((longint'(y.re) * scale + 16384) >>> 15);
    v.im = int'((longint'(y.im) * scale + 16384) >>> 15);
    if (negate) begin
      v.re = -v.re;
      v.im = -v.im;
    end
    return v;
  endfunction

  function automatic int align_one(int value, int shift);
    longint wide;
    if (shift > 8) return value == 0 ? 0 : (value < 0 ? -32767 : 32767);
    if (shift >= 0) return sat16(longint'(value) <<< shift);
    if (shift < -16) return 0;
    wide = (longint'(value) + (longint'(1) <<< (-shift - 1))) >>> (-shift);
    return sat16(wide);
  endfunction

  function automatic icplx_t rotate(icplx_t v, int angle);
    longint x, y, z, t;
    icplx_t result;
    x = longint'(v.re) * 4;
    y = longint'(v.im) * 4;
    z = angle;
    if (z > 16384) begin
      t = x;
      x = -y;
      y = t;
      z -= 16384;
    end else if (z < -16384) begin
      t = x;
      x = y;
      y = -t;
      z += 16384;
    end
    for (int i = 0; i < 14; i++) begin
      t = x;
      if (z >= 0) begin
        x = x - (y >>> i);
        y = y + (t >>> i);
        z -= ATAN[i];
      end else begin
        x = x + (y >>> i);
        y = y - (t >>> i);
        z += ATAN[i];
      end
    end
    result.re = sat16((x * 39797 + (longint'(1) <<< 17)) >>> 18);
    result.im = sat16((y * 39797 + (longint'(1) <<< 17)) >>> 18);
    return result;
  endfunction

  function automatic int ramp_angle(longint turns, int log2n);
    int wrapped;
    wrapped = int'(turns & ((longint'(1) << log2n) - 1));
    wrapped = wrapped << (16 - log2n);
    return wrapped >= 32768 ? wrapped - 65536 : wrapped;
  endfunction

  function automatic void model_beat(sym_kind_e kind, int sym, bit bank, int log2n, int guard,
                                     int shift, int ant, int bin, icplx_t y, int exponent);
    int n, half, k, c;
    icplx_t v;
    n = 1 << log2n;
    half = 3 * n / 8;
    k = bin >= n / 2 ? bin - n : bin;
    c = k + half;
    if (kind == SYM_PREAMBLE) begin
      if (bin % 2 == 0) model_preamble[bin/2][ant] = y;
      model_pre_exp[ant] = exponent;
      return;
    end
    if (c < 0 || c > 2 * half || c % 3 != 0) return;
    if (!(c == 0 || c == 2 * half || c % 12 == 3 * (sym % 4))) return;
    v = least_squares(y, pilot_seq[c], 24576);
    v.re = align_one(v.re, exponent - model_ref[bank]);
    v.im = align_one(v.im, exponent - model_ref[bank]);
    v = rotate(v, ramp_angle(-longint'(k) * (shift - (n >> (5 + guard))), log2n));
    if (c == 0 || c == 2 * half) model_edge[bank][sym%4][c!=0][ant] = v;
    else model_column[bank][c/3][!model_book[bank].newest[sym%4]][ant] = v;
  endfunction

  // 256 log2(1 - 2^-((32 i + 16) / 256)) and 16 x 2^((16 i + 8) / 256) of the curvature level
  localparam int LOG_SUB[64] = '{
      -1167,
      -777,
      -604,
      -495,
      -418,
      -358,
      -311,
      -273,
      -241,
      -214,
      -190,
      -170,
      -153,
      -137,
      -124,
      -112,
      -101,
      -92,
      -83,
      -75,
      -68,
      -62,
      -57,
      -52,
      -47,
      -43,
      -39,
      -36,
      -33,
      -30,
      -27,
      -25,
      -23,
      -21,
      -19,
      -17,
      -16,
      -15,
      -13,
      -12,
      -11,
      -10,
      -9,
      -9,
      -8,
      -7,
      -7,
      -6,
      -6,
      -5,
      -5,
      -4,
      -4,
      -4,
      -3,
      -3,
      -3,
      -3,
      -2,
      -2,
      -2,
      -2,
      -2,
      -2
  };
  localparam int CURVE_FACTOR[16] = '{
      16,
      17,
      18,
      19,
      19,
      20,
      21,
      22,
      23,
      24,
      25,
      26,
      27,
      29,
      30,
      31
  };

  function automatic void model_seed(bit bank, int log2n, int guard, int m, int d);
    int n, half, k, bin;
    icplx_t v, previous[MAX_ANT];
    icplx_t even[MAX_N/8+1][MAX_ANT];
    n = 1 << log2n;
    half = 3 * n / 8;
    model_ref[bank] = model_pre_exp[0];
    if (NA > 1 && model_pre_exp[1] > model_ref[bank]) model_ref[bank] = model_pre_exp[1];
    book_seed(bank);
    drift_rate[bank] = 0;
    for (int j = 0; j <= n / 4; j += 2) begin
      k   = 3 * j - half;
      bin = wrap(k + m, n);
      for (int a = 0; a < NA; a++) begin
        v = least_squares(model_preamble[bin/2][a], preamble_seq[3*j/2], 23170);
        v.re = align_one(v.re, model_pre_exp[a] - model_ref[bank]);
        v.im = align_one(v.im, model_pre_exp[a] - model_ref[bank]);
        v = rotate(v, ramp_angle(longint'(k) * d, log2n));
        if (j != 0 && j != n / 4) model_column[bank][j][1][a] = v;
        if (j != 0) begin
          model_column[bank][j-1][1][a].re = (previous[a].re + v.re) >>> 1;
          model_column[bank][j-1][1][a].im = (previous[a].im + v.im) >>> 1;
        end
        previous[a]  = v;
        even[j/2][a] = v;
      end
    end

    // flatness of the seed over 12 and 24 carriers for the choice of time interpolation
    begin
      longint sums[2][2];
      for (int w = 0; w < 2; w++) begin
        sums[w][0] = 0;
        sums[w][1] = 0;
        for (int j = 2 * (w + 1); j <= n / 4 - 2 * (w + 1); j += 2) begin
          for (int a = 0; a < NA; a++) begin
            int r_re, r_im;
            icplx_t centre, left, right;
            centre = even[j/2][a];
            left   = even[j/2-w-1][a];
            right  = even[j/2+w+1][a];
            r_re   = centre.re - ((left.re + right.re) >>> 1);
            r_im   = centre.im - ((left.im + right.im) >>> 1);
            sums[w][0] += (r_re < 0 ? -r_re : r_re) + (r_im < 0 ? -r_im : r_im);
            sums[w][1] += (centre.re < 0 ? -centre.re : centre.re) +
                (centre.im < 0 ? -centre.im : centre.im);
          end
        end
      end

      // residual levels over 12 and 24 carriers
      begin
        int narrow, wide;
        narrow = 2 * (log2_q8(sums[0][0]) - log2_q8(sums[0][1]));
        wide = 2 * (log2_q8(sums[1][0]) - log2_q8(sums[1][1]));
        model_book[bank].freq_flat = sums[0][1] != 0 && narrow < -512;
        model_book[bank].freq_level = sums[1][1] == 0 ? 32767 : wide - 1024;
        if (sums[1][1] != 0 && sums[0][1] != 0 && narrow - 768 > model_book[bank].freq_level)
          model_book[bank].freq_level = narrow - 768;

        // curvature over 24 carriers, less the preamble's noise that the 12-carrier level shows
        model_book[bank].curve_level = -32768;
        if (sums[0][1] != 0 && sums[1][1] != 0 && wide > narrow) begin
          model_book[bank].curve_level = wide + 24 +
              (wide - narrow < 2048 ? LOG_SUB[(wide-narrow)>>5] : 0);
          if (model_book[bank].curve_level > 0) model_book[bank].curve_level = 0;
        end
      end
    end
  endfunction

  // choice of time interpolation: the largest error term of linear mode against the flatness
  int chosen_linear = 0;
  int chosen_none = 0;
  bit chose_none[MAX_SYM];

  function automatic int hold_term(int span);
    int table_value[8] = '{-1024, -512, -212, 0, 165, 300, 413, 512};
    return table_value[(span>8?8 : span)-1];
  endfunction

  function automatic bit frequency_only(bit bank, int sym, int num_data, bit own_bridged);
    int span4 [3] = '{-1748, -1536, -1748};
    int span8 [7] = '{-1123, -724, -560, -512, -560, -724, -1123};
    int extrap[3] = '{-1371, -724, -311};
    int x, residual, worst;
    bit any;
    x = model_book[bank].time_level;
    residual = model_book[bank].residual_level;
    any = 1'b0;
    worst = 0;
    for (int phase = 0; phase < 4; phase++) begin
      bit newer, older, ahead, across, has;
      int newer_tag, older_tag, held, span, term;
      newer = model_book[bank].newest[phase];
      older = !newer;
      newer_tag = model_book[bank].tag[phase][newer];
      older_tag = model_book[bank].tag[phase][older];
      ahead = newer_tag > sym;
      across = model_book[bank].jump_valid && sym < model_book[bank].jump_sym &&
          model_book[bank].jump_sym <= newer_tag;
      has = 1'b1;
      if (ahead && model_book[bank].seed[phase][older] && !across) begin
        term = residual + hold_term(span_of(newer_tag, sym));
      end else if (ahead && newer_tag - older_tag <= 8 && !across) begin
        has = sym != older_tag;
        if (has)
          term = 2 * x + (newer_tag - older_tag == 4 ? span4[sym-older_tag-1] :
                                 span8[sym-older_tag-1]);
      end else if (newer_tag < sym && sym - newer_tag <= 3 && newer_tag + 4 > num_data &&
                   !model_book[bank].seed[phase][newer] && !model_book[bank].seed[phase][older] &&
                   newer_tag - older_tag == 4 && !behind_jump(
              bank, older_tag, sym
          )) begin
        term = 2 * x + extrap[sym-newer_tag-1];
      end else begin
        held = ahead ? entry_time(bank, phase, older) : entry_time(bank, phase, newer);
        span = span_of(sym, held);
        has  = span != 0 && !(!own_bridged && model_book[bank].seed[phase][ahead?older : newer]);
        term = residual + hold_term(span == 0 ? 1 : span);
      end
      if (has && (!any || term > worst)) begin
        worst = term;
        any   = 1'b1;
      end
    end
    // the largest step of the recent advances from the rate
    begin
      int largest, jitter;
      largest = 0;
      for (int k = 0; k < 8; k++) begin
        int deviation;
        deviation = wrap16(model_book[bank].advance[k] - model_book[bank].rate);
        if (deviation < 0) deviation = -deviation;
        if (model_book[bank].advance_ok[k] && deviation > largest) largest = deviation;
      end
      jitter = 2 * log2_q8(largest) - 6834;
      if (any && jitter > worst) worst = jitter;
    end
    return model_book[bank].time_valid && any && model_book[bank].freq_flat &&
        model_book[bank].freq_level + 256 < worst;
  endfunction

  // expected estimate stream
  icplx_t expect_h[MAX_N][MAX_ANT];
  bit expect_pilot[MAX_N];

  function automatic icplx_t turn_by(icplx_t v, icplx_t phasor);
    icplx_t r;
    r.re = sat16((longint'(v.re) * phasor.re - longint'(v.im) * phasor.im + 16384) >>> 15);
    r.im = sat16((longint'(v.re) * phasor.im + longint'(v.im) * phasor.re + 16384) >>> 15);
    return r;
  endfunction

  // the drift turn of carrier k, ((k G + 2^9) >> 10) in 16 bits
  function automatic int drift_angle(int k, longint turn);
    longint wrapped;
    wrapped = ((longint'(k) * turn + 512) & 64'h3ff_ffff) >> 10;
    return wrapped >= 32768 ? int'(wrapped - 65536) : int'(wrapped);
  endfunction

  function automatic void model_stream(slot_desc_t desc, int mode);
    bit interp_on;
    int n, half, last, p, sym, weight, back;
    int anchors[$];
    icplx_t anchor_h[MAX_N/4+1][MAX_ANT];
    icplx_t prev, next, h;
    bit bank;
    bit plan_prev[4], plan_next[4], plan_rotate[4], plan_skip[4];
    bit own;
    bit own_bridged;
    int own_rate;
    int plan_weight[4];
    int plan_bias;
    icplx_t plan_phasor[4];
    longint plan_drift[4][2];
    bit drift_on;
    n = 1 << desc.ctx.log2n;
    half = 3 * n / 8;
    last = n / 4;
    back = n >> (5 + int'(desc.ctx.guard));
    p = desc.pilot_phase;
    sym = desc.sym;
    bank = desc.ctx.parity;
    interp_on = mode != 0 && desc.kind == SYM_DATA;
    own = model_book[bank].newest[sym%4];
    own_bridged = model_book[bank].seed[sym%4][own];
    if (mode >= 2 && desc.kind == SYM_DATA) begin
      interp_on = !frequency_only(bank, sym, int'(desc.ctx.num_data), own_bridged);
      if (interp_on) chosen_linear++;
      else chosen_none++;
      chose_none[sym] = !interp_on;
    end
    // only a linear data stream with a rate goes through the drift rotator
    drift_on = interp_on && desc.kind == SYM_DATA && drift_rate[bank] != 0;
    own_rate = (!model_book[bank].seed[sym%4][own] && model_book[bank].tag[sym%4][own] == sym) ?
        model_book[bank].newest_cpe[sym%4] : model_book[bank].rate;
    // bias of the advances over the last report's span against its rate
    begin
      longint bias_sum;
      bit bias_ok, last_entry;
      int last, last_phase, last_old, last_span;
      last = model_book[bank].reported;
      last_phase = ((last % 4) + 4) % 4;
      last_entry = model_book[bank].newest[last_phase];
      last_old = entry_time(bank, last_phase, !last_entry);
      last_span = last - last_old;
      bias_ok = !model_book[bank].seed[last_phase][last_entry] &&
          model_book[bank].tag[last_phase][last_entry] == last && last_span >= 1 &&
          last_span <= 4 && !behind_jump(bank, last_old, last);
      bias_sum = 0;
      for (int k = last_old + 1; bias_ok && k <= last; k++) begin
        bias_sum += model_book[bank].advance[(k%8+8)%8];
        bias_ok &= model_book[bank].advance_ok[(k%8+8)%8];
      end
      plan_bias = bias_ok ? wrap16(((bias_sum * rate_scale(last_span)) >>> 16) -
                                   model_book[bank].newest_cpe[last_phase]) : 0;
    end
    for (int phase = 0; phase < 4; phase++) begin
      bit newer, older, ahead, across, turned;
      int newer_tag, older_tag, held, span, angle, rate;
      newer = model_book[bank].newest[phase];
      older = !newer;
      newer_tag = model_book[bank].tag[phase][newer];
      older_tag = model_book[bank].tag[phase][older];
      ahead = newer_tag > sym;
      across = model_book[bank].jump_valid && sym < model_book[bank].jump_sym &&
          model_book[bank].jump_sym <= newer_tag;
      if (interp_on && ahead && desc.kind == SYM_DATA && model_book[bank].seed[phase][older] &&
          !across) begin
        plan_prev[phase] = newer;
        plan_skip[phase] = 1'b0;
        plan_next[phase] = 1'b0;
        plan_weight[phase] = 0;
        span = -span_of(newer_tag, sym);
        rate = model_book[bank].newest_cpe[phase];
        turned = 1'b0;
        plan_drift[phase][0] = sym - newer_tag;
        plan_drift[phase][1] = 0;
      end else if (interp_on && ahead && newer_tag - older_tag <= 8 && !across) begin
        plan_prev[phase] = older;
        plan_skip[phase] = 1'b0;
        plan_next[phase] = 1'b1;
        plan_weight[phase] = (newer_tag - older_tag == 4 ? 2 * (sym - older_tag) : sym - older_tag) % 8;
        span = 0;
        rate = 0;
        turned = behind_jump(bank, entry_time(bank, phase, older), sym);
        plan_drift[phase][0] = sym - entry_time(bank, phase, older);
        plan_drift[phase][1] = sym - entry_time(bank, phase, newer);
      end else if (interp_on && !ahead && newer_tag < sym && sym - newer_tag <= 3 &&
                   newer_tag + 4 > int'(desc.ctx.num_data) &&
                   !model_book[bank].seed[phase][newer] && !model_book[bank].seed[phase][older] &&
                   newer_tag - older_tag == 4 &&
                   !behind_jump(
              bank, older_tag, sym
          )) begin
        // last two pilots of the phase extrapolated at the frame's end
        plan_prev[phase]   = older;
        plan_skip[phase]   = 1'b0;
        plan_next[phase]   = 1'b1;
        plan_weight[phase] = 2 * (sym - older_tag);
        phases_extrapolated++;
        span = 0;
        rate = 0;
        turned = 1'b0;
        plan_drift[phase][0] = sym - older_tag;
        plan_drift[phase][1] = sym - newer_tag;
      end else begin
        held = ahead ? entry_time(bank, phase, older) : entry_time(bank, phase, newer);
        plan_prev[phase] = ahead ? older : newer;
        plan_skip[phase] = desc.kind == SYM_DATA && !own_bridged &&
            model_book[bank].seed[phase][ahead ? older : newer];
        plan_next[phase] = 1'b0;
        plan_weight[phase] = 0;
        span = span_of(sym, held);
        rate = own_rate;
        turned = behind_jump(bank, held, sym);
        plan_drift[phase][0] = sym - held;
        plan_drift[phase][1] = 0;
      end
      angle = wrap16(longint'(span) * rate + (turned ? model_book[bank].jump_angle : 0));
      // short holds sum the advances measured symbol by symbol
      if ((span < 0 ? -span : span) <= 4) begin
        int sum, first;
        bit ok;
        sum = turned ? model_book[bank].jump_angle : 0;
        ok = 1'b1;
        first = span < 0 ? sym + 1 : sym - span + 1;
        for (int k = 0; k < (span < 0 ? -span : span); k++) begin
          ok &= model_book[bank].advance_ok[(first+k)%8];
          if (span < 0) sum = wrap16(sum - model_book[bank].advance[(first+k)%8]);
          else sum = wrap16(sum + model_book[bank].advance[(first+k)%8]);
        end
        if (ok) angle = wrap16(sum - wrap16(longint'(span) * plan_bias));
        if (ok && span != 0 && plan_bias != 0) holds_corrected++;
      end
      plan_rotate[phase] = angle != 0;
      plan_phasor[phase] = rotate('{re: 32767, im: 0}, angle);
      // drift over each entry's age, modulo 2^26
      for (int e = 0; e < 2; e++)
      plan_drift[phase][e] = (plan_drift[phase][e] * drift_rate[bank]) & 64'h3ff_ffff;
    end
    for (int j = 0; j <= last; j++) begin
      if (desc.kind == SYM_DATA && !interp_on && !(j == 0 || j == last || j % 4 == p)) continue;
      if (!(j == 0 || j == last) && plan_skip[j%4]) continue;
      anchors.push_back(j);
      for (int a = 0; a < NA; a++) begin
        if (j == 0 || j == last) begin
          anchor_h[j][a] = stored_edge(bank, sym % 4, j != 0, a);
          if (drift_on) anchor_h[j][a] = rotate(anchor_h[j][a], 0);
        end else begin
          prev = stored(bank, j, plan_prev[j%4], a);
          next = plan_next[j%4] ? stored(bank, j, !plan_prev[j%4], a) : prev;
          if (plan_rotate[j%4]) prev = turn_by(prev, plan_phasor[j%4]);
          if (drift_on) begin
            prev = rotate(prev, drift_angle(3 * j - half, plan_drift[j%4][0]));
            next = rotate(next, drift_angle(3 * j - half, plan_drift[j%4][1]));
          end
          h.re = sat16(prev.re + ((((next.re - prev.re) * plan_weight[j%4]) + 4) >>> 3));
          h.im = sat16(prev.im + ((((next.im - prev.im) * plan_weight[j%4]) + 4) >>> 3));
          anchor_h[j][a] = h;
        end
      end
    end
    for (int i = 0; i + 1 < anchors.size(); i++) begin
      int left, right, gap;
      left  = anchors[i];
      right = anchors[i+1];
      gap   = 3 * (right - left);
      for (int o = 0; o < gap; o++) begin
        int c;
        c = 3 * left + o;
        weight = (o * 36 / gap) * 16384;
        weight = (2 * weight + 36) / 72;
        expect_pilot[c] = c == 0 || c % 12 == 3 * p;
        for (int a = 0; a < NA; a++) begin
          h.re = int'((longint'(anchor_h[left][a].re) * 16384 +
                       longint'(anchor_h[right][a].re - anchor_h[left][a].re) * weight + 8192) >>> 14);
          h.im = int'((longint'(anchor_h[left][a].im) * 16384 +
                       longint'(anchor_h[right][a].im - anchor_h[left][a].im) * weight + 8192) >>> 14);
          expect_h[c][a] =
              rotate(h, ramp_angle(longint'(c - half) * (desc.shift - back), desc.ctx.log2n));
        end
      end
    end
    expect_pilot[2*half] = 1'b1;
    for (int a = 0; a < NA; a++) begin
      expect_h[2*half][a] = rotate(
          anchor_h[last][a], ramp_angle(longint'(half) * (desc.shift - back), desc.ctx.log2n));
    end
  endfunction

  // reference model of the per-symbol report
  localparam int LOG2_TABLE[16] = '{
      0,
      22,
      44,
      63,
      82,
      100,
      118,
      134,
      150,
      165,
      179,
      193,
      207,
      220,
      232,
      244
  };

  function automatic int top_bit(longint value);
    int position = 0;
    for (int i = 0; i < 44; i++) if (value & (longint'(1) << i)) position = i;
    return position;
  endfunction

  function automatic int vector_angle(longint re, longint im);
    longint x, y, z, t, bits;
    int shift;
    bits = (re < 0 ? ~re : re) | (im < 0 ? ~im : im);
    bits &= (longint'(1) << 44) - 1;
    shift = top_bit(bits) > 14 ? top_bit(bits) - 14 : 0;
    x = longint'(16'(re >>> shift));
    y = longint'(16'(im >>> shift));
    x = longint'($signed(16'(x))) * 4;
    y = longint'($signed(16'(y))) * 4;
    if (x < 0 && y >= 0) begin
      t = x;
      x = y;
      y = -t;
      z = 16384;
    end else if (x < 0) begin
      t = x;
      x = -y;
      y = t;
      z = -16384;
    end else begin
      z = 0;
    end
    for (int i = 0; i < 14; i++) begin
      t = x;
      if (y < 0) begin
        x = x - (y >>> i);
        y = y + (t >>> i);
        z -= ATAN[i];
      end else begin
        x = x + (y >>> i);
        y = y - (t >>> i);
        z += ATAN[i];
      end
    end
    return int'($signed(16'(z)));
  endfunction

  function automatic int log2_q8(longint value);
    int e;
    e = top_bit(value);
    return 256 * e + LOG2_TABLE[int'(((value*16)>>e)&15)];
  endfunction

  function automatic int time_noise_scale(int log2n, bit phase_zero);
    case (log2n)
      6: return phase_zero ? 58254 : 29127;
      7: return phase_zero ? 11651 : 9709;
      8: return phase_zero ? 4481 : 4161;
      9: return phase_zero ? 2009 : 1942;
      10: return phase_zero ? 955 : 940;
      default: return 0;
    endcase
  endfunction

  function automatic int noise_scale(int log2n, bit phase_zero);
    case (log2n)
      6: return phase_zero ? 77672 : 38836;
      7: return phase_zero ? 15534 : 12945;
      8: return phase_zero ? 5975 : 5548;
      9: return phase_zero ? 2678 : 2589;
      10: return phase_zero ? 1273 : 1253;
      default: return 0;
    endcase
  endfunction

  localparam int LOG_ADD[64] = '{
      248,
      233,
      218,
      204,
      191,
      178,
      166,
      155,
      144,
      134,
      125,
      116,
      108,
      100,
      93,
      86,
      79,
      73,
      68,
      63,
      58,
      53,
      49,
      45,
      42,
      38,
      35,
      33,
      30,
      28,
      25,
      23,
      21,
      20,
      18,
      17,
      15,
      14,
      13,
      12,
      11,
      10,
      9,
      8,
      8,
      7,
      7,
      6,
      5,
      5,
      5,
      4,
      4,
      4,
      3,
      3,
      3,
      3,
      2,
      2,
      2,
      2,
      2,
      2
  };

  function automatic longint rate_scale(int span);
    return span <= 1 ? 65536 : (span >= 16 ? 4096 : (65536 + span / 2) / span);
  endfunction

  int model_step[$];

  function automatic pilot_report_t model_report(bit bank, int sym, int slot, int log2n);
    pilot_report_t r;
    longint c_re, c_im, s_re, s_im, t_re, t_im, r_sum[MAX_ANT], q_sum[MAX_ANT], snr_db, reduced;
    longint d_sum[MAX_ANT];
    int r_log[MAX_ANT], d_log[MAX_ANT];
    bit by_time  [MAX_ANT];
    bit all_time;
    icplx_t fresh[MAX_ANT][$], near[MAX_ANT][$], older[MAX_ANT][$], stale;
    icplx_t advance_phasor;
    int q, first, last, angle, comb, step, advance, old_time, ref_time, ref_phase, high, gap;
    int ratio[MAX_ANT];
    bit past;
    bit entry, ref_entry, low, jump, unbounded, used[MAX_ANT];
    icplx_t phasor;
    q = sym % 4;
    first = q == 0 ? 4 : q;
    last = (1 << log2n) / 4 - 4 + q;
    entry = !model_book[bank].newest[q];
    ref_phase = (q + 3) % 4;
    ref_entry = model_book[bank].newest[ref_phase];
    c_re = 0;
    c_im = 0;
    s_re = 0;
    s_im = 0;
    t_re = 0;
    t_im = 0;
    for (int a = 0; a < MAX_ANT; a++) begin
      r_sum[a] = 0;
      q_sum[a] = 0;
      d_sum[a] = 0;
    end
    for (int j = first; j <= last; j += 4) begin
      for (int a = 0; a < NA; a++) begin
        icplx_t n0, n1, n2, m0, m1;
        longint res_re, res_im, g_re, g_im;
        fresh[a].push_back(stored(bank, j, entry, a));
        near[a].push_back(stored(bank, j - 1, ref_entry, a));
        stale = stored(bank, j, !entry, a);
        older[a].push_back(stale);
        n0 = fresh[a][$];
        c_re += longint'(n0.re) * stale.re + longint'(n0.im) * stale.im;
        c_im += longint'(n0.im) * stale.re - longint'(n0.re) * stale.im;
        if (fresh[a].size() >= 2) begin
          n1 = fresh[a][$-1];
          s_re += longint'(n0.re) * n1.re + longint'(n0.im) * n1.im;
          s_im += longint'(n0.im) * n1.re - longint'(n0.re) * n1.im;
          if (j >= 6) begin
            m0   = near[a][$];
            m1   = near[a][$-1];
            g_re = longint'(m1.re) + ((longint'(m0.re) - m1.re) >>> 2);
            g_im = longint'(m1.im) + ((longint'(m0.im) - m1.im) >>> 2);
            t_re += longint'(n1.re) * g_re + longint'(n1.im) * g_im;
            t_im += longint'(n1.im) * g_re - longint'(n1.re) * g_im;
          end
        end
      end
    end

    // noise around the symbol's own slope, neighbours turned towards the middle pilot
    // and against the older pilot of the carrier turned by the advance
    phasor = rotate('{re: 32767, im: 0}, vector_angle(s_re, s_im));
    advance_phasor = rotate('{re: 32767, im: 0}, vector_angle(c_re, c_im));
    for (int a = 0; a < NA; a++) begin
      for (int i = 2; i < fresh[a].size(); i++) begin
        icplx_t n0, n1, n2, o1;
        longint res_re, res_im, down_re, down_im, up_re, up_im, old_re, old_im;
        bit wide;
        o1 = older[a][i-1];
        old_re = (longint'(o1.re) * advance_phasor.re - longint'(o1.im) * advance_phasor.im +
                  16384) >>> 15;
        old_im = (longint'(o1.im) * advance_phasor.re + longint'(o1.re) * advance_phasor.im +
                  16384) >>> 15;
        d_sum[a] += (longint'(fresh[a][i-1].re) - old_re) * (longint'(fresh[a][i-1].re) - old_re) +
            (longint'(fresh[a][i-1].im) - old_im) * (longint'(fresh[a][i-1].im) - old_im);
        n0 = fresh[a][i];
        n1 = fresh[a][i-1];
        n2 = fresh[a][i-2];
        down_re = (longint'(n0.re) * phasor.re + longint'(n0.im) * phasor.im + 16384) >>> 15;
        down_im = (longint'(n0.im) * phasor.re - longint'(n0.re) * phasor.im + 16384) >>> 15;
        up_re = (longint'(n2.re) * phasor.re - longint'(n2.im) * phasor.im + 16384) >>> 15;
        up_im = (longint'(n2.im) * phasor.re + longint'(n2.re) * phasor.im + 16384) >>> 15;
        res_re = longint'(n1.re) - ((up_re + down_re) >>> 1);
        res_im = longint'(n1.im) - ((up_im + down_im) >>> 1);
        wide = !fits17(up_re + down_re) || !fits17(up_im + down_im);
        wide |= !fits17(res_re) || !fits17(res_im);
        wide |= !fits17(longint'(fresh[a][i-1].re) - old_re);
        wide |= !fits17(longint'(fresh[a][i-1].im) - old_im);
        if (wide) wide_terms++;
        r_sum[a] += res_re * res_re + res_im * res_im;
        q_sum[a] += longint'(n1.re) * n1.re + longint'(n1.im) * n1.im;
      end
    end
    r = '0;
    r.sym = SYM_W'(sym);
    r.slot = SLOT_W'(slot);

    // advance per symbol since the older pilots of the same carriers
    old_time = entry_time(bank, q, !entry);
    angle = wrap16(
        vector_angle(
            c_re, c_im
        ) - (behind_jump(
            bank, old_time, sym) ? model_book[bank].jump_angle : 0)
    );
    r.cpe = ANGLE_W'((longint'(angle) * rate_scale(span_of(sym, old_time))) >>> 16);
    r.slope = ANGLE_W'(vector_angle(s_re, s_im));

    // step against the previous symbol's pilots and the predicted advance
    ref_time = entry_time(bank, ref_phase, ref_entry);
    advance = wrap16(
        vector_angle(
            t_re, t_im
        ) - (behind_jump(
            bank, ref_time, sym) ? model_book[bank].jump_angle : 0)
    );
    step = wrap16(advance - wrap16(longint'(span_of(sym, ref_time)) * model_book[bank].rate));

    // snr of the combined antennas
    // the antennas take the residual across time, scaled by 3/4, where on each it is
    // under half the one across the carriers
    unbounded = 1'b0;
    for (int a = 0; a < MAX_ANT; a++) begin
      r_log[a]   = log2_q8(r_sum[a]);
      d_log[a]   = log2_q8(d_sum[a]) - 106;
      by_time[a] = a >= NA || model_off[bank][a] || d_log[a] + 256 < r_log[a];
    end
    all_time = by_time[0] && by_time[MAX_ANT-1];
    for (int a = 0; a < MAX_ANT; a++) by_time[a] = all_time;
    for (int a = 0; a < MAX_ANT; a++) begin
      used[a]  = a < NA && q_sum[a] != 0;
      ratio[a] = used[a] ? log2_q8(q_sum[a]) - (by_time[a] ? d_log[a] : r_log[a]) : 0;
      if (used[a] && (by_time[a] ? d_sum[a] : r_sum[a]) == 0) unbounded = 1'b1;
    end
    if (!used[0] || (used[MAX_ANT-1] && ratio[MAX_ANT-1] > ratio[0])) begin
      high = ratio[MAX_ANT-1];
      gap  = ratio[MAX_ANT-1] - ratio[0];
    end else begin
      high = ratio[0];
      gap  = ratio[0] - ratio[MAX_ANT-1];
    end
    comb   = (used[0] && used[MAX_ANT-1] && gap < 2048) ? high + LOG_ADD[gap>>5] : high;
    snr_db = (longint'(comb - 63) * 771 + 128) >>> 8;
    if (unbounded) r.snr = '1;
    else if (!used[0] && !used[MAX_ANT-1] || snr_db < 0) r.snr = '0;
    else if (snr_db > 65535) r.snr = '1;
    else r.snr = NVAR_W'(snr_db);

    for (int a = 0; a < NA; a++) begin
      reduced = (by_time[a] ? d_sum[a] : r_sum[a]) >> 8;
      if (reduced > 24'hffffff) reduced = 24'hffffff;
      reduced = (reduced *
                 (by_time[a] ? time_noise_scale(log2n, q == 0) : noise_scale(log2n, q == 0))) >> 16;
      r.noise_var[a] = reduced > 65535 ? 16'hffff : NVAR_W'(reduced);
    end

    // quality mark, then the bookkeeping it drives
    low = r.snr < snr_low;
    jump = sym != 0 && !low && (step < 0 ? -step : step) > int'(phase_jump);
    r.bad = low || jump;
    r.jump = jump;
    model_step.push_back(step);
    // a symbol at or past its frame's cut is booked as bad, whatever its mark
    past = model_book[bank].cut_valid && sym >= model_book[bank].cut_sym;

    // change across time of the stronger antenna, from a good symbol four periods
    // after a pilot of its own
    begin
      int stronger, level, residual;
      bit qualifies;
      stronger = (NA > 1 && log2_q8(q_sum[1]) > log2_q8(q_sum[0])) ? 1 : 0;
      // 3 T - 4 R' leaves the change without the noise, with a floor 24 dB below T, where R'
      // is R less the curvature that the seed walk measured
      begin
        longint change, curvature, cleaned;
        int change_level, shift;
        shift = 4 - (model_book[bank].curve_level >>> 8);
        curvature = shift < 63 ?
            (q_sum[stronger] * CURVE_FACTOR[(model_book[bank].curve_level & 255) >> 4]) >>> shift : 0;
        cleaned = r_sum[stronger] > curvature ? r_sum[stronger] - curvature : 0;
        change = 3 * d_sum[stronger] - 4 * cleaned;
        change_level = log2_q8(d_sum[stronger]) - 2048;
        if (change > 0 && log2_q8(change) - 406 > change_level)
          change_level = log2_q8(change) - 406;
        level = change_level - log2_q8(q_sum[stronger]);
      end
      residual = level;
      begin
        int cpe_magnitude, rotation;
        cpe_magnitude = $signed(r.cpe) < 0 ? -$signed(r.cpe) : $signed(r.cpe);
        rotation = 2 * log2_q8(cpe_magnitude) - 5810;
        if (rotation > level) level = rotation;
      end
      qualifies = !r.bad && !past && q_sum[stronger] != 0 && span_of(sym, old_time) == 4 &&
          !model_book[bank].seed[q][!entry] && !behind_jump(bank, old_time, sym);
      if (qualifies) begin
        int updated, residual_updated;
        updated = model_book[bank].time_valid ?
            model_book[bank].time_level + ((level - model_book[bank].time_level) >>> 1) : level;
        residual_updated = model_book[bank].time_valid ? model_book[bank].residual_level +
            ((residual - model_book[bank].residual_level) >>> 1) : residual;
        for (int b = 0; b < 2; b++) begin
          model_book[b].time_level = updated;
          model_book[b].residual_level = residual_updated;
          model_book[b].time_valid = 1'b1;
        end
      end
    end
    model_book[bank].tag[q][entry] = sym;
    model_book[bank].seed[q][entry] = 1'b0;
    model_book[bank].reported = sym;
    model_book[bank].advance[sym%8] = jump ? wrap16(advance - step) : advance;
    model_book[bank].advance_ok[sym%8] = span_of(sym, ref_time) == 1 && !low && !past;
    if (!past && (!r.bad || jump)) begin
      model_book[bank].newest[q] = entry;
      model_book[bank].newest_cpe[q] = jump ? 0 : $signed(r.cpe);
    end
    if (!past && !r.bad) model_book[bank].rate = $signed(r.cpe);
    else if (!past && jump) model_book[bank].rate = 0;
    if (!past && jump) begin
      model_book[bank].jump_valid = 1'b1;
      model_book[bank].jump_sym   = sym;
      model_book[bank].jump_angle = step;
    end
    return r;
  endfunction

  pilot_report_t expect_reports[$];

  // frame under test
  typedef struct {
    int log2n;
    guard_e guard;
    bit parity;
    int num_data;
    int cfo;
    int timing;
    int shift[MAX_SYM];
    int exponent[MAX_SYM][MAX_ANT];
    int pre_exponent[MAX_ANT];
    bit [MAX_ANT-1:0] ant_off;
  } frame_t;

  // window shifts either from the frame or from the unit's own move requests
  bit follow_moves = 1'b0;
  int move_total = 0;
  int moved_shift[MAX_SYM];
  int moves_seen[$];
  int expect_moves[$];

  function automatic int shift_of(frame_t frame, int sym);
    return follow_moves ? moved_shift[sym] : frame.shift[sym];
  endfunction

  always @(posedge clk) begin
    if (rst_n && window_move_valid) begin
      moves_seen.push_back(window_move_later ? 1 : -1);
      move_total <= move_total + (window_move_later ? 1 : -1);
    end
  end

  // reference model of the delay tracking and the drift rate
  bit timing_active = 1'b0;
  int timing_ref = 0;
  int timing_estimate = 0;
  int timing_requested = 0;
  int drift_rate[2] = '{0, 0};
  int drift_sym_ref = 0;
  int drift_previous = 0;
  bit drift_previous_valid = 1'b0;
  bit drift_previous_agreed = 1'b0;
  int drift_updates = 0;

  function automatic void model_timing(pilot_report_t r, bit bank, int log2n, int num_data);
    int change, delay, error;
    bit reference;
    reference = r.sym == 0 || !timing_active;
    if (r.sym == 0) timing_active = !r.bad;
    else if (!r.bad) timing_active = 1'b1;
    if (r.bad) return;
    if (reference) begin
      timing_ref = $signed(r.slope);
      timing_estimate = 0;
      timing_requested = 0;
      drift_sym_ref = r.sym;
      drift_previous_valid = 1'b0;
      drift_previous_agreed = 1'b0;
      return;
    end
    change = wrap16($signed(r.slope) - timing_ref);
    // a rate within the bounds that agrees with the one of the span before, which
    // agreed with its own predecessor
    for (int l = 1; l <= 7; l++) begin
      if (((int'(r.sym) - drift_sym_ref) & 255) == (1 << l)) begin
        int candidate, size, step;
        bit agrees;
        candidate = int'((longint'(change) * 5461 + (longint'(1) << (5 + l))) >>> (6 + l));
        size = candidate < 0 ? -candidate : candidate;
        step = candidate - drift_previous;
        if (step < 0) step = -step;
        agrees = drift_previous_valid && step <= (size >>> 2);
        if (l >= 2) begin
          if (agrees && drift_previous_agreed && size >= 512 && size < 5120) begin
            drift_rate[bank] = candidate;
            drift_updates++;
          end else begin
            drift_rate[bank] = 0;
          end
        end
        drift_previous = candidate;
        drift_previous_valid = 1'b1;
        drift_previous_agreed = agrees;
      end
    end
    delay = wrap16((-longint'(change) * 5461) >>> (24 - log2n));
    timing_estimate = wrap16(timing_estimate + ((delay - timing_estimate) >>> 3));
    error = wrap16(timing_estimate - timing_requested * 256);
    if (num_data == 0 || r.sym + 4 > num_data) return;
    if (error > 128) begin
      expect_moves.push_back(1);
      timing_requested++;
    end else if (error < -128) begin
      expect_moves.push_back(-1);
      timing_requested--;
    end
  endfunction

  function automatic frame_ctx_t context_of(frame_t frame);
    frame_ctx_t ctx;
    ctx = '0;
    ctx.log2n = LOG2N_W'(frame.log2n);
    ctx.guard = frame.guard;
    ctx.constellation = CONST_QPSK;
    ctx.num_data = SYM_W'(frame.num_data);
    ctx.parity = frame.parity;
    ctx.ant_off = frame.ant_off;
    return ctx;
  endfunction

  function automatic int back_off(frame_t frame);
    return (1 << frame.log2n) >> (5 + int'(frame.guard));
  endfunction

  // one FFT output block per antenna, in bit-reversed order, with random idle cycles unless
  // the blocks run back to back
  bit back_to_back = 1'b0;

  // A spoilt preamble block carries noise and completes out of range, and a half block has the
  // job's half flag. The completion follows the last beat by one clock, as the FFT's does.
  bit spoil_block = 1'b0;
  bit half_block = 1'b0;
  int seed_walks = 0;

  always @(posedge clk) if (rst_n && u_dut.seed_start) seed_walks++;

  always @(posedge clk) begin
    fft_done_valid <= fft_valid && fft.last && int'(fft.ant) == NA - 1;
    fft_done <= '0;
    fft_done.slot <= fft_job.slot;
    fft_done.overrange <= spoil_block ? MAX_ANT'(1) : '0;
  end

  task automatic send_symbol(frame_t frame, sym_kind_e kind, int sym);
    int n, half, k, carrier_k, c, exponent, shift;
    real hr, hi, xr, xi, yr, yi, phase, scale;
    icplx_t y;
    frame_ctx_t ctx;
    n = 1 << frame.log2n;
    half = 3 * n / 8;
    if (follow_moves && kind != SYM_PREAMBLE) moved_shift[sym] = move_total;
    ctx = context_of(frame);
    if (kind != SYM_DATA) ctx.ant_off = '0;
    model_off[frame.parity] = ctx.ant_off;
    shift = kind == SYM_PREAMBLE ? 0 : shift_of(frame, sym);
    for (int a = 0; a < NA; a++) begin
      exponent = kind == SYM_PREAMBLE ? frame.pre_exponent[a] : frame.exponent[sym][a];
      scale = amplitude / (2.0 ** exponent);
      for (int position = 0; position < n; position++) begin
        int bin;
        bin = bitrev(position, frame.log2n);
        k = bin >= n / 2 ? bin - n : bin;
        carrier_k = kind == SYM_PREAMBLE ? k - frame.cfo : k;
        carrier_k = wrap(carrier_k + n / 2, n) - n / 2;
        c = carrier_k + half;
        xr = 0.0;
        xi = 0.0;
        if (c >= 0 && c <= 2 * half) begin
          if (kind == SYM_PREAMBLE) begin
            if (c % 2 == 0) xr = $sqrt(2.0) * (preamble_seq[c/2] ? -1.0 : 1.0);
          end else if (c == 0 || c == 2 * half || c % 12 == 3 * (sym % 4)) begin
            xr = (4.0 / 3.0) * (pilot_seq[c] ? -1.0 : 1.0);
          end else begin
            xr = ($urandom % 2) ? -$sqrt(0.5) : $sqrt(0.5);
            xi = ($urandom % 2) ? -$sqrt(0.5) : $sqrt(0.5);
          end
        end
        channel(a, carrier_k, kind == SYM_PREAMBLE ? -1 : sym, n, hr, hi);
        yr = hr * xr - hi * xi;
        yi = hr * xi + hi * xr;
        if (kind == SYM_PREAMBLE) phase = -2.0 * PI * carrier_k * frame.timing / n;
        else phase = 2.0 * PI * carrier_k * (shift - back_off(frame)) / n;
        rotate_real(yr, yi, phase);
        if ((kind != SYM_PREAMBLE && noise_only[sym]) || (kind == SYM_PREAMBLE && spoil_block)) begin
          // noise alone at the power of the signal
          yr = 0.8 * gauss();
          yi = 0.8 * gauss();
        end
        y.re = to_word((yr + noise_sigma * gauss()) * scale);
        y.im = to_word((yi + noise_sigma * gauss()) * scale);
        if (ctx.ant_off[a]) y = '{0, 0};
        model_beat(kind, sym, frame.parity, frame.log2n, int'(frame.guard), shift, a, bin, y,
                   exponent);
        while (!back_to_back && $urandom % 16 == 0) begin
          @(posedge clk);
          fft_valid <= 1'b0;
        end
        @(posedge clk);
        fft_valid <= 1'b1;
        fft.data.re <= 16'(y.re);
        fft.data.im <= 16'(y.im);
        fft.bin <= CARRIER_W'(bin);
        fft.ant <= 1'(a);
        fft.exponent <= EXP_W'(exponent);
        fft.first <= position == 0;
        fft.last <= position == n - 1;
        fft_job.kind <= kind;
        fft_job.half <= half_block;
        fft_job.sym <= SYM_W'(sym);
        fft_job.slot <= SLOT_W'(sym % 4);
        fft_job.shift <= SHIFT_W'(shift);
        fft_job.ctx <= ctx;
      end
    end
    if (!back_to_back) begin
      @(posedge clk);
      fft_valid <= 1'b0;
    end
    if (kind != SYM_PREAMBLE) begin
      pilot_report_t booked;
      bit past;
      past = model_book[frame.parity].cut_valid && sym >= model_book[frame.parity].cut_sym;
      expect_reports.push_back(model_report(frame.parity, sym, sym % 4, frame.log2n));
      booked = expect_reports[$];
      if (past) booked.bad = 1'b1;
      model_timing(booked, frame.parity, frame.log2n, frame.num_data);
    end
    if (!back_to_back) repeat (60) @(posedge clk);
  endtask

  // With spoil_seed the seeding block is out of range and a half block seeds the frame instead,
  // transformed at the seed window with the whole offset removed.
  task automatic seed_frame(frame_t frame, bit spoil_seed = 1'b0);
    bit in_prefix;
    int walks_before;
    frame_t again;
    in_prefix = frame.timing >= 0 && frame.timing <= ((1 << frame.log2n) >> (2 + int'(frame.guard)));
    again = frame;
    again.cfo = 0;
    again.timing = back_off(frame);
    walks_before = seed_walks;
    spoil_block = spoil_seed && in_prefix;
    send_symbol(frame, SYM_PREAMBLE, 0);
    spoil_block = 1'b0;
    @(posedge clk);
    int_cfo_valid <= 1'b1;
    int_cfo.ok <= 1'b1;
    int_cfo.offset <= INT_CFO_W'(frame.cfo);
    @(posedge clk);
    int_cfo_valid <= 1'b0;
    repeat (20) @(posedge clk);
    xcorr_valid <= 1'b1;
    xcorr.ok <= 1'b1;
    xcorr.offset <= SHIFT_W'(frame.timing);
    @(posedge clk);
    xcorr_valid <= 1'b0;
    if (in_prefix && !spoil_seed) begin
      model_seed(frame.parity, frame.log2n, int'(frame.guard), frame.cfo, frame.timing);
    end else begin
      // a first window outside the cyclic prefix seeds from the seed block (symbol 1), transformed
      // again with the whole offset removed and the back-off before the useful part
      if (!in_prefix) begin
        repeat (20) @(posedge clk);
        spoil_block = spoil_seed;
        send_symbol(again, SYM_PREAMBLE, 1);
        spoil_block = 1'b0;
      end
      if (spoil_seed) begin
        // the walk must wait for the half block, whatever the spoilt block held
        repeat (6 * ((1 << frame.log2n) / 8 + 2) + 60) @(posedge clk);
        if (seed_walks != walks_before) fail("seed walk started on a block out of range");
        half_block = 1'b1;
        send_symbol(again, SYM_PREAMBLE, 1);
        half_block = 1'b0;
      end
      model_seed(frame.parity, frame.log2n, int'(frame.guard), 0, back_off(frame));
    end
    repeat (6 * ((1 << frame.log2n) / 8 + 2) + 60) @(posedge clk);
  endtask

  // reports
  pilot_report_t reports[$];

  function automatic void forget_reports();
    reports.delete();
    expect_reports.delete();
  endfunction

  always @(posedge clk) begin
    if (rst_n && report_valid) reports.push_back(report);
  end

  // clocks from the last FFT beat of a signaling or data block to its report, and
  // the report clock of the Report timing section
  longint clock_count = 0;
  longint block_end[$];
  int block_log2n[$];
  int block_sym[$];
  bit block_bank[$];
  longint report_latency[16];
  bit pilot_write[longint];
  longint walk_free = 0;
  int report_clocks_checked = 0;
  int marks_outstanding = 0;

  initial foreach (report_latency[i]) report_latency[i] = 0;

  function automatic bit memory_pilot(int log2n, int sym, int bin);
    int n, k, c, count;
    n = 1 << log2n;
    count = 3 * n / 4 + 1;
    k = bin >= n / 2 ? bin - n : bin;
    c = k + (count - 1) / 2;
    return c > 0 && c < count - 1 && c % 3 == 0 && (c / 3) % 4 == sym % 4;
  endfunction

  function automatic longint granted(longint clock, bit bank);
    while (pilot_write.exists(2 * clock + bank)) clock++;
    return clock;
  endfunction

  function automatic longint report_clock(longint start, bit bank, int log2n, int sym);
    int positions, second_step;
    longint read_clock, column_grant, ref_grant;
    positions   = (1 << log2n) / 16 - (sym % 4 == 0 ? 1 : 0);
    second_step = 2 + 6 * NA + (3 * NA < 5 ? 5 - 3 * NA : 0);
    read_clock  = start + 1;
    for (int i = 0; i < positions; i++) begin
      column_grant = granted(read_clock, bank);
      ref_grant = granted(column_grant + 2, bank);
      read_clock = ref_grant + 2 + 3 * NA;
    end
    read_clock += 81;
    for (int i = 0; i < positions; i++) begin
      read_clock = granted(read_clock, bank) + second_step;
    end
    return read_clock + 32;
  endfunction

  always @(posedge clk) begin
    clock_count++;
    if (!rst_n || clear) begin
      block_end.delete();
      block_log2n.delete();
      block_sym.delete();
      block_bank.delete();
      walk_free = 0;
    end else begin
      if (fft_valid && fft_job.kind != SYM_PREAMBLE) begin
        if (memory_pilot(int'(fft_job.ctx.log2n), int'(fft_job.sym), int'(fft.bin)))
          pilot_write[2*(clock_count+26)+fft_job.ctx.parity] = 1'b1;
      end
      if (fft_valid && fft.last && int'(fft.ant) == NA - 1 && fft_job.kind != SYM_PREAMBLE) begin
        block_end.push_back(clock_count);
        block_log2n.push_back(int'(fft_job.ctx.log2n));
        block_sym.push_back(int'(fft_job.sym));
        block_bank.push_back(fft_job.ctx.parity);
        if (block_end.size() > marks_outstanding) marks_outstanding = block_end.size();
      end
      if (report_valid && block_end.size() > 0) begin
        longint latency, start, expected;
        int size;
        start = block_end[0] + 25 > walk_free ? block_end[0] + 25 : walk_free;
        expected = report_clock(start, block_bank[0], block_log2n[0], block_sym[0]);
        if (expected != clock_count)
          fail($sformatf("report in clock %0d, expected in %0d", clock_count, expected));
        report_clocks_checked++;
        walk_free = clock_count;
        latency = clock_count - block_end.pop_front();
        size = block_log2n.pop_front();
        void'(block_sym.pop_front());
        void'(block_bank.pop_front());
        if (latency > report_latency[size]) report_latency[size] = latency;
      end
    end
  end

  // request one stream and check it against the model and the true channel
  int  ready_percent = 70;
  int  truth_first = 0;
  int  truth_tail = 0;
  real truth_limit = 0.03;

  task automatic check_stream(frame_t frame, int sym, int interp_on, int abort_after = -1,
                              bit present_now = 1'b0);
    slot_desc_t desc;
    int n, half, count, reference, waits, bubbles;
    real hr, hi, er, ei, scale, limit;
    n = 1 << frame.log2n;
    half = 3 * n / 8;
    desc = '0;
    desc.kind = sym == 0 ? SYM_SIGNALING : SYM_DATA;
    desc.sym = SYM_W'(sym);
    desc.pilot_phase = 2'(sym % 4);
    desc.shift = SHIFT_W'(shift_of(frame, sym));
    desc.ctx = context_of(frame);
    if (sym == 0) desc.ctx.ant_off = '0;
    model_stream(desc, interp_on);
    reference = model_ref[frame.parity];
    scale = amplitude / (2.0 ** reference);
    time_interp <= TIME_INTERP_W'(interp_on);
    if (!present_now) @(posedge clk);
    chest_req_valid <= 1'b1;
    chest_req.sym   <= SYM_W'(sym);
    chest_req.slot  <= SLOT_W'(sym % 4);
    chest_req.desc  <= desc;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (!chest_req_ready);
    if (present_now && waits != 2) fail($sformatf("request taken after %0d cycles", waits));
    chest_req_valid <= 1'b0;
    count   = 0;
    bubbles = 0;
    while (count <= 2 * half) begin
      chest_ready <= ($urandom % 100) < ready_percent;
      @(posedge clk);
      if (count > 0 && chest_ready && !chest_valid) bubbles++;
      if (chest_valid && chest_ready) begin
        if (int'(chest.carrier) != count)
          fail($sformatf("sym %0d beat %0d carrier %0d", sym, count, chest.carrier));
        if (chest.last != (count == 2 * half))
          fail($sformatf("sym %0d carrier %0d last %0b", sym, count, chest.last));
        if (chest.pilot != expect_pilot[count])
          fail($sformatf("sym %0d carrier %0d pilot flag", sym, count));
        if (int'(chest.exponent) != reference)
          fail($sformatf("sym %0d exponent %0d expected %0d", sym, chest.exponent, reference));
        for (int a = 0; a < NA; a++) begin
          if (int'(chest.h[a].re) != expect_h[count][a].re || int'(chest.h[a].im) != expect_h[count][a].im) begin
            fail($sformatf(
                 "sym %0d carrier %0d ant %0d h %0d,%0d model %0d,%0d",
                 sym,
                 count,
                 a,
                 chest.h[a].re,
                 chest.h[a].im,
                 expect_h[count][a].re,
                 expect_h[count][a].im
                 ));
          end
          if (desc.ctx.ant_off[a] && chest.h[a] != '0)
            fail($sformatf(
                 "sym %0d carrier %0d ant %0d left out with h %0d,%0d",
                 sym,
                 count,
                 a,
                 chest.h[a].re,
                 chest.h[a].im
                 ));
          if (truth_limit > 0.0 && !desc.ctx.ant_off[a] && !noise_only[sym] && sym != jump_sym &&
              sym >= truth_first &&
              sym <= frame.num_data - truth_tail) begin
            channel(a, count - half, sym, n, hr, hi);
            rotate_real(hr, hi, 2.0 * PI * (count - half) * (shift_of(frame, sym) - back_off(frame
                        )) / n);
            er = chest.h[a].re - hr * scale;
            ei = chest.h[a].im - hi * scale;
            limit = truth_limit * scale + 8.0;
            // extrapolated pilots carry up to 1.9 times the noise of one pilot
            if (interp_on && sym > frame.num_data - 3) limit = 1.9 * truth_limit * scale + 8.0;
            if ($sqrt(er * er + ei * ei) > limit) begin
              fail($sformatf(
                   "sym %0d carrier %0d ant %0d h %0d,%0d channel %0.1f,%0.1f",
                   sym,
                   count,
                   a,
                   chest.h[a].re,
                   chest.h[a].im,
                   hr * scale,
                   hi * scale
                   ));
            end
          end
        end
        beats_checked++;
        count++;
        if (count == abort_after) break;
      end
    end
    chest_ready <= 1'b0;
    if (abort_after < 0) streams_checked++;
    if (ready_percent == 100 && bubbles != 0)
      fail($sformatf("sym %0d stream had %0d bubbles", sym, bubbles));
  endtask

  // report checks against the true channel
  task automatic check_reports(frame_t frame, int first, int last, real cpe_step, bit check_noise,
                               longint bad_mask = 0, longint jump_mask = 0);
    real noise_sum, snr_sum, expected_noise, expected_snr, angle, signal;
    int used;
    noise_sum = 0.0;
    snr_sum = 0.0;
    used = 0;
    repeat (1500) @(posedge clk);
    for (int s = first; s <= last; s++) begin
      pilot_report_t r;
      if (reports.size() == 0) begin
        fail($sformatf("no report for symbol %0d", s));
        return;
      end
      r = reports.pop_front();
      if (expect_reports.size() == 0) begin
        fail($sformatf("no expected report for symbol %0d", s));
      end else if (r != expect_reports[0]) begin
        fail($sformatf("symbol %0d report %p model %p", s, r, expect_reports[0]));
      end
      if (expect_reports.size() > 0) void'(expect_reports.pop_front());
      if (int'(r.sym) != s || int'(r.slot) != s % 4)
        fail($sformatf("report sym %0d slot %0d expected %0d", r.sym, r.slot, s));
      if (r.bad != bad_mask[s] || r.jump != jump_mask[s])
        fail($sformatf("symbol %0d marked bad %0b jump %0b", s, r.bad, r.jump));
      angle = cpe_step * 32768.0 / PI;
      if (!r.bad && !noise_only[s] && !(s >= 4 && noise_only[s-4]) && magnitude(
              real'(r.cpe) - angle
          ) > 100.0 + 8000.0 * noise_sigma)
        fail($sformatf("symbol %0d cpe %0d expected %0.0f", s, r.cpe, angle));
      if (num_paths == 1 && drift == 0.0 && !r.bad && magnitude(real'(r.slope)) > 300.0)
        fail($sformatf("symbol %0d slope %0d", s, r.slope));
      if (s >= 2) begin
        for (int a = 0; a < NA; a++) noise_sum += real'(r.noise_var[a]) / NA;
        snr_sum += r.snr;
        used++;
      end
    end
    if (check_noise && used > 0) begin
      signal = 0.0;
      for (int a = 0; a < NA; a++) begin
        for (int p = 0; p < num_paths; p++) begin
          signal += path_re[a][p] ** 2 + path_im[a][p] ** 2;
        end
      end
      expected_noise = 2.0 * (noise_sigma * amplitude / (2.0 ** model_ref[frame.parity])) ** 2 / 256.0;
      expected_snr = 256.0 * 10.0 * $log10(signal / (2.0 * noise_sigma ** 2));
      $display("noise_var mean %0.1f expected %0.1f, snr mean %0.1f expected %0.1f",
               noise_sum / used, expected_noise, snr_sum / used, expected_snr);
      if (magnitude(noise_sum / used - expected_noise) > 0.3 * expected_noise)
        fail("noise variance off");
      if (magnitude(snr_sum / used - expected_snr) > 1.5 * 256.0) fail("snr off");
    end
  endtask

  // scenarios
  function automatic frame_t new_frame(int log2n, guard_e guard, bit parity, int num_data, int cfo,
                                       int timing);
    frame_t frame;
    frame.log2n = log2n;
    frame.guard = guard;
    frame.parity = parity;
    frame.num_data = num_data;
    frame.cfo = cfo;
    frame.timing = timing;
    for (int s = 0; s < MAX_SYM; s++) begin
      frame.shift[s] = 0;
      for (int a = 0; a < MAX_ANT; a++) frame.exponent[s][a] = 0;
    end
    for (int a = 0; a < MAX_ANT; a++) frame.pre_exponent[a] = 0;
    frame.ant_off = '0;
    return frame;
  endfunction

  function automatic void flat_channel();
    num_paths = 1;
    path_delay[0] = 0.0;
    path_re[0][0] = 0.8;
    path_im[0][0] = 0.3;
    path_re[1][0] = -0.2;
    path_im[1][0] = 0.6;
    doppler = 0.0;
  endfunction

  function automatic void two_path_channel();
    num_paths = 2;
    path_delay[0] = 0.0;
    path_delay[1] = 3.0;
    path_re[0][0] = 0.7;
    path_im[0][0] = 0.1;
    path_re[0][1] = 0.2;
    path_im[0][1] = -0.25;
    path_re[1][0] = 0.1;
    path_im[1][0] = -0.6;
    path_re[1][1] = -0.3;
    path_im[1][1] = 0.1;
    doppler = 0.0;
  endfunction

  // whole frame in the order the sequencer runs it
  // whole frame in the order the sequencer runs it, streams overlapping the FFTs they may overlap
  // the sequencer's cut of a frame, a one-clock pulse
  task automatic give_cut(frame_t frame, int sym);
    @(posedge clk);
    cut_valid <= 1'b1;
    cut_bank  <= frame.parity;
    cut_sym   <= SYM_W'(sym);
    @(posedge clk);
    cut_valid <= 1'b0;
    if (!model_book[frame.parity].cut_valid) begin
      model_book[frame.parity].cut_valid = 1'b1;
      model_book[frame.parity].cut_sym   = sym;
    end
  endtask

  task automatic run_frame(frame_t frame, int interp_on, int hold_tail = 0);
    send_symbol(frame, SYM_SIGNALING, 0);
    fork
      check_stream(frame, 0, interp_on);
      send_symbol(frame, SYM_DATA, 1);
    join
    for (int s = 2; s <= frame.num_data; s++) begin
      if (interp_on) begin
        send_symbol(frame, SYM_DATA, s);
        if (s >= 4 && s - 3 <= frame.num_data - hold_tail) check_stream(frame, s - 3, interp_on);
      end else begin
        fork
          check_stream(frame, s - 1, interp_on);
          send_symbol(frame, SYM_DATA, s);
        join
      end
    end
    for (
        int s = interp_on ? frame.num_data - 2 : frame.num_data;
        s <= frame.num_data - hold_tail;
        s++
    ) begin
      if (s >= 1) check_stream(frame, s, interp_on);
    end
  endtask

  // a random draw of three frames whose preamble timing curves the seed
  localparam int CURVED_SIZE[3] = '{8, 8, 10};
  localparam int CURVED_GUARD[3] = '{2, 1, 2};
  localparam int CURVED_LENGTH[3] = '{3, 6, 5};
  localparam int CURVED_CFO[3] = '{-12, -6, -8};
  localparam int CURVED_TIMING[3] = '{4, 5, -3};
  localparam int CURVED_MODE[3] = '{2, 0, 2};
  localparam real CURVED_DOPPLER[3] = '{0.007, 0.028, 0.017};
  localparam real CURVED_GAIN[3][2][2] = '{
      '{'{0.453, -0.474}, '{0.311, -0.086}},
      '{'{-0.163, -0.424}, '{-0.190, -0.440}},
      '{'{-0.096, -0.268}, '{-0.305, -0.473}}
  };
  localparam int CURVED_PRE_EXPONENT[3][2] = '{'{-1, 1}, '{-1, -1}, '{0, 1}};
  localparam int CURVED_EXPONENT[3][7][2] = '{
      '{'{1, -1}, '{1, 0}, '{1, -1}, '{1, -1}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{-1, 1}, '{-1, 1}, '{0, -1}, '{1, 1}, '{0, 0}, '{0, 1}, '{1, 0}},
      '{'{0, 1}, '{-1, 0}, '{-1, -1}, '{-1, -1}, '{-1, 0}, '{0, -1}, '{0, 0}}
  };
  localparam int CURVED_SHIFT[3][7] = '{
      '{0, 0, -2, -2, 0, 0, 0},
      '{0, 2, 2, 2, 0, 0, 0},
      '{0, 0, 0, 0, 0, 0, 0}
  };

  initial begin
    frame_t frame;
    frame_t next;
    make_sequences();
    book_reset(0);
    book_reset(1);
    amplitude   = 2000.0;
    noise_sigma = 0.0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // flat channel, m = 2
    $display("flat channel, N = 256");
    flat_channel();
    frame = new_frame(8, GUARD_1_16, 1'b0, 6, 2, 3);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b0);
    ready_percent = 100;
    check_stream(frame, 3, 1'b1);
    ready_percent = 70;

    // two paths, block exponents differ, other window start and bank
    $display("two-path channel, exponents, N = 256");
    two_path_channel();
    frame = new_frame(8, GUARD_1_4, 1'b1, 5, -4, -2);
    frame.pre_exponent[0] = 1;
    frame.pre_exponent[1] = 0;
    for (int s = 0; s < MAX_SYM; s++) begin
      frame.exponent[s][0] = s % 2;
      frame.exponent[s][1] = (s / 2) % 2;
    end
    seed_frame(frame);
    run_frame(frame, 1'b1);
    forget_reports();

    // seeding blocks out of range, each followed by a half block that seeds
    $display("half seed after a preamble block out of range, N = 256");
    flat_channel();
    frame = new_frame(8, GUARD_1_16, 1'b0, 6, 2, 3);
    seed_frame(frame, 1'b1);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b0);
    forget_reports();

    $display("half seed after a seed block out of range, N = 256");
    two_path_channel();
    frame = new_frame(8, GUARD_1_8, 1'b1, 5, -4, -2);
    seed_frame(frame, 1'b1);
    run_frame(frame, 1'b1);
    forget_reports();

    // doppler and window moves at the largest size
    $display("doppler and window shifts, N = %0d", N_MAX);
    flat_channel();
    doppler = 0.02;
    frame   = new_frame($clog2(N_MAX), GUARD_1_8, 1'b0, 8, 2, 5);
    for (int s = 3; s < MAX_SYM; s++) frame.shift[s] = s < 6 ? 1 : -2;
    truth_limit = 0.035;
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.02, 1'b0);
    truth_limit = 0.03;
    doppler = 0.0;

    // a frame's tail after the next frame's seed
    $display("frame tail after the next seed");
    two_path_channel();
    frame = new_frame(8, GUARD_1_8, 1'b1, 5, 2, 0);
    seed_frame(frame);
    run_frame(frame, 1'b1, 3);
    next = new_frame(8, GUARD_1_8, 1'b0, 5, 2, 7);
    fork
      for (int s = frame.num_data - 2; s <= frame.num_data; s++) check_stream(frame, s, 1'b1);
      begin
        seed_frame(next);
        send_symbol(next, SYM_SIGNALING, 0);
      end
    join
    check_stream(next, 0, 1'b1);
    for (int s = 1; s <= next.num_data; s++) begin
      fork
        if (s > 1) check_stream(next, s - 1, 1'b0);
        send_symbol(next, SYM_DATA, s);
      join
    end
    check_stream(next, next.num_data, 1'b0);
    forget_reports();

    // clear in mid-stream
    $display("clear");
    check_stream(next, 2, 1'b1, 40);
    @(posedge clk);
    clear <= 1'b1;
    drift_rate = '{0, 0};
    drift_previous_valid = 1'b0;
    drift_previous_agreed = 1'b0;
    repeat (2) @(posedge clk);
    if (chest_valid) fail("chest valid during clear");
    clear <= 1'b0;
    check_stream(next, 2, 1'b1, -1, 1'b1);

    // clear in the seed walk, then a whole frame on the same bank
    $display("clear in the seed walk");
    frame = new_frame(8, GUARD_1_8, 1'b0, 5, -2, 4);
    send_symbol(frame, SYM_PREAMBLE, 0);
    int_cfo_valid <= 1'b1;
    int_cfo.offset <= INT_CFO_W'(frame.cfo);
    xcorr_valid <= 1'b1;
    xcorr.offset <= SHIFT_W'(frame.timing);
    @(posedge clk);
    int_cfo_valid <= 1'b0;
    xcorr_valid   <= 1'b0;
    repeat (100) @(posedge clk);
    clear <= 1'b1;
    drift_rate = '{0, 0};
    drift_previous_valid = 1'b0;
    drift_previous_agreed = 1'b0;
    @(posedge clk);
    clear <= 1'b0;
    two_path_channel();
    frame.timing = 1;
    seed_frame(frame);
    run_frame(frame, 1'b1);

    // reset in mid-stream and in the report walk, request in the first cycle after it
    $display("reset");
    forget_reports();
    check_stream(frame, 1, 1'b1, 100);
    send_symbol(frame, SYM_DATA, 1);
    repeat (40) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (chest_valid || report_valid || chest_req_ready) fail("outputs active in reset");
    model_ref[0] = 0;
    model_ref[1] = 0;
    book_reset(0);
    book_reset(1);
    drift_rate = '{0, 0};
    rst_n <= 1'b1;
    check_stream(frame, 1, 1'b1, -1, 1'b1);
    forget_reports();
    flat_channel();
    frame = new_frame(8, GUARD_1_16, 1'b1, 4, 2, 2);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b0);

    // Three frames of one random draw whose preamble timing curves the seed across carriers.
    // The residual level must take that curvature out, or the last data symbol of the third
    // frame leaves frequency-only mode.
    if (N_MAX >= 1024) begin
      $display("automatic time interpolation, curved seeds, N = 256 and 1024");
      num_paths = 1;
      path_delay[0] = 0.0;
      for (int f = 0; f < 3; f++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          path_re[a][0] = CURVED_GAIN[f][a][0];
          path_im[a][0] = CURVED_GAIN[f][a][1];
        end
        doppler = CURVED_DOPPLER[f];
        truth_limit = CURVED_MODE[f] == 1 ? 0.04 : 0.0;
        frame = new_frame(
            CURVED_SIZE[f],
            guard_e'(CURVED_GUARD[f]),
            1'(f),
            CURVED_LENGTH[f],
            CURVED_CFO[f],
            CURVED_TIMING[f]
        );
        frame.pre_exponent = CURVED_PRE_EXPONENT[f];
        for (int s = 0; s < 7; s++) begin
          frame.exponent[s] = CURVED_EXPONENT[f][s];
          frame.shift[s] = CURVED_SHIFT[f][s];
        end
        seed_frame(frame);
        run_frame(frame, CURVED_MODE[f]);
        forget_reports();
      end
      if (!chose_none[5]) fail("curved seeds: last symbol of the third frame in linear mode");
      doppler = 0.0;
      truth_limit = 0.03;
    end

    // random frames
    for (int f = 0; f < 6; f++) begin
      int log2n, shift;
      int interp_on;
      log2n = 8 + int'($urandom % ($clog2(N_MAX) - 7));
      frame = new_frame(
          log2n,
          guard_e'($urandom % 3),
          1'(f),
          1 + int'($urandom % 8),
          2 * (int'($urandom % 17) - 8),
          int'($urandom % 17) - 8
      );
      for (int a = 0; a < MAX_ANT; a++) frame.pre_exponent[a] = int'($urandom % 3) - 1;
      shift = 0;
      for (int s = 0; s < MAX_SYM; s++) begin
        if ($urandom % 4 == 0) shift += int'($urandom % 5) - 2;
        frame.shift[s] = shift;
        for (int a = 0; a < MAX_ANT; a++) frame.exponent[s][a] = int'($urandom % 3) - 1;
      end
      num_paths = 1 + int'($urandom % 3);
      for (int p = 0; p < num_paths; p++) begin
        path_delay[p] = p == 0 ? 0.0 : real'($urandom % 5);
        for (int a = 0; a < MAX_ANT; a++) begin
          path_re[a][p] = (real'($urandom % 1000) / 1000.0 - 0.5) / num_paths;
          path_im[a][p] = (real'($urandom % 1000) / 1000.0 - 0.5) / num_paths;
        end
      end
      doppler   = real'($urandom % 30) / 1000.0;
      interp_on = int'($urandom % 3);
      $display(
          "random frame %0d: N = %0d, guard %0d, L = %0d, m = %0d, d = %0d, %0d paths, time interpolation %0d",
          f, 1 << log2n, frame.guard, frame.num_data, frame.cfo, frame.timing, num_paths,
          interp_on);
      truth_limit = interp_on == 1 ? 0.04 : 0.0;
      seed_frame(frame);
      run_frame(frame, interp_on);
      forget_reports();
    end
    doppler = 0.0;
    truth_limit = 0.03;

    // automatic choice of time interpolation
    begin
      int linear_before, none_before;
      $display("automatic time interpolation, static two paths, N = %0d", N_MAX);
      two_path_channel();
      path_delay[1] = 1.0;
      noise_sigma   = 0.01;
      truth_limit   = 0.0;
      forget_reports();
      linear_before = chosen_linear;
      none_before = chosen_none;
      frame = new_frame($clog2(N_MAX), GUARD_1_16, 1'b0, 14, 2, 3);
      for (int s = 0; s < MAX_SYM; s++) chose_none[s] = 1'b0;
      seed_frame(frame);
      run_frame(frame, 2);
      // only a symbol that holds or extrapolates may leave linear mode on a static channel
      for (int s = 4; s <= frame.num_data - 3; s++)
      if (chose_none[s])
        fail($sformatf("static channel: symbol %0d without time interpolation", s));
      if (chosen_linear == linear_before) fail("static channel: no symbol in linear mode");
      $display("static channel: %0d of %0d data symbols without time interpolation",
               chosen_none - none_before, frame.num_data);

      $display("automatic time interpolation, two paths fading apart, N = %0d", N_MAX);
      path_doppler[0] = 0.35;
      path_doppler[1] = -0.35;
      forget_reports();
      none_before = chosen_none;
      frame = new_frame($clog2(N_MAX), GUARD_1_16, 1'b1, 14, 2, 3);
      seed_frame(frame);
      run_frame(frame, 2);
      if (chosen_none == none_before) fail("fading channel: no symbol without time interpolation");

      // two equal paths N/8 apart alias over the pilots of one symbol; no symbol is
      // marked, so the time level is measured and only the gate holds linear mode
      $display("automatic time interpolation, two equal paths N/8 apart, fading, N = %0d", N_MAX);
      snr_low = '0;
      phase_jump = '1;
      path_delay[1] = real'(N_MAX / 8);
      for (int a = 0; a < MAX_ANT; a++) begin
        path_re[a][1] = path_re[a][0];
        path_im[a][1] = -path_im[a][0];
      end
      forget_reports();
      none_before = chosen_none;
      frame = new_frame($clog2(N_MAX), GUARD_1_8, 1'b0, 14, 2, 3);
      seed_frame(frame);
      run_frame(frame, 2);
      if (chosen_none != none_before) fail("long echo: frequency only chosen");
      snr_low = 16'h0600;
      phase_jump = 16'h2000;
      path_doppler[0] = 0.0;
      path_doppler[1] = 0.0;
      noise_sigma = 0.0;
      $display("automatic choice: %0d data streams linear, %0d frequency only", chosen_linear,
               chosen_none);
    end

    // A frame cut at symbol 6 whose symbols 3 to 5 are streamed after the report of
    // symbol 6: their time interpolation must not reach its pilots.
    $display("cut at symbol 6, streams after its report, N = 256");
    two_path_channel();
    forget_reports();
    frame = new_frame(8, GUARD_1_16, 1'b0, 8, 2, 3);
    seed_frame(frame);
    send_symbol(frame, SYM_SIGNALING, 0);
    fork
      check_stream(frame, 0, 1'b1);
      send_symbol(frame, SYM_DATA, 1);
    join
    for (int s = 2; s <= 5; s++) begin
      send_symbol(frame, SYM_DATA, s);
      if (s >= 4) check_stream(frame, s - 3, 1'b1);
    end
    give_cut(frame, 6);
    send_symbol(frame, SYM_DATA, 6);
    do @(posedge clk); while (!(report_valid && report.sym == SYM_W'(6)));
    frame.num_data = 5;
    for (int s = 3; s <= 5; s++) check_stream(frame, s, 1'b1);
    forget_reports();

    // noise
    $display("noise, N = %0d", N_MAX);
    flat_channel();
    noise_sigma = 0.05;
    truth_limit = 0.0;
    forget_reports();
    frame = new_frame($clog2(N_MAX), GUARD_1_16, 1'b1, 15, 2, 3);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b1);

    // an echo of 7 samples at N = 256 turns the channel by 2 rad between pilots, so
    // only the residual across time measures the noise
    $display("noise on a long echo, N = 256");
    two_path_channel();
    path_delay[1] = 7.0;
    noise_sigma   = 0.05;
    truth_limit   = 0.0;
    forget_reports();
    frame = new_frame(8, GUARD_1_16, 1'b0, 15, 2, 3);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b1);

    // a symbol of noise alone, then two in a row, marked bad from their own pilots
    $display("bad symbols, N = 256");
    two_path_channel();
    noise_sigma = 0.01;
    truth_limit = 0.04;
    forget_reports();
    noise_only[6] = 1'b1;
    frame = new_frame(8, GUARD_1_16, 1'b1, 14, 2, 2);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b0, 64'h40);
    noise_only[7] = 1'b1;
    frame = new_frame(8, GUARD_1_16, 1'b0, 14, -2, 1);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b0, 64'hc0);

    // a bad signaling symbol and a bad first data symbol leave only the seed
    // for most columns, which the streams must still cover whole
    $display("bad signaling and first data symbols, L = 2");
    noise_only[6] = 1'b0;
    noise_only[7] = 1'b0;
    noise_only[0] = 1'b1;
    noise_only[1] = 1'b1;
    truth_limit   = 0.0;
    for (int interp_on = 1; interp_on >= 0; interp_on--) begin
      frame = new_frame(8, GUARD_1_16, 1'(interp_on), 2, 2, 1);
      seed_frame(frame);
      run_frame(frame, 1'(interp_on));
      check_reports(frame, 0, frame.num_data, 0.0, 1'b0, 64'h3);
    end
    noise_only[0] = 1'b0;
    noise_only[1] = 1'b0;
    noise_only[6] = 1'b1;
    noise_only[7] = 1'b1;

    // the thresholds come from the ports
    $display("SNR threshold at zero, phase jump threshold at its largest");
    snr_low = '0;
    phase_jump = '1;
    truth_limit = 0.0;
    frame = new_frame(8, GUARD_1_16, 1'b1, 10, 2, 2);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b0);
    snr_low = 16'h0600;
    phase_jump = 16'h2000;
    noise_only[6] = 1'b0;
    noise_only[7] = 1'b0;

    // a common phase jump of a quarter turn from symbol 6 on
    $display("phase jump, N = 256");
    flat_channel();
    jump_sym = 6;
    jump_phase = PI / 2.0;
    truth_limit = 0.04;
    frame = new_frame(8, GUARD_1_8, 1'b0, 14, 2, 2);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b0, 64'h40, 64'h40);
    $display("phase jump threshold at its largest");
    phase_jump = '1;
    truth_limit = 0.0;
    frame = new_frame(8, GUARD_1_8, 1'b1, 10, 2, 2);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, 5, 0.0, 1'b0);
    forget_reports();
    phase_jump = 16'h2000;
    jump_sym   = -1;

    // one antenna faded 30 dB, then switched off, while the other holds
    $display("deep fade on antenna 1, N = 256");
    noise_sigma = 0.03;
    truth_limit = 0.0;
    antenna_gain[MAX_ANT-1] = 0.0316;
    frame = new_frame(8, GUARD_1_16, 1'b0, 10, 2, 1);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b0);
    antenna_gain[MAX_ANT-1] = 0.0;
    frame = new_frame(8, GUARD_1_16, 1'b1, 10, 2, 1);
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.0, 1'b0);
    antenna_gain[MAX_ANT-1] = 1.0;

    // noisy pilots at full scale, turned by the slope and the advance beyond it
    $display("pilots at full scale, N = 256");
    two_path_channel();
    doppler = 0.3;
    amplitude = 40000.0;
    noise_sigma = 0.5;
    truth_limit = 0.0;
    snr_low = '0;
    phase_jump = '1;
    frame = new_frame(8, GUARD_1_8, 1'b0, 12, 2, 1);
    for (int s = 0; s < MAX_SYM; s++) for (int a = 0; a < MAX_ANT; a++) frame.exponent[s][a] = 1;
    seed_frame(frame);
    run_frame(frame, 1'b1);
    check_reports(frame, 0, frame.num_data, 0.3, 1'b0);
    if (wide_terms == 0) fail("no residual term beyond 17 bits");
    $display("%0d residual terms beyond 17 bits", wide_terms);
    doppler = 0.0;
    amplitude = 2000.0;
    noise_sigma = 0.0;
    snr_low = 16'h0600;
    phase_jump = 16'h2000;

    // the symbols drift against the windows, which follow the unit's own move requests
    for (int sign = 1; sign >= -1; sign -= 2) begin
      $display("timing drift of %0d/20 sample per symbol, N = 256", sign);
      flat_channel();
      noise_sigma = 0.0;
      drift = sign * 0.05;
      // 184 ppm lies beyond the bound of the drift rate, so held pilots are not turned
      // and only interpolated symbols meet the channel
      truth_limit = 0.04;
      truth_first = 4;
      truth_tail = 3;
      follow_moves = 1'b1;
      move_total = 0;
      moves_seen.delete();
      expect_moves.delete();
      frame = new_frame(8, GUARD_1_16, sign > 0, 44, 2, 0);
      seed_frame(frame);
      run_frame(frame, 1'b1);
      check_reports(frame, 0, frame.num_data, 0.0, 1'b0);
      if (moves_seen != expect_moves)
        fail($sformatf("moves %p, model %p", moves_seen, expect_moves));
      if (moves_seen.size() < 2) fail($sformatf("%0d moves for 2.2 samples", moves_seen.size()));
      foreach (moves_seen[i]) if (moves_seen[i] != sign) fail("move against the drift");
      $display("moves %p", moves_seen);
      follow_moves = 1'b0;
      drift = 0.0;
      truth_first = 0;
      truth_tail = 0;
    end

    // A clock offset of 50 ppm (0.0136 sample per symbol at N = 256 and guard 1/16). Held
    // and extrapolated pilots are turned for the drift from the first rate, of span 8,
    // which the streams of symbol 5 on wait for, so those meet the channel to the end.
    for (int sign = 1; sign >= -1; sign -= 2) begin
      $display("clock offset of %0d ppm, N = 256", sign * 50);
      flat_channel();
      noise_sigma = 0.0;
      drift = sign * 0.0136;
      truth_limit = 0.04;
      truth_first = 5;
      truth_tail = 0;
      drift_updates = 0;
      follow_moves = 1'b1;
      move_total = 0;
      moves_seen.delete();
      expect_moves.delete();
      frame = new_frame(8, GUARD_1_16, sign > 0, 44, 2, 0);
      seed_frame(frame);
      run_frame(frame, 1'b1);
      check_reports(frame, 0, frame.num_data, 0.0, 1'b0);
      if (moves_seen != expect_moves)
        fail($sformatf("moves %p, model %p", moves_seen, expect_moves));
      if (drift_updates == 0) fail("no drift rate taken");
      $display("moves %p, %0d drift rates taken", moves_seen, drift_updates);
      follow_moves = 1'b0;
      drift = 0.0;
      truth_first = 0;
    end

    // Data blocks back to back at N = 256, as many as the four slots of the symbol buffer let
    // through once the signaling symbol's pass has freed its slot, then one block per stream.
    $display("back-to-back blocks, N = 256");
    flat_channel();
    frame = new_frame(8, GUARD_1_16, 1'b1, 9, 2, 3);
    seed_frame(frame);
    send_symbol(frame, SYM_SIGNALING, 0);
    check_stream(frame, 0, 1'b1);
    marks_outstanding = 0;
    back_to_back = 1'b1;
    for (int s = 1; s <= 4; s++) send_symbol(frame, SYM_DATA, s);
    back_to_back = 1'b0;
    @(posedge clk);
    fft_valid <= 1'b0;
    $display("%0d marks outstanding at most", marks_outstanding);
    if (marks_outstanding < 2) fail("back-to-back blocks queued no mark");
    for (int s = 1; s <= frame.num_data; s++) begin
      check_stream(frame, s, 1'b1);
      if (s + 4 <= frame.num_data) send_symbol(frame, SYM_DATA, s + 4);
    end
    check_reports(frame, 0, frame.num_data, 0.0, 1'b0);

    // One antenna left out of the frame after the header. Its seed and signaling pilots are
    // stored before the decision, its data blocks arrive as zeros, and its estimates must be
    // zero from the first data symbol on.
    if (NA == 2) begin
      for (int off = 0; off < 2; off++) begin
        $display("antenna %0d left out, N = 256", off);
        two_path_channel();
        frame = new_frame(8, GUARD_1_8, off == 1, 7, 2, 2);
        seed_frame(frame);
        frame.ant_off[off] = 1'b1;
        send_symbol(frame, SYM_SIGNALING, 0);
        check_stream(frame, 0, 1'b1);
        for (int s = 1; s <= frame.num_data; s++) begin
          send_symbol(frame, SYM_DATA, s);
          if (s >= 4) check_stream(frame, s - 3, 1'b1);
        end
        for (int s = frame.num_data - 2; s <= frame.num_data; s++) check_stream(frame, s, 1'b1);
        check_reports(frame, 0, frame.num_data, 0.0, 1'b0);
      end
    end

    repeat (100) @(posedge clk);
    foreach (report_latency[i])
    if (report_latency[i] > 0)
      $display(
          "N = %0d: a report at most %0d clocks after the last beat of its block",
          1 << i,
          report_latency[i]
      );
    $display("%0d streams, %0d beats checked, %0d phases extrapolated, %0d holds corrected",
             streams_checked, beats_checked, phases_extrapolated, holds_corrected);
    $display("%0d report clocks checked", report_clocks_checked);
    if (report_clocks_checked == 0) fail("no report clock checked");
    if (phases_extrapolated == 0) fail("no stream extrapolated the pilots of a frame's end");
    if (holds_corrected == 0) fail("no hold took out a bias of the advances");
    if (errors == 0 && streams_checked > 0) begin
      $display("PASS pilot_estimator");
    end else begin
      $display("FAIL pilot_estimator %s", first_error);
      $error("pilot estimator test failed");
    end
    $finish;
  end

endmodule
