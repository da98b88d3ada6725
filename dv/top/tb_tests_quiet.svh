// frames after long stretches of noise alone, included in tb_top after the gap tests

// Frames of +const with four data symbols on a static single path at +snr,
// each after +quiet_min to +quiet_max samples (10,000 to 12,000) of noise
// alone, in which the AGC's decay takes the gain code to its top. A frame
// then arrives far above the target and clips until the attack has stepped
// the gain down. A frame is either refused or delivered, and a data symbol
// that leaves unerased carries no wrong bit. With +require_all every frame
// must be delivered whole and without an erasure.
task automatic test_quiet_attack();
  int data_symbols = 4;
  int quiet_min = 10_000;
  int quiet_max = 12_000;
  bit require_all = $test$plusargs("require_all");
  int frames[$];
  int missing = 0;
  int refused = 0;

  void'($value$plusargs("quiet_min=%d", quiet_min));
  void'($value$plusargs("quiet_max=%d", quiet_max));
  env.monitor.stall_per_mille = 0;
  gap_channel(-50.0);

  for (int f = 0; f < num_frames; f++) begin
    int frame;
    lgn_model_add_gap($urandom_range(quiet_min, quiet_max));
    frame = lgn_model_add_frame(log2n, guard, pick_const(), data_symbols, 0);
    frames.push_back(frame);
    // a long attack can reach the signaling symbol, whose header is then corrected
    header_corrected_free[frame] = 1'b1;
    if (!require_all) for (int s = 1; s <= data_symbols; s++) env.board.may_erase[frame][s] = 1'b1;
  end
  lgn_model_add_gap(2000);
  env.first_required_frame = frames[$] + 1;

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (frames[i]) begin
    bit sent = 0;
    foreach (env.board.delivered[d]) sent |= env.board.delivered[d] == frames[i];
    if (!sent) missing++;
    for (int s = 1; s <= data_symbols && sent; s++) begin
      longint errors = symbol_errors(frames[i], s, 1'b0);
      longint confident = symbol_errors(frames[i], s, 1'b1);
      if (!was_erased(frames[i], s) && errors > 0)
        fail($sformatf("frame %0d data symbol %0d sent with %0d bit errors, %0d at |LLR| >= %0d",
                       frames[i], s, errors, confident, env.board.confident_llr));
    end
    $display("quiet: frame %0d %s, bit errors by symbol (all/confident)%s", frames[i],
             sent ? "delivered" : "not delivered", symbol_errors_line(frames[i], data_symbols));
  end

  // a frame that is not delivered must have been refused for its range
  foreach (lock_events[i])
    if (lock_events[i].code == int'(EV_FALSE_ALARM) && lock_events[i].detail == 4) refused++;
  $display("quiet: %0d of %0d frames not delivered, %0d refused for their range, events%s",
           missing, frames.size(), refused, event_codes());
  if (missing > refused)
    fail($sformatf("%0d frames not delivered and only %0d refused for their range", missing, refused
         ));
  if (require_all) begin
    int none[$];
    check_frames_whole(frames);
    foreach (frames[i]) gap_check_frame(frames[i], data_symbols, none);
    gap_check_erased_count(0);
  end
  check_output_clean();
endtask

task automatic run_quiet_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 12) == "quiet_attack_") test_quiet_attack();
  else handled = 1'b0;
endtask
