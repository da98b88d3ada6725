// constrained-random and corner runs, included in tb_top

// Draws of the random runs, sampled once per run and once per frame. They
// sit in the module, because the coverage simulator does not count the bins
// of a covergroup inside a class.
lgn_tb_random_pkg::random_scenario drawn = new();
int drawn_constellation;
int drawn_num_data;
bit drawn_impaired;

covergroup cg_random_run;
  cp_size: coverpoint drawn.log2n {bins n256 = {8}; bins n512 = {9}; bins n1024 = {10};}
  cp_guard: coverpoint drawn.guard {bins g4 = {0}; bins g8 = {1}; bins g16 = {2};}
  cp_iterations: coverpoint drawn.iterations {bins none = {0}; bins some[] = {[1 : 3]};}
  cp_paths: coverpoint drawn.num_paths {bins count[] = {[1 : 3]};}
  cp_doppler: coverpoint drawn.doppler_hz {
    bins none = {0};
    bins slow = {[1 : 400]};
    bins fast = {[401 : 1200]};
    bins fastest = {[1201 : 1600]};
  }
  cp_fading: coverpoint drawn.fading;
  cp_clock: coverpoint drawn.clock_ppm {
    bins slow = {[-50 : -1]}; bins none = {0}; bins fast = {[1 : 50]};
  }
  cp_cfo: coverpoint drawn.cfo_milli {
    bins below_minus_8 = {[-16000 : -8001]};
    bins minus_8_to_2 = {[-8000 : -2001]};
    bins minus_2_to_half = {[-2000 : -501]};
    bins within_half = {[-500 : 500]};
    bins half_to_2 = {[501 : 2000]};
    bins plus_2_to_8 = {[2001 : 8000]};
    bins above_8 = {[8001 : 16000]};
  }
  cp_snr: coverpoint drawn.snr_db {
    bins low = {[10 : 17]}; bins middle = {[18 : 24]}; bins high = {[25 : 30]};
  }
  cp_steps: coverpoint drawn.num_steps {bins count[] = {[0 : 2]};}
  cp_dropouts: coverpoint drawn.num_dropouts {bins count[] = {[0 : 2]};}
  cp_slips: coverpoint drawn.num_slips {bins count[] = {[0 : 1]};}
  cp_duty: coverpoint drawn.ready_duty {
    bins half = {[50 : 69]}; bins most = {[70 : 99]}; bins full = {100};
  }
  cp_stall: coverpoint drawn.stall_mode {
    bins none = {lgn_tb_random_pkg::STALL_NONE};
    bins random = {lgn_tb_random_pkg::STALL_RANDOM};
    bins boundary = {lgn_tb_random_pkg::STALL_BOUNDARY};
  }
  cp_spacing: coverpoint drawn.back_to_back;
  x_size_guard: cross cp_size, cp_guard;
  x_size_iterations: cross cp_size, cp_iterations;
  x_doppler_paths: cross cp_doppler, cp_paths;
  x_doppler_fading: cross cp_doppler, cp_fading;
endgroup

covergroup cg_random_frame;
  cp_constellation: coverpoint drawn_constellation {
    bins qpsk = {0}; bins qam16 = {1}; bins qam64 = {2};
  }
  cp_length: coverpoint drawn_num_data {
    bins one = {1};
    bins up_to_8 = {[2 : 8]};
    bins up_to_32 = {[9 : 32]};
    bins over_32 = {[33 : 255]};
  }
  cp_impaired: coverpoint drawn_impaired;
  x_constellation_length: cross cp_constellation, cp_length;
endgroup

cg_random_run random_run_coverage = new();
cg_random_frame random_frame_coverage = new();

// bit errors and bits of each frame as the scoreboard closes it
int frame_bits[int];
int frame_bit_errors[int];

task automatic track_frame_errors();
  int delivered_seen = 0;
  int cut_seen = 0;
  longint errors_before = 0;
  longint bits_before = 0;
  forever begin
    @(posedge clk);
    if (env.board.delivered.size() > delivered_seen) begin
      int frame = env.board.delivered[delivered_seen++];
      frame_bits[frame] = int'(env.board.bits_checked - bits_before);
      frame_bit_errors[frame] = int'(env.board.bit_errors - errors_before);
    end else if (env.board.cut_frames.size() > cut_seen) cut_seen++;
    else continue;
    errors_before = env.board.bit_errors;
    bits_before   = env.board.bits_checked;
  end
endtask

// the detector's recommended plateau of N/16 samples
task automatic set_plateau(int frame_log2n);
  logic [APB_DATA_W-1:0] value;
  bit ok;
  env.apb.read(lgn_cofdm_regs_pkg::LGN_REG_DET, value, ok);
  value[lgn_cofdm_regs_pkg::LGN_DET_PLATEAU_MIN_LSB+:lgn_cofdm_regs_pkg::LGN_DET_PLATEAU_MIN_WIDTH] =
      10'((1 << frame_log2n) / 16);
  if (ok) env.apb.write(lgn_cofdm_regs_pkg::LGN_REG_DET, value, ok);
  if (!ok) fail($sformatf("DET write failed (%s)", env.apb.last_error));
endtask

function automatic int period_clocks(int frame_log2n, int frame_guard);
  return CLOCKS_PER_SAMPLE *
      ((1 << frame_log2n) + guard_len(1 << frame_log2n, guard_e'(frame_guard)));
endfunction

// holds the output for one symbol period from the last two beats of a frame
task automatic stall_at_frame_end(int frame, int clocks);
  bit boundary = 0;
  int log2n_f, guard_f, cons, data, frame_count, header_errors;
  lgn_model_frame_info(frame, log2n_f, guard_f, cons, data, frame_count, header_errors);
  while (!boundary && lgn_model_now() < lgn_model_queued_end()) begin
    @(posedge clk);
    boundary = env.board.current == frame && env.board.sym == data &&
        env.board.index >= env.board.count - 2;
  end
  if (!boundary) begin
    $display("stall: frame %0d end not seen, no boundary stall", frame);
    return;
  end
  env.monitor.hold = 1;
  $display("stall: output held for %0d clocks at the end of frame %0d, clock %0d", clocks, frame,
           clock_count);
  repeat (clocks) @(posedge clk);
  env.monitor.hold = 0;
endtask

// Constrained-random run, one scenario per seed. Frames hit by a step, a
// dropout or a slip, and the frame after each, may be lost. Every other frame
// must be delivered, and whatever is delivered must follow every beat rule.
task automatic test_random();
  lgn_tb_random_pkg::random_scenario scenario = drawn;
  int frames[$];
  bit excused[int];
  bit clean_limits;
  bit faded;
  longint end_sample;
  longint const_bits[3] = '{0, 0, 0};
  longint const_errors[3] = '{0, 0, 0};

  scenario.num_ant   = NUM_ANT;
  scenario.max_log2n = $clog2(N_MAX);
  if ($test$plusargs("long")) scenario.max_num_data = 128;
  if (!scenario.randomize()) begin
    fail("scenario randomization failed");
    return;
  end
  header_flips_only = 1'b0;
  random_run_coverage.sample();
  $display("scenario: %s", scenario.describe());

  // channel
  for (int ant = 0; ant < NUM_ANT; ant++) begin
    lgn_model_channel(ant, real'(scenario.snr_db), real'(scenario.level_db));
    lgn_model_clear_paths(ant);
    for (int p = 0; p < scenario.num_paths; p++) begin
      real shift = scenario.fading ? 0.0 : scenario.paths[ant][p].doppler_hz;
      lgn_model_add_path(ant, scenario.paths[ant][p].delay, scenario.paths[ant][p].gain_db,
                         scenario.paths[ant][p].phase, shift);
      if (scenario.fading && scenario.doppler_hz > 0)
        lgn_model_path_fading(ant, p, real'(scenario.doppler_hz));
      $display("path: antenna %0d delay %0d gain %.1f dB doppler %.0f Hz%s", ant,
               scenario.paths[ant][p].delay, scenario.paths[ant][p].gain_db, shift,
               scenario.fading ? " with fading" : "");
    end
  end
  lgn_model_cfo(real'(scenario.cfo_milli) / 1000.0 / real'(1 << scenario.log2n));
  if (scenario.clock_ppm != 0) lgn_model_clock_offset(real'(scenario.clock_ppm), 0);

  // receiver configuration
  log2n = scenario.log2n;
  guard = scenario.guard;
  iterations = scenario.iterations;
  time_interp = scenario.time_interp;
  configure(log2n, guard);
  if (log2n > 8) set_plateau(log2n);

  // output backpressure within the absorbed figure of the Interface section
  env.monitor.ready_duty = scenario.ready_duty;
  env.monitor.stall_max = period_clocks(log2n, guard);
  env.monitor.stall_gap = 10 * env.monitor.stall_max;
  env.monitor.stall_per_mille = scenario.stall_mode == lgn_tb_random_pkg::STALL_RANDOM ? 1 : 0;

  // frames
  add_lead_in();
  for (int f = 0; f < scenario.num_frames; f++) begin
    if (scenario.gap[f] > 0) lgn_model_add_gap(scenario.gap[f]);
    frames.push_back(lgn_model_add_frame(
                     log2n, guard, scenario.constellation[f], scenario.num_data[f], 0));
  end
  lgn_model_add_gap(1000);

  // steps, dropouts and slips land in a frame's data symbols
  for (int i = 0; i < scenario.num_impairments; i++) begin
    lgn_tb_random_pkg::impairment_t impairment = scenario.impairments[i];
    int frame = frames[impairment.frame];
    longint from = lgn_model_symbol_start(frame, 1);
    longint at = from + (lgn_model_frame_end(frame) - from) * impairment.offset_per_mille / 1000;
    // a step can cost lock, and the symbols of a holdover are erased
    if (impairment.kind == lgn_tb_random_pkg::IMPAIR_STEP) begin
      lgn_model_step(impairment.ant, at, real'(impairment.step_db));
      env.board.allow_erasure = 1;
      $display("impairment: step of %0d dB on antenna %0d at sample %0d (frame %0d)",
               impairment.step_db, impairment.ant, at, frame);
    end else if (impairment.kind == lgn_tb_random_pkg::IMPAIR_DROPOUT) begin
      lgn_model_dropout(impairment.ant, at, impairment.length);
      env.board.allow_erasure = 1;
      $display("impairment: dropout of %0d samples on antenna %0d at sample %0d (frame %0d)",
               impairment.length, impairment.ant, at, frame);
    end else begin
      // a slip spoils the rest of its frame, which may end in holdover or lost lock
      lgn_model_slip(at, impairment.length);
      env.board.allow_erasure = 1;
      env.board.allow_cut = 1;
      $display("impairment: slip of %0d samples at sample %0d (frame %0d)", impairment.length, at,
               frame);
    end
    excused[frame] = 1;
    if (impairment.frame + 1 < frames.size()) excused[frames[impairment.frame+1]] = 1;
  end
  foreach (frames[f]) begin
    drawn_constellation = scenario.constellation[f];
    drawn_num_data = scenario.num_data[f];
    drawn_impaired = excused.exists(frames[f]);
    random_frame_coverage.sample();
  end

  end_sample = lgn_model_queued_end();
  watchdog_clocks = clock_count + 3 * CLOCKS_PER_SAMPLE * end_sample + 1_000_000;
  fork
    track_frame_errors();
    if (scenario.stall_mode == lgn_tb_random_pkg::STALL_BOUNDARY)
      stall_at_frame_end(frames[scenario.stall_frame], period_clocks(log2n, guard));
  join_none
  run_traffic();

  // A fade of both antennas can take a preamble or a header at low SNR, and the
  // specification gives no detection rate on a fading channel.
  faded = scenario.fading && scenario.doppler_hz > 0 && scenario.snr_db < 20;
  check_delivery(1'b0);
  foreach (frames[f]) begin
    bit found = 0;
    foreach (env.board.delivered[d]) found |= env.board.delivered[d] == frames[f];
    if (!found && !excused.exists(frames[f]) && !faded)
      fail($sformatf("frame %0d not delivered", frames[f]));
    else if (!found) $display("note: frame %0d not delivered, not required", frames[f]);
  end

  // Bit error limits hold at 25 dB on static channels. Elsewhere the
  // specification sets no figure, and the errors are only reported.
  clean_limits = scenario.snr_db >= 25 && scenario.doppler_hz == 0;
  foreach (frames[f])
    if (frame_bits.exists(frames[f])) begin
      $display("frame %0d: constellation %0d L %0d, %0d bit errors in %0d bits%s", frames[f],
               scenario.constellation[f], scenario.num_data[f], frame_bit_errors[frames[f]],
               frame_bits[frames[f]], excused.exists(frames[f]) ? " (impaired)" : "");
      // A rate of one in five is far beyond what these channels give at 20 dB
      // or more, except for 64QAM under fast Doppler, for which the
      // specification sets no figure.
      if (!excused.exists(
              frames[f]
          ) && scenario.snr_db >= 20 && (scenario.constellation[f] < 2 || scenario.doppler_hz <= 200
              ) && 5 * frame_bit_errors[frames[f]] > frame_bits[frames[f]])
        fail($sformatf(
             "frame %0d: %0d bit errors in %0d bits",
             frames[f],
             frame_bit_errors[frames[f]],
             frame_bits[frames[f]]
             ));
      if (!excused.exists(frames[f])) begin
        const_bits[scenario.constellation[f]] += frame_bits[frames[f]];
        const_errors[scenario.constellation[f]] += frame_bit_errors[frames[f]];
      end
    end
  if (clean_limits)
    for (int c = 0; c < 3; c++)
      if (const_bits[c] > 0 && real'(const_errors[c]) > bit_error_limit(c) * real'(const_bits[c]))
        fail($sformatf(
             "constellation %0d: %0d bit errors in %0d bits of clean frames",
             c,
             const_errors[c],
             const_bits[c]
             ));
  // The freeze windows are placed from the transmitter's record with a
  // tolerance of G/8 + 16 samples for the receiver's timing. After a slip the
  // receiver's timing trails the record by the slip, and below 20 dB it can
  // sit anywhere in the guard, so the check is left out there.
  if (scenario.num_slips == 0 && scenario.snr_db >= 20) check_gain_freeze();
  check_counters();
endtask

// Static channel with independent noise per antenna, and the MER of the
// equalized points from the probe against ideal maximal-ratio combining.
task automatic test_combining();
  real snr[MAX_ANT] = '{20.0, 20.0};
  int num_paths[MAX_ANT] = '{1, 1};
  lgn_tb_random_pkg::path_t paths[MAX_ANT][lgn_tb_random_pkg::MAX_PATHS];
  lgn_tb_random_pkg::mer_meter meter = new();
  int two_path = 0;
  int measured[$];
  string probe_log;
  real ideal, plain_sum, mer, hard, ideal_hard;
  longint bits = 0;
  longint bit_errors = 0;
  int constellation;
  int value;

  if ($value$plusargs("snr0=%d", value)) snr[0] = real'(value);
  if ($value$plusargs("snr1=%d", value)) snr[1] = real'(value);
  void'($value$plusargs("paths=%d", two_path));
  two_path = two_path > 1;
  if (!$value$plusargs("mer_log=%s", probe_log)) begin
    fail("no +mer_log given, so the equalizer probe writes nothing");
    return;
  end

  // flat, or a second path at -6 dB, two samples late on antenna 0 and three on antenna 1
  for (int ant = 0; ant < MAX_ANT; ant++) begin
    paths[ant][0]  = '{0, 0.0, 0.0, 0.0};
    paths[ant][1]  = '{2 + ant, -6.0, 0.0, 0.0};
    num_paths[ant] = two_path ? 2 : 1;
  end
  for (int ant = 0; ant < NUM_ANT; ant++) begin
    lgn_model_channel(ant, snr[ant], -50.0);
    lgn_model_clear_paths(ant);
    for (int p = 0; p < num_paths[ant]; p++)
    lgn_model_add_path(ant, paths[ant][p].delay, paths[ant][p].gain_db, paths[ant][p].phase, 0.0);
  end
  lgn_model_cfo(0.0);
  if (log2n > 8) set_plateau(log2n);

  add_lead_in();
  for (int f = 0; f < num_frames; f++) begin
    lgn_model_add_gap(500);
    measured.push_back(lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(8), 0));
  end
  run_traffic();
  check_delivery(1'b1);
  check_counters();

  // a static channel at these SNRs never loses lock
  begin
    int count;
    bit ok;
    env.regs.read_counter(CNT_LOCK_LOSS, count, ok);
    if (!ok || count != 0) fail($sformatf("LOCK_LOSS counter %0d on a static channel", count));
    env.regs.read_counter(CNT_ERASED, count, ok);
    if (!ok || count != 0) fail($sformatf("ERASED counter %0d on a static channel", count));
  end

  if (!meter.measure(probe_log, env.board.delivered)) fail(meter.problem);
  if (meter.measured_carriers(measured) != meter.expected_carriers(measured))
    fail($sformatf(
         "probe log holds %0d data carriers of the measured frames, %0d sent",
         meter.measured_carriers(
             measured
         ),
         meter.expected_carriers(
             measured
         )
         ));
  ideal = lgn_tb_random_pkg::ideal_mrc_mer_db(log2n, NUM_ANT, snr, paths, num_paths);
  plain_sum = 0.0;
  for (int ant = 0; ant < NUM_ANT; ant++) plain_sum += 10.0 ** (snr[ant] / 10.0);
  plain_sum = 10.0 * $log10(plain_sum);
  mer = meter.mer_db(measured);
  foreach (measured[f])
    $display("combining: frame %0d mer %.2f dB", measured[f], meter.frame_mer_db(measured[f]));

  // hard decisions of the measured frames, all of one constellation
  foreach (measured[f]) begin
    int log2n_f, guard_f, cons, data, frame_count, header_errors;
    lgn_model_frame_info(measured[f], log2n_f, guard_f, cons, data, frame_count, header_errors);
    if (f == 0) constellation = cons;
    else if (cons != constellation) fail("combining frames of more than one constellation");
    if (env.board.frame_symbol_bits.exists(measured[f])) begin
      longint symbol_bits  [int] = env.board.frame_symbol_bits[measured[f]];
      longint symbol_errors[int] = env.board.frame_symbol_errors[measured[f]];
      foreach (symbol_bits[s]) begin
        bits += symbol_bits[s];
        if (symbol_errors.exists(s)) bit_errors += symbol_errors[s];
      end
    end
  end
  if (bits == 0) begin
    fail("no data bit delivered in the measured frames");
    return;
  end
  // Without an error the rate is taken as one error in all the bits, so the
  // figure is a lower bound.
  hard = lgn_tb_random_pkg::gaussian_snr_db(constellation,
                                            real'(bit_errors > 0 ? bit_errors : 1) / real'(bits));
  ideal_hard =
      lgn_tb_random_pkg::ideal_mrc_hard_db(log2n, NUM_ANT, snr, paths, num_paths, constellation);
  $display(
      "combining: N %0d %s snr %.0f/%.0f dB: mer %.2f dB, ideal combining %.2f dB (sum of branch snrs %.2f dB), difference %.2f dB",
      1 << log2n, two_path ? "two-path" : "flat", snr[0], NUM_ANT > 1 ? snr[1] : 0.0, mer, ideal,
      plain_sum, mer - ideal);
  $display(
      "combining: N %0d %s snr %.0f/%.0f dB: hard decisions %s%.2f dB (%0d bit errors in %0d bits), ideal combining %.2f dB, difference %.2f dB",
      1 << log2n, two_path ? "two-path" : "flat", snr[0], NUM_ANT > 1 ? snr[1] : 0.0,
      bit_errors > 0 ? "" : "over ", hard, bit_errors, bits, ideal_hard, hard - ideal_hard);
  if (hard < ideal_hard - 0.5)
    fail($sformatf("hard decisions %.2f dB, ideal combining %.2f dB", hard, ideal_hard));
endtask

// Antenna 1 goes 30 dB down, or off, from data symbol 4 of frame A to data
// symbol 12 of frame C, so frame B is received on antenna 0 alone.
task automatic test_deep_null();
  real snr[MAX_ANT] = '{20.0, 20.0};
  int num_paths[MAX_ANT] = '{1, 1};
  lgn_tb_random_pkg::path_t paths[MAX_ANT][lgn_tb_random_pkg::MAX_PATHS];
  lgn_tb_random_pkg::mer_meter meter = new();
  int frame_a, frame_b, frame_c;
  longint null_start, null_end;
  int null_frames[$];
  string probe_log;
  bit switched_off = $test$plusargs("null_off");
  real good_alone[MAX_ANT];
  real ideal, mer;
  int value;
  bit ok;
  bit done = 0;
  int lock_losses = 0;

  if (!$value$plusargs("mer_log=%s", probe_log)) begin
    fail("no +mer_log given, so the equalizer probe writes nothing");
    return;
  end
  for (int ant = 0; ant < MAX_ANT; ant++) paths[ant][0] = '{0, 0.0, 0.0, 0.0};
  for (int ant = 0; ant < NUM_ANT; ant++) begin
    lgn_model_channel(ant, snr[ant], -50.0);
    lgn_model_clear_paths(ant);
    lgn_model_add_path(ant, 0, 0.0, 0.0, 0.0);
  end
  lgn_model_cfo(0.0);

  add_lead_in();
  lgn_model_add_gap(500);
  frame_a = lgn_model_add_frame(log2n, guard, pick_const(), 24, 0);
  lgn_model_add_gap(500);
  frame_b = lgn_model_add_frame(log2n, guard, pick_const(), 16, 0);
  lgn_model_add_gap(500);
  frame_c = lgn_model_add_frame(log2n, guard, pick_const(), 24, 0);
  null_start = lgn_model_symbol_start(frame_a, 4);
  null_end = lgn_model_symbol_start(frame_c, 12);
  if (switched_off) lgn_model_dropout(1, null_start, null_end - null_start);
  else begin
    lgn_model_step(1, null_start, -30.0);
    lgn_model_step(1, null_end, 30.0);
  end
  $display("null: antenna 1 %s from sample %0d to %0d", switched_off ? "off" : "30 dB down",
           null_start, null_end);

  // the log is emptied as the frames arrive, so that no loss of lock is overwritten
  fork
    while (!done) begin
      int code, detail;
      bit read_ok;
      repeat (2000) @(posedge clk);
      do begin
        env.regs.read_event(code, detail, read_ok);
        if (read_ok && code == int'(EV_LOCK_LOSS)) lock_losses++;
      end while (read_ok && code != 15);
    end
  join_none
  run_traffic();
  done = 1;
  repeat (2100) @(posedge clk);

  // the bit error limits hold at 25 dB, so the errors at 20 dB are only reported
  check_delivery(1'b1);
  check_gain_freeze();
  check_counters();
  if (env.board.erasures > 0) fail($sformatf("%0d erased beats", env.board.erasures));
  env.regs.read_counter(CNT_ERASED, value, ok);
  if (!ok || value != 0) fail($sformatf("ERASED counter %0d", value));
  env.regs.read_counter(CNT_LOCK_LOSS, value, ok);
  if (!ok || value != 0) fail($sformatf("LOCK_LOSS counter %0d", value));
  if (lock_losses > 0) fail($sformatf("%0d loss-of-lock events", lock_losses));

  // MER of frame B, which lies whole within the null
  if (!meter.measure(probe_log, env.board.delivered)) fail(meter.problem);
  null_frames.push_back(frame_b);
  ideal = lgn_tb_random_pkg::ideal_mrc_mer_db(log2n, 1, snr, paths, num_paths);
  mer   = meter.mer_db(null_frames);
  $display("null: frame %0d on antenna 0 alone: mer %.2f dB, antenna 0 alone ideally %.2f dB",
           frame_b, mer, ideal);
  foreach (env.board.delivered[d])
    $display(
        "null: frame %0d mer %.2f dB",
        env.board.delivered[d],
        meter.frame_mer_db(
            env.board.delivered[d]
        )
    );
  if (mer < ideal - 0.5)
    fail($sformatf("mer %.2f dB in the null, antenna 0 alone ideally %.2f dB", mer, ideal));
endtask

// Several frames of each constellation at the build's largest size, with
// re-estimation passes, under the full scoreboard.
task automatic test_build_traffic();
  if (log2n > 8) set_plateau(log2n);
  add_lead_in();
  for (int repeat_count = 0; repeat_count < 2; repeat_count++)
    for (int c = 0; c < 3; c++)
      void'(lgn_model_add_frame(log2n, guard, c, $urandom_range(2, 6), 0));
  run_traffic();
  check_delivery(1'b1);
  check_bit_errors();
  check_gain_freeze();
  check_counters();
endtask

// the first gain update of each antenna after the given radio clock loads INIT_GAIN
function automatic void check_init_gain(longint after_cycle, string which);
  int expected = int'(lgn_cofdm_regs_pkg::LGN_AGC_TIMING_RESET[
      lgn_cofdm_regs_pkg::LGN_AGC_TIMING_INIT_GAIN_LSB+:lgn_cofdm_regs_pkg::LGN_AGC_TIMING_INIT_GAIN_WIDTH]);
  for (int ant = 0; ant < NUM_ANT; ant++) begin
    bit found = 0;
    foreach (env.radio.gain_events[e])
    if (!found && env.radio.gain_events[e].ant == ant && env.radio.gain_events[e].cycle > after_cycle) begin
      found = 1;
      if (env.radio.gain_events[e].code != expected)
        fail($sformatf(
             "%s: first gain code on antenna %0d is %0d, INIT_GAIN is %0d",
             which,
             ant,
             env.radio.gain_events[e].code,
             expected
             ));
    end
    if (!found) fail($sformatf("%s: no gain update on antenna %0d", which, ant));
  end
endfunction

// An access started one clock before its setup clock completes after the
// setup clock, the wait state and the completing clock.
localparam int APB_CALL_CLOCKS = 4;

// Interface, Resets: rising edges from the rise of rst_n to the end of the reset
localparam int RESET_RELEASE_EDGES = 3;

// Checks the first clock after a reset ends, at the falling edge before the
// rising edge that samples it: every input stream that presents a sample
// must have it taken, and the output must be taking beats.
function automatic void check_first_clock(string which);
  for (int ant = 0; ant < NUM_ANT; ant++) begin
    if (in_if.tvalid[ant] !== 1'b1)
      fail($sformatf("%s: no sample presented on input %0d", which, ant));
    else if (in_if.tready[ant] !== 1'b1)
      fail($sformatf("%s: input %0d sample not taken in the first clock", which, ant));
  end
  if (out_if.tready !== 1'b1) fail($sformatf("%s: output not ready in the first clock", which));
endfunction

// A hardware reset in a data symbol, then an APB write, an input sample on
// each stream and a ready output in the first clock after the reset ends.
// A second reset in the next frame is followed by an APB read.
task automatic test_reset_hardware();
  int first, second;
  logic [APB_DATA_W-1:0] value;
  logic [APB_DATA_W-1:0] expected;
  int count;
  bit ok;
  longint release_cycles[2];
  env.monitor.ready_duty = 100;
  env.monitor.stall_per_mille = 0;
  add_lead_in();
  first = lgn_model_add_frame(log2n, guard, pick_const(), 6, 0);
  lgn_model_add_gap(3000);
  second = lgn_model_add_frame(log2n, guard, pick_const(), 6, 0);
  lgn_model_add_gap(3000);
  void'(lgn_model_add_frame(log2n, guard, pick_const(), 3, 0));
  lgn_model_add_gap(500);
  void'(lgn_model_add_frame(log2n, guard, pick_const(), 2, 0));

  for (int round = 0; round < 2; round++) begin
    int frame = round == 0 ? first : second;
    int hold_clocks = $urandom_range(12, 40);
    longint start_clock;
    env.wait_samples(lgn_model_symbol_start(frame, 3) + $urandom_range(0, 200));

    // reset values while rst_n is low
    @(posedge clk);
    ctl.rst_n <= 1'b0;
    repeat (hold_clocks) begin
      @(negedge clk);
      if (in_if.tready[NUM_ANT-1:0] !== '0 || out_if.tvalid !== 1'b0 || in_if.gain_update[NUM_ANT-1:0] !== '0 ||
          apb_if.pready !== 1'b0 || ctl.irq !== 1'b0)
        fail("an output is active during the hardware reset");
      for (int ant = 0; ant < NUM_ANT; ant++)
      if (in_if.gain_code[ant] !== '0) fail("gain code not 0 during the hardware reset");
    end

    // Rst_n rises after edge 0 and the reset ends at edge 3, so edge 4 samples the first clock.
    // Until then every output keeps its reset value.
    @(posedge clk);
    env.board.hardware_reset();
    ctl.rst_n <= 1'b1;
    env.last_reset_sample = lgn_model_now();
    release_cycles[round] = env.radio.cycle;
    fork
      repeat (RESET_RELEASE_EDGES) begin
        @(negedge clk);
        if (in_if.tready[NUM_ANT-1:0] !== '0 || out_if.tvalid !== 1'b0 ||
            in_if.gain_update[NUM_ANT-1:0] !== '0 || apb_if.pready !== 1'b0)
          fail("an output left its reset value before the reset ended");
      end
    join_none
    repeat (RESET_RELEASE_EDGES - 1) @(posedge clk);
    start_clock = clock_count;
    fork
      begin
        @(negedge clk);
        @(negedge clk);
        check_first_clock("hardware reset");
      end
    join_none
    if (round == 0) begin
      expected = env.regs.cfg_word(log2n, guard, iterations, time_interp);
      env.apb.write(TB_REG_CFG, expected, ok);
      if (!ok || clock_count - start_clock != APB_CALL_CLOCKS)
        fail($sformatf(
             "write in the first clock after the hardware reset: ok %0d in %0d clocks",
             ok,
             clock_count - start_clock
             ));
      env.regs.read_cfg(value, ok);
      if (!ok || value != expected)
        fail($sformatf("FRAME reads 0x%08h, wrote 0x%08h", value, expected));
      env.apb.read(TB_REG_HDR_STATUS, value, ok);
      if (!ok || value != '0) fail($sformatf("HDR_STATUS 0x%08h after the hardware reset", value));
      env.regs.read_counter(CNT_FRAME_OUT, count, ok);
      if (!ok || count != 0) fail($sformatf("FRAME_OUT %0d after the hardware reset", count));
    end else begin
      env.apb.read(TB_REG_ID, value, ok);
      if (!ok || value != TB_ID_VALUE || clock_count - start_clock != APB_CALL_CLOCKS)
        fail($sformatf(
             "ID read in the first clock after the hardware reset: 0x%08h, ok %0d in %0d clocks",
             value,
             ok,
             clock_count - start_clock
             ));
      env.regs.read_cfg(value, ok);
      if (!ok || value != lgn_cofdm_regs_pkg::LGN_FRAME_RESET)
        fail($sformatf("FRAME reads 0x%08h after the hardware reset", value));
    end
    configure(log2n, guard);
  end

  run_traffic();
  check_delivery(1'b1);
  check_bit_errors();
  check_init_gain(release_cycles[0], "first hardware reset");
  check_init_gain(release_cycles[1], "second hardware reset");
  if (env.board.delivered.size() < 3)
    fail($sformatf("%0d frames delivered", env.board.delivered.size()));
endtask

// A datapath reset in a data symbol with the output flowing. The input is
// paused before it, and resumed in the first clock of the clear so that
// each stream presents a sample in the first clock after the clear.
task automatic test_reset_datapath();
  int frame;
  logic [APB_DATA_W-1:0] value;
  logic [APB_DATA_W-1:0] expected;
  int counters_before[int];
  int count;
  bit ok;
  bit watch_done = 0;
  bit clear_seen = 0;
  longint clear_cycle = 0;
  int low_clocks = 0;
  longint access_clocks = -1;
  logic [APB_DATA_W-1:0] id;
  bit read_ok;
  int closing_before;
  env.monitor.ready_duty = 100;
  env.monitor.stall_per_mille = 0;
  env.board.allow_cut = 1;
  add_lead_in();
  frame = lgn_model_add_frame(log2n, guard, pick_const(), 8, 0);
  lgn_model_add_gap(2000);
  void'(lgn_model_add_frame(log2n, guard, pick_const(), 3, 0));
  lgn_model_add_gap(500);
  void'(lgn_model_add_frame(log2n, guard, pick_const(), 2, 0));

  while (!(env.board.current == frame && env.board.sym == 2) &&
         lgn_model_now() < lgn_model_frame_end(
      frame
  ) + 20_000)
    @(posedge clk);
  if (env.board.current != frame) fail("frame for the datapath reset not reached");
  closing_before = env.board.cut_frames.size();
  for (int i = 0; i < int'(NUM_COUNTERS); i++) begin
    env.regs.read_counter(counter_e'(i), count, ok);
    counters_before[i] = count;
  end

  // the pause leaves more than eight clocks between samples, so the skew can change
  env.radio.running = 0;
  repeat (24) @(posedge clk);
  env.radio.skew_fixed = 0;

  // The watcher runs at falling edges. The clear is first seen before its
  // first clock X1, the read is started before X2 so that its setup phase
  // falls in X3, the first clock after the clear.
  fork
    begin
      int waited = 0;
      while (in_if.tready[0] === 1'b1 && waited < 100_000) begin
        @(negedge clk);
        waited++;
      end
      clear_seen  = waited < 100_000;
      clear_cycle = env.radio.cycle;
      if (clear_seen) begin
        env.radio.running = 1;
        env.radio.resume_now = 1;
        low_clocks = 1;
        @(negedge clk);
        if (in_if.tready[0] !== 1'b1) low_clocks++;
        fork
          begin
            longint start_clock = clock_count;
            env.apb.read(TB_REG_ID, id, read_ok);
            access_clocks = clock_count - start_clock;
          end
        join_none
        @(negedge clk);
        check_first_clock("datapath reset");
        while (in_if.tready[0] !== 1'b1 && low_clocks < 100) begin
          low_clocks++;
          @(negedge clk);
        end
      end
      watch_done = 1;
    end
  join_none

  env.regs.datapath_reset(ok);
  if (!ok) fail($sformatf("datapath reset write failed (%s)", env.apb.last_error));
  while (!watch_done || clear_seen && access_clocks < 0) @(posedge clk);
  if (!clear_seen) fail("no clear seen after the datapath reset");
  else begin
    if (low_clocks != 2) fail($sformatf("input ready low for %0d clocks in the clear", low_clocks));
    if (!read_ok || id != TB_ID_VALUE || access_clocks != APB_CALL_CLOCKS - 1)
      fail($sformatf(
           "ID read in the first clock after the clear: 0x%08h, ok %0d in %0d clocks",
           id,
           read_ok,
           access_clocks
           ));
  end
  if (env.board.cut_frames.size() != closing_before + 1)
    fail("frame not closed by one closing beat after the datapath reset");

  // registers and counters are kept
  expected = env.regs.cfg_word(log2n, guard, iterations, time_interp);
  env.regs.read_cfg(value, ok);
  if (!ok || value != expected)
    fail($sformatf("FRAME reads 0x%08h after the datapath reset", value));
  for (int i = 0; i < int'(NUM_COUNTERS); i++) begin
    env.regs.read_counter(counter_e'(i), count, ok);
    if (!ok || count < counters_before[i])
      fail(
          $sformatf(
          "counter %0d reads %0d after the datapath reset, %0d before", i, count, counters_before[i]
          ));
  end

  run_traffic();
  check_delivery(1'b0);
  check_bit_errors();
  if (clear_seen) check_init_gain(clear_cycle, "datapath reset");
  if (env.board.delivered.size() < 3)
    fail($sformatf(
         "%0d frames delivered, the warm-up frame and two after the reset required",
         env.board.delivered.size()
         ));
endtask

// From the simulator's random start, a hardware reset with no input at all for
// +idle_clocks clocks (4,000 unless given), then a frame. The receiver must sit
// idle without a failed assertion and then deliver the frame. The first clock
// edges after the random start overwrite the halves check's unreset result
// with a consistent one, so with +halves_state a second reset leaves it at
// whole and not known, a start state that no reset clears.
task automatic test_idle_start();
  int idle_clocks = 4000;
  void'($value$plusargs("idle_clocks=%d", idle_clocks));
  if (env.radio.accepted[0] != 0) fail("input accepted before the idle span");
  if ($test$plusargs("halves_state")) begin
    ctl.rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    force dut.u_preamble_detector.u_halves.result_whole = 1'b1;
    force dut.u_preamble_detector.u_halves.result_known = 1'b0;
    @(posedge clk);
    release dut.u_preamble_detector.u_halves.result_whole;
    release dut.u_preamble_detector.u_halves.result_known;
    repeat (15) @(posedge clk);
    env.board.hardware_reset();
    ctl.rst_n <= 1'b1;
    env.last_reset_sample = lgn_model_now();
    configure(log2n, guard);
  end
  repeat (idle_clocks) @(posedge clk);
  env.radio.running = 1;
  env.radio.resume_now = 1;
  add_lead_in();
  queue_frames(1, 3);
  run_traffic();
  check_delivery(1'b1);
  check_bit_errors();
  check_counters();
endtask

task automatic run_random_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 6) == "random_") test_random();
  else if (test_name.substr(0, 9) == "combining_") test_combining();
  else if (test_name.substr(0, 9) == "deep_null_") test_deep_null();
  else if (test_name.substr(0, 13) == "build_traffic_") test_build_traffic();
  else if (test_name == "reset_hardware") test_reset_hardware();
  else if (test_name == "reset_datapath") test_reset_datapath();
  else if (test_name.substr(0, 9) == "idle_start") test_idle_start();
  else handled = 1'b0;
endtask
