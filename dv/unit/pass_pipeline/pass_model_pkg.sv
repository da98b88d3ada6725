package pass_model_pkg;

  typedef struct {
    int     x_re;
    int     x_im;
    longint rho_mant;
    int     rho_exp;
    int     csi;
    bit     reliable;
  } comb_result_t;

  typedef struct {
    int llr[6];
    int soft_value;
    bit saturated;
    int expected_re;
    int expected_im;
    int reliability;
    int csi;
  } demap_result_t;

  // constellation codes as in the package
  localparam int C_QPSK = 0;
  localparam int C_16QAM = 1;
  localparam int C_64QAM = 2;
  localparam int C_BPSK = 3;

  function automatic longint round_real(real value);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int signed_field(int value, int width);
    return (value >= (1 << (width - 1))) ? value - (1 << width) : value;
  endfunction

  // tables from their formulas
  function automatic longint noise_scale(int odd_exponent, int index);
    real power;
    power = (1.0 + (2.0 * index + 1.0) / 128.0) * (odd_exponent ? 2.0 : 1.0);
    return round_real(32768.0 / $sqrt(power));
  endfunction

  function automatic longint recip_seed(int index);
    return round_real(65536.0 / (1.0 + (index + 0.5) / 64.0));
  endfunction

  function automatic int tanh_level(int magnitude);
    return int'(clamp(round_real(256.0 * $tanh(magnitude / 4.0)), 0, 255));
  endfunction

  function automatic longint shift_signed(longint value, int amount);
    if (amount >= 0) return value <<< amount;
    return value >>> (-amount);
  endfunction

  // redundant sign bits of a 16-bit value
  function automatic int sign_bits(longint value);
    int count;
    count = 0;
    for (int b = 14; b >= 0; b--) begin
      if (((value >> b) & 1) != ((value >> 15) & 1)) break;
      count++;
    end
    return count;
  endfunction

  // combiner: noise weighting, mrc, reciprocal and floor
  function automatic comb_result_t combine(int num_ant, int y_re[2], int y_im[2], int y_exp[2],
                                           int h_re[2], int h_im[2], int h_exp, int noise_var[2]);
    comb_result_t result;
    longint ys_re[2], ys_im[2], hs_re[2], hs_im[2];
    int power_exp[2], prod_exp[2];
    bit zero[2];
    int g_max, f_max;
    bit any;
    longint z_re, z_im, rho;
    int lead, k, log2_rho, shift;
    longint mant, w_re, w_im, seed, err, corr, refined;

    for (int a = 0; a < num_ant; a++) begin
      int b, m, noise, n;
      longint r;
      noise = (noise_var[a] == 0) ? 1 : noise_var[a];
      b = 0;
      for (int i = 0; i < 16; i++) if ((noise >> i) & 1) b = i;
      m = ((noise << (15 - b)) >> 5) & 1023;
      r = noise_scale(b & 1, m >> 4);
      ys_re[a] = (y_re[a] * r + 16384) >>> 15;
      ys_im[a] = (y_im[a] * r + 16384) >>> 15;
      hs_re[a] = (h_re[a] * r + 16384) >>> 15;
      hs_im[a] = (h_im[a] * r + 16384) >>> 15;
      n = sign_bits(hs_re[a] & 16'hffff);
      if (sign_bits(hs_im[a] & 16'hffff) < n) n = sign_bits(hs_im[a] & 16'hffff);
      zero[a] = (hs_re[a] == 0) && (hs_im[a] == 0);
      hs_re[a] = hs_re[a] <<< n;
      hs_im[a] = hs_im[a] <<< n;
      power_exp[a] = 2 * (-(b >> 1) - 4 - n);
      prod_exp[a] = power_exp[a] + y_exp[a] - h_exp + n;
    end
    g_max = 0;
    f_max = 0;
    any   = 0;
    for (int a = 0; a < num_ant; a++) begin
      if (!zero[a]) begin
        if (!any || power_exp[a] > g_max) g_max = power_exp[a];
        if (!any || prod_exp[a] > f_max) f_max = prod_exp[a];
        any = 1;
      end
    end

    z_re = 0;
    z_im = 0;
    rho  = 0;
    for (int a = 0; a < num_ant; a++) begin
      int sq, sp;
      sq = zero[a] ? 0 : g_max - power_exp[a];
      sp = zero[a] ? 0 : f_max - prod_exp[a];
      if (sq > 40) sq = 40;
      if (sp > 40) sp = 40;
      z_re += (hs_re[a] * ys_re[a] + hs_im[a] * ys_im[a]) >>> sp;
      z_im += (hs_re[a] * ys_im[a] - hs_im[a] * ys_re[a]) >>> sp;
      rho += (hs_re[a] * hs_re[a] + hs_im[a] * hs_im[a]) >> sq;
    end

    lead = 0;
    for (int b = 0; b < 40; b++) if ((rho >> b) & 1) lead = b;
    k               = lead - 15;
    mant            = (k >= 0) ? (rho >> k) : (rho << (-k));
    log2_rho        = lead + g_max;
    result.reliable = (rho != 0) && (log2_rho >= -6);
    result.rho_exp  = k + g_max;
    result.rho_mant = mant;
    if (!result.reliable) begin
      result.csi  = 0;
      result.x_re = 0;
      result.x_im = 0;
      return result;
    end
    result.csi = int'(clamp(8 * (log2_rho + 8) + ((mant >> 12) & 7), 1, 255));

    shift = f_max - g_max - k - 4;
    w_re = clamp(shift_signed(z_re, (shift > 20) ? 20 : ((shift < -40) ? -40 : shift)), -131072,
                 131071);
    w_im = clamp(shift_signed(z_im, (shift > 20) ? 20 : ((shift < -40) ? -40 : shift)), -131072,
                 131071);

    seed = recip_seed(int'((mant >> 9) & 63));
    err = mant * seed;
    corr = ((64'h1_0000_0000 - err) >> 16) & 16'hffff;
    refined = clamp((seed * corr) >> 15, 0, 65535);

    result.x_re = int'(clamp((w_re * refined + 32768) >>> 16, -32768, 32767));
    result.x_im = int'(clamp((w_im * refined + 32768) >>> 16, -32768, 32767));
    return result;
  endfunction

  // per-axis max-log metric pieces: value k |t| - m P 2^11
  function automatic longint piece(longint t_abs, longint power, int k, int m);
    return k * t_abs - m * (power << 11);
  endfunction

  function automatic demap_result_t demap(comb_result_t comb, int constellation, bit erase);
    demap_result_t result;
    longint inv_a, power_scale, level;
    int power_exp, shift, lanes;
    longint power;
    longint u[2], v[2], t[2];
    longint metric[6];
    int level_t[6];
    longint magnitude[2], sign_level[2];

    result = '{
        llr: '{0, 0, 0, 0, 0, 0},
        soft_value: 0,
        saturated: 0,
        expected_re: 0,
        expected_im: 0,
        reliability: 0,
        csi: 0
    };
    if (erase || !comb.reliable) return result;
    result.csi = comb.csi;

    case (constellation)
      C_QPSK: begin
        inv_a = 5793;
        power_scale = 32768;
        power_exp = 1;
        level = 5793;
        lanes = 2;
      end
      C_16QAM: begin
        inv_a = 12953;
        power_scale = 52429;
        power_exp = -2;
        level = 2591;
        lanes = 4;
      end
      C_64QAM: begin
        inv_a = 26545;
        power_scale = 49932;
        power_exp = -4;
        level = 1264;
        lanes = 6;
      end
      default: begin
        inv_a = 4096;
        power_scale = 32768;
        power_exp = 2;
        level = 8192;
        lanes = 1;
      end
    endcase

    u[0]  = (comb.x_re * inv_a + 2048) >>> 12;
    u[1]  = (comb.x_im * inv_a + 2048) >>> 12;
    power = (comb.rho_mant * power_scale) >> 16;
    shift = comb.rho_exp + power_exp - 11;
    for (int axis = 0; axis < 2; axis++) begin
      v[axis] = (u[axis] < 0) ? -u[axis] : u[axis];
      t[axis] = power * v[axis];
    end

    for (int lane = 0; lane < 6; lane++) metric[lane] = 0;
    for (int axis = 0; axis < 2; axis++) begin
      longint s_mag, g1, g2;
      s_mag = piece(t[axis], power, 4, 0);
      g1 = 0;
      g2 = 0;
      if (constellation == C_16QAM) begin
        if (v[axis] > 4096) s_mag = piece(t[axis], power, 8, 8);
        g1 = piece(t[axis], power, 4, 8);
      end
      if (constellation == C_64QAM) begin
        if (v[axis] > 12288) s_mag = piece(t[axis], power, 16, 48);
        else if (v[axis] > 8192) s_mag = piece(t[axis], power, 12, 24);
        else if (v[axis] > 4096) s_mag = piece(t[axis], power, 8, 8);
        if (v[axis] > 12288) g1 = piece(t[axis], power, 8, 40);
        else if (v[axis] > 4096) g1 = piece(t[axis], power, 4, 16);
        else g1 = piece(t[axis], power, 8, 24);
        if (v[axis] > 8192) g2 = piece(t[axis], power, 4, 24);
        else g2 = -piece(t[axis], power, 4, 8);
      end
      if (u[axis] < 0) s_mag = -s_mag;
      case (constellation)
        C_QPSK:  metric[axis] = s_mag;
        C_16QAM: begin
          metric[2*axis]   = s_mag;
          metric[2*axis+1] = g1;
        end
        C_64QAM: begin
          metric[3*axis]   = s_mag;
          metric[3*axis+1] = g1;
          metric[3*axis+2] = g2;
        end
        default: if (axis == 0) metric[0] = s_mag;
      endcase
    end

    for (int lane = 0; lane < 6; lane++) begin
      longint value;
      if (shift >= 0) begin
        value = metric[lane] <<< ((shift > 8) ? 8 : shift);
      end else begin
        int n;
        n = (-shift > 40) ? 40 : -shift;
        value = (metric[lane] + (64'sd1 <<< (n - 1))) >>> n;
      end
      result.llr[lane] = int'(clamp(value, -31, 31));
      if (lane < lanes && (value > 31 || value < -31)) result.saturated = 1;
      if (lane == 0) result.soft_value = int'(clamp(value, -127, 127));
    end

    result.reliability = 255;
    for (int lane = 0; lane < 6; lane++) begin
      int q;
      q = result.llr[lane];
      level_t[lane] = (q < 0) ? -tanh_level(-q) : tanh_level(q);
      if (lane < lanes && ((level_t[lane] < 0) ? -level_t[lane] : level_t[lane]) < result.reliability)
        result.reliability = (level_t[lane] < 0) ? -level_t[lane] : level_t[lane];
    end

    for (int axis = 0; axis < 2; axis++) begin
      case (constellation)
        C_16QAM: begin
          sign_level[axis] = level_t[2*axis];
          magnitude[axis]  = 512 + level_t[2*axis+1];
        end
        C_64QAM: begin
          sign_level[axis] = level_t[3*axis];
          magnitude[axis]  = 1024 + ((longint'(level_t[3*axis+1]) * (512 + level_t[3*axis+2])) >>> 8);
        end
        C_QPSK: begin
          sign_level[axis] = level_t[axis];
          magnitude[axis]  = 256;
        end
        default: begin
          sign_level[axis] = (axis == 0) ? level_t[0] : 0;
          magnitude[axis]  = 256;
        end
      endcase
    end
    result.expected_re = int'((sign_level[0] * magnitude[0] * level) >>> 16);
    result.expected_im = int'((sign_level[1] * magnitude[1] * level) >>> 16);
    return result;
  endfunction

endpackage
