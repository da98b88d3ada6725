// acquisition and sampling-clock runs, included in tb_top

// A sampling-clock offset of +sco_ppm over the whole run, and a frame of 255
// data symbols: every carrier delivered, no erasure and no loss of lock.
task automatic test_sco();
  int ppm = 0;
  int frame_f, frame_b;
  int required[$];
  int value;
  bit ok;
  longint quarter_bits[4] = '{0, 0, 0, 0};
  longint quarter_errors[4] = '{0, 0, 0, 0};
  string line = "";
  void'($value$plusargs("sco_ppm=%d", ppm));
  lgn_model_clock_offset(real'(ppm), lgn_model_now());
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 255, 0);
  lgn_model_add_gap(600);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  // bit errors by quarter of the long frame show a window left behind
  for (int s = 1; s <= 255; s++) begin
    quarter_bits[(s-1)/64] += env.board.frame_symbol_bits[frame_f][s];
    quarter_errors[(s-1)/64] += env.board.frame_symbol_errors[frame_f][s];
  end
  foreach (quarter_bits[q])
    line = {line, $sformatf(" %0d/%0d", quarter_errors[q], quarter_bits[q])};
  $display("sco: %0d ppm at N = %0d, bit errors by quarter of the frame:%s, events%s", ppm,
           1 << log2n, line, event_codes());

  if (lock_flag_clocks.size() != 0) fail($sformatf("lock lost with a %0d ppm clock offset", ppm));
  env.regs.read_counter(CNT_LOCK_LOSS, value, ok);
  if (!ok || value != 0) fail($sformatf("LOCK_LOSS counter %0d", value));
  required = '{frame_f, frame_b};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0);
endtask

// The preamble of each frame is reshaped so that the detector's coarse
// position lands +coarse_error samples from its unbiased place (negative is
// early). Each frame follows silence, which makes the position a further
// N (t - t^2) / 4 samples early for a threshold t. The frames must be
// acquired with their correct timing.
function automatic int reach_extension(int size, int target_error);
  real t = (NUM_ANT == 1 ? 77.0 : 51.0) / 256.0;
  real bias = real'(size) * (t - t * t) / 4.0;
  return int'($floor(-2.0 * (real'(target_error) + bias) + 0.5));
endfunction

// the latest coarse position that silencing the cyclic prefix can place
function automatic int reach_latest(int size, int prefix);
  real t = (NUM_ANT == 1 ? 77.0 : 51.0) / 256.0;
  return int'($floor(real'(prefix) / 2.0 - real'(size) * (t - t * t) / 4.0));
endfunction

task automatic test_xcorr_reach();
  int target_error = 0;
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int extension;
  int frames[$];
  int value;
  bit ok;
  void'($value$plusargs("coarse_error=%d", target_error));
  extension = reach_extension(size, target_error);
  $display("reach: N %0d guard %0d coarse error %0d samples, preamble extension %0d", size, guard,
           target_error, extension);
  if (-extension > prefix)
    fail($sformatf(
         "a coarse error of %0d samples needs %0d samples of the preamble silenced, past what the stimulus can place",
         target_error,
         -extension
         ));

  add_lead_in();
  for (int f = 0; f < 3; f++) begin
    lgn_model_add_gap(1500);
    lgn_model_preamble_extension(extension);
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0));
  end
  run_traffic();
  check_frames_whole(frames);
  check_output_clean();
  check_bit_errors();
  check_counters();
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value != 0) fail($sformatf("FALSE_ALARM counter %0d with clean preambles", value));
endtask

// Constrained-random acquisition: CFO over the full range, a random delay
// profile and a random coarse timing error per frame, on the run's seed
task automatic test_acq_random();
  int size = 1 << log2n;
  int early_limit = size >= 1024 ? 63 : 55;
  int late_limit = size >= 1024 ? 32 : 40;
  int frames[$];
  int value;
  bit ok;
  string line = "";
  void'($value$plusargs("early_limit=%d", early_limit));
  void'($value$plusargs("late_limit=%d", late_limit));

  // the run's channel drawn again: CFO up to 15.75 spacings, an echo within half the guard
  env.channel.max_cfo_milli = 15_750;
  env.channel.max_echo = guard_len(size, guard_e'(guard)) / 2;
  env.channel.max_echo_db = -3;
  if (!env.channel.randomize()) fail("channel randomization failed");
  env.channel.apply(NUM_ANT, log2n);
  $display("cfo random: N %0d, %s", size, env.channel.describe());
  if (late_limit > reach_latest(size, guard_len(size, guard_e'(guard))))
    late_limit = reach_latest(size, guard_len(size, guard_e'(guard)));
  add_lead_in();
  for (int f = 0; f < num_frames; f++) begin
    int target_error = $urandom_range(0, early_limit + late_limit) - early_limit;
    lgn_model_add_gap($urandom_range(800, 2000));
    lgn_model_preamble_extension(reach_extension(size, target_error));
    frames.push_back(lgn_model_add_frame(log2n, guard, pick_const(), pick_num_data(4), 0));
    line = {line, $sformatf(" %0d", target_error)};
  end
  $display("cfo random: coarse errors%s", line);
  run_traffic();
  check_frames_whole(frames);
  check_output_clean();
  check_bit_errors();
  check_counters();
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value != 0) fail($sformatf("FALSE_ALARM counter %0d with clean preambles", value));
  env.regs.read_counter(CNT_HDR_FAIL, value, ok);
  if (!ok || value != 0) fail($sformatf("HDR_FAIL counter %0d with clean headers", value));
  env.regs.read_counter(CNT_HDR_OK, value, ok);
  if (!ok || value != num_frames + 1)
    fail($sformatf("HDR_OK counter %0d for %0d frames and the warm-up", value, num_frames));
endtask

task automatic run_acq_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 3) == "sco_") test_sco();
  else if (test_name.substr(0, 11) == "xcorr_reach_") test_xcorr_reach();
  else if (test_name.substr(0, 10) == "acq_random_") test_acq_random();
  else handled = 1'b0;
endtask
