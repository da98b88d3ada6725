// register side against the model, included in tb_top

bit regs_poking = 1'b0;

// Random accesses while frames run: counter clears, counter and status reads
// and W1C writes. EVENT is left alone so that the log overflows.
task automatic poke_registers();
  logic [APB_DATA_W-1:0] clear = (32'(1) << TB_CTRL_ENABLE_BIT) | (32'(1) << TB_CTRL_CNT_CLEAR_BIT);
  logic [APB_DATA_W-1:0] value;
  bit ok;
  while (regs_poking) begin
    int action = $urandom_range(6);
    int count;
    repeat ($urandom_range(5000, 300)) @(posedge clk);
    case (action)
      0: env.apb.write(TB_REG_CTRL, clear, ok);
      1: env.regs.read_counter(counter_e'($urandom_range(11)), count, ok);
      2: env.apb.read(TB_REG_STATUS, value, ok);
      3: env.apb.read(TB_REG_IRQ_STATUS, value, ok);
      4: env.apb.write(TB_REG_IRQ_STATUS, $urandom & 32'h3ff, ok);
      5: env.apb.read(TB_REG_EVENT_STATUS, value, ok);
      default: env.apb.write(TB_REG_EVENT_STATUS, 32'(1) << TB_EVENT_OVERFLOW_BIT, ok);
    endcase
    if (!ok) fail($sformatf("register access failed (%s)", env.apb.last_error));
  end
endtask

// every interrupt enabled, a full log and counter clears in mid-traffic
task automatic test_regs_traffic();
  bit ok;
  env.apb.write(TB_REG_IRQ_ENABLE, 32'h3ff, ok);
  if (!ok) fail("IRQ_ENABLE write failed");
  add_lead_in();
  queue_frames(num_frames, 4);
  regs_poking = 1'b1;
  fork
    poke_registers();
  join_none
  run_traffic();
  regs_poking = 1'b0;
  check_delivery(1'b1);
  check_bit_errors();
endtask

// Antenna 1 stops while antenna 0 runs on, so its skew queue overflows every
// ninth sample and each skew error flushes the datapath. Datapath resets
// written at every offset from the last clear put some skew errors into their
// clear clocks, and every skew error counted must be logged.
task automatic test_skew_clear();
  int skew_events = 0;
  int skew_count;
  int code;
  int detail;
  int offsets = 96;
  bit ok;
  add_lead_in();
  lgn_model_add_gap(offsets * 400);
  env.wait_samples(lgn_model_queued_end() - offsets * 300);
  env.radio.mute[1] = 1;

  for (int offset = 0; offset < offsets; offset++) begin
    int waited = 0;
    while (in_if.tready[0] === 1'b1 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) fail("no skew flush with antenna 1 stopped");
    while (in_if.tready[0] !== 1'b1) @(posedge clk);
    repeat (offset) @(posedge clk);
    env.regs.datapath_reset(ok);
    if (!ok) fail($sformatf("datapath reset write failed (%s)", env.apb.last_error));
    repeat (20) @(posedge clk);
    do begin
      env.regs.read_event(code, detail, ok);
      if (!ok) fail("EVENT read failed");
      if (code == int'(EV_SKEW)) skew_events++;
    end while (ok && code != 15);
  end

  env.radio.mute[1] = 0;
  repeat (400) @(posedge clk);
  do begin
    env.regs.read_event(code, detail, ok);
    if (code == int'(EV_SKEW)) skew_events++;
  end while (ok && code != 15);
  env.regs.read_counter(CNT_SKEW, skew_count, ok);
  if (!ok) fail("SKEW counter read failed");
  $display("skew_clear: %0d skew errors counted, %0d SKEW events logged", skew_count, skew_events);
  if (skew_count < offsets) fail($sformatf("only %0d skew errors", skew_count));
  if (skew_events != skew_count)
    fail($sformatf("%0d SKEW events logged for %0d skew errors", skew_events, skew_count));
endtask

task automatic run_regs_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 11) == "regs_traffic") test_regs_traffic();
  else if (test_name == "skew_clear") test_skew_clear();
  else handled = 1'b0;
endtask
