// level steps in the acquisition, zeros over a window's end and their false-flag guards,
// included in tb_top after the gap tests

// sent data symbols of the frame whose bits are not all right, or with confident_only
// those with a wrong bit at |LLR| >= 20; each fails the run when report is set
function automatic int level_wrong_symbols(int frame, int data_symbols, bit confident_only,
                                           bit report);
  int count = 0;
  for (int s = 1; s <= data_symbols; s++)
    if (!was_erased(frame, s) && symbol_errors(frame, s, confident_only) != 0) begin
      count++;
      if (report) fail($sformatf("frame %0d data symbol %0d sent with %0d bit errors, %0d of them at |LLR| >= %0d",
                     frame, s, symbol_errors(frame, s, 1'b0), symbol_errors(frame, s, 1'b1),
                     env.board.confident_llr));
    end
  return count;
endfunction

function automatic int level_erased_count(const ref int frames[$], input int data_symbols);
  int count = 0;
  foreach (frames[i]) for (int s = 1; s <= data_symbols; s++) count += was_erased(frames[i], s);
  return count;
endfunction

// a clean frame after the others, delivered whole and without a wrong bit
task automatic level_check_last(int frame, int data_symbols);
  int required[$] = '{frame};
  check_frames_whole(required);
  for (int s = 1; s <= data_symbols; s++)
    if (was_erased(frame, s) || symbol_errors(frame, s, 1'b0) != 0)
      fail($sformatf("clean frame %0d data symbol %0d erased or with %0d bit errors", frame, s,
                     symbol_errors(frame, s, 1'b0)));
endtask

// Frames (+frames, 4) of six 16QAM or 64QAM data symbols, 400 to 500 samples
// apart, on a static path at +snr per antenna. In each frame the whole input,
// signal and noise together, steps by +step_db (drawn from -10, -7, +6 and
// +12 dB when absent) at a random sample from the preamble's useful part to
// the end of the signaling symbol, or at +step_at samples after the start of
// the preamble's useful part, and steps back at the frame's end. Every data
// symbol must be erased or sent without a wrong bit, and every frame must end.
task automatic test_acquisition_step();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int data_symbols = 6;
  int count = 4;
  int choices[4] = '{-10, -7, 6, 12};
  int fixed_db = 0;
  int fixed_at = -1;
  bit has_db;
  int frames[$];
  int frame_last;
  int wrong = 0;
  int confident = 0;

  void'($value$plusargs("frames=%d", count));
  has_db = $value$plusargs("step_db=%d", fixed_db);
  void'($value$plusargs("step_at=%d", fixed_at));
  env.monitor.stall_per_mille = 0;
  gap_channel(-50.0);

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    int constellation = $urandom_range(0, 1) ? int'(CONST_64QAM) : int'(CONST_16QAM);
    lgn_model_add_gap($urandom_range(400, 500));
    frames.push_back(lgn_model_add_frame(log2n, guard, constellation, data_symbols, 0));
  end
  lgn_model_add_gap(1000);
  frame_last = lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 4, 0);

  foreach (frames[i]) begin
    longint useful = lgn_model_symbol_start(frames[i], -1) + prefix;
    longint signaling_end = lgn_model_symbol_start(frames[i], 1);
    int offset = fixed_at >= 0 ? fixed_at : $urandom_range(0, int'(signaling_end - useful) - 1);
    int step_db = has_db ? fixed_db : choices[$urandom_range(0, 3)];
    for (int a = 0; a < NUM_ANT; a++) begin
      lgn_model_level_step(a, useful + offset, real'(step_db));
      lgn_model_level_step(a, lgn_model_frame_end(frames[i]), -real'(step_db));
    end
    for (int s = 1; s <= data_symbols; s++) env.board.may_erase[frames[i]][s] = 1'b1;
    // the signaling symbol may be hit by the step and corrected
    header_corrected_free[frames[i]] = 1'b1;
    $display("level: frame %0d steps by %0d dB at u + %0d (signaling symbol ends at u + %0d)",
             frames[i], step_db, offset, signaling_end - useful);
  end

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) begin
    check_frame_ended(frames[i]);
    wrong += level_wrong_symbols(frames[i], data_symbols, 1'b0, 1'b1);
    confident += level_wrong_symbols(frames[i], data_symbols, 1'b1, 1'b0);
    $display("level: frame %0d bit errors by symbol (all/confident)%s", frames[i],
             symbol_errors_line(frames[i], data_symbols));
  end
  $display("level: %0d sent symbols with wrong bits, %0d with a wrong bit at |LLR| >= %0d, %0d erased",
           wrong, confident, env.board.confident_llr, level_erased_count(frames, data_symbols));
  level_check_last(frame_last, 4);
  check_output_clean();
  check_lock_counters(0, 0);
endtask

// Frames (+frames, 3) of six 16QAM or 64QAM data symbols on a static path at
// +snr, each with +zeros_len zeros (200) on every antenna that start
// +zeros_before samples (6 to 20 when absent) before the end of the FFT
// window of data symbol 2, 3 or 4 (+zeros_symbol). A data symbol sent
// unerased may carry no wrong bit at |LLR| >= 20.
task automatic test_window_end_zeros();
  int size = 1 << log2n;
  int data_symbols = 6;
  int count = 3;
  int length = 200;
  int fixed_before = 0;
  int fixed_symbol = 0;
  int frames[$];
  int frame_last;
  int failing = 0;

  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("zeros_len=%d", length));
  void'($value$plusargs("zeros_before=%d", fixed_before));
  void'($value$plusargs("zeros_symbol=%d", fixed_symbol));
  env.monitor.stall_per_mille = 0;
  gap_channel(-50.0);

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    int constellation = fixed_const >= 0 ? fixed_const : ($urandom_range(0, 1) ?
        int'(CONST_64QAM) : int'(CONST_16QAM));
    lgn_model_add_gap(2000);
    frames.push_back(lgn_model_add_frame(log2n, guard, constellation, data_symbols, 0));
  end
  lgn_model_add_gap(2000);
  frame_last = lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 4, 0);

  foreach (frames[i]) begin
    int target = fixed_symbol > 0 ? fixed_symbol : $urandom_range(2, 4);
    int lead = fixed_before > 0 ? fixed_before : $urandom_range(6, 20);
    lgn_model_zeros(window_start(frames[i], target) + size - lead, length);
    for (int s = 1; s <= data_symbols; s++) env.board.may_erase[frames[i]][s] = 1'b1;
    env.board.may_lose_lock[frames[i]] = 1'b1;
    $display("level: frame %0d %0d zeros from %0d samples before the end of data symbol %0d's window",
             frames[i], length, lead, target);
  end

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) begin
    int bad;
    check_frame_ended(frames[i]);
    bad = level_wrong_symbols(frames[i], data_symbols, 1'b1, 1'b1);
    failing += bad > 0;
    $display("level: frame %0d bit errors by symbol (all/confident)%s%s", frames[i],
             symbol_errors_line(frames[i], data_symbols), bad > 0 ? " FAILING" : "");
  end
  $display("level: %0d of %0d frames with a sent symbol carrying a confident wrong bit", failing,
           count);
  level_check_last(frame_last, 4);
  check_output_clean();
  check_lock_counters(0, -1);
endtask

// Frames (+frames, 3) of six 64QAM data symbols on a static path at +snr,
// each with a run of 100 to 200 zeros (+zeros_len fixes it) on one antenna
// alone (+zeros_ant, else drawn) inside the FFT window of data symbol 2 to 5,
// while the other antenna carries signal. A data symbol sent unerased may
// carry no wrong bit at |LLR| >= 20, and the lock is kept.
task automatic test_one_ant_zeros();
  int size = 1 << log2n;
  int data_symbols = 6;
  int count = 3;
  int fixed_length = 0;
  int fixed_ant = -1;
  int frames[$];
  int frame_last;
  int failing = 0;

  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("zeros_len=%d", fixed_length));
  void'($value$plusargs("zeros_ant=%d", fixed_ant));
  env.monitor.stall_per_mille = 0;
  gap_channel(-50.0);

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    lgn_model_add_gap(2000);
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), data_symbols, 0));
  end
  lgn_model_add_gap(2000);
  frame_last = lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 4, 0);

  foreach (frames[i]) begin
    int target = $urandom_range(2, 5);
    int length = fixed_length > 0 ? fixed_length : $urandom_range(100, 200);
    int ant = fixed_ant >= 0 ? fixed_ant : $urandom_range(0, NUM_ANT - 1);
    int offset = $urandom_range(0, size - length);
    lgn_model_zeros_ant(ant, window_start(frames[i], target) + offset, length);
    for (int s = 1; s <= data_symbols; s++) env.board.may_erase[frames[i]][s] = 1'b1;
    $display("level: frame %0d antenna %0d %0d zeros from window offset %0d of data symbol %0d",
             frames[i], ant, length, offset, target);
  end

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) begin
    int bad;
    check_frame_ended(frames[i]);
    bad = level_wrong_symbols(frames[i], data_symbols, 1'b1, 1'b1);
    failing += bad > 0;
    $display("level: frame %0d bit errors by symbol (all/confident)%s%s", frames[i],
             symbol_errors_line(frames[i], data_symbols), bad > 0 ? " FAILING" : "");
  end
  $display("level: %0d of %0d frames with a sent symbol carrying a confident wrong bit", failing,
           count);
  level_check_last(frame_last, 4);
  check_output_clean();
  check_lock_counters(0, 0);
endtask

// Frames (+frames, 3) of six 64QAM data symbols at +snr and +level with no
// impairment, on a static path or with +fade_hz a flat Rayleigh fade of that
// Doppler on each antenna. At most +erased_max data symbols (0) may be erased
// and exactly +lock_losses losses of lock (0) may be declared, the figures of
// the design before the level and gap rules, and every frame must be delivered
// whole. A static run may have no wrong bit.
task automatic test_level_guard();
  int data_symbols = 6;
  int count = 3;
  int fade_hz = 0;
  int erased_max = 0;
  int losses = 0;
  int frames[$];
  int erased;

  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("fade_hz=%d", fade_hz));
  void'($value$plusargs("erased_max=%d", erased_max));
  void'($value$plusargs("lock_losses=%d", losses));
  env.monitor.stall_per_mille = 0;
  gap_channel(real'(env.channel.level_db));
  if (fade_hz > 0) for (int a = 0; a < NUM_ANT; a++) lgn_model_path_fading(a, 0, real'(fade_hz));

  // the AGC settles on the noise before the first frame
  lgn_model_add_gap(20_000);
  add_lead_in();
  for (int f = 0; f < count; f++) begin
    lgn_model_add_gap(1000);
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), data_symbols, 0));
    if (erased_max > 0)
      for (int s = 1; s <= data_symbols; s++) env.board.may_erase[frames[f]][s] = 1'b1;
  end
  lgn_model_add_gap(1000);

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  erased = level_erased_count(frames, data_symbols);
  foreach (frames[i])
    $display("level: frame %0d bit errors by symbol (all/confident)%s", frames[i],
             symbol_errors_line(frames[i], data_symbols));
  $display("level: %0d data symbols erased, at most %0d allowed, gain codes at the end %0d %0d",
           erased, erased_max, in_if.gain_code[0], in_if.gain_code[NUM_ANT-1]);
  if (erased > erased_max)
    fail($sformatf("%0d data symbols erased, the design before the rules erased %0d", erased,
                   erased_max));
  check_frames_whole(frames);
  if (fade_hz == 0) foreach (frames[i]) void'(level_wrong_symbols(frames[i], data_symbols, 1'b0, 1'b1));
  check_output_clean();
  check_lock_counters(0, losses);
endtask

task automatic run_level_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 16) == "acquisition_step_") test_acquisition_step();
  else if (test_name.substr(0, 16) == "window_end_zeros_") test_window_end_zeros();
  else if (test_name.substr(0, 11) == "level_guard_") test_level_guard();
  else if (test_name.substr(0, 13) == "one_ant_zeros_") test_one_ant_zeros();
  else handled = 1'b0;
endtask
