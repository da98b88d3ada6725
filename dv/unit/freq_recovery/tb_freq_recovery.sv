module tb_freq_recovery;
  import lgn_pkg::*;

`ifdef LGN_UNIT_ONE_ANT
  localparam lgn_cfg_t CFG = '{num_ant: 1, n_max: 1024, in_w: 12};
`else
  localparam lgn_cfg_t CFG = LGN_CFG_DEFAULT;
`endif
  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam real PI = 3.14159265358979323846;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  always #6.25 clk = ~clk;

  logic signed   [PHASE_W-1:0] cfo_init;
  logic          [       15:0] track_gain;
  logic                        set_valid;
  detect_t                     set;
  logic                        in_valid;
  logic                        in_ready;
  burst_beat_t                 in;
  logic                        fft_valid;
  logic                        fft_ready;
  burst_beat_t                 fft;
  logic          [        7:0] clip_level = 8'd120;
  logic          [        7:0] clip_level_past = 8'd120;
  logic                        fft_clip;
  logic                        xcorr_valid;
  logic                        xcorr_ready;
  burst_beat_t                 xcorr;
  logic                        search_req_valid;
  logic                        search_req_ready;
  logic          [ SLOT_W-1:0] search_slot;
  frame_ctx_t                  search_ctx;
  logic                        search_done_valid;
  int_cfo_t                    search_done;
  logic                        rd_valid;
  logic                        rd_ready;
  symbuf_req_t                 rd;
  logic                        rsp_valid;
  symbuf_rsp_t                 rsp;
  logic                        track_enable;
  logic                        report_valid;
  pilot_report_t               report;
  logic signed   [PHASE_W-1:0] cfo;

  lgn_freq_recovery #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .cfo_init         (cfo_init),
      .track_gain       (track_gain),
      .set_valid        (set_valid),
      .set              (set),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in               (in),
      .clip_level       (clip_level),
      .fft_valid        (fft_valid),
      .fft_ready        (fft_ready),
      .fft              (fft),
      .fft_clip         (fft_clip),
      .xcorr_valid      (xcorr_valid),
      .xcorr_ready      (xcorr_ready),
      .xcorr            (xcorr),
      .search_req_valid (search_req_valid),
      .search_req_ready (search_req_ready),
      .search_slot      (search_slot),
      .search_ctx       (search_ctx),
      .search_done_valid(search_done_valid),
      .search_done      (search_done),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd               (rd),
      .rsp_valid        (rsp_valid),
      .rsp              (rsp),
      .track_enable     (track_enable),
      .report_valid     (report_valid),
      .report           (report),
      .cfo              (cfo)
  );

  int errors = 0;
  int checked = 0;
  int clips_checked[2] = '{0, 0};
  int noise_ok = 0;
  bit ignore_outputs = 1'b0;
  int ready_duty = 100;
  string first_failure = "";

  task automatic fail(string msg);
    errors++;
    if (first_failure == "") first_failure = msg;
    $display("ERROR %s", msg);
  endtask

  // reference nco
  logic signed [PHASE_W-1:0] m_freq;
  logic        [ SIDX_W-1:0] m_anchor_index;
  logic        [PHASE_W-1:0] m_anchor_phase;
  logic                      m_pending;
  logic signed [PHASE_W-1:0] m_delta;
  logic        [PHASE_W-1:0] m_burst_phase;
  logic        [PHASE_W-1:0] m_burst_freq;

  function automatic void model_clear();
    m_freq = cfo_init;
    m_anchor_index = '0;
    m_anchor_phase = '0;
    m_pending = 1'b0;
    m_delta = '0;
  endfunction

  function automatic logic [PHASE_W-1:0] model_phase(burst_beat_t beat);
    logic [PHASE_W-1:0] phase;
    if (beat.first) begin
      phase = m_anchor_phase + PHASE_W'(m_freq * (beat.sidx - m_anchor_index));
      m_burst_freq = m_freq;
      if (!beat.ant && beat.dest == DEST_FFT && m_pending) begin
        m_anchor_index = beat.sidx;
        m_anchor_phase = phase;
        m_freq = m_freq + m_delta;
        m_burst_freq = m_freq;
        m_pending = 1'b0;
        m_delta = '0;
      end
    end else begin
      phase = m_burst_phase + m_burst_freq;
    end
    m_burst_phase = phase;
    return phase;
  endfunction

  // reference rotator
  localparam int ATAN_UNITS[18] = '{
      8388608,
      4952084,
      2616545,
      1328199,
      666677,
      333664,
      166872,
      83441,
      41721,
      20861,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81
  };

  function automatic cplx_t model_rotate(cplx_t sample, logic [PHASE_W-1:0] phase);
    longint x, y, z, xn, rx, ry;
    logic [31:0] rotation;
    int quadrant;
    cplx_t result;
    rotation = -phase;
    quadrant = int'((rotation + 32'h2000_0000) >> 30);
    z = longint'($signed(rotation - (32'(quadrant) << 30))) >>> 6;
    x = longint'(sample.re) * 64;
    y = longint'(sample.im) * 64;
    repeat (quadrant) begin
      xn = -y;
      y  = x;
      x  = xn;
    end
    for (int i = 0; i < 18; i++) begin
      if (z >= 0) begin
        xn = x - (y >>> i);
        y  = y + (x >>> i);
        z  = z - ATAN_UNITS[i];
      end else begin
        xn = x + (y >>> i);
        y  = y - (x >>> i);
        z  = z + ATAN_UNITS[i];
      end
      x = xn;
    end
    rx = (x * 159188 + (longint'(1) << 23)) >>> 24;
    ry = (y * 159188 + (longint'(1) << 23)) >>> 24;
    if (rx > 32767) rx = 32767;
    if (rx < -32768) rx = -32768;
    if (ry > 32767) ry = 32767;
    if (ry < -32768) ry = -32768;
    result.re = 16'(rx);
    result.im = 16'(ry);
    return result;
  endfunction

  // expected outputs in order
  burst_beat_t expected_q[$];
  cplx_t input_q[$];
  logic [PHASE_W-1:0] phase_q[$];
  real rtl_worst = 0.0;
  real max_error = 0.0;
  real last_angle;
  logic [SIDX_W-1:0] last_sidx;
  logic continuity_check = 1'b0;
  real continuity_step;
  real max_step_error = 0.0;

  always @(negedge clk) begin
    if (rst_n && !ignore_outputs && ((fft_valid && fft_ready) || (xcorr_valid && xcorr_ready))) begin
      burst_beat_t got;
      burst_beat_t exp_beat;
      real ideal_re, ideal_im, angle, err;
      got = fft_valid ? fft : xcorr;
      if (expected_q.size() == 0) begin
        fail($sformatf(
             "output beat sidx %0d ant %0d with none expected at %0t", got.sidx, got.ant, $time));
      end else begin
        exp_beat = expected_q.pop_front();
        begin
          cplx_t source;
          real theta, ideal_re, ideal_im, distance;
          source = input_q.pop_front();
          theta = -2.0 * PI * real'(phase_q.pop_front()) / 4294967296.0;
          ideal_re = real'(source.re) * $cos(theta) - real'(source.im) * $sin(theta);
          ideal_im = real'(source.re) * $sin(theta) + real'(source.im) * $cos(theta);
          if (ideal_re > 32767.0) ideal_re = 32767.0;
          if (ideal_re < -32768.0) ideal_re = -32768.0;
          if (ideal_im > 32767.0) ideal_im = 32767.0;
          if (ideal_im < -32768.0) ideal_im = -32768.0;
          distance = $sqrt((real'(got.sample.re) - ideal_re) ** 2 +
                           (real'(got.sample.im) - ideal_im) ** 2);
          if (distance > rtl_worst) rtl_worst = distance;
          if (fft_valid) check_clip(source);
        end
        if (got !== exp_beat) begin
          fail($sformatf(
               "beat sidx %0d: got %0d,%0d expected %0d,%0d",
               exp_beat.sidx,
               got.sample.re,
               got.sample.im,
               exp_beat.sample.re,
               exp_beat.sample.im
               ));
        end
        if (continuity_check) begin
          angle = $atan2(real'(got.sample.im), real'(got.sample.re));
          if (got.sidx == last_sidx + 1) begin
            err = angle - last_angle - continuity_step;
            while (err > PI) err -= 2.0 * PI;
            while (err < -PI) err += 2.0 * PI;
            if (err < 0) err = -err;
            if (err > max_step_error) max_step_error = err;
          end
          last_angle = angle;
          last_sidx  = got.sidx;
        end
        checked++;
      end
    end
  end

  // the AGC's clip test on the low IN_W bits of the raw parts, at the previous clock's level
  task automatic check_clip(cplx_t source);
    int limit = int'(clip_level_past) << (CFG.in_w - 8);
    int re = int'(source.re) << (32 - CFG.in_w) >>> (32 - CFG.in_w);
    int im = int'(source.im) << (32 - CFG.in_w) >>> (32 - CFG.in_w);
    bit expected = (clip_level_past != 0) && (re >= limit || re <= -limit || im >= limit ||
                                              im <= -limit);
    if (fft_clip !== expected)
      fail($sformatf(
           "clip flag %0b for raw %0d,%0d at clip level %0d", fft_clip, re, im, clip_level_past));
    clips_checked[expected]++;
  endtask

  // clip level changes now and then, 0 included
  always @(posedge clk) begin
    clip_level_past <= clip_level;
    if ($urandom_range(0, 999) == 0)
      clip_level <= 8'($urandom_range(0, 3) * 60 + $urandom_range(0, 8));
  end

  // backpressure
  always @(posedge clk) begin
    fft_ready   <= ($urandom_range(99) < ready_duty);
    xcorr_ready <= ($urandom_range(99) < ready_duty);
  end

  task automatic send_burst(logic [SIDX_W-1:0] start, int length, logic ant, burst_dest_e dest,
                            int amplitude, real tone);
    for (int i = 0; i < length; i++) begin
      burst_beat_t beat;
      real angle;
      beat = '0;
      if (tone != 0.0 || amplitude < 0) begin
        angle = 2.0 * PI * tone * real'(start + i);
        beat.sample.re = 16'($rtoi(1000.0 * $cos(angle)));
        beat.sample.im = 16'($rtoi(1000.0 * $sin(angle)));
      end else begin
        beat.sample.re = 16'($signed($urandom_range(2 * amplitude)) - amplitude);
        beat.sample.im = 16'($signed($urandom_range(2 * amplitude)) - amplitude);
      end
      beat.tag   = 6'($urandom_range(63));
      beat.sidx  = start + i;
      beat.ant   = ant;
      beat.dest  = dest;
      beat.first = (i == 0);
      beat.last  = (i == length - 1);
      in_valid   = 1'b1;
      in         = beat;
      #1;
      while (!in_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      begin
        burst_beat_t exp_beat;
        logic [PHASE_W-1:0] phase;
        exp_beat = beat;
        phase = model_phase(beat);
        exp_beat.sample = model_rotate(beat.sample, phase);
        expected_q.push_back(exp_beat);
        input_q.push_back(beat.sample);
        phase_q.push_back(phase);
      end
    end
    in_valid = 1'b0;
  endtask

  task automatic wait_drain();
    int guard;
    guard = 0;
    while (expected_q.size() != 0 && guard < 10000) begin
      @(negedge clk);
      guard++;
    end
    if (expected_q.size() != 0) fail("pipeline did not drain");
    repeat (4) @(negedge clk);
  endtask

  // rotator accuracy against a floating rotation
  task automatic accuracy_test();
    cplx_t sample, got;
    real ideal_re, ideal_im, theta, err;
    logic [31:0] phase;
    real worst;
    worst = 0.0;
    for (int i = 0; i < 20000; i++) begin
      sample.re = 16'($signed($urandom_range(40000)) - 20000);
      sample.im = 16'($signed($urandom_range(40000)) - 20000);
      if (i < 8) begin
        sample.re = (i[0]) ? -16'sd32768 : 16'sd32767;
        sample.im = (i[1]) ? -16'sd32768 : 16'sd32767;
      end
      phase = $urandom();
      got = model_rotate(sample, phase);
      theta = -2.0 * PI * real'(phase) / 4294967296.0;
      ideal_re = real'(sample.re) * $cos(theta) - real'(sample.im) * $sin(theta);
      ideal_im = real'(sample.re) * $sin(theta) + real'(sample.im) * $cos(theta);
      if (ideal_re > 32767.0) ideal_re = 32767.0;
      if (ideal_re < -32768.0) ideal_re = -32768.0;
      if (ideal_im > 32767.0) ideal_im = 32767.0;
      if (ideal_im < -32768.0) ideal_im = -32768.0;
      err = $sqrt((real'(got.re) - ideal_re) ** 2 + (real'(got.im) - ideal_im) ** 2);
      if (err > worst) worst = err;
    end
    $display("rotator worst error %0.3f LSB", worst);
    if (worst > 1.5) fail($sformatf("rotator error %0.3f LSB", worst));
  endtask

  // symbol buffer model: no read is taken during a clear, and a read answered in a clear is
  // dropped
  cplx_t spectrum[NUM_SLOTS][1024][MAX_ANT];
  logic ready_draw;
  logic answer;

  assign rd_ready  = ready_draw && !clear;
  assign rsp_valid = answer && !clear;

  always @(posedge clk) begin
    ready_draw <= ($urandom_range(99) < 70);
    answer     <= rd_valid && rd_ready;
    if (rd_valid && rd_ready) begin
      for (int a = 0; a < MAX_ANT; a++) rsp.data[a] <= spectrum[rd.slot][rd.bin][a];
    end
  end

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom_range(1_000_000)) + 1.0) / 1_000_002.0;
    u2 = real'($urandom_range(1_000_000)) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic void make_spectrum(int slot, int log2n, int offset, real noise);
    int n, k_half, num_even, lfsr, p[512];
    real h_re[MAX_ANT], h_im[MAX_ANT], ramp;
    n = 1 << log2n;
    k_half = 3 * n / 8;
    num_even = k_half + 1;
    lfsr = 9'h1ff;
    for (int i = 0; i < num_even; i++) begin
      p[i] = (lfsr >> 8) & 1;
      lfsr = ((lfsr << 1) & 9'h1ff) | (((lfsr >> 8) ^ (lfsr >> 3)) & 1);
    end
    ramp = 2.0 * PI * real'($urandom_range(40)) / real'(n);
    for (int a = 0; a < MAX_ANT; a++) begin
      real theta;
      theta   = 2.0 * PI * real'($urandom_range(359)) / 360.0;
      h_re[a] = $cos(theta);
      h_im[a] = $sin(theta);
    end
    for (int b = 0; b < 1024; b++) begin
      for (int a = 0; a < MAX_ANT; a++) spectrum[slot][b][a] = '0;
    end
    for (int b = 0; b < n; b++) begin
      int k, c;
      real value, re, im;
      k = (b < n / 2) ? b : b - n;
      value = 0.0;
      c = k - offset + k_half;
      if (noise >= 0.0 && c >= 0 && c <= 2 * k_half && c % 2 == 0) begin
        value = 1.41421356 * (1 - 2 * p[c/2]);
      end
      for (int a = 0; a < NA; a++) begin
        real phase_ramp;
        phase_ramp = ramp * real'(k);
        re = 2000.0 * value * (h_re[a] * $cos(phase_ramp) - h_im[a] * $sin(phase_ramp)) +
            2000.0 * ((noise < 0.0) ? 1.0 : noise) * gauss();
        im = 2000.0 * value * (h_re[a] * $sin(phase_ramp) + h_im[a] * $cos(phase_ramp)) +
            2000.0 * ((noise < 0.0) ? 1.0 : noise) * gauss();
        spectrum[slot][b][a].re = 16'($rtoi(re));
        spectrum[slot][b][a].im = 16'($rtoi(im));
      end
    end
  endfunction

  task automatic search_test(int slot, int log2n, int offset, real noise, bit expect_ok);
    logic signed [PHASE_W-1:0] freq_before;
    int guard;
    make_spectrum(slot, log2n, offset, noise);
    freq_before      = cfo;
    search_req_valid = 1'b1;
    search_slot      = SLOT_W'(slot);
    search_ctx       = '0;
    search_ctx.log2n = LOG2N_W'(log2n);
    #1;
    while (!search_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    search_req_valid = 1'b0;
    guard = 0;
    while (!search_done_valid && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    if (!search_done_valid) begin
      fail("search did not finish");
      return;
    end
    $display("search N=%0d offset %0d: ok %0d offset %0d", 1 << log2n, offset, search_done.ok,
             search_done.offset);
    if (expect_ok && (!search_done.ok || search_done.offset != offset)) begin
      fail($sformatf(
           "search N=%0d offset %0d: got ok %0d offset %0d",
           1 << log2n,
           offset,
           search_done.ok,
           search_done.offset
           ));
    end
    if (!expect_ok && search_done.ok) noise_ok++;
    @(negedge clk);
    if (search_done.ok) begin
      logic signed [PHASE_W-1:0] expected_freq;
      expected_freq = freq_before + (PHASE_W'(search_done.offset) <<< (32 - log2n));
      if (cfo !== expected_freq)
        fail($sformatf("cfo after search %0d expected %0d", cfo, expected_freq));
      m_freq = expected_freq;
    end
  endtask

  task automatic do_set(logic [SIDX_W-1:0] position, logic signed [ANGLE_W-1:0] frac, int log2n);
    search_ctx       = '0;
    search_ctx.log2n = LOG2N_W'(log2n);
    set.position     = position;
    set.frac_cfo     = frac;
    set_valid        = 1'b1;
    @(negedge clk);
    set_valid = 1'b0;
    m_freq = cfo_init + (PHASE_W'(frac) <<< (17 - log2n));
    m_anchor_index = position;
    m_anchor_phase = '0;
    m_pending = 1'b0;
    m_delta = '0;
    @(negedge clk);
    if (cfo !== m_freq) fail($sformatf("cfo after set %0d expected %0d", cfo, m_freq));
  endtask

  task automatic do_report(logic signed [ANGLE_W-1:0] cpe);
    report       = '0;
    report.cpe   = cpe;
    report_valid = 1'b1;
    @(negedge clk);
    report_valid = 1'b0;
    if (track_enable) begin
      m_delta   = m_delta + PHASE_W'((longint'(cpe) * longint'(track_gain)) >>> 4);
      m_pending = 1'b1;
    end
    repeat (3) @(negedge clk);
  endtask

  // watchdog
  initial begin
    repeat (WATCHDOG) @(negedge clk);
    $display("FAIL freq_recovery watchdog");
    $error("watchdog");
    $finish;
  end

  initial begin
    logic [SIDX_W-1:0] base;
    cfo_init         = 32'sd123456;
    track_gain       = 16'd0;
    set_valid        = 1'b0;
    set              = '0;
    in_valid         = 1'b0;
    in               = '0;
    search_req_valid = 1'b0;
    search_slot      = '0;
    search_ctx       = '0;
    track_enable     = 1'b0;
    report_valid     = 1'b0;
    report           = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    model_clear();
    @(negedge clk);
    if (cfo !== cfo_init) fail("clear does not load cfo_init");

    accuracy_test();

    // derotation after a detection, with backpressure
    base = 32'hffff_ff00;
    do_set(base + 40, 16'sd9000, 8);
    for (int s = 0; s < 4; s++) begin
      ready_duty = (s % 2 == 0) ? 100 : 40;
      send_burst(base + 40 + 300 * s, 256, 1'b0, DEST_FFT, 20000, 0.0);
      send_burst(base + 40 + 300 * s, 256, 1'b1, DEST_FFT, 20000, 0.0);
      send_burst(base + 30 + 300 * s, 64, 1'b0, DEST_XCORR, 32767, 0.0);
    end
    wait_drain();

    // integer search at both ends of the range and in between
    ready_duty = 100;
    search_test(1, 8, -16, 0.3, 1'b1);
    search_test(2, 8, 16, 0.3, 1'b1);
    search_test(0, 10, -16, 0.3, 1'b1);
    search_test(3, 10, 16, 0.3, 1'b1);
    search_test(1, 9, 6, 0.7, 1'b1);
    search_test(2, 8, 0, 0.7, 1'b1);
    search_test(0, 10, -8, 0.7, 1'b1);
    // a search cut by a clear, then a full one
    make_spectrum(1, 10, 4, 0.3);
    search_req_valid = 1'b1;
    search_slot      = SLOT_W'(1);
    search_ctx       = '0;
    search_ctx.log2n = LOG2N_W'(10);
    #1;
    while (!search_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    search_req_valid = 1'b0;
    repeat (300) @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    model_clear();
    if (search_done_valid) fail("search result after clear");
    search_test(2, 10, 4, 0.3, 1'b1);

    noise_ok = 0;
    for (int t = 0; t < 12; t++) begin
      search_test(t % 4, 8 + t % 3, 0, -1.0, 1'b0);
    end
    $display("search on noise: %0d of 12 reported ok", noise_ok);
    if (noise_ok > 6) fail($sformatf("search on noise ok in %0d of 12 trials", noise_ok));

    // tracking updates with a tone, checked for phase steps
    do_set(32'd5000, 16'sd0, 10);
    cfo_init         = 32'sd0;
    track_enable     = 1'b1;
    track_gain       = 16'd900;
    continuity_check = 1'b1;
    for (int s = 0; s < 8; s++) begin
      continuity_step = 2.0 * PI * (0.01 / 1024.0) - 2.0 * PI * real'(m_freq) / 4294967296.0;
      ready_duty = 60;
      send_burst(32'd5000 + 1024 * s, 1024, 1'b0, DEST_FFT, -1, 0.01 / 1024.0);
      wait_drain();
      if (s == 2 || s == 4 || s == 5) begin
        do_report(ANGLE_W'(600 * (s - 3)));
      end
    end
    continuity_check = 1'b0;
    $display("largest phase step error %0.5f rad", max_step_error);
    if (max_step_error > 0.02) fail($sformatf("phase step of %0.4f rad", max_step_error));

    // clear in mid-burst
    fork
      send_burst(32'd90000, 256, 1'b0, DEST_FFT, 1000, 0.0);
    join_none
    repeat (100) @(negedge clk);
    ignore_outputs = 1'b1;
    clear = 1'b1;
    disable fork;
    in_valid = 1'b0;
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);
    expected_q.delete();
    input_q.delete();
    phase_q.delete();
    ignore_outputs = 1'b0;
    model_clear();
    repeat (40) @(negedge clk);
    if (cfo !== cfo_init) fail("cfo after clear");
    send_burst(32'd91000, 64, 1'b1, DEST_XCORR, 1000, 0.0);
    wait_drain();

    // no tracking step left pending by the clear, seen through the anchor after a shift
    send_burst(32'd92000, 256, 1'b0, DEST_FFT, 20000, 0.0);
    wait_drain();
    search_test(2, 8, 4, 0.3, 1'b1);
    send_burst(32'd93000, 256, 1'b0, DEST_FFT, 20000, 0.0);
    wait_drain();

    $display("checked %0d beats, largest derotator error %0.3f LSB", checked, rtl_worst);
    if (rtl_worst > 1.0) fail($sformatf("derotator error %0.3f LSB", rtl_worst));
    if (checked < 3000) fail("too few beats checked");
    $display("clip flags checked: %0d clear, %0d set", clips_checked[0], clips_checked[1]);
    if (clips_checked[0] == 0 || clips_checked[1] == 0) fail("clip flag not checked both ways");
    if (errors == 0) begin
      $display("PASS freq_recovery");
    end else begin
      $display("FAIL freq_recovery %s", first_failure);
      $error("freq_recovery failed");
    end
    $finish;
  end

endmodule
