module tb_regs;
  import lgn_pkg::*;
  import lgn_cofdm_regs_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned LogDepth = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  rx_cfg_t cfg;
  logic clear_req;
  rx_status_t status = '0;
  logic hdr_valid = 1'b0;
  hdr_result_t hdr = '0;
  logic [NUM_COUNTERS-1:0] cnt_inc = '0;
  logic event_valid = 1'b0;
  event_t event_entry = '0;
  logic irq;

  always #6.25 clk = !clk;

  lgn_regs #(
      .CFG         (LGN_CFG_DEFAULT),
      .rx_cfg_t    (rx_cfg_t),
      .rx_status_t (rx_status_t),
      .hdr_result_t(hdr_result_t),
      .event_t     (event_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .pready     (pready),
      .prdata     (prdata),
      .pslverr    (pslverr),
      .cfg        (cfg),
      .clear_req  (clear_req),
      .status     (status),
      .hdr_valid  (hdr_valid),
      .hdr        (hdr),
      .cnt_inc    (cnt_inc),
      .event_valid(event_valid),
      .event_entry(event_entry),
      .irq        (irq)
  );

  int errors = 0;
  int unsigned clear_pulses = 0;
  logic [31:0] clocks_since_reset = 0;

  task automatic fail(string text);
    if (errors < 20) $display("%0t: %s", $time, text);
    errors++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) clocks_since_reset <= 0;
    else clocks_since_reset <= clocks_since_reset + 1;
    if (clear_req) clear_pulses++;
  end

  // apb master with an optional event in the first clock of the access phase, the clock in
  // which the transfer acts; pready must follow after exactly one wait state
  task automatic apb(input bit is_write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic error,
                     input bit with_event = 1'b0, input event_t entry = '0);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = address;
    pwdata  = data;
    pstrb   = is_write ? strobe : 4'h0;
    pprot   = 3'($urandom());
    @(posedge clk);
    #1;
    penable = 1'b1;
    if (with_event) begin
      event_valid = 1'b1;
      event_entry = entry;
    end
    @(negedge clk);
    if (pready) fail("pready high in the first clock of the access phase");
    @(posedge clk);
    #1;
    event_valid = 1'b0;
    @(negedge clk);
    if (!pready) fail("pready low after one wait state");
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    logic error;
    apb(1'b1, address, data, strobe, unused, error);
    if (error) fail($sformatf("write to 0x%03h answered with an error", address));
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb(1'b0, address, '0, '0, data, error);
    if (error) fail($sformatf("read of 0x%03h answered with an error", address));
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected, string what);
    logic [31:0] data;
    read(address, data);
    if (data !== expected)
      fail($sformatf("%s: 0x%03h reads %h, expected %h", what, address, data, expected));
  endtask

  task automatic push_event(input event_t entry);
    @(posedge clk);
    #1;
    event_valid = 1'b1;
    event_entry = entry;
    @(posedge clk);
    #1;
    event_valid = 1'b0;
  endtask

  function automatic int find(logic [11:0] address);
    for (int i = 0; i < LGN_REG_NUM; i++) begin
      if (LGN_REG_TABLE_ADDR[i] == address) return i;
    end
    return -1;
  endfunction

  task automatic hardware_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // reset value and access type of every register
  task automatic check_map();
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] rw;
    logic [31:0] reset;
    for (int i = 0; i < LGN_REG_NUM; i++) begin
      if (LGN_REG_TABLE_ADDR[i] == LGN_REG_TIME) continue;
      expect_read(LGN_REG_TABLE_ADDR[i], LGN_REG_TABLE_RESET[i], "reset value");
    end
    for (int i = 0; i < LGN_REG_NUM; i++) begin
      if (LGN_REG_TABLE_VOLATILE[i] || LGN_REG_TABLE_W1P[i] != 0) continue;
      rw = LGN_REG_TABLE_RW[i];
      reset = LGN_REG_TABLE_RESET[i];
      write(LGN_REG_TABLE_ADDR[i], '1);
      expect_read(LGN_REG_TABLE_ADDR[i], reset | rw, "all ones written");
      write(LGN_REG_TABLE_ADDR[i], '0);
      expect_read(LGN_REG_TABLE_ADDR[i], reset & ~rw, "zeros written");
      // byte strobes
      for (int k = 0; k < 4; k++) begin
        logic [ 3:0] strobe;
        logic [31:0] value;
        logic [31:0] bytes;
        strobe = 4'($urandom());
        value  = $urandom();
        bytes  = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
        read(LGN_REG_TABLE_ADDR[i], data);
        expected = (data & ~(rw & bytes)) | (value & rw & bytes);
        write(LGN_REG_TABLE_ADDR[i], value, strobe);
        expect_read(LGN_REG_TABLE_ADDR[i], expected, "strobed write");
      end
      write(LGN_REG_TABLE_ADDR[i], reset);
      expect_read(LGN_REG_TABLE_ADDR[i], reset, "reset value restored");
    end
  endtask

  task automatic check_unmapped();
    logic [31:0] data;
    logic error;
    int unsigned unmapped = 0;
    for (int w = 0; w < (1 << (APB_ADDR_W - 2)); w++) begin
      logic [11:0] address;
      address = 12'(w * 4);
      apb(1'b0, address, '0, '0, data, error);
      if (find(address) < 0) begin
        unmapped++;
        if (!error || data != 0)
          fail($sformatf("read of unmapped 0x%03h: error %b data %h", address, error, data));
        apb(1'b1, address, '1, 4'hF, data, error);
        if (!error) fail($sformatf("write to unmapped 0x%03h without an error", address));
      end else if (error) begin
        fail($sformatf("mapped 0x%03h answered with an error", address));
      end
    end
    // unmapped writes change nothing
    for (int i = 0; i < LGN_REG_NUM; i++) begin
      if (LGN_REG_TABLE_VOLATILE[i]) continue;
      expect_read(LGN_REG_TABLE_ADDR[i], LGN_REG_TABLE_RESET[i], "after unmapped writes");
    end
    if (unmapped != (1 << (APB_ADDR_W - 2)) - LGN_REG_NUM) fail("unmapped count");
  endtask

  task automatic check_control();
    int unsigned pulses;
    pulses = clear_pulses;
    write(LGN_REG_CONTROL, 32'h1 << LGN_CONTROL_DP_RESET_LSB | 32'h1);
    repeat (3) @(posedge clk);
    if (clear_pulses != pulses + 1)
      fail($sformatf("%0d datapath reset pulses", clear_pulses - pulses));
    expect_read(LGN_REG_CONTROL, 32'h1, "control after datapath reset");
    // the datapath reset leaves the registers alone
    expect_read(LGN_REG_FRAME, LGN_FRAME_RESET, "frame after datapath reset");
    write(LGN_REG_CONTROL, 32'h0);
    #1;
    if (cfg.enable !== 1'b0) fail("enable not cleared");
    write(LGN_REG_CONTROL, 32'h1);
    #1;
    if (cfg.enable !== 1'b1) fail("enable not set");
    // configuration fields reach the struct
    write(LGN_REG_FRAME, 32'h0000_0119);
    #1;
    if (cfg.log2n != 9 || cfg.guard != GUARD_1_8 || cfg.iterations != 1 || cfg.time_interp != 0) begin
      fail("frame fields");
    end
    write(LGN_REG_FRAME, LGN_FRAME_RESET);
    write(LGN_REG_CFO_INIT, 32'h8765_4321);
    #1;
    if (cfg.cfo_init != 32'h8765_4321) fail("cfo_init field");
    write(LGN_REG_CFO_INIT, 0);
    write(LGN_REG_DET, 32'h0155_00AA);
    #1;
    if (cfg.det.threshold != 8'hAA || cfg.det.plateau_min != 10'h155) fail("detector fields");
    write(LGN_REG_DET, LGN_DET_RESET);
    write(LGN_REG_LOCK_RUN, 32'h0000_00A5);
    #1;
    if (cfg.lock.recover_run != 4'h5 || cfg.lock.bad_run != 4'hA) fail("lock fields");
    write(LGN_REG_LOCK_RUN, LGN_LOCK_RUN_RESET);
    if (cfg.agc.init_gain != 32 || cfg.agc.target != 8'h40 || cfg.agc.clip_level != 8'd120 || cfg.det.threshold != 8'd51 || cfg.track_gain != 16'(LGN_TRACK_RESET)) begin
      fail("agc or tracking reset fields");
    end
  endtask

  task automatic check_counters();
    logic [31:0] data;
    // one increment each, then saturation
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      repeat (i + 1) begin
        @(posedge clk);
        #1;
        cnt_inc = NUM_COUNTERS'(1) << i;
      end
      @(posedge clk);
      #1;
      cnt_inc = '0;
    end
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      expect_read(LGN_REG_COUNTER_DETECT + 12'(4 * i), i + 1, "counter");
    end
    @(negedge clk);
    force u_dut.counter[CNT_SKEW] = 32'hFFFF_FFFD;
    @(negedge clk);
    release u_dut.counter[CNT_SKEW];
    repeat (5) begin
      @(posedge clk);
      #1;
      cnt_inc = NUM_COUNTERS'(1) << CNT_SKEW;
    end
    @(posedge clk);
    #1;
    cnt_inc = '0;
    expect_read(LGN_REG_COUNTER_SKEW, 32'hFFFF_FFFF, "saturated counter");
    // a clear and an increment in the same clock leave one count, the clear following the
    // clock in which the write acts
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = LGN_REG_CONTROL;
    pwdata  = 32'h1 | (32'h1 << LGN_CONTROL_CNT_CLEAR_LSB);
    pstrb   = 4'hF;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(posedge clk);
    #1;
    cnt_inc = NUM_COUNTERS'(1) << CNT_HDR_OK;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    cnt_inc = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      expect_read(LGN_REG_COUNTER_DETECT + 12'(4 * i), (i == CNT_HDR_OK) ? 1 : 0,
                  "counter after clear");
    end
    read(LGN_REG_COUNTER_HDR_OK, data);
  endtask

  task automatic check_event_log();
    logic [31:0] data;
    logic [31:0] stamps[$];
    event_t entries[$];
    logic error;
    expect_read(LGN_REG_EVENT, 32'h0000_000F, "empty log");
    expect_read(LGN_REG_EVENT_STATUS, 0, "empty log status");
    // more pushes than entries drop the oldest
    for (int i = 0; i < LogDepth + 4; i++) begin
      event_t entry;
      entry.code   = event_e'(i % 10);
      entry.detail = 12'($urandom());
      @(posedge clk);
      #1;
      event_valid = 1'b1;
      event_entry = entry;
      stamps.push_back(clocks_since_reset);
      entries.push_back(entry);
      @(posedge clk);
      #1;
      event_valid = 1'b0;
    end
    repeat (4) begin
      void'(stamps.pop_front());
      void'(entries.pop_front());
    end
    expect_read(LGN_REG_EVENT_STATUS, 32'h0000_0100 | LogDepth, "full log status");
    for (int i = 0; i < LogDepth; i++) begin
      expect_read(LGN_REG_EVENT, {16'h0, entries[i].detail, entries[i].code}, "popped entry");
      expect_read(LGN_REG_EVENT_TIME, stamps[i], "popped time stamp");
    end
    expect_read(LGN_REG_EVENT, 32'h0000_000F, "log empty again");
    expect_read(LGN_REG_EVENT_TIME, stamps[LogDepth-1], "time stamp kept on an empty read");
    write(LGN_REG_EVENT_STATUS, 32'h0000_0100);
    expect_read(LGN_REG_EVENT_STATUS, 0, "overflow cleared");
    // a pop and a push in one clock
    push_event('{code: EV_HDR_OK, detail: 12'h123});
    apb(1'b0, LGN_REG_EVENT, '0, '0, data, error, 1'b1, '{code: EV_FRAME_END, detail: 12'h456});
    if (data != {16'h0, 12'h123, 4'(EV_HDR_OK)}) fail("pop in the clock of a push");
    expect_read(LGN_REG_EVENT_STATUS, 1, "level after pop and push");
    expect_read(LGN_REG_EVENT, {16'h0, 12'h456, 4'(EV_FRAME_END)}, "entry pushed during the pop");
    // a pop and a push on a full log keep every entry but the one read
    for (int i = 0; i < LogDepth; i++) push_event('{code: EV_DETECT, detail: 12'(i)});
    apb(1'b0, LGN_REG_EVENT, '0, '0, data, error, 1'b1, '{code: EV_SKEW, detail: 12'hABC});
    if (data != {16'h0, 12'h000, 4'(EV_DETECT)}) fail("pop of a full log");
    expect_read(LGN_REG_EVENT_STATUS, LogDepth, "full log without overflow");
    for (int i = 1; i < LogDepth; i++)
      expect_read(LGN_REG_EVENT, {16'h0, 12'(i), 4'(EV_DETECT)}, "full log order");
    expect_read(LGN_REG_EVENT, {16'h0, 12'hABC, 4'(EV_SKEW)}, "full log tail");
    // a push into an empty log during a read returns the empty code
    apb(1'b0, LGN_REG_EVENT, '0, '0, data, error, 1'b1, '{code: EV_RELOCK, detail: 12'h001});
    if (data != 32'h0000_000F) fail("read of an empty log during a push");
    expect_read(LGN_REG_EVENT, {16'h0, 12'h001, 4'(EV_RELOCK)}, "entry kept");
  endtask

  task automatic check_irq();
    logic [31:0] data;
    logic error;
    write(LGN_REG_IRQ_STATUS, '1);
    expect_read(LGN_REG_IRQ_STATUS, 0, "irq status cleared");
    push_event('{code: EV_HDR_FAIL, detail: 12'h0});
    expect_read(LGN_REG_IRQ_STATUS, 32'h1 << LGN_IRQ_STATUS_HDR_FAIL_LSB, "irq status set");
    if (irq) fail("irq while disabled");
    write(LGN_REG_IRQ_ENABLE, 32'h1 << LGN_IRQ_STATUS_HDR_FAIL_LSB);
    @(posedge clk);
    #1;
    if (!irq) fail("irq not raised");
    // clear and set in the same clock leave the bit set
    apb(1'b1, LGN_REG_IRQ_STATUS, 32'h1 << LGN_IRQ_STATUS_HDR_FAIL_LSB, 4'hF, data, error, 1'b1,
        '{code: EV_HDR_FAIL, detail: 12'h0});
    expect_read(LGN_REG_IRQ_STATUS, 32'h1 << LGN_IRQ_STATUS_HDR_FAIL_LSB, "set wins over clear");
    if (!irq) fail("irq dropped by a collision");
    write(LGN_REG_IRQ_STATUS, 32'h1 << LGN_IRQ_STATUS_HDR_FAIL_LSB);
    expect_read(LGN_REG_IRQ_STATUS, 0, "irq status cleared again");
    @(posedge clk);
    #1;
    if (irq) fail("irq stays after clear");
    // a clear with its byte strobe off does nothing
    push_event('{code: EV_SKEW, detail: 12'h0});
    apb(1'b1, LGN_REG_IRQ_STATUS, '1, 4'hD, data, error);
    expect_read(LGN_REG_IRQ_STATUS, 32'h1 << LGN_IRQ_STATUS_SKEW_LSB, "w1c under strobe");
    apb(1'b1, LGN_REG_IRQ_STATUS, '1, 4'h2, data, error);
    expect_read(LGN_REG_IRQ_STATUS, 0, "w1c byte 1");
    write(LGN_REG_IRQ_ENABLE, 0);
    while (1) begin
      read(LGN_REG_EVENT, data);
      if (data[3:0] == 4'hF) break;
    end
  endtask

  task automatic check_inputs();
    hdr_result_t value;
    value = '0;
    value.status = HDR_FAIL_CRC;
    value.constellation = CONST_64QAM;
    value.num_data = 8'd201;
    value.fft_code = 2'd2;
    value.guard = GUARD_1_8;
    value.frame_count = 16'hBEEF;
    value.corrected = 4'd7;
    for (int i = 0; i < HDR_INFO_LONG; i += 32) value.info = (value.info << 32) | $urandom();
    @(posedge clk);
    #1;
    hdr_valid = 1'b1;
    hdr = value;
    @(posedge clk);
    #1;
    hdr_valid = 1'b0;
    hdr = '0;
    expect_read(LGN_REG_HDR_STATUS,
                32'(HDR_FAIL_CRC) | (32'h1 << LGN_HDR_STATUS_CAPTURED_LSB)
                | (32'(CONST_64QAM) << 4) | (32'd2 << 8) | (32'(GUARD_1_8) << 12) | (32'd7 << 16)
                | (32'd201 << 24),
                "header status");
    expect_read(LGN_REG_HDR_FRAME, 32'hBEEF, "header frame count");
    for (int i = 0; i < 5; i++) begin
      expect_read(LGN_REG_HDR_INFO_0 + 12'(4 * i), 32'(value.info >> (32 * i)), "header info");
    end
    status.lock_state = LOCK_LOCKED;
    status.cfg_error = 1'b1;
    status.cfo = 32'hFEDC_BA98;
    status.snr = 16'h1234;
    status.gain[0] = 6'd17;
    status.gain[1] = 6'd42;
    @(posedge clk);
    expect_read(LGN_REG_STATUS, 32'h2 | 32'h10 | (32'd17 << 8) | (32'd42 << 16), "status");
    expect_read(LGN_REG_CFO, 32'hFEDC_BA98, "cfo");
    expect_read(LGN_REG_SNR, 32'h1234, "snr");
    status = '0;
  endtask

  // an access held in its access phase across the end of a reset completes as if its setup
  // clock were the first clock after the reset
  task automatic check_held_access();
    int unsigned clocks;
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = LGN_REG_IRQ_ENABLE;
    pwdata  = 32'h9;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    if (pready) fail("pready high in reset");
    rst_n  = 1'b1;
    clocks = 0;
    while (!pready && clocks < 10) begin
      @(negedge clk);
      clocks++;
    end
    if (clocks != 2) fail($sformatf("held access completed %0d clocks after the reset", clocks));
    if (pslverr) fail("held access answered with an error");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    expect_read(LGN_REG_IRQ_ENABLE, 32'h9, "write held across the reset");
    write(LGN_REG_IRQ_ENABLE, 32'h0);
  endtask

  initial begin
    logic [31:0] data;
    logic [31:0] first_time;
    repeat (3) @(negedge clk);
    // an access in the first clock after reset
    @(posedge clk);
    rst_n <= 1'b1;
    write(LGN_REG_IRQ_ENABLE, 32'h3);
    expect_read(LGN_REG_IRQ_ENABLE, 32'h3, "first access after reset");
    write(LGN_REG_IRQ_ENABLE, 32'h0);

    check_map();
    check_unmapped();
    check_control();
    check_counters();
    check_event_log();
    check_irq();
    check_inputs();

    // reset in the middle of traffic brings back every reset value
    write(LGN_REG_FRAME, 32'h0000_0019);
    push_event('{code: EV_DETECT, detail: 12'h7});
    write(LGN_REG_CFO_INIT, 32'h1234_5678);
    @(posedge clk);
    #1;
    event_valid = 1'b1;
    event_entry = '{code: EV_SKEW, detail: 12'h9};
    cnt_inc = '1;
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    event_valid = 1'b0;
    cnt_inc = '0;
    // no transfer completes in reset
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = LGN_REG_IRQ_ENABLE;
    pwdata = '1;
    pstrb = 4'hF;
    @(posedge clk);
    #1;
    penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (pready) fail("pready high in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    write(LGN_REG_IRQ_ENABLE, 32'h5);
    expect_read(LGN_REG_IRQ_ENABLE, 32'h5, "first access after the second reset");
    write(LGN_REG_IRQ_ENABLE, 32'h0);
    read(LGN_REG_TIME, first_time);
    if (first_time > 20) fail("time stamp not reset");
    for (int i = 0; i < LGN_REG_NUM; i++) begin
      if (LGN_REG_TABLE_ADDR[i] == LGN_REG_TIME) continue;
      expect_read(LGN_REG_TABLE_ADDR[i], LGN_REG_TABLE_RESET[i],
                  "reset value after mid-traffic reset");
    end
    check_held_access();

    if (errors != 0) begin
      $display("FAIL regs %0d errors", errors);
      $error("regs");
    end else begin
      $display("PASS regs (%0d registers)", LGN_REG_NUM);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL regs watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
