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

task automatic run_regs_test(output bit handled);
  handled = 1'b1;
  if (test_name.substr(0, 11) == "regs_traffic") test_regs_traffic();
  else handled = 1'b0;
endtask
