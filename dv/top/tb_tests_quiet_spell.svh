// frames after long spells of noise alone, included in tb_top

// FALSE_ALARM events with the detail of a refused acquisition
function automatic int count_acq_refusals();
  int count = 0;
  foreach (lock_events[i])
    if (lock_events[i].code == int'(EV_FALSE_ALARM) && lock_events[i].detail != 0) count++;
  return count;
endfunction

// Spells of noise alone (+quiet_min to +quiet_max samples, 10,000 to 12,000)
// each followed by a frame of four 16QAM or 64QAM data symbols (+frames, 3
// by default), one static path per antenna, every register at reset but
// FRAME. The AGC raises the gain on the noise, so the frame's first samples
// clip until its attack. With +search_log2n the receiver searches at that
// size first, through a first spell twice as long, and FRAME is written for
// the frames' size in its middle. A frame may be refused, but one that is delivered must carry
// no wrong bit in a symbol sent as data (with +confident_only, none at
// |LLR| >= 20). With +require_all every frame must be delivered whole, with
// no erasure and no refusal.
task automatic test_quiet_spell();
  int count = 3;
  int quiet_min = 10000;
  int quiet_max = 12000;
  int search_log2n = 0;
  bit confident_only = $test$plusargs("confident_only");
  bit require_all = $test$plusargs("require_all");
  int frames[$];
  int spells[$];
  int refused = 0;
  int wrong = 0;
  int value;
  bit ok;

  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("quiet_min=%d", quiet_min));
  void'($value$plusargs("quiet_max=%d", quiet_max));
  void'($value$plusargs("search_log2n=%d", search_log2n));
  env.monitor.stall_per_mille = 0;
  acq_single_path();

  if (search_log2n > 0) begin
    env.regs.configure(search_log2n, guard, iterations, time_interp, ok);
    if (!ok) fail($sformatf("FRAME write for the search failed (%s)", env.apb.last_error));
  end

  for (int f = 0; f < count; f++) begin
    int spell = $urandom_range(quiet_min, quiet_max);
    int frame;
    if (f == 0 && search_log2n > 0) spell *= 2;
    lgn_model_add_gap(spell);
    frame = lgn_model_add_frame(log2n, guard, $urandom_range(int'(CONST_16QAM), int'(CONST_64QAM)),
                                4, 0);
    if (!require_all) for (int s = 1; s <= 4; s++) env.board.may_erase[frame][s] = 1'b1;
    env.board.may_lose_lock[frame] = 1'b1;
    frames.push_back(frame);
    spells.push_back(spell);
  end
  env.first_required_frame = frames[0];

  start_lock_watch();
  if (search_log2n > 0) begin
    env.wait_samples(lgn_model_frame_start(frames[0]) - spells[0] / 2);
    env.regs.configure(log2n, guard, iterations, time_interp, ok);
    if (!ok) fail($sformatf("FRAME write while searching failed (%s)", env.apb.last_error));
  end
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) begin
    int log2n_f, guard_f, cons, data, frame_count, header_errors;
    bit sent = 0;
    longint all_errors = 0;
    lgn_model_frame_info(frames[i], log2n_f, guard_f, cons, data, frame_count, header_errors);
    foreach (env.board.delivered[d]) sent |= env.board.delivered[d] == frames[i];
    foreach (env.board.cut_frames[d]) sent |= env.board.cut_frames[d] == frames[i];
    if (!sent) refused++;
    for (int s = 1; s <= data; s++) begin
      longint errors = symbol_errors(frames[i], s, confident_only);
      if (was_erased(frames[i], s) || errors == 0) continue;
      wrong++;
      fail($sformatf("frame %0d data symbol %0d sent as data with %0d bit errors, %0d of them at |LLR| >= %0d",
                     frames[i], s, symbol_errors(frames[i], s, 1'b0),
                     symbol_errors(frames[i], s, 1'b1), env.board.confident_llr));
    end
    $display("quiet: frame %0d after %0d samples of noise, constellation %0d, %s, bit errors by symbol (all/confident)%s",
             frames[i], spells[i], cons, sent ? "delivered" : "not delivered",
             symbol_errors_line(frames[i], data));
  end
  $display("quiet: %0d of %0d frames not delivered, %0d symbols sent with wrong bits, events%s",
           refused, count, wrong, event_codes());

  // every frame not delivered is accounted for by a refusal
  if (refused > count_acq_refusals())
    fail($sformatf("%0d frames not delivered and %0d acquisitions refused", refused,
                   count_acq_refusals()));
  if (require_all) begin
    int none[$];
    check_frames_whole(frames);
    foreach (frames[i]) gap_check_frame(frames[i], 4, none);
    gap_check_erased_count(0);
    if (count_acq_refusals() > 0)
      fail($sformatf("%0d acquisitions refused", count_acq_refusals()));
  end
  check_output_clean();
  check_lock_counters(0, -1);
  env.regs.read_counter(CNT_HDR_FAIL, value, ok);
  if (!ok || value != 0) fail($sformatf("HDR_FAIL counter %0d", value));
endtask

task automatic run_quiet_spell_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 11) == "quiet_spell_") test_quiet_spell();
  else handled = 1'b0;
endtask
