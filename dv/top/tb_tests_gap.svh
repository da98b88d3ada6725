// gap check of data symbol windows, included in tb_top after the zeros tests

// a static single path at +snr on every antenna, at a level in dB
task automatic gap_channel(real level_db);
  for (int a = 0; a < NUM_ANT; a++) begin
    lgn_model_channel(a, real'(env.channel.snr_db), level_db);
    lgn_model_clear_paths(a);
    lgn_model_add_path(a, 0, 0.0, 0.0, 0.0);
  end
  lgn_model_cfo(0.0);
endtask

// Every data symbol of the frame is erased exactly when it is listed, and a
// symbol that is sent carries no wrong bit at |LLR| >= 20.
function automatic void gap_check_frame(int frame, int data_symbols, const ref int erased[$]);
  int expected[int];
  foreach (erased[i]) expected[erased[i]] = 1;
  check_frame_ended(frame);
  for (int s = 1; s <= data_symbols; s++)
    if (expected.exists(s) && !was_erased(frame, s))
      fail($sformatf("frame %0d data symbol %0d holds a gap and was sent as data", frame, s));
  void'(check_confident(frame, data_symbols, 0));
  $display("gap: frame %0d bit errors by symbol (all/confident)%s", frame,
           symbol_errors_line(frame, data_symbols));
endfunction

task automatic gap_check_erased_count(int expected);
  int value;
  bit ok;
  env.regs.read_counter(CNT_ERASED, value, ok);
  if (!ok || value != expected) fail($sformatf("ERASED counter %0d, expected %0d", value, expected));
endtask

// Frames of 64QAM (+frames, 3 by default), each with one run of +gap_len
// zeros (20) on every antenna centred in the window of one data symbol, 2, 3,
// 4 and so on. That symbol alone is erased.
task automatic test_gap_middle();
  int size = 1 << log2n;
  int data_symbols = 6;
  int length = 20;
  int count = 3;
  int frames[$];
  int targets[$];
  int frame_last;

  void'($value$plusargs("gap_len=%d", length));
  void'($value$plusargs("frames=%d", count));
  env.monitor.stall_per_mille = 0;
  gap_channel(-50.0);

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    int target = 2 + f % (data_symbols - 2);
    longint start;
    lgn_model_add_gap(1000);
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), data_symbols, 0));
    start = window_start(frames[f], target) + size / 2 - length / 2;
    lgn_model_zeros(start, length);
    targets.push_back(target);
    env.board.may_erase[frames[f]][target] = 1'b1;
    $display("gap: frame %0d %0d zeros from window offset %0d of data symbol %0d", frames[f],
             length, size / 2 - length / 2, target);
  end
  lgn_model_add_gap(1000);
  frame_last = lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 4, 0);

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) begin
    int erased[$] = '{targets[i]};
    gap_check_frame(frames[i], data_symbols, erased);
  end
  begin
    int required[$] = '{frame_last};
    int none[$];
    check_frames_whole(required);
    gap_check_frame(frame_last, 4, none);
  end
  check_output_clean();
  check_lock_counters(0, 0);
  gap_check_erased_count(count);
endtask

// A clean signal at +level dB (set in the list), weak enough that the AGC
// stops at its top gain code and the converter sees it a few dB above the
// lock supervisor's power floor. No data symbol may be erased.
task automatic test_gap_weak();
  int data_symbols = 6;
  int count = 4;
  int frames[$];
  int none[$];

  void'($value$plusargs("frames=%d", count));
  env.monitor.stall_per_mille = 0;
  gap_channel(real'(env.channel.level_db));

  // the AGC climbs to its top code on the noise before the first frame
  lgn_model_add_gap(20_000);
  add_lead_in();
  for (int f = 0; f < count; f++) begin
    lgn_model_add_gap(1000);
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), data_symbols, 0));
  end

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  $display("gap: gain codes at the end %0d %0d", in_if.gain_code[0], in_if.gain_code[1]);
  check_frames_whole(frames);
  foreach (frames[i]) gap_check_frame(frames[i], data_symbols, none);
  check_output_clean();
  check_lock_counters(0, 0);
  gap_check_erased_count(0);
endtask

// Antenna 1 with its signal 30 dB down (its noise unchanged) over the whole
// run, and in each frame a dropout of +gap_len samples (10) into the noise
// of antenna 0 alone, centred in the window of one data symbol. That symbol
// alone is erased, and a clean frame at the end is delivered whole.
task automatic test_gap_null();
  int size = 1 << log2n;
  int data_symbols = 8;
  int length = 10;
  int count = 3;
  int frames[$];
  int targets[$];
  int frame_last;

  void'($value$plusargs("gap_len=%d", length));
  void'($value$plusargs("frames=%d", count));
  env.monitor.stall_per_mille = 0;
  gap_channel(-50.0);
  lgn_model_step(1, 0, -30.0);

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    int target = 3 + f % (data_symbols - 3);
    longint start;
    lgn_model_add_gap(1000);
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), data_symbols, 0));
    start = window_start(frames[f], target) + size / 2 - length / 2;
    lgn_model_dropout(0, start, length);
    targets.push_back(target);
    env.board.may_erase[frames[f]][target] = 1'b1;
    $display("gap: frame %0d antenna 0 out for %0d samples from window offset %0d of data symbol %0d",
             frames[f], length, size / 2 - length / 2, target);
  end
  lgn_model_add_gap(1000);
  frame_last = lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 4, 0);

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) begin
    int erased[$] = '{targets[i]};
    gap_check_frame(frames[i], data_symbols, erased);
  end
  frames.push_back(frame_last);
  check_frames_whole(frames);
  begin
    int none[$];
    gap_check_frame(frame_last, 4, none);
  end
  $display("gap: %0d LOCK_LOSS events", count_events(EV_LOCK_LOSS));
  check_output_clean();
  check_lock_counters(0, -1);
  gap_check_erased_count(count);
endtask

// Frames of 64QAM (+frames, 4 by default), each with a step of the whole
// converter input 20 dB down at a random place inside its preamble and back
// up after its end. The preamble is not checked and every data window holds
// one level, so no data symbol may be erased.
task automatic test_gap_preamble_step();
  int data_symbols = 6;
  int count = 4;
  int frames[$];
  int none[$];

  void'($value$plusargs("frames=%d", count));
  env.monitor.stall_per_mille = 0;
  gap_channel(-50.0);

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    int frame;
    longint preamble, at;
    lgn_model_add_gap(1000);
    frame = lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), data_symbols, 0);
    preamble = lgn_model_symbol_start(frame, -1);
    at = preamble + $urandom_range(8, int'(lgn_model_symbol_start(frame, 0) - preamble) - 8);
    for (int a = 0; a < NUM_ANT; a++) begin
      lgn_model_level_step(a, at, -20.0);
      lgn_model_level_step(a, lgn_model_frame_end(frame) + 500, 20.0);
    end
    frames.push_back(frame);
    // the signaling symbol may be hit by the step and corrected
    header_corrected_free[frame] = 1'b1;
    $display("gap: frame %0d stepped down %0d samples into its preamble", frame, at - preamble);
  end
  lgn_model_add_gap(1000);

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  check_frames_whole(frames);
  foreach (frames[i]) gap_check_frame(frames[i], data_symbols, none);
  check_output_clean();
  check_lock_counters(0, -1);
  gap_check_erased_count(0);
endtask

// Frames of 64QAM (+frames, 3 by default), each with one run of +gap_len
// zeros (20) on every antenna centred in the signaling symbol's window. The
// header is still decoded, and data symbols 1 to 3, whose estimates reach
// the signaling symbol's pilots, are erased. Their bad marks may lose the
// lock, and a clean frame at the end is delivered whole.
task automatic test_gap_signaling();
  int size = 1 << log2n;
  int data_symbols = 8;
  int length = 20;
  int count = 3;
  int frames[$];
  int frame_last;
  int held[$] = '{1, 2, 3};

  void'($value$plusargs("gap_len=%d", length));
  void'($value$plusargs("frames=%d", count));
  env.monitor.stall_per_mille = 0;
  gap_channel(-50.0);

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    longint start;
    lgn_model_add_gap(1000);
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), data_symbols, 0));
    start = window_start(frames[f], 0) + size / 2 - length / 2;
    lgn_model_zeros(start, length);
    foreach (held[i]) env.board.may_erase[frames[f]][held[i]] = 1'b1;
    header_corrected_free[frames[f]] = 1'b1;
    $display("gap: frame %0d %0d zeros from window offset %0d of the signaling symbol", frames[f],
             length, size / 2 - length / 2);
  end
  lgn_model_add_gap(1000);
  frame_last = lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 4, 0);

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) gap_check_frame(frames[i], data_symbols, held);
  frames.push_back(frame_last);
  check_frames_whole(frames);
  begin
    int none[$];
    gap_check_frame(frame_last, 4, none);
  end
  $display("gap: %0d LOCK_LOSS events", count_events(EV_LOCK_LOSS));
  check_output_clean();
  check_lock_counters(0, -1);
  gap_check_erased_count(3 * count);
endtask

task automatic run_gap_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 10) == "gap_middle_") test_gap_middle();
  else if (test_name.substr(0, 8) == "gap_weak_") test_gap_weak();
  else if (test_name.substr(0, 8) == "gap_null_") test_gap_null();
  else if (test_name.substr(0, 16) == "gap_preamble_step") test_gap_preamble_step();
  else if (test_name.substr(0, 13) == "gap_signaling_") test_gap_signaling();
  else handled = 1'b0;
endtask
