`timescale 1ns / 1ps

module tb_fft #(
    parameter int NUM_ANT = 2,
    parameter int N_MAX = 1024,
    parameter int IN_W = 12,
    parameter int NUM_JOBS = 60
);
  import lgn_pkg::*;

  localparam lgn_cfg_t CFG = '{num_ant: NUM_ANT, n_max: N_MAX, in_w: IN_W};
  localparam int LOG2_N_MAX = $clog2(N_MAX);
  localparam int MIN_LOG2N = (LOG2_N_MAX - 2 > 4) ? LOG2_N_MAX - 2 : 4;
  localparam int FULL = 2 ** (IN_W - 1);
  localparam real PI = 3.14159265358979323846;
  localparam longint WATCHDOG = 4_000_000;

  typedef enum int {
    STIM_NOISE,
    STIM_UNIFORM,
    STIM_IMPULSE,
    STIM_TONE,
    STIM_SMALL_TONE,
    STIM_FULL_SCALE,
    STIM_ALTERNATE
  } stim_e;

  class block_c;
    int log2n;
    int ant;
    int raw_re[];
    int raw_im[];
    int tag[];
    int exp_re[];
    int exp_im[];
    int exponent;
    bit sat;
    bit measure;
    bit stepped;
    bit clip[];
    bit over;
    bit off;
    bit gap;
  endclass

  class job_c;
    fft_job_t job;
    block_c block[2];
    int gap;
    int stall_mode;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear_next = 1'b0;
  logic clear = 1'b0;
  logic job_valid = 1'b0;
  logic job_ready;
  fft_job_t job;
  logic burst_req_valid;
  logic burst_req_ready = 1'b0;
  burst_req_t burst_req;
  logic in_valid = 1'b0;
  logic in_ready;
  burst_beat_t in_beat = '0;
  logic in_clip = 1'b0;
  logic out_valid;
  fft_beat_t out;
  fft_job_t out_job;
  logic done_valid;
  fft_done_t done;
  logic saturated;

  always #6.25 clk = !clk;

  lgn_fft #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_next     (clear_next),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .burst_req_valid(burst_req_valid),
      .burst_req_ready(burst_req_ready),
      .burst_req      (burst_req),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in             (in_beat),
      .in_clip        (in_clip),
      .out_valid      (out_valid),
      .out            (out),
      .out_job        (out_job),
      .done_valid     (done_valid),
      .done           (done),
      .saturated      (saturated)
  );

  // the unit registers its clear from clear_next, and the checks follow that copy
  always @(posedge clk) clear <= clear_next;

  job_c send_q[$];
  job_c req_q[$];
  block_c beat_q[$];
  int beat_from_q[$];
  int beat_length_q[$];
  int beat_stall_q[$];
  job_c out_q[$];
  job_c done_q[$];

  int errors = 0;
  int beats_checked = 0;
  int jobs_done = 0;
  int sat_jobs = 0;
  int over_jobs = 0;
  int off_blocks = 0;
  int half_jobs = 0;
  int gap_jobs = 0;
  longint cycle = 0;
  string first_error = "";

  real sqnr_signal[2][16];
  real sqnr_noise[2][16];
  int sqnr_blocks[2][16];

  longint latency_in = -1;
  longint latency_out = -1;
  bit presenting = 1'b0;

  task automatic fail(input string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= 10) $display("ERROR %0t: %s", $time, what);
  endtask

  // reference gain table
  function automatic int gain_shift(int code);
    return $rtoi($floor(code * $ln(10.0) / $ln(2.0) / 20.0));
  endfunction

  function automatic int gain_mantissa(int code);
    real octaves;
    octaves = code * $ln(10.0) / $ln(2.0) / 20.0;
    return $rtoi($floor(32768.0 * (2.0 ** (gain_shift(code) - octaves)) + 0.5));
  endfunction

  function automatic int nearest(real value);
    if (value >= 0.0) return $rtoi($floor(value + 0.5));
    return -$rtoi($floor(-value + 0.5));
  endfunction

  function automatic longint saturate(longint value, ref bit sat);
    if (value > 32767) begin
      sat = 1'b1;
      return 32767;
    end
    if (value < -32768) begin
      sat = 1'b1;
      return -32768;
    end
    return value;
  endfunction

  // gap check on the compensated samples, summed directly for every position
  function automatic bit gap_reference(const ref longint yr[], const ref longint yi[], int n);
    longint p[] = new[n];
    for (int k = 0; k < n; k++) p[k] = (yr[k] * yr[k] + yi[k] * yi[k]) >>> 7;
    for (int t = 71; t < n; t++) begin
      longint sum_before = 0, sum_after = 0, head8 = 0, head4 = 0, tail8 = 0, tail4 = 0;
      for (int k = t - 71; k <= t - 8; k++) sum_before += p[k];
      for (int k = t - 63; k <= t; k++) sum_after += p[k];
      for (int k = t - 7; k <= t; k++) head8 += p[k];
      for (int k = t - 3; k <= t; k++) head4 += p[k];
      for (int k = t - 71; k <= t - 64; k++) tail8 += p[k];
      for (int k = t - 71; k <= t - 68; k++) tail4 += p[k];
      if (head8 < (sum_before >> 9) || head4 < (sum_before >> 14) || tail8 < (sum_after >> 9) ||
          tail4 < (sum_after >> 14))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // reference compensation and radix-2^2 stages, in array form
  function automatic void reference(block_c b);
    int n = 1 << b.log2n;
    longint yr[] = new[n];
    longint yi[] = new[n];
    int q0 = gain_shift(b.tag[0]);
    bit sat = 1'b0;
    int over = 0;
    for (int k = 0; k < n; k++) begin
      bit clamp = 1'b0;
      int shift = IN_W + gain_shift(b.tag[k]) - q0;
      longint m = gain_mantissa(b.tag[k]);
      longint pr = b.off ? 0 : longint'(b.raw_re[k]) * m;
      longint pi = b.off ? 0 : longint'(b.raw_im[k]) * m;
      if (shift > 0) begin
        pr = (pr + (longint'(1) << (shift - 1))) >>> shift;
        pi = (pi + (longint'(1) << (shift - 1))) >>> shift;
      end
      yr[k] = saturate(pr, clamp);
      yi[k] = saturate(pi, clamp);
      sat |= clamp;
      if (clamp || (b.clip[k] && !b.off)) over++;
    end
    b.over = over >= n / 4;
    b.gap = gap_reference(yr, yi, n);
    for (int r = b.log2n - 1; r >= 0; r--) begin
      int d = 1 << r;
      bit lone = (b.log2n % 2 == 1) && (r == b.log2n - 1);
      bit scaled = (r % 2 == 1) || lone;
      bit second = (r % 2 == 0) && !lone;
      for (int i = 0; i < n; i++) begin
        if ((i & d) == 0) begin
          longint ar = yr[i];
          longint ai = yi[i];
          longint br = yr[i+d];
          longint bi = yi[i+d];
          longint sr, si, dr, di;
          if (second && (((i + d) >> (r + 1)) & 1) == 1) begin
            longint t = br;
            br = bi;
            bi = -t;
          end
          sr = ar + br;
          si = ai + bi;
          dr = ar - br;
          di = ai - bi;
          if (scaled) begin
            sr = (sr + 1) >>> 1;
            si = (si + 1) >>> 1;
            dr = (dr + 1) >>> 1;
            di = (di + 1) >>> 1;
          end
          yr[i]   = saturate(sr, sat);
          yi[i]   = saturate(si, sat);
          yr[i+d] = saturate(dr, sat);
          yi[i+d] = saturate(di, sat);
        end
      end
      if (r % 2 == 0 && r >= 2) begin
        int size = lone ? 2 * d : 4 * d;
        for (int t = 0; t < n; t++) begin
          int pos = t % size;
          int low = pos % d;
          int k = lone ? ((pos >> r) & 1) : (((pos >> (r + 1)) & 1) + 2 * ((pos >> r) & 1));
          int e = low * k;
          longint wr = nearest(16384.0 * $cos(2.0 * PI * e / size));
          longint wi = nearest(-16384.0 * $sin(2.0 * PI * e / size));
          longint xr = yr[t];
          longint xi = yi[t];
          yr[t] = saturate((xr * wr - xi * wi + 8192) >>> 14, sat);
          yi[t] = saturate((xr * wi + xi * wr + 8192) >>> 14, sat);
        end
      end
    end
    b.exp_re = new[n];
    b.exp_im = new[n];
    for (int t = 0; t < n; t++) begin
      b.exp_re[t] = int'(yr[t]);
      b.exp_im[t] = int'(yi[t]);
    end
    b.exponent = (b.log2n + 1) / 2 + IN_W - 15 - q0;
    b.sat = sat;
  endfunction

  function automatic int bit_reverse(int value, int bits);
    int result = 0;
    for (int i = 0; i < bits; i++) begin
      if ((value >> i) & 1) result |= 1 << (bits - 1 - i);
    end
    return result;
  endfunction

  // floating-point spectrum of the antenna-referred samples, for SQNR
  function automatic void float_dft(block_c b, ref real xr[], ref real xi[]);
    int n = 1 << b.log2n;
    xr = new[n];
    xi = new[n];
    for (int k = 0; k < n; k++) begin
      real g = 10.0 ** (-b.tag[k] / 20.0);
      xr[bit_reverse(k, b.log2n)] = b.raw_re[k] * g;
      xi[bit_reverse(k, b.log2n)] = b.raw_im[k] * g;
    end
    for (int len = 2; len <= n; len *= 2) begin
      for (int s = 0; s < n; s += len) begin
        for (int j = 0; j < len / 2; j++) begin
          real wr = $cos(-2.0 * PI * j / len);
          real wi = $sin(-2.0 * PI * j / len);
          int  p = s + j;
          int  q = s + j + len / 2;
          real tr = xr[q] * wr - xi[q] * wi;
          real ti = xr[q] * wi + xi[q] * wr;
          xr[q] = xr[p] - tr;
          xi[q] = xi[p] - ti;
          xr[p] = xr[p] + tr;
          xi[p] = xi[p] + ti;
        end
      end
    end
  endfunction

  function automatic int clip(int value);
    if (value > FULL - 1) return FULL - 1;
    if (value < -FULL) return -FULL;
    return value;
  endfunction

  function automatic int gauss(int sigma);
    int acc = 0;
    for (int i = 0; i < 4; i++) acc += $urandom_range(0, 2 * sigma * 2) - 2 * sigma;
    return clip(acc / 2);
  endfunction

  // A half job's block is the second half of its window read twice, so its first half repeats the
  // second, tags and clip flags included.
  function automatic block_c make_block(int log2n, int ant, stim_e stim, bit tag_step, bit half);
    block_c b = new();
    int n = 1 << log2n;
    int base_tag = $urandom_range(0, 63);
    int step_at = $urandom_range(1, n - 1);
    int step = $urandom_range(1, 12);
    int bin = $urandom_range(0, n - 1);
    int amplitude = (stim == STIM_SMALL_TONE) ? FULL / (n / 4) : FULL / 2;
    int spot = $urandom_range(0, n - 1);
    b.log2n = log2n;
    b.ant = ant;
    b.raw_re = new[n];
    b.raw_im = new[n];
    b.tag = new[n];
    b.measure = (stim == STIM_NOISE);
    b.stepped = tag_step;
    // clipped beats: none, a few, or a run about N/4 long from a random start
    b.clip = new[n];
    case ($urandom_range(0, 5))
      0: for (int k = 0; k < n; k++) b.clip[k] = ($urandom_range(0, 15) == 0);
      1: begin
        int length = n / 4 + $urandom_range(0, 2) - 1;
        int first = $urandom_range(0, n - length);
        for (int k = first; k < first + length; k++) b.clip[k] = 1'b1;
      end
      2: b.clip[n-1] = 1'b1;
      default: ;
    endcase
    if ($urandom_range(0, 1) == 1) step = -step;
    for (int k = 0; k < n; k++) begin
      int t = base_tag;
      if (tag_step && k >= step_at) t = base_tag + step;
      if (t < 0) t = 0;
      if (t > 63) t = 63;
      b.tag[k] = t;
      case (stim)
        STIM_NOISE: begin
          b.raw_re[k] = gauss(FULL / 8);
          b.raw_im[k] = gauss(FULL / 8);
        end
        STIM_UNIFORM: begin
          b.raw_re[k] = $urandom_range(0, 2 * FULL - 1) - FULL;
          b.raw_im[k] = $urandom_range(0, 2 * FULL - 1) - FULL;
        end
        STIM_IMPULSE: begin
          b.raw_re[k] = (k == spot) ? FULL / 2 : 0;
          b.raw_im[k] = (k == spot) ? -FULL / 3 : 0;
        end
        STIM_TONE, STIM_SMALL_TONE: begin
          b.raw_re[k] = clip(nearest(amplitude * $cos(2.0 * PI * bin * k / n)));
          b.raw_im[k] = clip(nearest(amplitude * $sin(2.0 * PI * bin * k / n)));
        end
        STIM_FULL_SCALE: begin
          b.raw_re[k] = FULL - 1;
          b.raw_im[k] = -FULL;
        end
        default: begin
          b.raw_re[k] = (k % 2 == 0) ? FULL - 1 : -FULL;
          b.raw_im[k] = (k % 3 == 0) ? -FULL : FULL - 1;
        end
      endcase
    end
    // missing samples: a run of zeros or of samples about 24 dB down
    case ($urandom_range(0, 3))
      0: begin
        int length = $urandom_range(2, 12);
        int first = $urandom_range(0, n - length);
        for (int k = first; k < first + length; k++) begin
          b.raw_re[k] = 0;
          b.raw_im[k] = 0;
        end
      end
      1: begin
        int length = $urandom_range(3, 12);
        int first = $urandom_range(0, n - length);
        for (int k = first; k < first + length; k++) begin
          b.raw_re[k] = b.raw_re[k] / 16;
          b.raw_im[k] = b.raw_im[k] / 16;
        end
      end
      default: ;
    endcase
    if (half) begin
      for (int k = 0; k < n / 2; k++) begin
        b.raw_re[k] = b.raw_re[k+n/2];
        b.raw_im[k] = b.raw_im[k+n/2];
        b.tag[k] = b.tag[k+n/2];
        b.clip[k] = b.clip[k+n/2];
      end
    end
    reference(b);
    return b;
  endfunction

  function automatic job_c make_job(int index, int log2n, stim_e stim, bit tag_step,
                                    bit half = 1'b0);
    job_c j = new();
    j.job = '0;
    j.job.kind = half ? SYM_PREAMBLE : sym_kind_e'(index % 3);
    j.job.half = half;
    j.job.start = $urandom();
    j.job.slot = SLOT_W'(index);
    j.job.sym = SYM_W'(index);
    j.job.shift = SHIFT_W'($urandom_range(0, 255));
    j.job.ctx.log2n = LOG2N_W'(log2n);
    j.job.ctx.guard = guard_e'($urandom_range(0, 2));
    j.job.ctx.constellation = const_e'($urandom_range(0, 3));
    j.job.ctx.num_data = SYM_W'($urandom_range(1, 255));
    j.job.ctx.parity = 1'($urandom_range(0, 1));
    for (int a = 0; a < NUM_ANT; a++) j.block[a] = make_block(log2n, a, stim, tag_step, half);
    j.gap = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 3000) : 0;
    j.stall_mode = $urandom_range(0, 3);
    return j;
  endfunction

  // job source, clocked so that handshakes are sampled like the DUT does
  job_c job_next;
  int   job_wait = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (clear) begin
        job_valid <= 1'b0;
        job_next = null;
      end else begin
        if (job_valid && job_ready) begin
          req_q.push_back(job_next);
          out_q.push_back(job_next);
          done_q.push_back(job_next);
          job_valid <= 1'b0;
          job_next = null;
        end
        // the job is put on the port a clock before it is presented, as the sequencer does
        if (job_next == null && send_q.size() > 0) begin
          job_next = send_q.pop_front();
          job_wait = job_next.gap + 1;
          job <= job_next.job;
        end
        if (job_next != null && !job_valid) begin
          if (job_wait > 0) begin
            job_wait--;
          end else begin
            job_valid <= 1'b1;
          end
        end
      end
    end
    presenting = (job_next != null);
  end

  // burst requests, two per antenna for a half job, each for the window's second half
  int req_count = 0;
  int req_index = 0;
  always @(posedge clk) begin
    if (rst_n && clear) begin
      req_count = 0;
      req_index = 0;
    end
    if (rst_n) begin
      if (burst_req_valid && burst_req_ready) begin
        job_c j;
        if (req_q.size() == 0) begin
          fail("burst request with no job");
        end else begin
          automatic int per_ant;
          automatic int a;
          automatic int n;
          automatic int length;
          automatic logic [SIDX_W-1:0] start;
          j = req_q[0];
          per_ant = j.job.half ? 2 : 1;
          a = req_index / per_ant;
          n = 1 << j.job.ctx.log2n;
          length = n / per_ant;
          start = j.job.half ? j.job.start + SIDX_W'(n / 2) : j.job.start;
          if (burst_req.start != start || (1 << burst_req.log2len) != length ||
              burst_req.ant != 1'(a) || burst_req.dest != DEST_FFT)
            fail($sformatf("burst request %0d wrong", req_count));
          beat_q.push_back(j.block[a]);
          beat_from_q.push_back((req_index % per_ant) * length);
          beat_length_q.push_back(length);
          beat_stall_q.push_back(j.stall_mode);
          req_index++;
          if (req_index == per_ant * NUM_ANT) begin
            req_index = 0;
            void'(req_q.pop_front());
          end
        end
        req_count++;
      end
      burst_req_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // burst beats with stall patterns
  block_c beat_block;
  int beat_mode;
  int beat_index;
  int beat_end;
  int beat_from;
  int beat_wait = 0;
  int beat_decided = -1;
  always @(posedge clk) begin
    if (rst_n) begin
      if (clear) begin
        in_valid <= 1'b0;
        beat_block = null;
      end else begin
        if (in_valid && in_ready) begin
          beat_index++;
          if (beat_index == beat_end) beat_block = null;
        end
        if (!in_valid || in_ready) begin
          in_valid <= 1'b0;
          // the flag is only read with a beat taken
          in_clip  <= 1'($urandom_range(0, 1));
          if (beat_block == null && beat_q.size() > 0) begin
            beat_block = beat_q.pop_front();
            beat_mode = beat_stall_q.pop_front();
            beat_from = beat_from_q.pop_front();
            beat_index = beat_from;
            beat_end = beat_from + beat_length_q.pop_front();
            beat_decided = -1;
            beat_wait = $urandom_range(1, 6);
          end
          if (beat_block != null) begin
            if (beat_wait == 0 && beat_decided != beat_index) begin
              beat_decided = beat_index;
              if (beat_mode == 1 && $urandom_range(0, 3) == 0) beat_wait = $urandom_range(1, 3);
              if (beat_mode == 2 && $urandom_range(0, 63) == 0) beat_wait = $urandom_range(10, 200);
              if (beat_mode == 3 && beat_index % 16 == 15) beat_wait = 1;
            end
            if (beat_wait > 0) begin
              beat_wait--;
            end else begin
              in_valid <= 1'b1;
              in_beat <= '0;
              in_beat.sample.re <= DATA_W'(beat_block.raw_re[beat_index]);
              in_beat.sample.im <= DATA_W'(beat_block.raw_im[beat_index]);
              in_beat.tag <= GAIN_W'(beat_block.tag[beat_index]);
              in_beat.sidx <= SIDX_W'(beat_index);
              in_beat.ant <= 1'(beat_block.ant);
              in_beat.dest <= DEST_FFT;
              in_beat.first <= (beat_index == beat_from);
              in_beat.last <= (beat_index == beat_end - 1);
              in_clip <= beat_block.clip[beat_index];
            end
          end
        end
      end
    end
  end

  // output checker
  int out_pos = 0;
  int out_ant = 0;
  int got_re[N_MAX];
  int got_im[N_MAX];
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && in_valid && in_ready && in_beat.first && latency_in < 0) latency_in = cycle;
    if (rst_n && out_valid && latency_in >= 0 && latency_out < 0) latency_out = cycle;
    if (rst_n && clear) begin
      out_pos = 0;
      out_ant = 0;
    end
    if (rst_n && out_valid) begin
      if (out_q.size() == 0) begin
        fail("output beat with no job");
      end else begin
        automatic job_c j = out_q[0];
        automatic block_c b = j.block[out_ant];
        automatic int n = 1 << b.log2n;
        automatic int bin = bit_reverse(out_pos, b.log2n);
        if (out.bin != CARRIER_W'(bin) || out.ant != 1'(out_ant) ||
            out.first != (out_pos == 0) || out.last != (out_pos == n - 1) ||
            out.exponent != EXP_W'(b.exponent))
          fail($sformatf(
               "beat %0d of job %0d ant %0d: control bin %0d first %0b last %0b exp %0d",
               out_pos,
               j.job.sym,
               out_ant,
               out.bin,
               out.first,
               out.last,
               out.exponent
               ));
        if (int'(out.data.re) != b.exp_re[out_pos] || int'(out.data.im) != b.exp_im[out_pos])
          fail($sformatf(
               "job %0d N %0d ant %0d pos %0d: got %0d,%0d expected %0d,%0d",
               j.job.sym,
               n,
               out_ant,
               out_pos,
               out.data.re,
               out.data.im,
               b.exp_re[out_pos],
               b.exp_im[out_pos]
               ));
        if (out_job != j.job) fail("out_job does not match the job");
        got_re[out_pos] = int'(out.data.re);
        got_im[out_pos] = int'(out.data.im);
        beats_checked++;
        out_pos++;
        if (out_pos == n) begin
          out_pos = 0;
          out_ant++;
          if (b.measure && !(b.stepped && b.sat)) measure(b);
          if (out_ant == NUM_ANT) begin
            out_ant = 0;
            void'(out_q.pop_front());
          end
        end
      end
    end
    if (rst_n && done_valid) begin
      if (done_q.size() == 0) begin
        fail("done with no job");
      end else begin
        automatic job_c j = done_q.pop_front();
        automatic bit sat = j.block[0].sat;
        automatic logic [MAX_ANT-1:0] over = '0;
        automatic logic [1:0] gap = {1'b0, j.block[0].gap};
        automatic int e1 = 0;
        over[0] = j.block[0].over;
        if (NUM_ANT == 2) begin
          gap[1] = j.block[1].gap;
          sat |= j.block[1].sat;
          over[1] = j.block[1].over;
          e1 = j.block[1].exponent;
        end
        if (done.gap != gap)
          fail($sformatf("done of job %0d: gap flags %b expected %b", j.job.sym, done.gap, gap));
        if (gap != '0) gap_jobs++;
        if (done.overrange != over)
          fail($sformatf(
               "done of job %0d: overrange flag %0b expected %0b", j.job.sym, done.overrange, over
               ));
        if (done.slot != j.job.slot || done.exponent[0] != EXP_W'(j.block[0].exponent) ||
            done.exponent[1] != EXP_W'(e1) || done.saturated != sat || saturated != sat)
          fail($sformatf(
               "done of job %0d: slot %0d exp %0d %0d sat %0b/%0b expected sat %0b",
               j.job.sym,
               done.slot,
               done.exponent[0],
               done.exponent[1],
               done.saturated,
               saturated,
               sat
               ));
        if (sat) sat_jobs++;
        if (|over) over_jobs++;
        if (j.job.half) half_jobs++;
        jobs_done++;
      end
    end
  end

  // SQNR of the block against its floating-point spectrum
  function automatic void measure(block_c b);
    real xr[];
    real xi[];
    real scale = 2.0 ** b.exponent;
    int n = 1 << b.log2n;
    float_dft(b, xr, xi);
    for (int t = 0; t < n; t++) begin
      int  k = bit_reverse(t, b.log2n);
      real er = got_re[t] * scale - xr[k];
      real ei = got_im[t] * scale - xi[k];
      sqnr_signal[b.stepped][b.log2n] += xr[k] * xr[k] + xi[k] * xi[k];
      sqnr_noise[b.stepped][b.log2n] += er * er + ei * ei;
    end
    sqnr_blocks[b.stepped][b.log2n]++;
  endfunction

  initial begin : main
    automatic int index = 0;
    for (int log2n = MIN_LOG2N; log2n <= LOG2_N_MAX; log2n++) begin
      send_q.push_back(make_job(index++, log2n, STIM_IMPULSE, 0));
      send_q.push_back(make_job(index++, log2n, STIM_NOISE, 0));
      send_q.push_back(make_job(index++, log2n, STIM_SMALL_TONE, 0));
      send_q.push_back(make_job(index++, log2n, STIM_TONE, 0));
      send_q.push_back(make_job(index++, log2n, STIM_FULL_SCALE, 0));
      send_q.push_back(make_job(index++, log2n, STIM_ALTERNATE, 0));
      send_q.push_back(make_job(index++, log2n, STIM_NOISE, 1));
      send_q.push_back(make_job(index++, log2n, STIM_UNIFORM, 1));
    end
    // half jobs at every size, then among the random jobs
    for (int log2n = MIN_LOG2N; log2n <= LOG2_N_MAX; log2n++) begin
      send_q.push_back(make_job(index++, log2n, STIM_NOISE, 1, 1));
      send_q.push_back(make_job(index++, log2n, STIM_UNIFORM, 0, 1));
    end
    while (index < NUM_JOBS) begin
      automatic int log2n = $urandom_range(MIN_LOG2N, LOG2_N_MAX);
      automatic stim_e stim = stim_e'($urandom_range(0, 6));
      automatic job_c j = make_job(index++, log2n, stim, $urandom_range(0, 1),
                                   $urandom_range(0, 5) == 0);
      // an antenna left out of the frame transforms zeros and counts nothing out of range
      if ($urandom_range(0, 5) == 0) begin
        automatic int a = $urandom_range(0, NUM_ANT - 1);
        j.job.ctx.ant_off[a] = 1'b1;
        j.block[a].off = 1'b1;
        j.block[a].measure = 1'b0;
        reference(j.block[a]);
        off_blocks++;
      end
      send_q.push_back(j);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  task automatic run_until_idle();
    while ((send_q.size() > 0 || presenting || done_q.size() > 0) && cycle < WATCHDOG)
      @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  initial begin : finish
    automatic job_c j;
    automatic int   expected_latency;
    automatic int   measured_latency;
    automatic int   beats_before;
    wait (rst_n);
    run_until_idle();

    // latency from an idle pipeline with no stalls
    j = make_job(1000, LOG2_N_MAX, STIM_NOISE, 0);
    j.gap = 0;
    j.stall_mode = 0;
    latency_in = -1;
    latency_out = -1;
    send_q.push_back(j);
    run_until_idle();
    measured_latency = int'(latency_out - latency_in);
    expected_latency = N_MAX + 5 + LOG2_N_MAX + 4 * ((LOG2_N_MAX - 1) / 2);
    $display("latency N=%0d %0d clocks from first input beat to first output beat", N_MAX,
             measured_latency);
    if (measured_latency != expected_latency)
      fail($sformatf("latency %0d, expected %0d", measured_latency, expected_latency));

    // clear in the middle of a job's output, then carry on
    send_q.push_back(make_job(1001, LOG2_N_MAX, STIM_NOISE, 0));
    send_q.push_back(make_job(1002, LOG2_N_MAX, STIM_UNIFORM, 1));
    beats_before = beats_checked;
    while (beats_checked < beats_before + N_MAX / 2 && cycle < WATCHDOG) @(posedge clk);
    clear_next <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    send_q.delete();
    req_q.delete();
    beat_q.delete();
    beat_from_q.delete();
    beat_length_q.delete();
    beat_stall_q.delete();
    out_q.delete();
    done_q.delete();
    clear_next <= 1'b0;
    @(posedge clk);
    repeat (2 * N_MAX) begin
      @(posedge clk);
      if (out_valid || done_valid || burst_req_valid || in_ready) fail("activity after clear");
    end
    for (int k = 0; k < 6; k++) begin
      send_q.push_back(make_job(1003 + k, $urandom_range(MIN_LOG2N, LOG2_N_MAX), stim_e'(k), 1));
    end
    run_until_idle();

    if (cycle >= WATCHDOG) fail("watchdog expired");
    if (over_jobs == 0 || over_jobs == jobs_done)
      fail($sformatf("%0d of %0d jobs out of range, both kinds are needed", over_jobs, jobs_done));
    if (off_blocks == 0) fail("no job left an antenna out");
    // no run can be judged below N = 72
    if (N_MAX >= 128 && (gap_jobs == 0 || gap_jobs == jobs_done))
      fail($sformatf("%0d of %0d jobs with a gap, both kinds are needed", gap_jobs, jobs_done));
    if (out_q.size() != 0 || done_q.size() != 0)
      fail($sformatf(
           "jobs left unfinished (%0d to output, %0d to complete)", out_q.size(), done_q.size()));
    for (int l = 0; l < 16; l++) begin
      if (sqnr_blocks[0][l] > 0)
        $display(
            "SQNR N=%0d %0.1f dB", 1 << l, 10.0 * $log10(sqnr_signal[0][l] / sqnr_noise[0][l])
        );
    end
    for (int l = 0; l < 16; l++) begin
      if (sqnr_blocks[1][l] > 0)
        $display(
            "gain steps inside the block: SQNR N=%0d %0.1f dB over %0d blocks",
            1 << l,
            10.0 * $log10(
                sqnr_signal[1][l] / sqnr_noise[1][l]
            ),
            sqnr_blocks[1][l]
        );
    end
    if (half_jobs == 0) fail("no half job completed");
    $display({"checked %0d beats, %0d jobs, %0d saturated, %0d out of range, %0d with a gap, ",
              "%0d blocks left out, %0d half jobs"}, beats_checked, jobs_done, sat_jobs, over_jobs,
             gap_jobs, off_blocks, half_jobs);
    if (errors == 0) begin
      $display("PASS fft");
    end else begin
      $display("FAIL fft %s", first_error);
      $error("fft testbench failed");
    end
    $finish;
  end

endmodule
