// level steps of the whole input inside the acquisition, included in tb_top

// Frames (+frames, 4 by default) of six data symbols, 16QAM or 64QAM
// (+const), on one static path per antenna at +snr dB, 400 to 500 samples
// apart. In each frame the whole input, noise included, steps by +step_db
// (drawn from 6 to 12 dB up or down when not given) at u + +step_at (drawn
// from u to the end of the signaling symbol when not given), u being the
// first sample of the preamble's useful part, and steps back at the frame's
// end. A data symbol may be erased, but one sent as data must carry no wrong
// bit at |LLR| >= 20, and none at all unless the converter clipped samples
// in the frame's data windows, as a step up can while the gain is frozen. A
// clean frame at the end is delivered whole, unerased and right.

// clips counted in each data window, kept outside the test task because the coverage compiler
// cannot write a task's own array from the processes that the task forks
longint level_step_clips[int][int];

// converter clips of every antenna while the radio makes the span of samples
task automatic count_clips(longint from, longint to, output longint clips);
  longint earlier = 0;
  while (lgn_model_now() < from) @(posedge clk);
  for (int a = 0; a < NUM_ANT; a++) earlier += lgn_model_clipped(a);
  while (lgn_model_now() < to) @(posedge clk);
  clips = -earlier;
  for (int a = 0; a < NUM_ANT; a++) clips += lgn_model_clipped(a);
endtask

task automatic test_level_step();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int data_symbols = 6;
  int count = 4;
  int fixed_at = -1;
  real fixed_db = 0.0;
  bit step_given;
  int frames[$];
  int frame_last;
  int failing = 0;

  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("step_at=%d", fixed_at));
  step_given = $value$plusargs("step_db=%f", fixed_db);
  env.monitor.stall_per_mille = 0;
  for (int a = 0; a < NUM_ANT; a++) begin
    lgn_model_channel(a, real'(env.channel.snr_db), real'(env.channel.level_db));
    lgn_model_clear_paths(a);
    lgn_model_add_path(a, 0, 0.0, 0.0, 0.0);
  end

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    int cons = fixed_const >= 0 ? fixed_const : int'($urandom_range(1, 2));
    lgn_model_add_gap($urandom_range(400, 500));
    frames.push_back(lgn_model_add_frame(log2n, guard, cons, data_symbols, 0));
  end
  lgn_model_add_gap(2000);
  frame_last = lgn_model_add_frame(log2n, guard, int'(CONST_64QAM), 4, 0);

  foreach (frames[i]) begin
    longint u = lgn_model_frame_start(frames[i]) + prefix;
    int at = fixed_at >= 0 ? fixed_at : $urandom_range(0, 2 * size + prefix - 1);
    real step_db = step_given ? fixed_db :
        real'($urandom_range(6, 12)) * ($urandom_range(0, 1) ? 1.0 : -1.0);
    for (int a = 0; a < NUM_ANT; a++) begin
      lgn_model_level_step(a, u + at, step_db);
      lgn_model_level_step(a, lgn_model_frame_end(frames[i]), -step_db);
    end
    $display("level step: frame %0d steps %.0f dB at u + %0d", frames[i], step_db, at);
    for (int s = 1; s <= data_symbols; s++) env.board.may_erase[frames[i]][s] = 1'b1;
    env.board.may_lose_lock[frames[i]] = 1'b1;
    // the header is read against a seed or signaling estimate that the step may have split
    header_corrected_free[frames[i]] = 1'b1;
  end

  foreach (frames[i])
  for (int s = 1; s <= data_symbols; s++)
    fork
      automatic int frame = frames[i];
      automatic int sym = s;
      begin
        longint count;
        count_clips(window_start(frame, sym), window_start(frame, sym) + size, count);
        level_step_clips[frame][sym] = count;
      end
    join_none

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) begin
    int wrong = 0;
    longint frame_clips = 0;
    check_frame_ended(frames[i]);
    for (int s = 1; s <= data_symbols; s++)
      if (level_step_clips.exists(frames[i]) && level_step_clips[frames[i]].exists(s))
        frame_clips += level_step_clips[frames[i]][s];
    for (int s = 1; s <= data_symbols; s++) begin
      if (was_erased(frames[i], s) || symbol_errors(frames[i], s, 1'b0) == 0) continue;
      if (frame_clips > 0 && symbol_errors(frames[i], s, 1'b1) == 0) continue;
      wrong++;
      fail($sformatf(
           "frame %0d data symbol %0d sent with %0d bit errors, %0d of them at |LLR| >= %0d",
           frames[i], s, symbol_errors(frames[i], s, 1'b0), symbol_errors(frames[i], s, 1'b1),
           env.board.confident_llr));
    end
    if (frame_clips > 0)
      $display("level step: frame %0d has %0d clipped samples in its data windows", frames[i],
               frame_clips);
    failing += wrong > 0;
    $display("level step: frame %0d bit errors by symbol (all/confident)%s%s", frames[i],
             symbol_errors_line(frames[i], data_symbols), wrong > 0 ? " FAILING" : "");
  end
  $display("level step: %0d of %0d frames with a wrong symbol sent", failing, count);

  begin
    int required[$] = '{frame_last};
    check_frames_whole(required);
    for (int s = 1; s <= 4; s++)
      if (was_erased(frame_last, s) || symbol_errors(frame_last, s, 1'b0) != 0)
        fail($sformatf("clean frame %0d data symbol %0d erased or with %0d bit errors", frame_last,
                       s, symbol_errors(frame_last, s, 1'b0)));
  end
  check_output_clean();
  check_lock_counters(0, -1);
endtask

task automatic run_level_step_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 10) == "level_step_") test_level_step();
  else handled = 1'b0;
endtask
