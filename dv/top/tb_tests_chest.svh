// channel estimation on static channels, included in tb_top

import "DPI-C" function longint lgn_rx_stage_check_choices(
  int which,
  int sym
);

function automatic string symbol_errors_line(int frame, int last_sym);
  string line = "";
  for (int s = 1; s <= last_sym; s++) begin
    longint errors = 0;
    longint confident = 0;
    if (env.board.frame_symbol_errors.exists(frame) &&
        env.board.frame_symbol_errors[frame].exists(s))
      errors = env.board.frame_symbol_errors[frame][s];
    if (env.board.frame_symbol_confident.exists(frame) &&
        env.board.frame_symbol_confident[frame].exists(s))
      confident = env.board.frame_symbol_confident[frame][s];
    line = {line, $sformatf(" %0d:%0d/%0d%s", s, errors, confident, was_erased(frame, s) ? "e" : "")};
  end
  return line;
endfunction

function automatic longint symbol_errors(int frame, int sym, bit confident_only);
  if (confident_only) begin
    if (env.board.frame_symbol_confident.exists(frame) &&
        env.board.frame_symbol_confident[frame].exists(sym))
      return env.board.frame_symbol_confident[frame][sym];
  end else if (env.board.frame_symbol_errors.exists(frame) &&
               env.board.frame_symbol_errors[frame].exists(sym))
    return env.board.frame_symbol_errors[frame][sym];
  return 0;
endfunction

// One antenna, a static path with a 6-sample echo at -11.2 dB, 35 dB, frames
// of five 64QAM data symbols. Linear time interpolation must be chosen for
// every data symbol (Choice of time interpolation), and no bit may be wrong.
task automatic test_static_choice();
  int frames[$];
  int data_symbols = 0;
  longint linear, none;
  string line = "";
  real phase[2];

  for (int ant = 0; ant < NUM_ANT; ant++) begin
    foreach (phase[p]) phase[p] = real'($urandom_range(0, 6283)) / 1000.0;
    lgn_model_channel(ant, 35.0, real'(env.channel.level_db));
    lgn_model_clear_paths(ant);
    lgn_model_add_path(ant, 0, 0.0, phase[0], 0.0);
    lgn_model_add_path(ant, 6, -11.2, phase[1], 0.0);
    $display("chest: antenna %0d at 35 dB, %0d dBFS, paths at 0 and 6 samples, 0 and -11.2 dB, phases %.3f and %.3f rad, cfo %0d/1000 spacing",
             ant, env.channel.level_db, phase[0], phase[1], env.channel.cfo_milli);
  end
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  data_symbols += 2;
  for (int f = 0; f < num_frames; f++) begin
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 5, 0));
    data_symbols += 5;
  end
  run_traffic();

  linear = lgn_rx_stage_check_choices(0, 0);
  none = lgn_rx_stage_check_choices(1, 0);
  for (int s = 1; s <= 5; s++) line = {line, $sformatf(" %0d:%0d", s, lgn_rx_stage_check_choices(2, s))};
  $display("chest: %0d data streams linear, %0d without time interpolation, by data symbol%s", linear,
           none, line);
  foreach (frames[f])
    $display("chest: frame %0d bit errors by symbol (all/confident)%s", frames[f],
             symbol_errors_line(frames[f], 5));

  if (time_interp < 2) fail($sformatf("TIME_INTERP %0d does not choose", time_interp));
  if (linear < 0) fail("no stage check to report the choices");
  else if (none != 0 || linear != data_symbols)
    fail($sformatf("%0d data streams without time interpolation and %0d linear, %0d data symbols sent",
                   none, linear, data_symbols));
  check_frames_whole(frames);
  check_delivery(1'b1);
  if (env.board.bit_errors != 0)
    fail($sformatf("%0d bit errors on a static channel at 35 dB", env.board.bit_errors));
  check_counters();
endtask

// The output is held for 20 symbol periods from data symbol 3 of a frame of
// 40, which overruns the sample buffer and cuts the frame. The symbols that
// leave whole before the closing beat must carry their data.
task automatic test_overrun_linear();
  int frame_a, frame_b;
  int period_clocks = symbol_clocks_of(log2n, guard);
  int closing = 0;
  int status = -1;
  bit reached;

  env.monitor.ready_duty = 100;
  env.monitor.stall_per_mille = 0;
  env.board.allow_cut = 1'b1;
  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, pick_const(), 40, 0);
  lgn_model_add_gap(4000);
  frame_b = lgn_model_add_frame(log2n, guard, pick_const(), 3, 0);

  while (!(env.board.current == frame_a && env.board.sym == 3) &&
         lgn_model_now() < lgn_model_frame_end(frame_a) + 20_000)
    @(posedge clk);
  reached = env.board.current == frame_a;
  if (!reached) fail("data symbol 3 of the frame to stall never reached the output");
  env.monitor.hold = 1;
  repeat (20 * period_clocks) @(posedge clk);
  env.monitor.hold = 0;
  run_traffic();

  foreach (env.board.closing_frame[i])
    if (env.board.closing_frame[i] == frame_a) begin
      closing = env.board.closing_sym[i];
      status = env.board.closing_status[i];
    end
  $display("chest: frame %0d closed at data symbol %0d with status %0d, bit errors by symbol (all/confident)%s",
           frame_a, closing, status, symbol_errors_line(frame_a, closing > 0 ? closing - 1 : 40));
  if (closing == 0 || status != int'(END_CUT_OVERRUN))
    fail($sformatf("frame %0d not closed by an overrun (closing symbol %0d, status %0d)", frame_a,
                   closing, status));
  for (int s = 1; s < closing; s++) begin
    if (was_erased(frame_a, s)) fail($sformatf("whole data symbol %0d before the cut erased", s));
    if (symbol_errors(frame_a, s, 1'b0) != 0)
      fail($sformatf("whole data symbol %0d before the cut: %0d bit errors, %0d at |LLR| >= %0d", s,
                     symbol_errors(frame_a, s, 1'b0), symbol_errors(frame_a, s, 1'b1),
                     env.board.confident_llr));
  end
  if (reached && env.board.bit_errors != 0)
    fail($sformatf("%0d bit errors at 32 dB on a static channel", env.board.bit_errors));
  begin
    int required[$] = '{frame_b};
    check_frames_whole(required);
  end
  check_output_clean();
endtask

// Zeros on every antenna from sample +zeros_at (245) of data symbol 3's FFT
// window, for +zeros_len samples (200). Every data symbol must leave erased
// or without a wrong bit at |LLR| >= 20.
task automatic test_zeros_window_end();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int frame_a, frame_c;
  int at = 245;
  int length = 200;
  int data_a = 8;
  longint start;

  void'($value$plusargs("zeros_at=%d", at));
  void'($value$plusargs("zeros_len=%d", length));
  env.monitor.stall_per_mille = 0;
  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, pick_const(), data_a, 0);
  lgn_model_add_gap(2000);
  frame_c = lgn_model_add_frame(log2n, guard, pick_const(), 4, 0);

  // the FFT window starts G/8 samples before the useful part
  start = lgn_model_symbol_start(frame_a, 3) + prefix - prefix / 8 + at;
  lgn_model_zeros(start, length);
  for (int s = 1; s <= data_a; s++) env.board.may_erase[frame_a][s] = 1'b1;
  env.board.may_lose_lock[frame_a] = 1'b1;
  run_traffic();

  $display("chest: zeros from sample %0d for %0d samples, frame %0d bit errors by symbol (all/confident)%s",
           start, length, frame_a, symbol_errors_line(frame_a, data_a));
  for (int s = 1; s <= data_a; s++)
    if (!was_erased(frame_a, s) && symbol_errors(frame_a, s, 1'b1) != 0)
      fail($sformatf("data symbol %0d sent with %0d bit errors, %0d of them at |LLR| >= %0d", s,
                     symbol_errors(frame_a, s, 1'b0), symbol_errors(frame_a, s, 1'b1),
                     env.board.confident_llr));
  check_frame_ended(frame_a);
  begin
    int required[$] = '{frame_c};
    check_frames_whole(required);
  end
  check_output_clean();
endtask

task automatic run_chest_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 12) == "chest_static_") test_static_choice();
  else if (test_name.substr(0, 13) == "chest_overrun_") test_overrun_linear();
  else if (test_name.substr(0, 11) == "chest_zeros_") test_zeros_window_end();
  else handled = 1'b0;
endtask
