module tb_agc;
  import lgn_pkg::*;

  parameter int unsigned IN_W = 12;

  localparam lgn_cfg_t CFG = '{num_ant: 1, n_max: 256, in_w: IN_W};
  localparam int DecisionLatency = 8;
  localparam int AttackMargin = 12;
  localparam int DecayMargin = 6;
  localparam int ReferenceCode = 32;
  localparam longint unsigned WatchdogCycles = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  agc_cfg_t cfg;
  // target and steps as the decisions see them, a clock late
  agc_cfg_t cfg_held;
  logic sample_valid = 1'b0;
  cplx_t sample = '0;
  logic freeze = 1'b0;
  logic step_enable = 1'b1;
  logic [GAIN_W-1:0] gain_code;
  logic gain_update;
  logic [GAIN_W-1:0] tag;
  logic blank;
  logic level_valid;
  logic [AGC_LEVEL_W-1:0] level;
  logic [AGC_LEVEL_W-1:0] peak;

  always #6.25 clk = !clk;

  lgn_agc #(
      .CFG   (CFG),
      .cplx_t(cplx_t)
  ) u_dut (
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

  longint unsigned cycle = 0;
  int errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    errors++;
    if (first_error == "") first_error = msg;
    if (errors < 20) $display("%0t ERROR %s", $time, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // log table written from its formula
  int log_table[32];

  initial begin
    for (int i = 0; i < 32; i++) begin
      log_table[i] = $rtoi(256.0 * $ln(1.0 + i / 32.0) / $ln(2.0) + 0.5);
    end
  end

  // reference model of the loop
  typedef struct {
    longint unsigned due;
    bit attack;
    longint unsigned sum;
    longint unsigned peak;
    int log2len;
    bit clipped;
  } window_result_t;

  int m_code;
  bit m_init_pending;
  bit m_strobe;
  bit m_level_due;
  int m_level;
  int m_peak;
  int level_checks = 0;
  bit m_pending;
  bit m_pending_attack;
  int m_pending_code;
  int m_tag_code;
  int m_tag_next;
  bit m_tag_pending;
  int m_delay_left;
  bit m_blank;
  int m_settle_left;
  longint unsigned m_sum[2];
  longint unsigned m_max[2];
  int m_count[2];
  int m_log2[2];
  bit m_clip[2];
  window_result_t m_results[$];
  int updates = 0;
  int checks = 0;

  function automatic int floor_div_pow2(longint value, int shift);
    return int'(value >>> shift);
  endfunction

  function automatic int level_of(longint unsigned sum, int log2len);
    int e;
    int m;
    longint log2_value;
    e = 0;
    for (int b = 1; b < 64; b++) if (sum >> b != 0) e = b;
    if (e >= 5) m = int'((sum >> (e - 5)) & 31);
    else m = int'((sum << (5 - e)) & 31);
    log2_value = longint'(e - log2len - (2 * IN_W - 2)) * 256 + log_table[m];
    return floor_div_pow2(log2_value * 3083 + 32768, 16);
  endfunction

  function automatic int round_db(int quarter_db);
    return floor_div_pow2(quarter_db + 2, 2);
  endfunction

  function automatic bit is_clipped(cplx_t s);
    int threshold;
    int re;
    int im;
    threshold = int'(cfg.clip_level) << (IN_W - 8);
    re = int'(s.re);
    im = int'(s.im);
    if (cfg.clip_level == 0) return 1'b0;
    return re >= threshold || re <= -threshold || im >= threshold || im <= -threshold;
  endfunction

  function automatic void model_reset();
    m_code = 0;
    m_strobe = 0;
    m_level_due = 0;
    m_init_pending = 1;
    m_pending = 0;
    m_pending_attack = 0;
    m_pending_code = 0;
    m_tag_code = 0;
    m_tag_next = 0;
    m_tag_pending = 0;
    m_delay_left = 0;
    m_blank = 0;
    m_settle_left = 0;
    for (int w = 0; w < 2; w++) begin
      m_sum[w]   = 0;
      m_max[w]   = 0;
      m_count[w] = 0;
      m_clip[w]  = 0;
    end
    m_results.delete();
  endfunction

  function automatic int model_tag();
    return (m_tag_pending && m_delay_left == 0) ? m_tag_next : m_tag_code;
  endfunction

  // one clock of the model: compare, then advance
  task automatic model_clock();
    bit fire;
    int fire_code;
    bit measure;
    bit flush;
    fire = (m_init_pending || m_pending) && step_enable && !freeze && !clear && !m_tag_pending &&
        !m_strobe;
    fire_code = m_init_pending ? int'(cfg.init_gain) : m_pending_code;
    flush = clear || fire || m_strobe;
    measure = sample_valid && !flush && !(m_blank && m_settle_left != 0) &&
        !(m_tag_pending && m_delay_left != 0);

    checks++;
    if (gain_update !== m_strobe)
      fail($sformatf("gain_update %b, model %b", gain_update, m_strobe));
    if (gain_code !== GAIN_W'(m_code))
      fail($sformatf("gain_code %0d, model %0d", gain_code, m_code));
    if (level_valid !== m_level_due)
      fail($sformatf("level_valid %b, model %b", level_valid, m_level_due));
    if (m_level_due) begin
      level_checks++;
      if (level !== AGC_LEVEL_W'(m_level)) fail($sformatf("level %0d, model %0d", level, m_level));
      if (peak !== AGC_LEVEL_W'(m_peak)) fail($sformatf("peak %0d, model %0d", peak, m_peak));
    end
    m_level_due = 0;
    if (blank !== m_blank) fail($sformatf("blank %b, model %b", blank, m_blank));
    if (sample_valid && tag !== GAIN_W'(model_tag()))
      fail($sformatf("tag %0d, model %0d", tag, model_tag()));

    // windows
    if (measure) begin
      int power;
      bit clipped;
      power   = int'(sample.re) * int'(sample.re) + int'(sample.im) * int'(sample.im);
      clipped = is_clipped(sample);
      for (int w = 0; w < 2; w++) begin
        int len;
        if (m_count[w] == 0)
          m_log2[w] = (w == 0) ? int'(cfg.window_log2[3:0]) : int'(cfg.window_log2[7:4]);
        len = 1 << m_log2[w];
        m_sum[w] += power;
        if (power > m_max[w]) m_max[w] = power;
        m_clip[w] |= clipped;
        m_count[w]++;
        if (m_count[w] == len) begin
          window_result_t r;
          r.due = cycle + DecisionLatency;
          r.attack = (w == 0);
          r.sum = m_sum[w];
          r.peak = m_max[w];
          r.log2len = m_log2[w];
          r.clipped = m_clip[w];
          m_results.push_back(r);
          m_sum[w]   = 0;
          m_max[w]   = 0;
          m_count[w] = 0;
          m_clip[w]  = 0;
        end
      end
    end

    // decisions due now
    if (flush) begin
      m_results.delete();
      m_pending = 0;
      m_pending_attack = 0;
      for (int w = 0; w < 2; w++) begin
        m_sum[w]   = 0;
        m_max[w]   = 0;
        m_count[w] = 0;
        m_clip[w]  = 0;
      end
    end else begin
      bit have[2];
      bit hit[2];
      int code_for[2];
      have[0] = 0;
      have[1] = 0;
      while (m_results.size() != 0 && m_results[0].due == cycle) begin
        window_result_t r;
        int level;
        int excess;
        int step;
        int w;
        r = m_results.pop_front();
        w = r.attack ? 0 : 1;
        level = level_of(r.sum, r.log2len);
        excess = level + int'(cfg_held.target);
        if (r.attack) begin
          m_level_due = 1;
          m_level = (-level < 0) ? 0 : (-level > 255) ? 255 : -level;
          m_peak = -level_of(r.peak, 0);
          m_peak = (m_peak < 0) ? 0 : (m_peak > 255) ? 255 : m_peak;
        end
        step = 0;
        if (r.attack) begin
          if (r.clipped) begin
            step = int'(cfg_held.attack_step);
            if (round_db(excess) > step) step = round_db(excess);
          end else if (excess > AttackMargin) begin
            step = round_db(excess);
          end
          code_for[w] = (m_code - step < 0) ? 0 : m_code - step;
        end else begin
          if (!r.clipped && -excess > DecayMargin) begin
            step = int'(cfg_held.decay_step);
            if (round_db(-excess) < step) step = round_db(-excess);
          end
          code_for[w] = (m_code + step > 63) ? 63 : m_code + step;
        end
        have[w] = 1;
        hit[w]  = code_for[w] != m_code;
      end
      if (have[0]) begin
        if (hit[0]) begin
          m_pending = 1;
          m_pending_attack = 1;
          m_pending_code = code_for[0];
        end else if (m_pending_attack) begin
          m_pending = 0;
          m_pending_attack = 0;
        end
      end
      if (have[1] && !(m_pending && m_pending_attack)) begin
        m_pending = hit[1];
        m_pending_attack = 0;
        m_pending_code = code_for[1];
      end
    end

    // code, tag and blanking, tracked from the strobe
    if (m_strobe) begin
      updates++;
      m_tag_next = m_code;
      m_tag_pending = 1;
      m_delay_left = cfg.delay;
      m_blank = (cfg.settle != 0);
      m_settle_left = cfg.settle;
    end else begin
      if (sample_valid) begin
        if (m_tag_pending) begin
          if (m_delay_left == 0) begin
            m_tag_code = m_tag_next;
            m_tag_pending = 0;
          end else begin
            m_delay_left--;
          end
        end
        if (m_blank) begin
          if (m_settle_left == 0) m_blank = 0;
          else m_settle_left--;
        end
      end
    end
    if (fire) begin
      m_code = fire_code;
      m_init_pending = 0;
    end else if (clear) begin
      m_init_pending = 1;
    end
    m_strobe = fire;
  endtask

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else model_clock();
    cfg_held = cfg;
  end

  // gain stage and converter: the code reaches the converter delay samples after the strobe
  int  stage_code = 0;
  int  stage_next = 0;
  bit  stage_pending = 0;
  int  stage_left = 0;
  real source_dbfs = -40.0;
  int  sample_gap_min = 8;
  int  sample_gap_max = 8;
  int  samples_sent = 0;
  int  adc_code_now;
  real window_power = 0.0;
  int  window_samples = 0;

  function automatic int code_at_converter();
    return (stage_pending && stage_left == 0) ? stage_next : stage_code;
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = ($urandom_range(1_000_000, 1) + 0.0) / 1_000_001.0;
    u2 = ($urandom_range(1_000_000, 0) + 0.0) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int convert(real value);
    int limit;
    int v;
    limit = 1 << (IN_W - 1);
    if (value >= limit - 1) return limit - 1;
    if (value <= -limit) return -limit;
    v = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    return v;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_code = 0;
      stage_pending = 0;
    end else begin
      if (sample_valid) begin
        if (tag !== GAIN_W'(code_at_converter()))
          fail($sformatf("tag %0d, converter ran at %0d", tag, code_at_converter()));
        if (stage_pending) begin
          if (stage_left == 0) begin
            stage_code = stage_next;
            stage_pending = 0;
          end else begin
            stage_left--;
          end
        end
      end
      if (gain_update) begin
        stage_next = gain_code;
        stage_pending = 1;
        stage_left = cfg.delay;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        real dbfs;
        real sigma;
        int  code;
        int  re_value;
        int  im_value;
        code = code_at_converter();
        adc_code_now = code;
        dbfs = source_dbfs + (code - ReferenceCode);
        sigma = $sqrt($pow(10.0, dbfs / 10.0) / 2.0) * (1 << (IN_W - 1));
        sample_valid = 1'b1;
        re_value = convert(sigma * gaussian());
        im_value = convert(sigma * gaussian());
        sample.re = DATA_W'(re_value);
        sample.im = DATA_W'(im_value);
        window_power = window_power + real'(re_value * re_value + im_value * im_value);
        window_samples++;
        samples_sent++;
        @(negedge clk);
        sample_valid = 1'b0;
        sample = '0;
        repeat ($urandom_range(sample_gap_max, sample_gap_min) - 2) @(negedge clk);
      end
    end
  end

  // helpers
  task automatic wait_samples(int count);
    int target;
    target = samples_sent + count;
    while (samples_sent < target) @(negedge clk);
  endtask

  function automatic real measured_dbfs();
    real fs;
    fs = $pow(2.0, 2 * IN_W - 2);
    if (window_samples == 0 || window_power == 0.0) return -200.0;
    return 10.0 * $log10(window_power / window_samples / fs);
  endfunction

  task automatic restart_measure();
    window_power   = 0.0;
    window_samples = 0;
  endtask

  int update_count;
  int last_update_code;
  int first_update_code;
  longint unsigned last_update_sample;
  bit watch_first;

  always @(posedge clk) begin
    if (rst_n && gain_update) begin
      update_count++;
      if (watch_first) begin
        first_update_code = gain_code;
        watch_first = 0;
      end
      last_update_code   = gain_code;
      last_update_sample = samples_sent;
    end
  end

  task automatic expect_settled(string what, real tolerance);
    restart_measure();
    wait_samples(2000);
    if ($test$plusargs("verbose"))
      $display("%s: %.2f dBFS, code %0d", what, measured_dbfs(), gain_code);
    if (measured_dbfs() > -(cfg.target / 4.0) + tolerance ||
        measured_dbfs() < -(cfg.target / 4.0) - tolerance)
      fail(
          $sformatf(
          "%s: level %.1f dBFS against a target of %.1f", what, measured_dbfs(), -(cfg.target / 4.0)
          ));
  endtask

  task automatic set_defaults();
    cfg.target = 8'd60;
    cfg.clip_level = 8'd120;
    cfg.attack_step = 4'd6;
    cfg.decay_step = 4'd3;
    cfg.window_log2 = 8'h84;
    cfg.settle = 12'd16;
    cfg.delay = 4'd3;
    cfg.init_gain = 6'd32;
  endtask

  initial begin
    int code_before;
    int samples_before;
    set_defaults();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // the initial code is loaded by the first update, in the second clock after reset
    step_enable = 1'b1;
    @(posedge clk);
    if (gain_update) fail("update strobe in the clock that reset ends");
    @(posedge clk);
    if (!gain_update || gain_code != cfg.init_gain) fail("no initial update in the second clock");
    @(negedge clk);

    // acquisition from a weak signal
    $display("%0t phase: acquisition", $time);
    source_dbfs = -40.0;
    wait_samples(8000);
    expect_settled("acquisition", 2.0);

    // +20 dB step, fast attack
    $display("%0t phase: +20 dB", $time);
    code_before = gain_code;
    samples_before = samples_sent;
    source_dbfs += 20.0;
    wait_samples(200);
    if (code_before - int'(gain_code) < 17)
      fail($sformatf("+20 dB: code %0d to %0d within 200 samples", code_before, gain_code));
    expect_settled("+20 dB", 2.0);

    // -20 dB step, slow decay
    $display("%0t phase: -20 dB", $time);
    code_before = gain_code;
    source_dbfs -= 20.0;
    wait_samples(300);
    if (int'(gain_code) - code_before > 3) fail("-20 dB: decay faster than one step a window");
    wait_samples(3000);
    if (int'(gain_code) - code_before < 17)
      fail($sformatf("-20 dB: code %0d to %0d within 3,300 samples", code_before, gain_code));
    expect_settled("-20 dB", 2.0);

    // clipping: the first step is at least the attack step, and 40 dB are taken within a short preamble
    $display("%0t phase: clipping", $time);
    code_before = gain_code;
    watch_first = 1;
    source_dbfs += 40.0;
    wait_samples(272);
    if (code_before - int'(gain_code) < 37)
      fail($sformatf("+40 dB: code %0d to %0d within 272 samples", code_before, gain_code));
    if ($test$plusargs("verbose"))
      $display("+40 dB: code %0d to %0d within 272 samples", code_before, gain_code);
    wait_samples(128);
    if (watch_first) fail("clipping: no update");
    else if (code_before - first_update_code < int'(cfg.attack_step))
      fail($sformatf("clipping: first step %0d", code_before - first_update_code));
    expect_settled("clipping", 2.0);

    // freeze held across a pending decision
    $display("%0t phase: freeze", $time);
    source_dbfs = -20.0;
    wait_samples(4000);
    @(negedge clk);
    freeze = 1'b1;
    code_before = gain_code;
    update_count = 0;
    source_dbfs += 20.0;
    wait_samples(600);
    if (update_count != 0) fail("update while frozen");
    if (!m_pending) fail("freeze: no decision pending");
    @(negedge clk);
    freeze = 1'b0;
    repeat (2) @(posedge clk);
    if (!gain_update) fail("pending update not taken in the clock after freeze fell");
    @(negedge clk);
    expect_settled("after freeze", 2.0);

    // step enable as a single clock inside a guard interval
    $display("%0t phase: step enable pulses", $time);
    step_enable  = 1'b0;
    update_count = 0;
    source_dbfs -= 12.0;
    wait_samples(1500);
    if (update_count != 0) fail("update without step enable");
    for (int k = 0; k < 40; k++) begin
      @(negedge clk);
      step_enable = 1'b1;
      @(negedge clk);
      step_enable = 1'b0;
      wait_samples(100);
    end
    if (update_count == 0) fail("no update on step enable pulses");
    step_enable = 1'b1;
    expect_settled("step enable pulses", 2.0);

    // blanking length and tag delay over a range of settings
    $display("%0t phase: blanking and tag delay", $time);
    for (int k = 0; k < 6; k++) begin
      int blanked;
      cfg.settle = 12'((k == 0) ? 0 : $urandom_range(40, 1));
      cfg.delay  = 4'((k == 1) ? 0 : ((k == 2) ? 15 : $urandom_range(15, 0)));
      source_dbfs += (k % 2 == 0) ? 15.0 : -15.0;
      @(posedge clk);
      while (!gain_update) @(posedge clk);
      blanked = 0;
      @(posedge clk);
      for (int s = 0; s < 60; s++) begin
        while (!sample_valid) @(posedge clk);
        if (!blank) break;
        blanked++;
        @(posedge clk);
      end
      if (blanked != ((cfg.settle == 0) ? 0 : cfg.settle + 1))
        fail($sformatf("blank over %0d samples with settle %0d", blanked, cfg.settle));
      wait_samples(3000);
    end
    set_defaults();
    expect_settled("blanking", 2.0);

    // clear in mid-window
    $display("%0t phase: clear", $time);
    for (int k = 0; k < 8; k++) begin
      wait_samples($urandom_range(40, 1));
      @(negedge clk);
      code_before = int'(gain_code);
      clear = 1'b1;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      clear = 1'b0;
      // the loop keeps its code through a clear, so the link is found again at once
      if (int'(gain_code) != code_before) fail("gain code changed by clear");
      source_dbfs = -15.0 - 20.0 * ($urandom_range(100, 0) / 100.0);
      wait_samples(1500);
    end

    // random freeze, step enable, levels, windows and sample spacing
    $display("%0t phase: random", $time);
    for (int k = 0; k < 60; k++) begin
      cfg.window_log2 = {4'($urandom_range(9, 4)), 4'($urandom_range(5, 0))};
      cfg.settle = 12'($urandom_range(64, 0));
      cfg.delay = 4'($urandom_range(15, 0));
      cfg.attack_step = 4'($urandom_range(15, 0));
      cfg.decay_step = 4'($urandom_range(15, 0));
      cfg.target = 8'($urandom_range(100, 30));
      cfg.clip_level = 8'($urandom_range(128, 0));
      sample_gap_min = 8;
      sample_gap_max = $urandom_range(16, 8);
      source_dbfs = -60.0 + $urandom_range(70, 0);
      for (int j = 0; j < 10; j++) begin
        @(negedge clk);
        freeze = ($urandom_range(3, 0) == 0);
        step_enable = ($urandom_range(3, 0) != 0);
        if ($urandom_range(30, 0) == 0) begin
          clear = 1'b1;
          @(negedge clk);
          clear = 1'b0;
        end
        wait_samples($urandom_range(200, 1));
      end
    end
    freeze = 1'b0;
    step_enable = 1'b1;

    // reset in mid-traffic, no strobe during it, an update in the second clock after it
    $display("%0t phase: reset", $time);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (gain_update) fail("update strobe during reset");
    end
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (!gain_update) fail("no update in the second clock after reset");
    wait_samples(500);

    repeat (20) @(posedge clk);
    if (level_checks == 0) fail("no level measurement seen");
    if (errors == 0) begin
      $display("clocks checked %0d, updates %0d, levels %0d", checks, updates, level_checks);
      $display("PASS agc");
    end else begin
      $display("FAIL agc %s", first_error);
      $error("agc test failed");
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL agc watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
