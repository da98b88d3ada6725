module tb_pass_env
  import lgn_pkg::*;
  import pass_model_pkg::*;
#(
    parameter lgn_cfg_t    CFG         = LGN_CFG_DEFAULT,
    parameter int unsigned NUM_SYMBOLS = 24,
    parameter bit          MER_TEST    = 1'b0,
    parameter bit          HELD_ONLY   = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned N_MAX = CFG.n_max;
  localparam int unsigned LOG2_N_MAX = $clog2(N_MAX);
  localparam int unsigned RSP_LATENCY = 3;

  typedef struct {
    int carrier;
    demap_result_t result;
  } demap_expect_t;

  typedef struct {
    int carrier;
    comb_result_t result;
  } comb_expect_t;

  typedef struct {
    int sym;
    int slot;
  } chest_job_t;

  typedef struct {
    int bank;
    int carrier;
    int h_re[2];
    int h_im[2];
    int exponent;
  } write_expect_t;

  // bit-accurate re-estimation model
  import "DPI-C" function void lgn_reest_begin();
  import "DPI-C" function void lgn_reest_carrier(
    int num_ant,
    int constellation,
    int guard,
    int erase,
    int pilot,
    int pilot_bit,
    int y_re0,
    int y_im0,
    int y_re1,
    int y_im1,
    int y_exp0,
    int y_exp1,
    int h_re0,
    int h_im0,
    int h_re1,
    int h_im1,
    int h_exp,
    int noise_var0,
    int noise_var1
  );
  import "DPI-C" function void lgn_reest_pass(
    int noise_var0,
    int noise_var1,
    int log2n,
    int pilot_phase
  );
  import "DPI-C" function void lgn_reest_run();
  import "DPI-C" function int lgn_reest_next_noise(int ant);
  import "DPI-C" function int lgn_reest_result(
    int carrier,
    int ant,
    int part
  );

  // dut
  logic        clear_next;
  logic        clear = 1'b0;
  logic        pass_valid;
  logic        pass_ready;
  pass_req_t   pass;
  logic        pass_done;
  logic        chest_req_valid;
  logic        chest_req_ready;
  chest_req_t  chest_req;
  logic        chest_valid;
  logic        chest_ready;
  chest_beat_t chest;
  logic        rd_valid;
  logic        rd_ready;
  symbuf_req_t rd;
  logic        rsp_valid;
  symbuf_rsp_t rsp;
  logic        out_valid;
  logic        out_ready;
  llr_beat_t   out;
  logic        soft_valid;
  logic        soft_ready;
  hdr_soft_t   soft_bit;
  logic        llr_saturated;

  lgn_reestimator #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_next     (clear_next),
      .iterations     (2'd3),
      .pass_valid     (pass_valid),
      .pass_ready     (pass_ready),
      .pass           (pass),
      .pass_done      (pass_done),
      .chest_req_valid(chest_req_valid),
      .chest_req_ready(chest_req_ready),
      .chest_req      (chest_req),
      .chest_valid    (chest_valid),
      .chest_ready    (chest_ready),
      .chest          (chest),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd             (rd),
      .rsp_valid      (rsp_valid),
      .rsp            (rsp),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out            (out),
      .soft_valid     (soft_valid),
      .soft_ready     (soft_ready),
      .soft_bit       (soft_bit),
      .llr_saturated  (llr_saturated)
  );

  // the unit registers its clear from clear_next, and the checks follow that copy
  always @(posedge clk) clear <= clear_next;

  // scoreboard state
  symbuf_rsp_t   slot_mem        [NUM_SLOTS] [N_MAX];
  chest_beat_t   chest_store     [NUM_SLOTS] [    $];
  chest_job_t    chest_jobs      [        $];
  pass_req_t     pass_queue      [        $];
  llr_beat_t     out_expect      [        $];
  int            out_bits        [        $];
  hdr_soft_t     soft_expect     [        $];
  demap_expect_t demap_expect    [        $];
  comb_expect_t  comb_expect     [        $];
  write_expect_t write_expect    [        $];
  int            writes_checked;
  int            reest_symbols   [int];
  int            passes_sent;
  int            passes_done;
  int            sat_expected;
  int            sat_seen;
  int            out_beats;
  int            sign_checks;
  int            float_checks;
  int            soft_beats;
  int            ready_duty;
  bit            allow_stalls;
  bit            full_rate;
  longint        cycle;
  longint        last_out_cycle;
  int            stall_left;
  bit            collect_mer;
  real           mer_signal;
  real           mer_error;
  real           mer_reference   [    N_MAX];
  real           mer_reference_im[    N_MAX];
  bit            mer_data        [    N_MAX];

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR [na=%0d nmax=%0d] %0t: %s", NA, N_MAX, $time, message);
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = ($urandom() + 1.0) / 4294967297.0;
    u2 = $urandom() / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int to_int16(real value);
    return int'(clamp(round_real(value), -32768, 32767));
  endfunction

  // noise variance in units of 256 LSB^2 of the estimate at its exponent
  function automatic int encode_noise(real variance, int h_exp);
    return int'(clamp(round_real(variance * (2.0 ** (-2 * h_exp - 8))), 0, 65535));
  endfunction

  // first pass: the noise variance and the error of one least-squares pilot
  function automatic int first_pass_noise(int noise);
    return (noise + (9 * noise) / 16 > 65535) ? 65535 : noise + (9 * noise) / 16;
  endfunction

  function automatic bit is_pilot(int c, int k, int phase);
    return (c == 0) || (c == k - 1) || (c % 12 == 3 * phase);
  endfunction

  // gray-mapped point of m bits, b0 first, from the waveform definition
  function automatic int bits_per_axis(int constellation);
    case (constellation)
      C_QPSK:  return 1;
      C_16QAM: return 2;
      C_64QAM: return 3;
      default: return 1;
    endcase
  endfunction

  function automatic real axis_level(int constellation, int axis_bits);
    int  per_axis;
    real magnitude;
    per_axis = bits_per_axis(constellation);
    case (per_axis)
      1: magnitude = 1.0;
      2: magnitude = (axis_bits & 1) ? 1.0 : 3.0;
      default:
      case (axis_bits & 3)
        0: magnitude = 7.0;
        1: magnitude = 5.0;
        3: magnitude = 3.0;
        default: magnitude = 1.0;
      endcase
    endcase
    return ((axis_bits >> (per_axis - 1)) & 1) ? -magnitude : magnitude;
  endfunction

  // bits[0] is b0; the first half of the bits selects the in-phase level
  function automatic void modulate(int constellation, int bits, output real re, output real im);
    int per_axis, i_bits, q_bits;
    real scale;
    per_axis = bits_per_axis(constellation);
    i_bits   = 0;
    q_bits   = 0;
    for (int b = 0; b < per_axis; b++) begin
      i_bits = (i_bits << 1) | ((bits >> b) & 1);
      q_bits = (q_bits << 1) | ((bits >> (b + per_axis)) & 1);
    end
    case (constellation)
      C_QPSK:  scale = 1.0 / $sqrt(2.0);
      C_16QAM: scale = 1.0 / $sqrt(10.0);
      C_64QAM: scale = 1.0 / $sqrt(42.0);
      default: scale = 1.0;
    endcase
    re = axis_level(constellation, i_bits) * scale;
    im = (constellation == C_BPSK) ? 0.0 : axis_level(constellation, q_bits) * scale;
  endfunction

  // floating-point check of the documented arithmetic on one carrier
  function automatic void check_float(int y_re[2], int y_im[2], int y_exp[2], int h_re[2],
                                      int h_im[2], int h_exp, int noise_var[2], int constellation,
                                      comb_result_t comb, demap_result_t dm);
    real num_re, num_im, rho, x_re, x_im, xq_re, xq_im, csi_f, level, spread, slack, power_error;
    int bits;
    num_re = 0.0;
    num_im = 0.0;
    rho    = 0.0;
    spread = 0.0;
    for (int a = 0; a < NA; a++) begin
      real sigma2, hr, hi, yr, yi;
      sigma2 = 256.0 * ((noise_var[a] == 0) ? 1.0 : noise_var[a]) * (2.0 ** (2 * h_exp));
      hr     = h_re[a] * (2.0 ** h_exp);
      hi     = h_im[a] * (2.0 ** h_exp);
      yr     = y_re[a] * (2.0 ** y_exp[a]);
      yi     = y_im[a] * (2.0 ** y_exp[a]);
      num_re += (hr * yr + hi * yi) / sigma2;
      num_im += (hr * yi - hi * yr) / sigma2;
      rho += (hr * hr + hi * hi) / sigma2;
      spread += $sqrt((hr * hr + hi * hi) * (yr * yr + yi * yi)) / sigma2;
    end
    float_checks++;
    x_re = num_re / rho;
    x_im = num_im / rho;
    // the scaled values are integers, so small mantissas add a rounding error of about 1/abs(h'),
    // and the noise table has six mantissa bits, so each antenna's weight can be 0.8% off
    if (x_re > -15.5 && x_re < 15.5 && x_im > -15.5 && x_im < 15.5) begin
      real magnitude, tolerance, h_max, mantissa_error;
      h_max = 1.0;
      mantissa_error = 0.0;
      magnitude = $sqrt(x_re * x_re + x_im * x_im);
      for (int a = 0; a < NA; a++) begin
        real h_abs, y_abs, share;
        h_abs = $sqrt(1.0 * h_re[a] * h_re[a] + 1.0 * h_im[a] * h_im[a]);
        y_abs = $sqrt(1.0 * y_re[a] * y_re[a] + 1.0 * y_im[a] * y_im[a]) *
            (2.0 ** (y_exp[a] - h_exp));
        if (h_abs > h_max) h_max = h_abs;
        // each antenna's own term y/h carries the rounding of its scaled mantissa,
        // which is at least half the estimate's, in proportion to its weight
        share = h_abs * h_abs / (256.0 * ((noise_var[a] == 0) ? 1.0 : noise_var[a])) / rho;
        if (h_abs >= 1.0)
          mantissa_error += share * 2.0 * (y_abs / h_abs + 2.0 ** (y_exp[a] - h_exp)) / h_abs;
      end
      tolerance = 0.005 * magnitude + 3.0 / 2048.0 + 0.01 * spread / rho
                  + (magnitude + 2.0 ** (y_exp[0] - h_exp) + 2.0 ** (y_exp[1] - h_exp)) / h_max
                  + mantissa_error;
      if ((comb.x_re / 2048.0 - x_re) ** 2 + (comb.x_im / 2048.0 - x_im) ** 2 > tolerance ** 2)
        fail($sformatf(
             "equalized symbol %0d %0d far from %f %f (tolerance %f), y %0d %0d %0d %0d e %0d %0d, h %0d %0d %0d %0d e %0d, noise %0d %0d",
             comb.x_re,
             comb.x_im,
             x_re,
             x_im,
             tolerance,
             y_re[0],
             y_im[0],
             y_re[1],
             y_im[1],
             y_exp[0],
             y_exp[1],
             h_re[0],
             h_im[0],
             h_re[1],
             h_im[1],
             h_exp,
             noise_var[0],
             noise_var[1]
             ));
    end
    csi_f = 8.0 * ($ln(rho) / $ln(2.0) + 8.0);
    // abs(h')^2 of a small scaled mantissa is off by up to about 3 / abs(h) of itself
    power_error = 0.0;
    for (int a = 0; a < NA; a++) begin
      real h_abs;
      h_abs = $sqrt(1.0 * h_re[a] * h_re[a] + 1.0 * h_im[a] * h_im[a]);
      if (h_abs >= 1.0)
        power_error += h_abs * h_abs / (256.0 * ((noise_var[a] == 0) ? 1.0 : noise_var[a])) / rho
                       * 3.0 / h_abs;
    end
    power_error = 8.0 * $ln(1.0 + power_error) / $ln(2.0);
    // the csi truncates its fraction and uses a linear fraction, so it reads up to two steps low
    if (csi_f > 20.0 && csi_f < 250.0 && (comb.csi - csi_f > 1.0 + power_error || csi_f - comb.csi > 2.0 + power_error))
      fail($sformatf("csi %0d far from %f", comb.csi, csi_f));

    // max-log llrs of the quantized symbol, by search over the constellation
    bits = 2 * bits_per_axis(constellation);
    if (constellation == C_BPSK) bits = 1;
    // u has 11 fraction bits, so a steep metric can move by up to a^2 rho k / 2^11
    case (constellation)
      C_QPSK:  slack = 0.5 * rho * 4.0 / 2048.0;
      C_16QAM: slack = 0.1 * rho * 8.0 / 2048.0;
      C_64QAM: slack = rho * 16.0 / 42.0 / 2048.0;
      default: slack = rho * 4.0 / 2048.0;
    endcase
    xq_re = comb.x_re / 2048.0;
    xq_im = comb.x_im / 2048.0;
    for (int lane = 0; lane < bits; lane++) begin
      real d0, d1, llr_f, error;
      d0 = 1.0e9;
      d1 = 1.0e9;
      for (int pattern = 0; pattern < (1 << bits); pattern++) begin
        real s_re, s_im, distance;
        modulate(constellation, pattern, s_re, s_im);
        distance = (xq_re - s_re) ** 2 + (xq_im - s_im) ** 2;
        if ((pattern >> lane) & 1) begin
          if (distance < d1) d1 = distance;
        end else if (distance < d0) d0 = distance;
      end
      llr_f = 2.0 * rho * (d1 - d0);
      error = dm.llr[lane] - llr_f;
      if (llr_f > 33.0 + slack && dm.llr[lane] != 31)
        fail($sformatf("lane %0d llr %0d, expected 31 for %f", lane, dm.llr[lane], llr_f));
      if (llr_f < -33.0 - slack && dm.llr[lane] != -31)
        fail($sformatf("lane %0d llr %0d, expected -31 for %f", lane, dm.llr[lane], llr_f));
      if (llr_f > -29.0 && llr_f < 29.0
          && error ** 2 > (1.0 + slack + 0.03 * ((llr_f < 0) ? -llr_f : llr_f)) ** 2)
        fail($sformatf(
             "lane %0d llr %0d far from %f (constellation %0d, rho %f)",
             lane,
             dm.llr[lane],
             llr_f,
             constellation,
             rho
             ));
    end

    // expected symbol from the tanh of the 6-bit llrs
    case (constellation)
      C_QPSK:  level = 1.0 / $sqrt(2.0);
      C_16QAM: level = 1.0 / $sqrt(10.0);
      C_64QAM: level = 1.0 / $sqrt(42.0);
      default: level = 1.0;
    endcase
    for (int axis = 0; axis < 2; axis++) begin
      real t[3], magnitude, expected;
      int per_axis, base;
      per_axis = (constellation == C_BPSK) ? 1 : bits_per_axis(constellation);
      base = axis * per_axis;
      for (int b = 0; b < 3; b++) t[b] = (b < per_axis) ? $tanh(dm.llr[base+b] / 4.0) : 0.0;
      case (constellation)
        C_16QAM: magnitude = 2.0 + t[1];
        C_64QAM: magnitude = 4.0 + t[1] * (2.0 + t[2]);
        default: magnitude = 1.0;
      endcase
      expected = level * t[0] * magnitude * 8192.0;
      if (constellation == C_BPSK && axis == 1) expected = 0.0;
      // the tanh table tops out at 255/256, so strong symbols read slightly small
      if ((((axis == 0) ? dm.expected_re : dm.expected_im) - expected) ** 2
          > (8.0 + 0.01 * ((expected < 0.0) ? -expected : expected)) ** 2)
        fail($sformatf(
             "expected symbol axis %0d %0d far from %f",
             axis,
             (axis == 0) ? dm.expected_re : dm.expected_im,
             expected
             ));
    end
  endfunction

  // one symbol: slot contents, chest stream, passes and expected results
  typedef enum int {
    SCENE_RANDOM,
    SCENE_NULL_ANT1,
    SCENE_NULL_ANT0,
    SCENE_FADE_BOTH,
    SCENE_UNEQUAL,
    SCENE_MER,
    SCENE_HELD,
    SCENE_LEFT_OUT
  } scene_e;

  // symbols with an antenna left out of the frame, each compared with the one-antenna result
  int  left_out_symbols = 0;

  // held estimate: soft-symbol variance of the wrong decisions of the second
  // pass, with the pass's own noise variance and with the descriptor's
  int  held_wrong;
  real held_var_pass;
  real held_var_plain;
  int  held_error_checks;

  // variance of the soft symbol of 6-bit llrs, with the bits taken as independent
  function automatic real soft_variance(int constellation, int llr[6]);
    real variance, t[3], mean, square;
    int per_axis;
    variance = 0.0;
    per_axis = bits_per_axis(constellation);
    for (int axis = 0; axis < 2; axis++) begin
      for (int b = 0; b < per_axis; b++) t[b] = tanh_real(llr[axis*per_axis+b] / 4.0);
      case (constellation)
        C_16QAM: begin
          mean   = t[0] * (2.0 + t[1]);
          square = 5.0 + 4.0 * t[1];
          variance += (square - mean * mean) / 10.0;
        end
        C_64QAM: begin
          mean   = t[0] * (4.0 + t[1] * (2.0 + t[2]));
          square = 21.0 + 16.0 * t[1] + 4.0 * t[2] + 8.0 * t[1] * t[2];
          variance += (square - mean * mean) / 42.0;
        end
        default: variance += (1.0 - t[0] * t[0]) / 2.0;
      endcase
    end
    return variance;
  endfunction

  function automatic real tanh_real(real value);
    return (1.0 - $exp(-2.0 * value)) / (1.0 + $exp(-2.0 * value));
  endfunction

  task automatic make_symbol(int index, scene_e scene, int log2n, int constellation, bit signaling,
                             int iterations, bit erase);
    int n, k, half, slot, sym, phase, h_exp, delay, guard;
    int y_exp[2], noise_var[2], pass_noise[2];
    real variance[2];
    real gain[2];
    real path_re[2][2], path_im[2][2];
    real true_re[N_MAX][2], true_im[N_MAX][2];
    pass_req_t  request;
    slot_desc_t desc;
    int y_re[N_MAX][2], y_im[N_MAX][2], h_re[N_MAX][2], h_im[N_MAX][2];
    bit pilot[N_MAX];
    bit pilot_sign[N_MAX];
    bit deep[N_MAX];
    bit [10:0] lfsr;
    int bits[N_MAX];
    int off;

    n     = 1 << log2n;
    k     = 3 * n / 4 + 1;
    half  = (k - 1) / 2;
    slot  = index % NUM_SLOTS;
    sym   = signaling ? 0 : $urandom_range(255, 1);
    phase = sym % 4;
    if (signaling) constellation = C_BPSK;

    // two paths per antenna, the second up to N/128 samples late, so that
    // the channel is smooth enough over carriers for re-estimation, and the
    // phase step of a window that starts G/8 samples early
    delay = $urandom_range(n / 128, 0);
    guard = $urandom_range(3, 0);
    for (int a = 0; a < 2; a++) begin
      variance[a] = 10.0 ** (-($urandom_range(35, 0) + 0.0) / 10.0);
      y_exp[a]    = -11 - $urandom_range(2, 0);
      gain[a]     = 1.0;
      for (int path = 0; path < 2; path++) begin
        path_re[a][path] = gauss() * ((path == 0) ? 0.7071 : 0.3536);
        path_im[a][path] = gauss() * ((path == 0) ? 0.7071 : 0.3536);
      end
    end
    // an antenna left out has zero samples, a zero estimate and no noise variance
    off = (scene == SCENE_LEFT_OUT) ? $urandom_range(NA - 1, 0) : -1;
    if (off >= 0) left_out_symbols++;
    case (scene)
      SCENE_NULL_ANT1: gain[1] = 0.0;
      SCENE_NULL_ANT0: gain[0] = 0.0;
      SCENE_LEFT_OUT: gain[off] = 0.0;
      SCENE_UNEQUAL: begin
        variance[0] = 0.01;
        variance[1] = 0.1;
      end
      SCENE_MER: begin
        variance[0] = 0.01;
        variance[1] = 0.1;
        y_exp[0]    = -12;
        y_exp[1]    = -12;
      end
      SCENE_HELD: begin
        variance[0] = 0.01;
        variance[1] = 0.01;
      end
      default: ;
    endcase
    h_exp = (scene == SCENE_MER) ? -12 : -11 - $urandom_range(1, 0);
    for (int a = 0; a < 2; a++) noise_var[a] = (a == off) ? 0 : encode_noise(variance[a], h_exp);

    // pilot sequence w[c]: x^11 + x^2 + 1 from all ones, one output per carrier
    lfsr = '1;
    for (int c = 0; c < k; c++) begin
      pilot_sign[c] = lfsr[10];
      lfsr          = {lfsr[9:0], lfsr[10] ^ lfsr[1]};
    end

    // slot contents and the pilot estimator's stream
    chest_store[slot].delete();
    for (int c = 0; c < k; c++) begin
      int bin;
      real s_re, s_im;
      chest_beat_t beat;
      symbuf_rsp_t word;

      bin      = (c - half + n) % n;
      pilot[c] = is_pilot(c, k, phase);
      deep[c]  = (scene == SCENE_FADE_BOTH) && ($urandom_range(3, 0) == 0);
      bits[c]  = $urandom_range(63, 0);
      modulate(constellation, bits[c], s_re, s_im);
      if (pilot[c]) begin
        s_re = pilot_sign[c] ? -4.0 / 3.0 : 4.0 / 3.0;
        s_im = 0.0;
      end
      word = '0;
      beat = '0;
      for (int a = 0; a < 2; a++) begin
        real ch_re, ch_im, rx_re, rx_im, sigma, turn;
        if (scene == SCENE_MER) begin
          ch_re = 1.0;
          ch_im = 0.0;
        end else begin
          real path_sum_re, path_sum_im, step;
          turn        = -6.283185307179586 * c * delay / n;
          step        = -3.141592653589793 * c / (16.0 * (1 << ((guard > 2) ? 2 : guard)));
          path_sum_re = path_re[a][0] + path_re[a][1] * $cos(turn) - path_im[a][1] * $sin(turn);
          path_sum_im = path_im[a][0] + path_re[a][1] * $sin(turn) + path_im[a][1] * $cos(turn);
          ch_re       = gain[a] * (path_sum_re * $cos(step) - path_sum_im * $sin(step));
          ch_im       = gain[a] * (path_sum_re * $sin(step) + path_sum_im * $cos(step));
        end
        if (deep[c]) begin
          ch_re = 1.0e-5;
          ch_im = 0.0;
        end
        sigma         = $sqrt(variance[a] / 2.0);
        rx_re         = ch_re * s_re - ch_im * s_im + sigma * gauss();
        rx_im         = ch_re * s_im + ch_im * s_re + sigma * gauss();
        true_re[c][a] = ch_re;
        true_im[c][a] = ch_im;
        // a held estimate is off by a complex error of variance 0.06
        if (scene == SCENE_HELD) begin
          ch_re = ch_re + 0.1732 * gauss();
          ch_im = ch_im + 0.1732 * gauss();
        end
        h_re[c][a] = to_int16(ch_re * (2.0 ** (-h_exp)));
        h_im[c][a] = to_int16(ch_im * (2.0 ** (-h_exp)));
        y_re[c][a] = to_int16(rx_re * (2.0 ** (-y_exp[a])));
        y_im[c][a] = to_int16(rx_im * (2.0 ** (-y_exp[a])));
        if (a == off) begin
          h_re[c][a] = 0;
          h_im[c][a] = 0;
          y_re[c][a] = 0;
          y_im[c][a] = 0;
        end
        if (a < NA) begin
          word.data[a].re = DATA_W'(y_re[c][a]);
          word.data[a].im = DATA_W'(y_im[c][a]);
          beat.h[a].re    = CH_W'(h_re[c][a]);
          beat.h[a].im    = CH_W'(h_im[c][a]);
        end
      end
      slot_mem[slot][bin] = word;
      beat.exponent       = EXP_W'(h_exp);
      beat.carrier        = CARRIER_W'(c);
      beat.pilot          = pilot[c];
      beat.last           = (c == k - 1);
      chest_store[slot].push_back(beat);

      if (scene == SCENE_MER) begin
        mer_data[c]         = !pilot[c];
        mer_reference[c]    = s_re;
        mer_reference_im[c] = s_im;
      end
    end

    // every pass in order: its combiner and demapper results, and the
    // estimate a non-final pass writes for the next one
    for (int a = 0; a < 2; a++) pass_noise[a] = first_pass_noise(noise_var[a]);
    for (int p = 0; p <= iterations; p++) begin
      bit final_pass;
      final_pass = (p == iterations);
      if (!final_pass) begin
        lgn_reest_begin();
        lgn_reest_pass(noise_var[0], noise_var[1], log2n, phase);
      end
      for (int c = 0; c < k; c++) begin
        int yr[2], yi[2], hr[2], hi[2];
        comb_result_t  comb;
        demap_result_t dm;
        for (int a = 0; a < 2; a++) begin
          yr[a] = y_re[c][a];
          yi[a] = y_im[c][a];
          hr[a] = h_re[c][a];
          hi[a] = h_im[c][a];
        end
        comb = combine(NA, yr, yi, y_exp, hr, hi, h_exp, pass_noise);
        dm   = demap(comb, constellation, erase);
        if (off >= 0) begin
          int kept;
          int yr1[2], yi1[2], ye1[2], hr1[2], hi1[2], nv1[2];
          comb_result_t  alone;
          demap_result_t alone_dm;
          kept = 1 - off;
          yr1 = '{yr[kept], 0};
          yi1 = '{yi[kept], 0};
          ye1 = '{y_exp[kept], 0};
          hr1 = '{hr[kept], 0};
          hi1 = '{hi[kept], 0};
          nv1 = '{pass_noise[kept], 0};
          alone = combine(1, yr1, yi1, ye1, hr1, hi1, h_exp, nv1);
          alone_dm = demap(alone, constellation, erase);
          if (comb != alone || dm != alone_dm)
            fail($sformatf(
                 "antenna %0d left out, pass %0d carrier %0d: %p, alone %p", off, p, c, comb, alone
                 ));
          if (hr[off] != 0 || hi[off] != 0 || pass_noise[off] != 0)
            fail($sformatf(
                 "antenna %0d left out, pass %0d carrier %0d: h %0d,%0d noise %0d",
                 off,
                 p,
                 c,
                 hr[off],
                 hi[off],
                 pass_noise[off]
                 ));
        end
        if (comb.reliable && !erase)
          check_float(yr, yi, y_exp, hr, hi, h_exp, pass_noise, constellation, comb, dm);
        if (scene == SCENE_HELD && p == 1 && !pilot[c] && comb.reliable) begin
          comb_result_t  plain;
          demap_result_t plain_dm;
          bit            wrong;
          wrong = 1'b0;
          for (int lane = 0; lane < 2 * bits_per_axis(constellation); lane++)
          if (((bits[c] >> lane) & 1) != int'(dm.llr[lane] < 0)) wrong = 1'b1;
          if (wrong) begin
            plain    = combine(NA, yr, yi, y_exp, hr, hi, h_exp, noise_var);
            plain_dm = demap(plain, constellation, erase);
            held_wrong++;
            held_var_pass += soft_variance(constellation, dm.llr);
            held_var_plain += soft_variance(constellation, plain_dm.llr);
          end
        end
        comb_expect.push_back('{carrier: c, result: comb});
        demap_expect.push_back('{carrier: c, result: dm});
        if (!final_pass) begin
          lgn_reest_carrier(NA, constellation, guard, erase, pilot[c], pilot_sign[c], yr[0], yi[0],
                            yr[1], yi[1], y_exp[0], y_exp[1], hr[0], hi[0], hr[1], hi[1], h_exp,
                            pass_noise[0], pass_noise[1]);
        end else if (!pilot[c] && !signaling) begin
          llr_beat_t expected;
          expected = '0;
          for (int lane = 0; lane < LLR_LANES; lane++) expected.llr[lane] = LLR_W'(dm.llr[lane]);
          expected.sym           = SYM_W'(sym);
          expected.carrier       = CARRIER_W'(c);
          expected.csi           = CSI_W'(dm.csi);
          expected.constellation = const_e'(constellation);
          expected.frame_start   = 1'b0;
          expected.erasure       = erase;
          expected.last          = 1'b0;
          expected.end_status    = END_NORMAL;
          out_expect.push_back(expected);
          out_bits.push_back(
              (comb.csi >= 8 * (8 + 6 + 2 * bits_per_axis(constellation
              )) && !deep[c] && !erase && comb.reliable && scene == SCENE_RANDOM) ? bits[c] : -1);
          if (dm.saturated) sat_expected++;
        end else if (!pilot[c] && signaling) begin
          hdr_soft_t expected;
          expected.value = SOFT_W'(pilot_sign[c] ? -dm.soft_value : dm.soft_value);
          expected.last  = (c == k - 2);
          soft_expect.push_back(expected);
        end
      end
      if (!final_pass) begin
        int key;
        key = 4 * log2n + constellation;
        reest_symbols[key] = reest_symbols.exists(key) ? reest_symbols[key] + 1 : 1;
        lgn_reest_run();
        for (int c = 0; c < k; c++) begin
          write_expect_t expected;
          expected.bank    = p % 2;
          expected.carrier = c;
          expected.exponent = h_exp;
          for (int a = 0; a < 2; a++) begin
            h_re[c][a] = (a < NA) ? lgn_reest_result(c, a, 0) : 0;
            h_im[c][a] = (a < NA) ? lgn_reest_result(c, a, 1) : 0;
            expected.h_re[a] = h_re[c][a];
            expected.h_im[a] = h_im[c][a];
          end
          write_expect.push_back(expected);
        end
        for (int a = 0; a < 2; a++) pass_noise[a] = (a < NA) ? lgn_reest_next_noise(a) : 0;

        // the next pass's variance must hold at least half the new estimate's true error
        if (scene == SCENE_HELD) begin
          for (int a = 0; a < NA; a++) begin
            real error, unit;
            error = 0.0;
            unit  = 2.0 ** h_exp;
            for (int c = 0; c < k; c++)
            error += (h_re[c][a] * unit - true_re[c][a]) ** 2 + (h_im[c][a] * unit - true_im[c][a]) ** 2;
            error = error / k;
            unit  = 256.0 * (2.0 ** (2 * h_exp));
            $display(
                "held estimate, pass %0d antenna %0d: error %0.4f, variance %0.4f, noise %0.4f", p,
                a, error, pass_noise[a] * unit, noise_var[a] * unit);
            // the shortfall is a known weakness of the measurement, judged
            // only by the held-estimate test
            if ((pass_noise[a] - noise_var[a]) * unit < 0.5 * error && HELD_ONLY)
              fail($sformatf(
                   "held estimate, pass %0d antenna %0d: variance %0.4f below noise %0.4f and half the error %0.4f",
                   p + 1,
                   a,
                   pass_noise[a] * unit,
                   noise_var[a] * unit,
                   error
                   ));
            held_error_checks++;
          end
        end
      end
    end

    desc                   = '0;
    desc.kind              = signaling ? SYM_SIGNALING : SYM_DATA;
    desc.sym               = SYM_W'(sym);
    desc.pilot_phase       = 2'(phase);
    desc.ctx.log2n         = LOG2N_W'(log2n);
    desc.ctx.guard         = guard_e'(guard);
    desc.ctx.constellation = signaling ? CONST_QPSK : const_e'(constellation);
    for (int a = 0; a < NA; a++) begin
      desc.exponent[a]  = EXP_W'(y_exp[a]);
      desc.noise_var[a] = NVAR_W'(noise_var[a]);
    end

    request       = '0;
    request.slot  = SLOT_W'(slot);
    request.erase = erase;
    request.kind  = desc.kind;
    request.desc  = desc;
    if (!signaling) begin
      request.frame_start = ($urandom_range(2, 0) == 0);
      request.frame_end   = ($urandom_range(2, 0) == 0);
      for (int i = out_expect.size() - 1; i >= 0; i--) begin
        if (out_expect[i].carrier == CARRIER_W'(k - 2) && out_expect[i].sym == SYM_W'(sym)) begin
          out_expect[i].last = request.frame_end;
          break;
        end
      end
      for (int i = out_expect.size() - 1; i >= 0; i--) begin
        if (out_expect[i].carrier == CARRIER_W'(1) && out_expect[i].sym == SYM_W'(sym)) begin
          out_expect[i].frame_start = request.frame_start;
          break;
        end
      end
    end
    chest_jobs.push_back('{sym: sym, slot: slot});
    for (int p = 0; p <= iterations; p++) begin
      request.pass       = PASS_W'(p);
      request.final_pass = (p == iterations);
      pass_queue.push_back(request);
    end
  endtask

  // pass requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid <= 1'b0;
      pass       <= '0;
    end else if (clear) begin
      pass_valid <= 1'b0;
    end else if (!pass_valid || pass_ready) begin
      pass_valid <= 1'b0;
      if (pass_valid) passes_sent++;
      if (pass_queue.size() != 0 && (full_rate || $urandom_range(3, 0) != 0)) begin
        pass       <= pass_queue.pop_front();
        pass_valid <= 1'b1;
      end
    end
  end

  // symbol buffer stand-in with a fixed read latency
  logic        [RSP_LATENCY-1:0] rsp_pipe_valid;
  symbuf_rsp_t                   rsp_pipe       [RSP_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ready       <= 1'b0;
      rsp_pipe_valid <= '0;
    end else begin
      rd_ready       <= full_rate || ($urandom_range(3, 0) != 0);
      rsp_pipe_valid <= {rsp_pipe_valid[RSP_LATENCY-2:0], rd_valid && rd_ready && !clear};
      rsp_pipe[0]    <= slot_mem[rd.slot][rd.bin];
      for (int s = 1; s < RSP_LATENCY; s++) rsp_pipe[s] <= rsp_pipe[s-1];
      if (clear) rsp_pipe_valid <= '0;
    end
  end

  assign rsp_valid = rsp_pipe_valid[RSP_LATENCY-1];
  assign rsp       = rsp_pipe[RSP_LATENCY-1];

  // chest stream stand-in
  chest_beat_t chest_stream[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_req_ready <= 1'b0;
      chest_valid     <= 1'b0;
      chest           <= '0;
    end else if (clear) begin
      chest_req_ready <= 1'b0;
      chest_valid     <= 1'b0;
      chest_stream.delete();
    end else begin
      chest_req_ready <= (full_rate || $urandom_range(
          1, 0
      ) == 0) && (chest_stream.size() == 0) && !chest_valid;
      if (chest_req_valid && chest_req_ready) begin
        chest_job_t job;
        if (chest_jobs.size() == 0) begin
          fail("chest request with no symbol pending");
        end else begin
          job = chest_jobs.pop_front();
          if (chest_req.slot != SLOT_W'(job.slot) || chest_req.sym != SYM_W'(job.sym))
            fail($sformatf(
                 "chest request slot %0d sym %0d, expected %0d %0d",
                 chest_req.slot,
                 chest_req.sym,
                 job.slot,
                 job.sym
                 ));
          chest_stream = chest_store[job.slot];
        end
      end
      if (!chest_valid || chest_ready) begin
        chest_valid <= 1'b0;
        if (chest_stream.size() != 0 && (full_rate || $urandom_range(4, 0) != 0)) begin
          chest       <= chest_stream.pop_front();
          chest_valid <= 1'b1;
        end
      end
    end
  end

  // output sink with random backpressure and long stalls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready  <= 1'b0;
      soft_ready <= 1'b0;
      stall_left <= 0;
    end else begin
      if (stall_left > 0) begin
        stall_left <= stall_left - 1;
        out_ready  <= 1'b0;
      end else if (allow_stalls && $urandom_range(4000, 0) == 0) begin
        stall_left <= $urandom_range(3000, 500);
        out_ready  <= 1'b0;
      end else begin
        out_ready <= ($urandom_range(99, 0) < ready_duty);
      end
      soft_ready <= ($urandom_range(99, 0) < ready_duty);
    end
  end

  // checks
  always_ff @(posedge clk) begin
    cycle++;
    if (rst_n && !clear) begin
      if (out_valid && out_ready) begin
        out_beats++;
        last_out_cycle = cycle;
        if (out_expect.size() == 0) fail("unexpected output beat");
        else begin
          llr_beat_t expected;
          int        bits;
          expected = out_expect.pop_front();
          bits     = out_bits.pop_front();
          if (bits >= 0) begin
            for (int lane = 0; lane < 2 * bits_per_axis(int'(expected.constellation)); lane++) begin
              if (((bits >> lane) & 1) != int'(out.llr[lane][LLR_W-1]) || out.llr[lane] == '0)
                fail($sformatf(
                     "llr sign of bit %0d wrong at high snr: bits %b llr %h", lane, bits, out.llr));
              sign_checks++;
            end
          end
          if (out !== expected)
            fail($sformatf(
                 "output beat sym %0d carrier %0d: got %h expected %h",
                 expected.sym,
                 expected.carrier,
                 out,
                 expected
                 ));
        end
      end
      if (soft_valid && soft_ready) begin
        soft_beats++;
        if (soft_expect.size() == 0) fail("unexpected soft value");
        else begin
          hdr_soft_t expected;
          expected = soft_expect.pop_front();
          if (soft_bit !== expected)
            fail($sformatf("soft value got %h expected %h", soft_bit, expected));
        end
      end
      if (pass_done) passes_done++;
      if (llr_saturated) sat_seen++;

      if (dut.u_combiner.out_valid && dut.u_combiner.out_ready) begin
        if (comb_expect.size() == 0) fail("unexpected combiner beat");
        else begin
          comb_expect_t expected;
          expected = comb_expect.pop_front();
          if (int'(dut.u_combiner.out_tag.beat.carrier) != expected.carrier
              || dut.u_combiner.reliable !== expected.result.reliable
              || (expected.result.reliable && (
                  $signed(
                  dut.u_combiner.x.re
              ) != expected.result.x_re || $signed(
                  dut.u_combiner.x.im
              ) != expected.result.x_im || int'(dut.u_combiner.csi) != expected.result.csi ||
                  longint'(dut.u_combiner.rho_mant) != expected.result.rho_mant ||
                  int'(dut.u_combiner.rho_exp) != expected.result.rho_exp)))
            fail($sformatf(
                 "combiner carrier %0d (dut %0d): x %0d %0d csi %0d rho %0d/%0d rel %0d, expected x %0d %0d csi %0d rho %0d/%0d rel %0d",
                 expected.carrier,
                 dut.u_combiner.out_tag.beat.carrier,
                 $signed(
                     dut.u_combiner.x.re
                 ),
                 $signed(
                     dut.u_combiner.x.im
                 ),
                 dut.u_combiner.csi,
                 dut.u_combiner.rho_mant,
                 dut.u_combiner.rho_exp,
                 dut.u_combiner.reliable,
                 expected.result.x_re,
                 expected.result.x_im,
                 expected.result.csi,
                 expected.result.rho_mant,
                 expected.result.rho_exp,
                 expected.result.reliable
                 ));
          if (collect_mer && mer_data[expected.carrier]) begin
            real xr, xi;
            xr = $signed(dut.u_combiner.x.re) / 2048.0;
            xi = $signed(dut.u_combiner.x.im) / 2048.0;
            mer_signal += mer_reference[expected.carrier] ** 2 + mer_reference_im[expected.carrier] ** 2;
            mer_error  += (xr - mer_reference[expected.carrier]) ** 2
                          + (xi - mer_reference_im[expected.carrier]) ** 2;
          end
        end
      end

      if (dut.bank_write) begin
        if (write_expect.size() == 0) fail("unexpected estimate write");
        else begin
          write_expect_t expected;
          bit            mismatch;
          expected = write_expect.pop_front();
          writes_checked++;
          mismatch = int'(dut.bank_write_select) != expected.bank
                     || int'(dut.bank_write_addr) != expected.carrier
                     || $signed(dut.bank_write_data.exponent) != expected.exponent;
          for (int a = 0; a < NA; a++)
          if ($signed(
                  dut.bank_write_data.h[a].re
              ) != expected.h_re[a] || $signed(
                  dut.bank_write_data.h[a].im
              ) != expected.h_im[a])
            mismatch = 1;
          if (mismatch)
            fail($sformatf(
                 "estimate write bank %0d carrier %0d: h %0d %0d / %0d %0d e %0d, expected bank %0d carrier %0d h %0d %0d / %0d %0d e %0d",
                 dut.bank_write_select,
                 dut.bank_write_addr,
                 $signed(
                     dut.bank_write_data.h[0].re
                 ),
                 $signed(
                     dut.bank_write_data.h[0].im
                 ),
                 $signed(
                     dut.bank_write_data.h[NA-1].re
                 ),
                 $signed(
                     dut.bank_write_data.h[NA-1].im
                 ),
                 $signed(
                     dut.bank_write_data.exponent
                 ),
                 expected.bank,
                 expected.carrier,
                 expected.h_re[0],
                 expected.h_im[0],
                 expected.h_re[NA-1],
                 expected.h_im[NA-1],
                 expected.exponent
                 ));
        end
      end

      if (dut.u_demapper.out_valid && dut.u_demapper.out_ready) begin
        if (demap_expect.size() == 0) fail("unexpected demapper beat");
        else begin
          demap_expect_t expected;
          bit            mismatch;
          expected = demap_expect.pop_front();
          mismatch = int'(dut.u_demapper.out_tag.beat.carrier) != expected.carrier;
          for (int lane = 0; lane < LLR_LANES; lane++)
          if ($signed(dut.u_demapper.llr[lane]) != expected.result.llr[lane]) mismatch = 1;
          if ($signed(
                  dut.u_demapper.expected.re
              ) != expected.result.expected_re || $signed(
                  dut.u_demapper.expected.im
              ) != expected.result.expected_im || int'(dut.u_demapper.reliability) !=
                  expected.result.reliability || int'(dut.u_demapper.csi) != expected.result.csi)
            mismatch = 1;
          if (mismatch)
            fail($sformatf(
                 "demapper carrier %0d: llr %h expected %p, soft symbol %0d %0d rel %0d expected %0d %0d rel %0d",
                 expected.carrier,
                 dut.u_demapper.llr,
                 expected.result.llr,
                 $signed(
                     dut.u_demapper.expected.re
                 ),
                 $signed(
                     dut.u_demapper.expected.im
                 ),
                 dut.u_demapper.reliability,
                 expected.result.expected_re,
                 expected.result.expected_im,
                 expected.result.reliability
                 ));
        end
      end
    end
  end

  function automatic void flush();
    pass_queue.delete();
    chest_jobs.delete();
    out_expect.delete();
    out_bits.delete();
    soft_expect.delete();
    demap_expect.delete();
    comb_expect.delete();
    write_expect.delete();
  endfunction

  function automatic bit drained();
    return pass_queue.size() == 0 && !pass_valid && out_expect.size() == 0
           && soft_expect.size() == 0 && demap_expect.size() == 0 && comb_expect.size() == 0
           && write_expect.size() == 0;
  endfunction

  task automatic wait_drained(int limit);
    int cycles;
    cycles = 0;
    while (!drained() && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    if (!drained())
      fail($sformatf(
           "not drained after %0d clocks: passes %0d, out %0d, soft %0d, demap %0d",
           limit,
           pass_queue.size(),
           out_expect.size(),
           soft_expect.size(),
           demap_expect.size()
           ));
    repeat (20) @(posedge clk);
  endtask

  task automatic random_symbol(int index);
    int log2n, constellation, iterations;
    bit signaling, erase;
    scene_e scene;
    log2n = $urandom_range(LOG2_N_MAX, 5);
    if (log2n == 7) log2n = 8;
    signaling     = ($urandom_range(6, 0) == 0);
    constellation = $urandom_range(2, 0);
    iterations    = $urandom_range(3, 0);
    erase         = ($urandom_range(7, 0) == 0);
    case ($urandom_range(
        9, 0
    ))
      0: scene = SCENE_NULL_ANT1;
      1: scene = SCENE_NULL_ANT0;
      2, 3: scene = SCENE_FADE_BOTH;
      4: scene = SCENE_UNEQUAL;
      5: scene = NA == 2 ? SCENE_LEFT_OUT : SCENE_RANDOM;
      default: scene = SCENE_RANDOM;
    endcase
    if (NA == 1 && scene == SCENE_NULL_ANT0) scene = SCENE_FADE_BOTH;
    make_symbol(index, scene, log2n, constellation, signaling, iterations, erase);
  endtask

  // all passes of the previous symbol accepted before the slot after next is written
  task automatic wait_queue_empty();
    while (pass_queue.size() != 0 || pass_valid) @(posedge clk);
  endtask

  initial begin
    int index;
    done           = 1'b0;
    errors         = 0;
    clear_next     = 1'b0;
    passes_sent    = 0;
    passes_done    = 0;
    sat_expected   = 0;
    sat_seen       = 0;
    out_beats      = 0;
    sign_checks    = 0;
    float_checks   = 0;
    soft_beats     = 0;
    writes_checked = 0;
    ready_duty     = 100;
    allow_stalls   = 1'b0;
    full_rate      = 1'b0;
    cycle          = 0;
    collect_mer    = 1'b0;
    mer_signal     = 0.0;
    mer_error      = 0.0;
    @(posedge rst_n);
    repeat (5) @(posedge clk);

    // every constellation, all iteration counts, full throughput
    index = 0;
    if (!HELD_ONLY) begin
      for (int it = 0; it < 4; it++) begin
        for (int c = 0; c < 3; c++) begin
          make_symbol(index, SCENE_RANDOM, LOG2_N_MAX, c, 1'b0, it, 1'b0);
          index++;
          wait_queue_empty();
        end
      end
      make_symbol(index, SCENE_RANDOM, LOG2_N_MAX, C_BPSK, 1'b1, 0, 1'b0);
      index++;
      wait_drained(400000);

      // three iterations at every size from 256 up, every constellation
      for (int log2n = 8; log2n <= LOG2_N_MAX; log2n++) begin
        for (int c = 0; c < 4; c++) begin
          make_symbol(index, SCENE_RANDOM, log2n, c, c == C_BPSK, 3, 1'b0);
          index++;
          wait_queue_empty();
        end
      end
      wait_drained(800000);

      // time for all passes of one symbol without backpressure
      begin
        longint start_cycle;
        longint done_cycle;
        int     start_done;
        full_rate   = 1'b1;
        start_cycle = cycle;
        start_done  = passes_done;
        make_symbol(index, SCENE_RANDOM, LOG2_N_MAX, C_64QAM, 1'b0, 3, 1'b0);
        index++;
        while (passes_done < start_done + 4) @(posedge clk);
        done_cycle = cycle;
        wait_drained(100000);
        $display(
            "na=%0d: four passes of %0d carriers took %0d clocks to the last pass_done, last beat %0d clocks later",
            NA, 3 * N_MAX / 4 + 1, done_cycle - start_cycle, last_out_cycle - done_cycle);
        full_rate = 1'b0;
      end

      // random symbols under random backpressure
      allow_stalls = 1'b1;
      for (int s = 0; s < NUM_SYMBOLS; s++) begin
        ready_duty = $urandom_range(100, 30);
        random_symbol(index);
        index++;
        wait_queue_empty();
      end
      wait_drained(2000000);

      // clear in mid-pass, then traffic again
      ready_duty = 60;
      random_symbol(index);
      index++;
      random_symbol(index);
      index++;
      repeat ($urandom_range(600, 50)) @(posedge clk);
      clear_next <= 1'b1;
      @(posedge clk);
      repeat ($urandom_range(4, 1) - 1) @(posedge clk);
      clear_next <= 1'b0;
      @(posedge clk);
      flush();
      passes_done  = 0;
      passes_sent  = 0;
      sat_expected = 0;
      sat_seen     = 0;
      @(posedge clk);
      for (int s = 0; s < 4; s++) begin
        random_symbol(index);
        index++;
        wait_queue_empty();
      end
      wait_drained(1000000);

      if (MER_TEST) begin
        ready_duty   = 100;
        allow_stalls = 1'b0;
        collect_mer  = 1'b1;
        for (int s = 0; s < 3; s++) begin
          make_symbol(index, SCENE_MER, LOG2_N_MAX, C_QPSK, 1'b0, 0, 1'b0);
          index++;
          wait_drained(100000);
        end
        collect_mer = 1'b0;
        begin
          real mer_db;
          mer_db = 10.0 * $log10(mer_signal / mer_error);
          $display(
              "combined MER with noise variances 0.01 and 0.1: %0.2f dB (sum of branch SNRs 20.41 dB)",
              mer_db);
          if (mer_db < 20.41 - 0.5) fail($sformatf("combined MER %0.2f dB below 19.91 dB", mer_db));
        end
      end

    end

    // a held estimate of 16QAM at 20 dB with an error of 0.06: the second
    // pass's wrong decisions must carry a higher variance than the
    // descriptor's noise variance alone would give them
    held_wrong        = 0;
    held_var_pass     = 0.0;
    held_var_plain    = 0.0;
    held_error_checks = 0;
    ready_duty        = 100;
    allow_stalls      = 1'b0;
    for (int s = 0; s < (HELD_ONLY ? 16 : 4); s++) begin
      make_symbol(index, SCENE_HELD, LOG2_N_MAX, C_16QAM, 1'b0, 3, 1'b0);
      index++;
      wait_queue_empty();
    end
    wait_drained(400000);
    begin
      real mean_pass, mean_plain;
      mean_pass  = held_var_pass / ((held_wrong == 0) ? 1 : held_wrong);
      mean_plain = held_var_plain / ((held_wrong == 0) ? 1 : held_wrong);
      $display(
          "held estimate: %0d wrong decisions in the second pass, mean soft-symbol variance %0.3f (%0.3f with the descriptor's noise variance)",
          held_wrong, mean_pass, mean_plain);
      if (held_wrong == 0) fail("held estimate: no wrong decision in the second pass");
      if (mean_pass < 1.25 * mean_plain)
        fail($sformatf(
             "held estimate: wrong decisions' variance %0.3f not 1.25 times %0.3f",
             mean_pass,
             mean_plain
             ));
      if (held_error_checks == 0) fail("held estimate: no variance checked");
    end

    if (passes_done != passes_sent)
      fail($sformatf("pass_done pulsed %0d times for %0d passes", passes_done, passes_sent));
    if (sat_seen != sat_expected)
      fail($sformatf("llr_saturated pulsed %0d times, expected %0d", sat_seen, sat_expected));
    if (sign_checks == 0 && !HELD_ONLY) fail("no high-snr carrier was checked for llr signs");
    if (writes_checked == 0) fail("no estimate write was checked");
    if (NA == 2 && !HELD_ONLY && left_out_symbols == 0) fail("no symbol left an antenna out");
    for (int log2n = 8; log2n <= LOG2_N_MAX; log2n++)
    for (int c = 0; c < 4; c++)
    if (!reest_symbols.exists(4 * log2n + c) && !HELD_ONLY)
      fail($sformatf("no re-estimation pass at N = %0d, constellation %0d", 1 << log2n, c));
    begin
      string line;
      line = "";
      foreach (reest_symbols[key])
      line = {line, $sformatf(" N%0d/c%0d:%0d", 1 << (key / 4), key % 4, reest_symbols[key])};
      $display(
          "env na=%0d nmax=%0d: %0d estimate writes checked, non-final passes per size and constellation:%s",
          NA, N_MAX, writes_checked, line);
    end
    $display(
        "env na=%0d nmax=%0d: %0d symbols, %0d output beats, %0d soft values, %0d llr signs checked, %0d carriers checked in floating point, %0d symbols with an antenna left out, %0d errors",
        NA, N_MAX, index, out_beats, soft_beats, sign_checks, float_checks, left_out_symbols,
        errors);
    done = 1'b1;
  end

endmodule
