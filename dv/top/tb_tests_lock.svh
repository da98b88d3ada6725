// loss of lock, holdover and dropouts, included in tb_top

typedef struct {
  int code;
  int detail;
  longint clock;
  longint sample;
} logged_event_t;

logged_event_t lock_events[$];
bit lock_polling = 0;
longint lock_flag_clocks[$];

function automatic int symbol_clocks_of(int frame_log2n, int frame_guard);
  return CLOCKS_PER_SAMPLE *
      ((1 << frame_log2n) + guard_len(1 << frame_log2n, guard_e'(frame_guard)));
endfunction

// empties the event log into lock_events
task automatic drain_lock_events();
  int code, detail;
  bit ok;
  do begin
    env.regs.read_event(code, detail, ok);
    if (ok && code != 15) lock_events.push_back('{code, detail, clock_count, lgn_model_now()});
  end while (ok && code != 15);
endtask

task automatic poll_lock_events();
  lock_polling = 1;
  while (lock_polling) begin
    repeat (1000) @(posedge clk);
    drain_lock_events();
  end
endtask

// irq carries LOCK_LOSS alone, and each rise is taken as one flag
task automatic watch_lock_irq();
  bit ok;
  forever begin
    @(posedge clk);
    if (ctl.irq === 1'b1) begin
      lock_flag_clocks.push_back(clock_count);
      env.apb.write(TB_REG_IRQ_STATUS, 32'(1) << int'(EV_LOCK_LOSS), ok);
      if (!ok) fail("IRQ_STATUS clear failed");
      while (ctl.irq === 1'b1) @(posedge clk);
    end
  end
endtask

task automatic start_lock_watch();
  bit ok;
  env.apb.write(TB_REG_IRQ_ENABLE, 32'(1) << int'(EV_LOCK_LOSS), ok);
  if (!ok) fail("IRQ_ENABLE write failed");
  fork
    watch_lock_irq();
    poll_lock_events();
  join_none
endtask

task automatic stop_lock_watch();
  lock_polling = 0;
  repeat (2) @(posedge clk);
  drain_lock_events();
endtask

function automatic int count_events(event_e code);
  int count = 0;
  foreach (lock_events[i]) if (lock_events[i].code == int'(code)) count++;
  return count;
endfunction

function automatic string event_codes();
  string text = "";
  foreach (lock_events[i]) text = {text, $sformatf(" %0d", lock_events[i].code)};
  return text;
endfunction

// Detections taken by the sequencer: the coarse position and the receiver's
// sample index when taken, both in the receiver's count, which falls behind
// the radio's by the samples of a slip once it has passed
longint taken_positions[$];
longint taken_at[$];

task automatic log_detections(longint slip_start, longint slip_length);
  forever begin
    @(posedge clk);
    if (ctl.rst_n === 1'b1 && dut.det_valid === 1'b1 && dut.det_ready === 1'b1) begin
      longint now = lgn_model_now();
      taken_positions.push_back(longint'(dut.det.position));
      taken_at.push_back(now >= slip_start + slip_length ? now - slip_length : now);
    end
  end
endtask

// A frame ended in holdover by a detection at position p, taken when the
// receiver had sample t, sends the data symbols whose windows end before p
// and may send those whose windows end before t, whose jobs can already have
// been issued. The last of the first group is left out when its job was
// still in the FFT at the ending. The closing symbol must fit one detection
// taken after `from`.
function automatic bit closing_fits(int frame, int closing_sym, longint from, longint near = -1,
                                    longint span = 0);
  int log2n_f, guard_f, cons, data, frame_count, header_errors;
  int size, prefix;
  lgn_model_frame_info(frame, log2n_f, guard_f, cons, data, frame_count, header_errors);
  size   = 1 << log2n_f;
  prefix = guard_len(size, guard_e'(guard_f));
  foreach (taken_positions[d]) begin
    int first = 0;
    int last = 0;
    if (taken_at[d] < from) continue;
    if (near >= 0 && (taken_positions[d] < near - span || taken_positions[d] > near + span))
      continue;
    for (int s = 1; s <= data; s++) begin
      longint window_end = lgn_model_symbol_start(frame, s) + prefix + size - prefix / 8;
      if (window_end <= taken_positions[d]) first = s;
      if (window_end <= taken_at[d]) last = s;
    end
    if (closing_sym - 1 >= first - 1 && closing_sym - 1 <= last) return 1'b1;
  end
  return 1'b0;
endfunction

// clock at which sample `sample` is made, taken by a watcher forked in time
task automatic clock_of_sample(longint sample, output longint clock);
  while (lgn_model_now() < sample) @(posedge clk);
  clock = clock_count;
endtask

// first loss-of-lock flag at or after a clock, in symbol periods, -1 if none
function automatic real flag_periods_after(longint from_clock, int period_clocks);
  foreach (lock_flag_clocks[i])
  if (lock_flag_clocks[i] >= from_clock)
    return real'(lock_flag_clocks[i] - from_clock) / real'(period_clocks);
  return -1.0;
endfunction

function automatic bit in_list(int value, const ref int list[$]);
  foreach (list[i]) if (list[i] == value) return 1'b1;
  return 1'b0;
endfunction

function automatic string erased_list(int frame);
  string text = "";
  foreach (env.board.erased_frame[i])
  if (env.board.erased_frame[i] == frame) text = {text, $sformatf(" %0d", env.board.erased_sym[i])};
  return text;
endfunction

function automatic bit was_erased(int frame, int sym);
  foreach (env.board.erased_frame[i])
  if (env.board.erased_frame[i] == frame && env.board.erased_sym[i] == sym) return 1'b1;
  return 1'b0;
endfunction

// data symbols of a frame whose FFT window, with a margin for the timing,
// meets the span [from, from + length) of transmitter samples
function automatic void symbols_touched(int frame, longint from, longint length, bit whole_tail,
                                        output int touched[$]);
  int log2n_f, guard_f, cons, data, frame_count, header_errors;
  int size, prefix;
  touched.delete();
  lgn_model_frame_info(frame, log2n_f, guard_f, cons, data, frame_count, header_errors);
  size   = 1 << log2n_f;
  prefix = guard_len(size, guard_e'(guard_f));
  for (int s = 1; s <= data; s++) begin
    longint useful = lgn_model_symbol_start(frame, s) + prefix;
    longint first = useful - prefix / 8 - 8;
    longint last = useful + size - prefix / 8 + 8;
    if (whole_tail ? last > from : (last > from && first < from + length)) touched.push_back(s);
  end
endfunction

// the preamble or signaling symbol of the frame meets the span
function automatic bit header_touched(int frame, longint from, longint length);
  return lgn_model_frame_start(frame) < from + length && lgn_model_symbol_start(frame, 1) > from;
endfunction

// A frame ends by its count, or with the lost-lock closing beat when a
// detection in holdover ends it, as the Loss of lock and holdover section
// allows; the run says which
function automatic void check_frame_ended(int frame);
  bit whole = 0;
  bit closed = 0;
  foreach (env.board.delivered[d]) whole |= env.board.delivered[d] == frame;
  foreach (env.board.closing_frame[i]) closed |= env.board.closing_frame[i] == frame;
  if (!whole && !closed) fail($sformatf("frame %0d neither delivered nor closed", frame));
  if (closed) $display("note: frame %0d ended early by a detection in holdover", frame);
endfunction

// every listed frame delivered whole and ended normally
function automatic void check_frames_whole(const ref int frames[$]);
  foreach (frames[i]) begin
    bit found = 0;
    foreach (env.board.delivered[d]) found |= env.board.delivered[d] == frames[i];
    if (!found) fail($sformatf("frame %0d not delivered whole", frames[i]));
  end
endfunction

function automatic void check_output_clean();
  if (env.monitor.unknown_beats > 0)
    fail($sformatf("%0d clocks with an output beat holding unknown bits", env.monitor.unknown_beats
         ));
  if (env.board.current >= 0)
    fail($sformatf(
         "frame %0d open at the end (symbol %0d carrier index %0d)",
         env.board.current,
         env.board.sym,
         env.board.index
         ));
  if (env.board.errors > 0)
    fail($sformatf("%0d scoreboard errors, first: %s", env.board.errors, env.board.first_error));
endfunction

// counters against the event log and the output
// Loss of lock is declared once while lock is held, so one cause gives one
// LOCK_LOSS (losses of -1 leaves the number free)
task automatic check_lock_counters(int overruns, int losses);
  int value;
  bit ok;
  check_counters();
  if (losses >= 0 && count_events(EV_LOCK_LOSS) != losses)
    fail($sformatf(
         "%0d LOCK_LOSS events, expected %0d:%s", count_events(EV_LOCK_LOSS), losses, event_codes()
         ));
  env.regs.read_counter(CNT_LOCK_LOSS, value, ok);
  if (!ok || value != count_events(EV_LOCK_LOSS))
    fail($sformatf("LOCK_LOSS counter %0d, %0d LOCK_LOSS events", value, count_events(EV_LOCK_LOSS)
         ));
  if (lock_flag_clocks.size() > value || (value > 0 && lock_flag_clocks.size() == 0))
    fail($sformatf("LOCK_LOSS counter %0d, irq raised %0d times", value, lock_flag_clocks.size()));
  env.regs.read_counter(CNT_ERASED, value, ok);
  if (!ok || value != env.board.erased_frame.size())
    fail(
        $sformatf(
        "ERASED counter %0d, %0d symbols erased at the output", value, env.board.erased_frame.size()
        ));
  env.regs.read_counter(CNT_HDR_FAIL, value, ok);
  if (!ok || value != count_events(EV_HDR_FAIL))
    fail($sformatf("HDR_FAIL counter %0d, %0d HDR_FAIL events", value, count_events(EV_HDR_FAIL)));
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value != count_events(EV_FALSE_ALARM))
    fail($sformatf(
         "FALSE_ALARM counter %0d, %0d FALSE_ALARM events", value, count_events(EV_FALSE_ALARM)));
  env.regs.read_counter(CNT_FRAME_CUT, value, ok);
  if (!ok || value != env.board.closing_frame.size())
    fail($sformatf("FRAME_CUT counter %0d, %0d closing beats", value, env.board.closing_frame.size()
         ));
  env.regs.read_counter(CNT_OVERRUN, value, ok);
  if (!ok || value != overruns)
    fail($sformatf("OVERRUN counter %0d, expected %0d", value, overruns));
  if (count_events(EV_RELOCK) > count_events(EV_LOCK_LOSS))
    fail($sformatf("more RELOCK than LOCK_LOSS events:%s", event_codes()));
  begin
    int losses = 0;
    foreach (lock_events[i]) begin
      if (lock_events[i].code == int'(EV_LOCK_LOSS)) losses++;
      if (lock_events[i].code == int'(EV_RELOCK) && losses == 0)
        fail($sformatf("RELOCK logged before any LOCK_LOSS:%s", event_codes()));
    end
  end
endtask

task automatic check_searching_at_end();
  logic [APB_DATA_W-1:0] value;
  bit ok;
  env.apb.read(TB_REG_STATUS, value, ok);
  if (!ok || value[1:0] != 2'(LOCK_SEARCHING))
    fail($sformatf("STATUS.LOCK_STATE %0d after the traffic, expected searching", value[1:0]));
endtask

function automatic void mark_optional(int frame, const ref int symbols[$]);
  foreach (symbols[i]) begin
    env.board.may_erase[frame][symbols[i]] = 1'b1;
    env.board.unjudged[frame][symbols[i]]  = 1'b1;
  end
endfunction

// holds the output for one symbol period from the given sample on
task automatic absorbed_stall_at(longint sample, int period_clocks);
  fork
    begin
      env.wait_samples(sample);
      env.monitor.hold = 1;
      repeat (period_clocks) @(posedge clk);
      env.monitor.hold = 0;
    end
  join_none
endtask

// frames counted from the dropout to the first one delivered with a correct
// header whose signaling symbol ended after the dropout started
function automatic int frames_to_header(longint from, int first, int last);
  int counted = 0;
  for (int f = first; f <= last; f++) begin
    bit seen = 0;
    if (lgn_model_symbol_start(f, 1) <= from) continue;
    counted++;
    foreach (env.board.delivered[d]) seen |= env.board.delivered[d] == f;
    foreach (env.board.cut_frames[d]) seen |= env.board.cut_frames[d] == f;
    if (seen) return counted;
  end
  return -1;
endfunction

// A 200-sample dropout in frame F of A, F, B, C sent back to back: the signal
// is lost with the noise still arriving (+dropout=signal) or the samples never
// reach the input (+dropout=slip). +place chooses where it starts, and
// +place_offset fixes its offset into the last data symbol (+place=last).
task automatic test_dropout();
  string form = "signal";
  string place = "random";
  int length = 200;
  int frame_a, frame_f, frame_b, frame_c;
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int period = size + prefix;
  int period_clocks = symbol_clocks_of(log2n, guard);
  int data_f = log2n >= 10 ? 10 : 16;
  bit stall = $test$plusargs("absorbed_stall");
  bit require_erased = $test$plusargs("require_erased");
  bit jump_last = $test$plusargs("jump_last");
  // a slip within the guard's reach may be a change of path and need not be flagged
  bit flag_free = $test$plusargs("flag_free");
  // the slip cuts the next preamble, so the next frame must not be acquired
  bit reject_next = $test$plusargs("reject_next");
  // B's useful part lies wholly after the slip, so B must be acquired and delivered
  bit accept_next = $test$plusargs("accept_next");
  // the level step clips B's seeding or signaling window, so B must be refused for its range
  bit step_refused = $test$plusargs("step_refused");
  // F's last data symbol is judged: erased, or sent with no bit error
  bit judge_last = $test$plusargs("judge_last");
  int step_next;
  real step_db = 20.0;
  bit first_frame = $test$plusargs("first_frame");
  longint start, dropout_clock, first_clock;
  longint jump_at = -1;
  int touched[$];
  int optional_frames[$];
  int required[$];
  real periods;
  int header_frames;
  bit ended_early = 0;

  void'($value$plusargs("dropout=%s", form));
  void'($value$plusargs("place=%s", place));
  void'($value$plusargs("dropout_len=%d", length));
  env.monitor.stall_per_mille = 0;
  if (stall) env.monitor.ready_duty = 50;

  if (first_frame) lgn_model_add_gap(lead_in);
  else add_lead_in();
  // F alone is QPSK, so that a frame start whose first symbol the dropout
  // spoilt is still matched to its frame. With first_frame, A is left out so
  // that F is the first frame after the hardware reset, with no datapath reset.
  if (!first_frame) frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 4, 0);
  frame_f = lgn_model_add_frame(
      log2n, guard, $test$plusargs("frame_16qam") ? int'(CONST_16QAM) : int'(CONST_QPSK), data_f, 0);
  if (first_frame) begin
    frame_a = frame_f;
    env.first_required_frame = frame_f;
  end
  // B is QPSK where it must be delivered error free or not at all
  frame_b = lgn_model_add_frame(
      log2n, guard, $test$plusargs("next_qpsk") ? int'(CONST_QPSK) : int'(CONST_16QAM), 4, 0);
  frame_c = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);

  case (place)
    "preamble": start = lgn_model_frame_start(frame_f) + $urandom_range(0, period - 1);
    "signaling": start = lgn_model_symbol_start(frame_f, 0) + $urandom_range(0, period - 1);
    "guard": begin
      int s = $urandom_range(1, data_f - 1);
      start = lgn_model_symbol_start(frame_f, s) +
          (prefix > length ? $urandom_range(0, prefix - length) : 0);
    end
    "data": begin
      int s = $urandom_range(1, data_f);
      start = lgn_model_symbol_start(frame_f, s) + $urandom_range(0, period - 1);
    end
    "last": begin
      int offset;
      if (!$value$plusargs("place_offset=%d", offset)) offset = $urandom_range(0, period - 1);
      start = lgn_model_symbol_start(frame_f, data_f) + offset;
    end
    // the last data symbol and the next frame's preamble
    "end": start = lgn_model_symbol_start(frame_f, data_f) + $urandom_range(0, 2 * period - 1);
    default:
    start = lgn_model_frame_start(frame_f) +
        $urandom_range(0, int'(lgn_model_frame_end(frame_f) - lgn_model_frame_start(frame_f)) - 1);
  endcase

  if (form == "slip") lgn_model_slip(start, length);
  else for (int a = 0; a < NUM_ANT; a++) lgn_model_dropout(a, start, length);

  // a level step on every antenna at a fixed offset from B's start
  if ($value$plusargs("step_next=%d", step_next)) begin
    void'($value$plusargs("step_db=%f", step_db));
    for (int a = 0; a < NUM_ANT; a++)
      lgn_model_level_step(a, lgn_model_frame_start(frame_b) + step_next, step_db);
  end

  if (reject_next) begin
    int all_b[$] = '{1, 2, 3, 4};
    mark_optional(frame_b, all_b);
  end

  // a phase jump at the last data symbol's start sets its mark bad before the dropout
  if (jump_last) begin
    int last[$] = '{data_f};
    jump_at = lgn_model_symbol_start(frame_f, data_f);
    lgn_model_phase_jump(jump_at, 180.0);
    mark_optional(frame_f, last);
  end

  // what the dropout may spoil
  symbols_touched(frame_f, start, length, form == "slip", touched);
  mark_optional(frame_f, touched);
  // the inner array is copied out and back, because the coverage compiler refuses a delete
  // on an element of a nested associative array
  if (judge_last && env.board.unjudged.exists(frame_f)) begin
    bit judged[int];
    judged = env.board.unjudged[frame_f];
    judged.delete(data_f);
    env.board.unjudged[frame_f] = judged;
  end
  // A slip in a guard moves the next window as a whole, like one at the end of the symbol
  // before, so the successor rule may erase that symbol too.
  if (form == "slip" && touched.size() > 0 && touched[0] > 1)
    env.board.may_erase[frame_f][touched[0] - 1] = 1'b1;
  // A detection in holdover may end F in either form. A false alarm in
  // holdover costs the rest of the frame, as the Loss of lock and holdover
  // section states, and the run reports when that happened.
  env.board.may_lose_lock[frame_f] = 1'b1;
  // A slip puts the next preamble early whether it starts before or after the last data
  // symbol's window, so the tail check may erase the last symbol of A or of F.
  env.board.may_erase[frame_f][data_f] = 1'b1;
  if (form == "slip" && start < lgn_model_symbol_start(frame_f, 1) && !first_frame)
    env.board.may_erase[frame_a][4] = 1'b1;
  if (header_touched(frame_f, start, length)) optional_frames.push_back(frame_f);
  if (header_touched(frame_b, start, length) || step_refused) optional_frames.push_back(frame_b);
  // A slip in F's last three symbols is flagged after B's preamble has been
  // detected, while F is still locked, so B's detection lies before F's end by
  // more than N/8 and is stale. The correct header then comes with C, which
  // the limit of two frames allows.
  if (form == "slip" && start >= lgn_model_symbol_start(frame_f, data_f - 2))
    optional_frames.push_back(frame_b);
  foreach (optional_frames[i]) header_corrected_free[optional_frames[i]] = 1'b1;
  // a frame taken from a spoilt preamble may mark its symbols bad, which erases them
  foreach (optional_frames[i]) begin
    int log2n_o, guard_o, cons_o, data_o, count_o, errors_o;
    lgn_model_frame_info(optional_frames[i], log2n_o, guard_o, cons_o, data_o, count_o, errors_o);
    for (int s = 1; s <= data_o; s++) env.board.may_erase[optional_frames[i]][s] = 1'b1;
  end
  for (int f = frame_a; f <= frame_c; f++)
    if (!in_list(f, optional_frames) && f != frame_f) required.push_back(f);

  start_lock_watch();
  if (stall) absorbed_stall_at(start, period_clocks);
  if (jump_last) begin
    fork
      clock_of_sample(start, dropout_clock);
    join_none
    clock_of_sample(jump_at, first_clock);
  end else begin
    clock_of_sample(start, dropout_clock);
    first_clock = dropout_clock;
  end
  run_traffic();
  stop_lock_watch();

  periods = flag_periods_after(first_clock, period_clocks);
  header_frames = frames_to_header(start, frame_a, frame_c);
  foreach (env.board.closing_frame[i]) if (env.board.closing_frame[i] == frame_f) ended_early = 1;
  $display(
      "dropout: form %s N %0d guard %0d antennas %0d stall %0d place %s start %0d (%0d into frame %0d) flag %.2f periods, header %0d frames, erased %0d, ended in holdover %0d, events%s, erased symbols%s",
      form, size, guard, NUM_ANT, stall, place, start, start - lgn_model_frame_start(frame_f),
      frame_f, periods, header_frames, env.board.erased_frame.size(), ended_early, event_codes(),
      erased_list(frame_f));

  foreach (lock_flag_clocks[i])
    if (lock_flag_clocks[i] < first_clock)
      fail($sformatf("loss of lock flagged at clock %0d, before the dropout", lock_flag_clocks[i]));
  if (flag_free) begin
  end else if (periods < 0.0) fail("loss of lock not flagged after the dropout");
  else if (periods > 4.0)
    fail($sformatf("loss of lock flagged %.2f symbol periods after the dropout", periods));

  if (reject_next) begin
    bit acquired = 0;
    foreach (env.board.delivered[d]) acquired |= env.board.delivered[d] == frame_b;
    foreach (env.board.closing_frame[c]) acquired |= env.board.closing_frame[c] == frame_b;
    if (acquired) fail($sformatf("frame %0d acquired from a preamble that the slip cut", frame_b));
  end

  if (step_refused) begin
    bit acquired = 0;
    int refused = 0;
    foreach (env.board.delivered[d]) acquired |= env.board.delivered[d] == frame_b;
    foreach (env.board.closing_frame[c]) acquired |= env.board.closing_frame[c] == frame_b;
    foreach (lock_events[i])
      if (lock_events[i].code == int'(EV_FALSE_ALARM) && lock_events[i].detail == 4) refused++;
    if (acquired)
      fail($sformatf("frame %0d acquired although the level step clipped its acquisition",
                     frame_b));
    if (refused == 0) fail("no good header refused for its range");
  end

  if (accept_next) begin
    bit delivered = 0;
    foreach (env.board.delivered[d]) delivered |= env.board.delivered[d] == frame_b;
    if (!delivered) fail($sformatf("frame %0d not delivered although its preamble arrived whole",
                                   frame_b));
  end

  // A symbol whose window holds samples from after the slip must not leave as data.
  if (require_erased)
    foreach (touched[i]) begin
      int sent = 0;
      foreach (env.board.delivered[d]) if (env.board.delivered[d] == frame_f) sent = 1;
      foreach (env.board.closing_frame[c])
        if (env.board.closing_frame[c] == frame_f && touched[i] < env.board.closing_sym[c]) sent = 1;
      if (sent && !was_erased(frame_f, touched[i]))
        fail($sformatf("frame %0d symbol %0d holds samples from after the slip and was sent as data",
                       frame_f, touched[i]));
    end
  if (judge_last) begin
    bit sent = 0;
    longint errors = 0;
    foreach (env.board.delivered[d]) if (env.board.delivered[d] == frame_f) sent = 1;
    foreach (env.board.closing_frame[c])
      if (env.board.closing_frame[c] == frame_f && data_f < env.board.closing_sym[c]) sent = 1;
    if (env.board.frame_symbol_errors.exists(frame_f) &&
        env.board.frame_symbol_errors[frame_f].exists(data_f))
      errors = env.board.frame_symbol_errors[frame_f][data_f];
    if (sent && !was_erased(frame_f, data_f) && errors > 0)
      fail($sformatf("frame %0d symbol %0d sent as data with %0d bit errors", frame_f, data_f,
                     errors));
  end
  if (header_frames < 0) fail("no correct header after the dropout");
  else if (header_frames > 2)
    fail($sformatf("first correct header %0d frames after the dropout", header_frames));

  check_frames_whole(required);
  if (!in_list(frame_f, optional_frames)) begin
    bit ended = 0;
    foreach (env.board.delivered[d]) ended |= env.board.delivered[d] == frame_f;
    foreach (env.board.cut_frames[d]) ended |= env.board.cut_frames[d] == frame_f;
    if (!ended) fail($sformatf("frame %0d with the dropout neither ended nor closed", frame_f));
  end
  check_output_clean();
  // a judged last symbol runs at an SNR where the channel alone passes the limit
  if (!judge_last) check_bit_errors();
  check_lock_counters(0, flag_free ? -1 : 1);
  check_searching_at_end();
endtask

// A slip of two symbol periods and more in a long frame F, so that F's count
// still runs when the preamble of B arrives: the detection ends F in holdover
// with the lost-lock closing beat, and B and C are delivered whole. With
// +stall_periods the output is also held for that many symbol periods from
// two periods before B's preamble, so that F's last early job is still held
// at the ending.
task automatic test_slip_long_holdover();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int period = size + prefix;
  int period_clocks = symbol_clocks_of(log2n, guard);
  int length = 2 * period + 50;
  int frame_a, frame_f, frame_b, frame_c;
  int touched [$];
  int required[$];
  longint start, slip_clock;
  real periods;
  bit  closed = 0;
  int  stall_periods = 0;
  env.monitor.stall_per_mille = 0;
  void'($value$plusargs("stall_periods=%d", stall_periods));

  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 24, 0);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  frame_c = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0);
  start   = lgn_model_symbol_start(frame_f, 19) + $urandom_range(0, period - 1);
  lgn_model_slip(start, length);
  symbols_touched(frame_f, start, length, 1'b1, touched);
  mark_optional(frame_f, touched);
  env.board.may_lose_lock[frame_f] = 1'b1;

  start_lock_watch();
  fork
    log_detections(start, length);
  join_none
  clock_of_sample(start + length, slip_clock);
  if (stall_periods > 0)
    absorbed_stall_at(lgn_model_frame_start(frame_b) - length - 2 * period,
                      stall_periods * period_clocks);
  run_traffic();
  stop_lock_watch();

  // the receiver sees nothing of a slip until samples come again, so the
  // bound is counted from the slip's end here
  periods = flag_periods_after(slip_clock, period_clocks);
  $display("slip: %0d samples from %0d, flag %.2f periods after its end, events%s", length, start,
           periods, event_codes());
  if (periods < 0.0 || periods > 4.0)
    fail($sformatf("loss of lock flagged %.2f symbol periods after the slip's end", periods));
  foreach (env.board.closing_frame[i])
    if (env.board.closing_frame[i] == frame_f) begin
      closed = 1;
      if (env.board.closing_status[i] != int'(END_LOST_LOCK))
        fail($sformatf("frame %0d closed with status %0d", frame_f, env.board.closing_status[i]));
      // B's preamble reaches the receiver `length` samples early
      if (!closing_fits(
              frame_f,
              env.board.closing_sym[i],
              start,
              lgn_model_frame_start(
                  frame_b
              ) - length + prefix / 2,
              size / 2
          ))
        fail($sformatf(
             "frame %0d closed at symbol %0d, which fits no detection of frame %0d's preamble",
             frame_f,
             env.board.closing_sym[i],
             frame_b
             ));
      $display("slip: frame %0d closed at symbol %0d", frame_f, env.board.closing_sym[i]);
    end
  if (!closed) fail($sformatf("frame %0d not ended by the detection in holdover", frame_f));
  required = '{frame_a, frame_b, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 1);
  check_searching_at_end();
endtask

// F announces 30 data symbols and sends 6, then silence, so that it is in
// holdover when a preamble with its second half negated arrives. The
// rejected candidate ends F with the lost-lock closing beat, and B and C are
// delivered whole.
task automatic test_holdover_false_alarm();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int period = size + prefix;
  int period_clocks = symbol_clocks_of(log2n, guard);
  int frame_a, frame_f, frame_b, frame_c;
  int touched [$];
  int required[$];
  longint silence, silence_clock;
  real periods;
  bit  closed = 0;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 30, 0);
  lgn_model_truncate_last_frame(6);
  silence = lgn_model_frame_end(frame_f);
  lgn_model_add_gap(4 * period);
  lgn_model_add_partial_preamble(log2n, guard, prefix + size, 1);
  lgn_model_add_gap(size / 2 + 600);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  frame_c = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0);
  symbols_touched(frame_f, silence, 1, 1'b1, touched);
  mark_optional(frame_f, touched);
  env.board.may_lose_lock[frame_f] = 1'b1;

  start_lock_watch();
  fork
    log_detections(0, 0);
  join_none
  clock_of_sample(silence, silence_clock);
  run_traffic();
  stop_lock_watch();

  periods = flag_periods_after(silence_clock, period_clocks);
  $display("holdover false alarm: silence from %0d, flag %.2f periods, events%s", silence, periods,
           event_codes());
  if (periods < 0.0 || periods > 4.0)
    fail($sformatf("loss of lock flagged %.2f symbol periods after the signal stopped", periods));
  foreach (env.board.closing_frame[i])
    if (env.board.closing_frame[i] == frame_f) begin
      closed = 1;
      if (env.board.closing_status[i] != int'(END_LOST_LOCK))
        fail($sformatf("frame %0d closed with status %0d", frame_f, env.board.closing_status[i]));
      if (!closing_fits(frame_f, env.board.closing_sym[i], silence))
        fail($sformatf(
             "frame %0d closed at symbol %0d, which fits no detection taken after the silence began",
             frame_f,
             env.board.closing_sym[i]
             ));
    end
  if (!closed) fail($sformatf("frame %0d not ended by the candidate in holdover", frame_f));
  if (count_events(EV_FALSE_ALARM) + count_events(EV_HDR_FAIL) == 0)
    fail("the negated preamble drew neither a false alarm nor a failed header");
  required = '{frame_a, frame_b, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, -1);
  check_searching_at_end();
endtask

// Symbol 10 of a 24-symbol frame at N = 1024 (pilot phase 2), or symbols 10
// and 11, carry noise alone at the signal's power. The bad symbols leave as
// erasures, and their neighbours with the frame's bit error rate.
task automatic test_bad_symbol();
  int size = 1 << log2n;
  int period_clocks = symbol_clocks_of(log2n, guard);
  int bad = 10;
  int run = test_name == "bad_symbol_pair" ? 2 : 1;
  int frame_f, frame_b;
  int required[$];
  longint from, burst_end, bad_clock;
  longint near_bits = 0, near_errors = 0;
  real periods;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 24, 0);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), 3, 0);
  from = lgn_model_symbol_start(frame_f, bad);
  burst_end = lgn_model_symbol_start(frame_f, bad + run);
  for (int a = 0; a < NUM_ANT; a++) lgn_model_burst(a, from, burst_end - from, 0.0, 0);
  for (int s = bad; s < bad + run; s++) begin
    env.board.may_erase[frame_f][s] = 1'b1;
    env.board.unjudged[frame_f][s]  = 1'b1;
  end
  if (run > 1) env.board.may_lose_lock[frame_f] = 1'b1;

  start_lock_watch();
  clock_of_sample(from, bad_clock);
  run_traffic();
  stop_lock_watch();

  for (int s = bad - 3; s <= bad + run + 2; s++)
    if (s < bad || s >= bad + run) begin
      near_bits += env.board.frame_symbol_bits[frame_f][s];
      near_errors += env.board.frame_symbol_errors[frame_f][s];
    end
  periods = flag_periods_after(bad_clock, period_clocks);
  $display(
      "bad symbols: %0d from symbol %0d, neighbours %0d bit errors in %0d, flag %.2f periods, events%s, erased symbols%s",
      run, bad, near_errors, near_bits, periods, event_codes(), erased_list(frame_f));

  for (int s = bad; s < bad + run; s++)
    if (!was_erased(frame_f, s)) fail($sformatf("bad symbol %0d not erased", s));
  if (env.board.erased_frame.size() != run)
    fail($sformatf("%0d symbols erased, expected %0d", env.board.erased_frame.size(), run));
  if (near_bits == 0) fail("neighbours of the bad symbols not delivered");
  else if (real'(near_errors) > bit_error_limit(int'(CONST_16QAM)) * real'(near_bits))
    fail($sformatf("neighbours: %0d bit errors in %0d bits", near_errors, near_bits));
  if (run == 1 && lock_flag_clocks.size() != 0) fail("one bad symbol lost the lock");
  if (run == 2) begin
    if (periods < 0.0 || periods > 4.0)
      fail($sformatf("loss of lock flagged %.2f symbol periods after the first bad symbol", periods
           ));
    if (count_events(EV_RELOCK) != 1 && count_events(EV_FRAME_CUT) == 0)
      fail($sformatf("%0d RELOCK events after the good symbols came back", count_events(EV_RELOCK)
           ));
  end
  check_frame_ended(frame_f);
  required = '{frame_b};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, run - 1);
  check_searching_at_end();
endtask

// every antenna turned by 90 or 180 degrees from the start of a random data
// symbol s of a 16-symbol frame on
task automatic test_phase_jump();
  int degrees = test_name == "phase_jump_90" ? 90 : 180;
  int period_clocks = symbol_clocks_of(log2n, guard);
  int frame_f, frame_b;
  int jump_symbol = $urandom_range(5, 12);
  int after[$];
  int required[$];
  longint at, jump_clock;
  real periods;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 16, 0);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  at = lgn_model_symbol_start(frame_f, jump_symbol);
  lgn_model_phase_jump(at, real'(degrees));
  env.board.may_lose_lock[frame_f] = 1'b1;

  // the three symbols before it interpolate towards pilots that were turned
  for (int s = jump_symbol; s <= 16; s++) after.push_back(s);
  mark_optional(frame_f, after);
  for (int s = jump_symbol - 3; s < jump_symbol; s++) env.board.unjudged[frame_f][s] = 1'b1;

  start_lock_watch();
  clock_of_sample(at, jump_clock);
  run_traffic();
  stop_lock_watch();

  periods = flag_periods_after(jump_clock, period_clocks);
  $display("phase jump: %0d degrees at symbol %0d, flag %.2f periods, erased %0d, events%s",
           degrees, jump_symbol, periods, env.board.erased_frame.size(), event_codes());
  if (periods < 0.0 || periods > 4.0)
    fail($sformatf("loss of lock flagged %.2f symbol periods after the jump", periods));
  if (!was_erased(frame_f, jump_symbol))
    fail($sformatf("symbol %0d with the jump not erased", jump_symbol));
  check_frame_ended(frame_f);
  required = '{frame_b};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 1);
  check_searching_at_end();
endtask

// three frames with 9 header bit errors in a row, then two good frames
task automatic test_hdr_fail_run();
  int period_clocks = symbol_clocks_of(log2n, guard);
  int failed[3];
  int required[$];
  longint signaling_end, signaling_clock;
  real periods;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  required.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0));
  foreach (failed[i]) begin
    failed[i] = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 9);
    lgn_model_add_gap(600);
  end
  required.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0));
  required.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0));
  signaling_end = lgn_model_symbol_start(failed[0], 1);

  start_lock_watch();
  clock_of_sample(signaling_end, signaling_clock);
  run_traffic();
  stop_lock_watch();

  periods = flag_periods_after(signaling_clock, period_clocks);
  $display("header failures: flag %.2f periods after the first failed signaling symbol, events%s",
           periods, event_codes());
  // A detection inside the data of a failed frame can reach the decoder and
  // fail as well, so more than three failures are allowed and printed.
  if (count_events(EV_HDR_FAIL) < 3)
    fail($sformatf("%0d HDR_FAIL events for three failed headers", count_events(EV_HDR_FAIL)));
  if (periods < 0.0 || periods > 4.0)
    fail($sformatf("loss of lock flagged %.2f symbol periods after the first failed header", periods
         ));
  foreach (failed[i])
    foreach (env.board.delivered[d])
      if (env.board.delivered[d] == failed[i])
        fail($sformatf("frame %0d with a failed header delivered", failed[i]));
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 1);
  check_searching_at_end();
endtask

// Output held with a beat presented in the middle of a symbol, then a
// datapath reset: in holdover after a slip (dp_reset_holdover), or while
// locked at carrier index 40 of symbol 3 (dp_reset_midsymbol). The frame
// ends with the beats before the hold and the closing beat at the next
// carrier, with the flush status.
task automatic test_dp_reset_lock();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int period = size + prefix;
  bit in_holdover = test_name == "dp_reset_holdover";
  int frame_a, frame_f, frame_b;
  int touched[$];
  int required[$];
  int stop_sym = in_holdover ? 8 : 3;
  int stop_index = in_holdover ? 100 : 40;
  longint limit;
  bit ok;
  bit closed = 0;
  logic [APB_DATA_W-1:0] value;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 16, 0);
  lgn_model_add_gap(3000);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  void'(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0));
  if (in_holdover) begin
    longint start = lgn_model_symbol_start(frame_f, 4) + 20;
    lgn_model_slip(start, 200);
    symbols_touched(frame_f, start, 200, 1'b1, touched);
    mark_optional(frame_f, touched);
    env.board.may_lose_lock[frame_f] = 1'b1;
  end
  env.board.allow_cut = 1;
  limit = lgn_model_frame_end(frame_f) + 20_000;
  start_lock_watch();

  if (in_holdover) begin
    while (lock_flag_clocks.size() == 0 && lgn_model_now() < limit) @(posedge clk);
    if (lock_flag_clocks.size() == 0) fail("no loss of lock to reset in");
  end
  while (!(env.board.current == frame_f && (env.board.sym > stop_sym ||
         (env.board.sym == stop_sym && env.board.index >= stop_index))) && lgn_model_now() < limit)
    @(posedge clk);
  env.monitor.hold = 1;
  while (!(out_if.tvalid === 1'b1 && out_if.tready === 1'b0) && lgn_model_now() < limit)
    @(posedge clk);
  if (in_holdover) begin
    env.apb.read(TB_REG_STATUS, value, ok);
    if (!ok || value[1:0] != 2'(LOCK_HOLDOVER))
      $display("note: STATUS.LOCK_STATE %0d at the datapath reset", value[1:0]);
  end
  env.regs.datapath_reset(ok);
  if (!ok) fail($sformatf("datapath reset write failed (%s)", env.apb.last_error));
  repeat (200) @(posedge clk);
  env.monitor.hold = 0;

  run_traffic();
  stop_lock_watch();
  $display("datapath reset: %0s, closing beats %0d, events%s", in_holdover ? "holdover" : "locked",
           env.board.closing_frame.size(), event_codes());
  foreach (env.board.closing_frame[i])
    if (env.board.closing_frame[i] == frame_f) begin
      closed = 1;
      if (env.board.closing_status[i] != int'(END_CUT_FLUSH))
        fail($sformatf("frame %0d closed with status %0d", frame_f, env.board.closing_status[i]));
    end
  if (!closed) fail($sformatf("frame %0d not closed by the datapath reset", frame_f));
  required = '{frame_a, frame_b};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, -1);
  check_searching_at_end();
endtask

// A gap after a locked frame that is not seen as a pause (6 dB SNR) ends the
// frame's watch with a missed-frame loss and no release. The record of the
// frame's end must still lapse once no buffered detection can lie before it,
// because its modular comparison would judge every detection stale 2^31
// samples later, and the frame after the gap must be delivered.
task automatic test_record_expiry();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int period = size + prefix;
  int depth = lgn_pkg::sample_depth(CFG);
  int frame_f, frame_b;
  int required[$];
  longint check_at;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 4, 0);
  lgn_model_add_gap(depth + 4 * period);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  check_at = lgn_model_frame_end(frame_f) + depth + 2 * period;
  env.board.may_lose_lock[frame_f] = 1'b1;
  // headers and bits at this SNR are not error free, and they are not the subject here
  header_corrected_free[frame_f] = 1'b1;
  header_corrected_free[frame_b] = 1'b1;
  // the missed frame that ends the watch erases the last symbol, which may hold a cut preamble
  env.board.may_erase[frame_f][4] = 1'b1;
  env.board.may_erase[frame_b][3] = 1'b1;

  start_lock_watch();
  fork
    begin
      env.wait_samples(check_at);
      if (dut.u_sequencer.u_boundary.stop_known !== 1'b0 || dut.u_sequencer.u_boundary.stop_rule !== 1'b0)
        fail($sformatf(
             "the end of frame %0d is still recorded %0d samples after it, past the buffer depth",
             frame_f, depth + 2 * period));
    end
  join_none
  run_traffic();
  stop_lock_watch();

  $display("record: events%s", event_codes());
  required = '{frame_f, frame_b};
  check_frames_whole(required);
  check_output_clean();
  check_lock_counters(0, -1);
endtask

function automatic bit delivered_whole(int frame);
  foreach (env.board.delivered[d]) if (env.board.delivered[d] == frame) return 1'b1;
  return 1'b0;
endfunction

// clock at which a frame has been delivered whole, -1 if not by the limit
task automatic clock_of_delivery(int frame, longint limit_clock, output longint clock);
  clock = -1;
  while (!delivered_whole(frame) && clock_count < limit_clock) @(posedge clk);
  if (delivered_whole(frame)) clock = clock_count;
endtask

// The input stops just after the end of a locked frame F and stays stopped
// for four symbol periods, so no pair reaches the bound of the last symbol's
// hold. The hold must end 8 (N + G) clocks after the last pair, and F's last
// symbol leave as data within one more symbol period, before the input
// resumes. C follows a gap of silence.
task automatic test_hold_input_stop();
  int period_clocks = symbol_clocks_of(log2n, guard);
  int frame_a, frame_f, frame_c;
  int required[$];
  longint stop_clock, done_clock;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 4, 0);
  lgn_model_add_gap(3000);
  frame_c = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);

  start_lock_watch();
  env.wait_samples(lgn_model_frame_end(frame_f) + 8);
  env.radio.running = 0;
  stop_clock = clock_count;
  clock_of_delivery(frame_f, stop_clock + 4 * period_clocks, done_clock);
  while (clock_count < stop_clock + 4 * period_clocks) @(posedge clk);
  env.radio.running = 1;
  env.radio.resume_now = 1;
  run_traffic();
  stop_lock_watch();

  $display("hold: input stopped at clock %0d after sample %0d, frame %0d delivered %0d clocks later (symbol period %0d clocks), events%s",
           stop_clock, lgn_model_frame_end(frame_f) + 8, frame_f,
           done_clock < 0 ? -1 : done_clock - stop_clock, period_clocks, event_codes());
  if (done_clock < 0)
    fail($sformatf("frame %0d not delivered while the input was stopped for four symbol periods",
                   frame_f));
  else if (done_clock - stop_clock > 2 * period_clocks)
    fail($sformatf("frame %0d delivered %0d clocks after the input stopped, past two symbol periods",
                   frame_f, done_clock - stop_clock));
  required = '{frame_a, frame_f, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 0);
  check_searching_at_end();
endtask

// F (N = 256, guard 1/16), B (guard 1/4) and C (guard 1/16) back to back,
// with FRAME written for the next frame's guard during F's and B's data. A
// change of guard between frames is not a slip: every frame is delivered
// whole with no erasure and no loss of lock.
task automatic test_hold_guard_change();
  int frame_f, frame_b, frame_c;
  int required[$];
  int value;
  bit ok;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_f = lgn_model_add_frame(log2n, int'(GUARD_1_16), int'(CONST_QPSK), 5, 0);
  frame_b = lgn_model_add_frame(log2n, int'(GUARD_1_4), int'(CONST_16QAM), 4, 0);
  frame_c = lgn_model_add_frame(log2n, int'(GUARD_1_16), int'(CONST_QPSK), 3, 0);
  lgn_model_add_gap(2000);

  start_lock_watch();
  env.wait_samples(lgn_model_symbol_start(frame_f, 2));
  configure(log2n, int'(GUARD_1_4));
  env.wait_samples(lgn_model_symbol_start(frame_b, 2));
  configure(log2n, int'(GUARD_1_16));
  run_traffic();
  stop_lock_watch();

  $display("hold: guards 1/16, 1/4 and 1/16 back to back, erased %0d, events%s",
           env.board.erased_frame.size(), event_codes());
  required = '{frame_f, frame_b, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 0);
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value != 0) fail($sformatf("FALSE_ALARM counter %0d", value));
endtask

// F at N = 1024, then 600 samples of silence and B at N = 256. FRAME is
// written for N = 256 while F's last symbol is held. The watch keeps F's
// symbol period until B is taken and B's from then on, so the pause ends the
// transmission once B is taken. F, B and C are delivered whole with no loss
// of lock.
task automatic test_hold_frame_write();
  int frame_a, frame_f, frame_b, frame_c;
  int required[$];
  int value;
  bit ok;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_a = lgn_model_add_frame(10, guard, int'(CONST_QPSK), 3, 0);
  frame_f = lgn_model_add_frame(10, guard, int'(CONST_QPSK), 4, 0);
  lgn_model_add_gap(600);
  frame_b = lgn_model_add_frame(8, guard, int'(CONST_QPSK), 4, 0);
  lgn_model_add_gap(3000);
  frame_c = lgn_model_add_frame(8, guard, int'(CONST_16QAM), 2, 0);

  start_lock_watch();
  env.wait_samples(lgn_model_frame_end(frame_f) + 100);
  configure(8, guard);
  run_traffic();
  stop_lock_watch();

  $display("hold: FRAME written for N = 256 at sample %0d, erased %0d, events%s",
           lgn_model_frame_end(frame_f) + 100, env.board.erased_frame.size(), event_codes());
  required = '{frame_a, frame_f, frame_b, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 0);
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value != 0) fail($sformatf("FALSE_ALARM counter %0d", value));
endtask

// After a locked frame F, noise at the signal's power for four symbol
// periods keeps the gap from counting as a pause, so F's last symbol is
// still held once the symbol before it has left. A datapath reset then
// releases nothing: F is closed with the flush status before its last
// symbol, no loss of lock is declared, and B and C are delivered whole.
task automatic test_hold_dp_reset();
  int size = 1 << log2n;
  int prefix = guard_len(size, guard_e'(guard));
  int period = size + prefix;
  int last_f = 4;
  int frame_a, frame_f, frame_b, frame_c;
  int required[$];
  longint limit;
  bit ok;
  bit closed = 0;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_a = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  frame_f = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), last_f, 0);
  lgn_model_add_gap(7 * period);
  for (int a = 0; a < NUM_ANT; a++)
    lgn_model_burst(a, lgn_model_frame_end(frame_f), 4 * period, 0.0, 0);
  frame_b = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 3, 0);
  frame_c = lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), 2, 0);
  env.board.allow_cut = 1;
  limit = lgn_model_frame_end(frame_f) + 5 * period / 2;

  start_lock_watch();
  while (!(env.board.current == frame_f && env.board.sym == last_f) && lgn_model_now() < limit)
    @(posedge clk);
  if (lgn_model_now() >= limit)
    fail($sformatf("frame %0d symbol %0d not reached within 2.5 symbol periods of its end",
                   frame_f, last_f - 1));
  else if (env.board.index != 0)
    fail($sformatf("frame %0d symbol %0d already leaving (carrier index %0d) before the reset",
                   frame_f, last_f, env.board.index));
  $display("hold: datapath reset at sample %0d, %0d samples after the end of frame %0d",
           lgn_model_now(), lgn_model_now() - lgn_model_frame_end(frame_f), frame_f);
  env.regs.datapath_reset(ok);
  if (!ok) fail($sformatf("datapath reset write failed (%s)", env.apb.last_error));
  run_traffic();
  stop_lock_watch();

  $display("hold: closing beats %0d, events%s", env.board.closing_frame.size(), event_codes());
  foreach (env.board.closing_frame[i])
    if (env.board.closing_frame[i] == frame_f) begin
      closed = 1;
      if (env.board.closing_status[i] != int'(END_CUT_FLUSH))
        fail($sformatf("frame %0d closed with status %0d", frame_f, env.board.closing_status[i]));
      if (env.board.closing_sym[i] != last_f)
        fail($sformatf("frame %0d closed at symbol %0d, expected %0d", frame_f,
                       env.board.closing_sym[i], last_f));
    end
  if (!closed) fail($sformatf("frame %0d not closed by the datapath reset", frame_f));
  if (was_erased(frame_f, last_f))
    fail($sformatf("frame %0d symbol %0d released as an erasure by the reset", frame_f, last_f));
  required = '{frame_a, frame_b, frame_c};
  check_frames_whole(required);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 0);
  check_searching_at_end();
endtask

// Clean frames (+frames, 8 by default) of +num_data QPSK data symbols (1 by
// default), each followed by a gap of noise at the channel's SNR, +gap
// samples long, or +gap and +gap_alt in turn. A transmitter that pauses
// between frames keeps lock, so every frame is delivered whole with no
// erasure and no loss of lock.
task automatic test_pause_gap();
  int count = 8;
  int gap = 147;
  int gap_alt = -1;
  int data = 1;
  int frames[$];
  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("gap=%d", gap));
  void'($value$plusargs("gap_alt=%d", gap_alt));
  void'($value$plusargs("num_data=%d", data));
  if (gap_alt < 0) gap_alt = gap;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  lgn_model_add_gap(gap);
  for (int f = 0; f < count; f++) begin
    frames.push_back(lgn_model_add_frame(log2n, guard, int'(CONST_QPSK), data, 0));
    lgn_model_add_gap(f % 2 == 0 ? gap : gap_alt);
  end
  lgn_model_add_gap(3000);

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  $display("pause: %0d frames of %0d data symbols, gaps %0d and %0d, erased %0d, events%s", count,
           data, gap, gap_alt, env.board.erased_frame.size(), event_codes());
  check_frames_whole(frames);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 0);
  check_searching_at_end();
endtask

// F at N = 1024 (L = 2), then 16 samples of noise and B at N = 256 (L = 2),
// then noise. FRAME is written for N = 256 at F's first data symbol, so B is
// acquired at its own size straight after F. A, F and B are delivered whole,
// and neither the gap nor the end of the transmission after B loses lock.
task automatic test_pause_size_change();
  int frame_a, frame_f, frame_b;
  int frames[$];
  int write_symbol = 1;
  int value;
  bit ok;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_a = lgn_model_add_frame(10, guard, int'(CONST_QPSK), 3, 0);
  frame_f = lgn_model_add_frame(10, guard, int'(CONST_QPSK), 2, 0);
  lgn_model_add_gap(16);
  frame_b = lgn_model_add_frame(8, guard, int'(CONST_QPSK), 2, 0);
  lgn_model_add_gap(6000);

  start_lock_watch();
  void'($value$plusargs("write_symbol=%d", write_symbol));
  env.wait_samples(lgn_model_symbol_start(frame_f, write_symbol));
  configure(8, guard);
  run_traffic();
  stop_lock_watch();

  $display("pause: FRAME written for N = 256 at sample %0d, erased %0d, events%s",
           lgn_model_symbol_start(frame_f, write_symbol), env.board.erased_frame.size(),
           event_codes());
  frames = '{frame_a, frame_f, frame_b};
  check_frames_whole(frames);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, 0);
  env.regs.read_counter(CNT_FALSE_ALARM, value, ok);
  if (!ok || value != 0) fail($sformatf("FALSE_ALARM counter %0d", value));
  check_searching_at_end();
endtask

// F at N = 1024 (L = 2), then 16 samples of noise, B and C at N = 256, with
// FRAME written for N = 256 at F's first data symbol. A 200-sample signal
// dropout starts with B's preamble, so no candidate passes for B. Loss of lock
// must be flagged within four periods of the new size after the dropout
// starts, and a correct header must follow within two frames.
task automatic test_size_change_dropout();
  int frame_a, frame_f, frame_b, frame_c;
  int all_b[$] = '{1, 2};
  int required[$];
  int length = 200;
  int period_clocks = symbol_clocks_of(8, guard);
  longint start, first_clock;
  real periods;
  int header_frames;
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  frame_a = lgn_model_add_frame(10, guard, int'(CONST_QPSK), 3, 0);
  frame_f = lgn_model_add_frame(10, guard, int'(CONST_QPSK), 2, 0);
  lgn_model_add_gap(16);
  frame_b = lgn_model_add_frame(8, guard, int'(CONST_QPSK), 2, 0);
  frame_c = lgn_model_add_frame(8, guard, int'(CONST_QPSK), 3, 0);
  lgn_model_add_gap(6000);

  start = lgn_model_frame_start(frame_b);
  for (int a = 0; a < NUM_ANT; a++) lgn_model_dropout(a, start, length);
  mark_optional(frame_b, all_b);
  header_corrected_free[frame_b] = 1'b1;
  required = '{frame_a, frame_f, frame_c};

  start_lock_watch();
  env.wait_samples(lgn_model_symbol_start(frame_f, 1));
  configure(8, guard);
  clock_of_sample(start, first_clock);
  run_traffic();
  stop_lock_watch();

  periods = flag_periods_after(first_clock, period_clocks);
  header_frames = frames_to_header(start, frame_a, frame_c);
  $display("size change dropout: start %0d, flag %.2f periods of N = 256, header %0d frames, events%s",
           start, periods, header_frames, event_codes());

  foreach (lock_flag_clocks[i])
    if (lock_flag_clocks[i] < first_clock)
      fail($sformatf("loss of lock flagged at clock %0d, before the dropout", lock_flag_clocks[i]));
  if (periods < 0.0) fail("loss of lock not flagged after the dropout");
  else if (periods > 4.0)
    fail($sformatf("loss of lock flagged %.2f symbol periods after the dropout", periods));
  if (header_frames < 0) fail("no correct header after the dropout");
  else if (header_frames > 2)
    fail($sformatf("first correct header %0d frames after the dropout", header_frames));
  check_frames_whole(required);
  check_output_clean();
endtask

// Frames (+frames, 5 by default) of 16QAM, each after 300 to 400 samples of
// noise at the channel's SNR below its level. At a random sample 40 to 200
// of each preamble the whole input steps down by 20 dB and stays down to the
// frame's end, 10 dB above the gap's noise. A step down inside the span is
// no dropout: every frame is taken and delivered whole, and no header is
// refused. The drop may declare a loss of lock, after which the frame runs
// in holdover.
task automatic test_spoilt_step_down();
  int count = 5;
  int frames[$];
  longint steps[$];
  int refused = 0;
  real step_db = 20.0;
  // with +hold_step the first step stays down over the later frames
  bit hold_step = $test$plusargs("hold_step");
  void'($value$plusargs("frames=%d", count));
  void'($value$plusargs("step_db=%f", step_db));
  env.monitor.stall_per_mille = 0;

  add_lead_in();
  for (int f = 0; f < count; f++) begin
    int frame;
    longint at;
    lgn_model_add_gap($urandom_range(300, 400));
    frame = lgn_model_add_frame(log2n, guard, int'(CONST_16QAM), pick_num_data(4), 0);
    at = lgn_model_frame_start(frame) + $urandom_range(40, 200);
    if (!hold_step || f == 0)
      for (int a = 0; a < NUM_ANT; a++) begin
        lgn_model_level_step(a, at, -step_db);
        if (!hold_step) lgn_model_level_step(a, lgn_model_frame_end(frame), step_db);
      end
    frames.push_back(frame);
    if (!hold_step || f == 0) steps.push_back(at - lgn_model_frame_start(frame));
  end
  lgn_model_add_gap(3000);

  start_lock_watch();
  run_traffic();
  stop_lock_watch();

  foreach (lock_events[i])
    if (lock_events[i].code == int'(EV_FALSE_ALARM) && lock_events[i].detail == 3) refused++;
  $display("step down: %0d frames, steps at%s, refused %0d, erased %0d, events%s", count,
           offsets_text(steps), refused, env.board.erased_frame.size(), event_codes());
  foreach (frames[i])
    if (erased_list(frames[i]) != "")
      $display("step down: frame %0d erased symbols%s", frames[i], erased_list(frames[i]));
  if (refused > 0) fail($sformatf("%0d good headers refused after a level step down", refused));
  if (count_events(EV_FALSE_ALARM) > 0)
    fail($sformatf("%0d FALSE_ALARM events", count_events(EV_FALSE_ALARM)));
  check_frames_whole(frames);
  check_output_clean();
  check_bit_errors();
  check_lock_counters(0, -1);
endtask

function automatic string offsets_text(const ref longint values[$]);
  string text = "";
  foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
  return text;
endfunction

task automatic run_lock_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 7) == "dropout_") test_dropout();
  else if (test_name inside {"slip_long_holdover", "slip_long_holdover_stall_1024"})
    test_slip_long_holdover();
  else if (test_name == "holdover_false_alarm") test_holdover_false_alarm();
  else if (test_name.substr(0, 10) == "bad_symbol_") test_bad_symbol();
  else if (test_name.substr(0, 10) == "phase_jump_") test_phase_jump();
  else if (test_name == "hdr_fail_run") test_hdr_fail_run();
  else if (test_name == "record_expiry") test_record_expiry();
  else if (test_name == "hold_input_stop_256") test_hold_input_stop();
  else if (test_name == "hold_guard_change_256") test_hold_guard_change();
  else if (test_name == "hold_frame_write_1024") test_hold_frame_write();
  else if (test_name == "hold_dp_reset_256") test_hold_dp_reset();
  else if (test_name.substr(0, 9) == "pause_gap_") test_pause_gap();
  else if (test_name.substr(0, 16) == "pause_size_change") test_pause_size_change();
  else if (test_name == "size_change_dropout_1024") test_size_change_dropout();
  else if (test_name.substr(0, 16) == "spoilt_step_down_") test_spoilt_step_down();
  else if (test_name.substr(0, 8) == "dp_reset_" && test_name != "dp_reset_stall")
    test_dp_reset_lock();
  else handled = 1'b0;
endtask
