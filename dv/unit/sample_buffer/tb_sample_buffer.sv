module tb_sample_buffer;
  import lgn_pkg::*;

  parameter int unsigned NUM_ANT = 2;
  parameter int unsigned N_MAX = 1024;
  parameter int unsigned IN_W = 12;

  localparam lgn_cfg_t CFG = '{num_ant: NUM_ANT, n_max: N_MAX, in_w: IN_W};
  localparam int unsigned Depth = sample_depth(CFG);
  localparam int unsigned Words = Depth / 2;
  localparam int unsigned TapLatency = 5;
  localparam int unsigned FullRateGap = 8;
  localparam longint unsigned WatchdogCycles = 3_000_000;

  logic clk = 1'b0;
  logic rst_early_n = 1'b1;
  logic rst_n = 1'b0;
  logic clear_next = 1'b0;
  logic clear = 1'b0;
  logic wr_valid = 1'b0;
  pair_t wr_pair = '0;
  logic [SIDX_W-1:0] wr_sidx = '0;
  logic skew_error = 1'b0;
  logic [LOG2N_W-1:0] log2n = LOG2N_W'(8);
  logic tap_valid;
  pair_t tap_cur;
  pair_t tap_half;
  pair_t tap_full;
  logic [SIDX_W-1:0] tap_sidx;
  logic burst_req_valid = 1'b0;
  logic burst_req_ready;
  burst_req_t burst_req = '0;
  logic burst_valid;
  logic burst_ready = 1'b0;
  burst_beat_t burst;
  logic overrun;

  always #6.25 clk = !clk;

  // rst_n and clear one clock behind their early copies, as the reset synchronizer and the
  // sequencer give them
  always @(posedge clk or negedge rst_early_n) begin
    if (!rst_early_n) begin
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  always @(posedge clk) clear <= clear_next;

  lgn_sample_buffer #(
      .CFG         (CFG),
      .pair_t      (pair_t),
      .burst_req_t (burst_req_t),
      .burst_beat_t(burst_beat_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_early_n    (rst_early_n),
      .clear_next     (clear_next),
      .wr_valid       (wr_valid),
      .wr_pair        (wr_pair),
      .wr_sidx        (wr_sidx),
      .skew_error     (skew_error),
      .log2n          (log2n),
      .tap_valid      (tap_valid),
      .tap_cur        (tap_cur),
      .tap_half       (tap_half),
      .tap_full       (tap_full),
      .tap_sidx       (tap_sidx),
      .burst_req_valid(burst_req_valid),
      .burst_req_ready(burst_req_ready),
      .burst_req      (burst_req),
      .burst_valid    (burst_valid),
      .burst_ready    (burst_ready),
      .burst          (burst),
      .overrun        (overrun)
  );

  // bookkeeping
  longint unsigned cycle = 0;
  int errors = 0;
  string first_error = "";

  function automatic void fail(string msg);
    errors++;
    if (first_error == "") first_error = msg;
    $display("%0t ERROR %s", $time, msg);
  endfunction

  // reference of every pair presented since reset or clear
  pair_t ref_mem[logic [SIDX_W-1:0]];
  logic [SIDX_W-1:0] head = '0;
  logic [SIDX_W-1:0] next_sidx = 32'hffff_fc00;
  int unsigned written = 0;

  function automatic logic in_store(logic [SIDX_W-1:0] sidx);
    return written != 0 && (head - sidx) < written && ref_mem.exists(sidx);
  endfunction

  function automatic logic gone(logic [SIDX_W-1:0] sidx);
    return written == 0 || (head - sidx) >= written || ((head >> 1) - (sidx >> 1)) >= Words;
  endfunction

  function automatic cplx_t random_sample();
    cplx_t sample;
    logic signed [IN_W-1:0] re;
    logic signed [IN_W-1:0] im;
    re = IN_W'($urandom);
    im = IN_W'($urandom);
    sample.re = DATA_W'(re);
    sample.im = DATA_W'(im);
    return sample;
  endfunction

  function automatic pair_t random_pair();
    pair_t pair;
    pair = '0;
    for (int a = 0; a < NUM_ANT; a++) begin
      pair.sample[a] = random_sample();
      pair.tag[a] = GAIN_W'($urandom);
    end
    return pair;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // writer
  bit writing = 1'b0;
  int unsigned gap_min = FullRateGap;
  int unsigned gap_max = FullRateGap;

  initial begin
    forever begin
      @(negedge clk);
      if (writing && rst_n) begin
        wr_valid = 1'b1;
        wr_pair  = random_pair();
        wr_sidx  = next_sidx;
        @(posedge clk);
        next_sidx++;
        @(negedge clk);
        wr_valid = 1'b0;
        wr_pair  = '0;
        repeat ($urandom_range(gap_max, gap_min) - 2) @(negedge clk);
      end
    end
  end

  // tap scoreboard
  typedef struct {
    logic [SIDX_W-1:0] sidx;
    longint unsigned due;
    pair_t cur;
    pair_t half;
    pair_t full;
    int unsigned log2n;
    logic have_log2n;
    int unsigned written;
  } tap_expect_t;

  tap_expect_t tap_queue[$];
  int unsigned taps_checked = 0;
  bit check_taps = 1'b1;

  always @(posedge clk) begin
    if (rst_n && !clear && wr_valid) begin
      ref_mem[wr_sidx] = wr_pair;
      head = wr_sidx;
      written++;
    end

    // check the tap due now
    if (rst_n) begin
      if (tap_queue.size() != 0 && tap_queue[0].due == cycle) begin
        tap_expect_t e;
        int unsigned n;
        e = tap_queue.pop_front();
        n = 1 << e.log2n;
        if (!tap_valid) begin
          fail($sformatf("tap of pair %0d missing", e.sidx));
        end else begin
          if (tap_sidx != e.sidx) fail($sformatf("tap index %0d, expected %0d", tap_sidx, e.sidx));
          if (tap_cur != e.cur) fail($sformatf("tap_cur of pair %0d", e.sidx));
          if (check_taps) begin
            if (tap_half != expected_tap(e.sidx, n / 2, e.written))
              fail($sformatf("tap_half of pair %0d, N %0d", e.sidx, n));
            if (tap_full != expected_tap(e.sidx, n, e.written))
              fail($sformatf("tap_full of pair %0d, N %0d", e.sidx, n));
          end
          taps_checked++;
        end
      end else if (tap_valid) begin
        fail($sformatf("unexpected tap %0d", tap_sidx));
      end
    end

    // a clear drops every tap not yet presented
    if (!rst_n || clear) begin
      tap_queue.delete();
    end else begin
      foreach (tap_queue[i]) begin
        if (!tap_queue[i].have_log2n) begin
          tap_queue[i].log2n = log2n;
          tap_queue[i].have_log2n = 1'b1;
        end
      end
      if (wr_valid) begin
        tap_expect_t e;
        e.sidx = wr_sidx;
        e.due = cycle + TapLatency;
        e.cur = wr_pair;
        e.have_log2n = 1'b0;
        e.written = written;
        tap_queue.push_back(e);
      end
    end
  end

  function automatic pair_t expected_tap(logic [SIDX_W-1:0] sidx, int unsigned distance,
                                         int unsigned count);
    if (distance >= count) return '0;
    if (!ref_mem.exists(sidx - distance)) return '0;
    return ref_mem[sidx-distance];
  endfunction

  // burst scoreboard
  bit burst_open = 1'b0;
  burst_req_t open_req;
  logic [SIDX_W-1:0] expect_sidx;
  int unsigned beats_left = 0;
  int unsigned beats_seen = 0;
  bit check_data = 1'b1;
  bit rate_check = 1'b0;
  bit rate_started = 1'b0;
  int unsigned overruns = 0;
  int unsigned bubbles = 0;
  longint unsigned accept_cycle = 0;
  longint unsigned first_beat_latency = 0;
  longint unsigned worst_first_beat = 0;
  int unsigned bursts_done = 0;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      if (rst_n && burst_valid) fail("beat presented during clear");
      burst_open   <= 1'b0;
      rate_started <= 1'b0;
    end else begin
      if (overrun) overruns++;
      if (burst_valid && burst_ready) begin
        if (!burst_open) begin
          fail("beat without a burst");
        end else begin
          pair_t expected;
          int unsigned a;
          a = open_req.ant;
          if (burst.sidx != expect_sidx)
            fail($sformatf("beat index %0d, expected %0d", burst.sidx, expect_sidx));
          if (burst.ant != open_req.ant || burst.dest != open_req.dest)
            fail("beat antenna or dest");
          if (burst.first != (beats_seen == 0)) fail("beat first flag");
          if (burst.last != (beats_left == 1)) fail("beat last flag");
          if (check_data) begin
            if (!ref_mem.exists(burst.sidx)) begin
              fail($sformatf("beat %0d not in the reference", burst.sidx));
            end else begin
              expected = ref_mem[burst.sidx];
              if (burst.sample != expected.sample[a] || burst.tag != expected.tag[a])
                fail($sformatf("beat %0d antenna %0d data", burst.sidx, a));
            end
          end
          if (beats_seen == 0 && rate_check) begin
            first_beat_latency = cycle - accept_cycle;
            if (first_beat_latency > worst_first_beat) worst_first_beat = first_beat_latency;
          end
          expect_sidx  <= expect_sidx + 1;
          beats_left   <= beats_left - 1;
          beats_seen   <= beats_seen + 1;
          rate_started <= 1'b1;
          if (beats_left == 1) begin
            burst_open   <= 1'b0;
            rate_started <= 1'b0;
            bursts_done++;
          end
        end
      end else if (burst_valid && !burst_open) begin
        fail("burst valid without a request");
      end
      if (rate_check && rate_started && burst_open && burst_ready && !burst_valid) begin
        bubbles++;
        fail($sformatf("burst rate broken at beat %0d", beats_seen));
      end
      if (burst_req_valid && burst_req_ready) begin
        if (burst_open) fail("request taken while a burst is open");
        burst_open <= 1'b1;
        open_req <= burst_req;
        expect_sidx <= burst_req.start;
        beats_left <= 1 << burst_req.log2len;
        beats_seen <= 0;
        accept_cycle = cycle;
      end
    end
  end

  task automatic request_burst(logic [SIDX_W-1:0] start, int unsigned log2len, int unsigned ant,
                               burst_dest_e dest);
    @(negedge clk);
    burst_req_valid = 1'b1;
    burst_req.start = start;
    burst_req.log2len = LOG2N_W'(log2len);
    burst_req.ant = 1'(ant);
    burst_req.dest = dest;
    if ($test$plusargs("verbose"))
      $display(
          "%0t request %0d len %0d head %0d written %0d", $time, start, 1 << log2len, head, written
      );
    do @(posedge clk); while (!burst_req_ready);
    @(negedge clk);
    burst_req_valid = 1'b0;
  endtask

  task automatic wait_burst_done(longint unsigned limit);
    longint unsigned deadline;
    deadline = cycle + limit;
    while ((burst_open || burst_req_valid) && cycle < deadline) @(posedge clk);
    if (burst_open) fail("burst did not finish");
    @(negedge clk);
  endtask

  task automatic wait_written(int unsigned count);
    while (written < count) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic start_writes(int unsigned gap_lo, int unsigned gap_hi);
    gap_min = gap_lo;
    gap_max = gap_hi;
    writing = 1'b1;
  endtask

  task automatic stop_writes();
    writing = 1'b0;
    @(negedge clk);
    while (wr_valid) @(negedge clk);
    repeat (12) @(negedge clk);
  endtask

  task automatic pulse_clear(int unsigned length);
    @(negedge clk);
    clear_next = 1'b1;
    @(negedge clk);
    written = 0;
    repeat (length - 1) @(negedge clk);
    clear_next = 1'b0;
    @(negedge clk);
  endtask

  function automatic int unsigned max_log2n();
    return log2_n_max(CFG);
  endfunction

  // a start that stays readable for the whole burst while writes continue at full rate
  function automatic logic [SIDX_W-1:0] safe_start(int unsigned len);
    int unsigned span;
    int unsigned oldest;
    span   = (written < Depth - len / 4 - 32) ? written : Depth - len / 4 - 32;
    oldest = span - 1;
    return head - (len - 1) - $urandom_range(oldest - (len - 1), 0);
  endfunction

  // overrun at the depth's edge, writes paused
  task automatic edge_case(int unsigned log2len, int offset, bit expect_overrun);
    logic [SIDX_W-1:0] start;
    int unsigned pulses_before;
    start = {head[SIDX_W-1:1], 1'b0} - (Depth - 2) + offset;
    if (gone(start) != expect_overrun) fail("edge case set up wrongly");
    pulses_before = overruns;
    check_data = !expect_overrun;
    request_burst(start, log2len, $urandom_range(NUM_ANT - 1, 0), DEST_XCORR);
    wait_burst_done(4 << log2len);
    repeat (4) @(posedge clk);
    if (expect_overrun && overruns != pulses_before + 1)
      fail($sformatf(
           "edge offset %0d: %0d overrun pulses, expected 1", offset, overruns - pulses_before));
    if (!expect_overrun && overruns != pulses_before)
      fail($sformatf("edge offset %0d: unexpected overrun", offset));
    check_data = 1'b1;
  endtask

  initial begin
    int unsigned len_log2;
    if ($test$plusargs("verbose")) $display("depth %0d pairs", Depth);
    rst_early_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_early_n = 1'b1;

    // writes at full rate and slower, taps with a live search size
    log2n = LOG2N_W'(5);
    start_writes(FullRateGap, FullRateGap);
    wait_written(300);
    for (int k = 0; k < 12; k++) begin
      @(negedge clk);
      log2n = LOG2N_W'($urandom_range(max_log2n(), 5));
      if (k % 3 == 2) begin
        gap_min = FullRateGap;
        gap_max = 40;
      end else begin
        gap_min = FullRateGap;
        gap_max = FullRateGap;
      end
      wait_written(written + 200);
    end
    log2n = LOG2N_W'(max_log2n());
    wait_written(Depth + 64);

    $display("%0t phase: bursts of 256 to 1024", $time);
    // bursts of 256 to 1024 from both antennas at the full input rate, with the rate checked
    gap_min = FullRateGap;
    gap_max = FullRateGap;
    burst_ready = 1'b1;
    rate_check = 1'b1;
    for (int k = 0; k < 24; k++) begin
      len_log2 = $urandom_range((max_log2n() < 10) ? max_log2n() : 10, 8);
      request_burst(safe_start(1 << len_log2), len_log2, k % NUM_ANT,
                    (k % 3 == 0) ? DEST_XCORR : DEST_FFT);
      wait_burst_done(8 << len_log2);
    end
    if (worst_first_beat > 8) fail($sformatf("first beat after %0d clocks", worst_first_beat));

    $display("%0t phase: short bursts, odd starts", $time);
    // short bursts, odd starts and random backpressure
    rate_check = 1'b0;
    fork
      begin
        for (int k = 0; k < 40; k++) begin
          len_log2 = $urandom_range(6, 0);
          request_burst(safe_start(1 << len_log2), len_log2, $urandom_range(NUM_ANT - 1, 0),
                        DEST_FFT);
          wait_burst_done(64 << len_log2);
        end
      end
      begin
        for (int k = 0; k < 20000; k++) begin
          @(negedge clk);
          burst_ready = ($urandom_range(3, 0) != 0);
        end
      end
    join_any
    wait_burst_done(100000);
    disable fork;
    burst_ready = 1'b1;

    $display("%0t phase: overrun at the depth's edge", $time);
    // bursts that end on the newest pair, taken in the clock after it arrives
    for (int k = 0; k < 24; k++) begin
      len_log2 = (k % 3 == 0) ? 0 : ((k % 3 == 1) ? 1 : 4);
      @(posedge clk);
      while (!(wr_valid && !clear)) @(posedge clk);
      @(negedge clk);
      burst_req_valid = 1'b1;
      burst_req.start = head - ((1 << len_log2) - 1);
      burst_req.log2len = LOG2N_W'(len_log2);
      burst_req.ant = 1'(k % NUM_ANT);
      burst_req.dest = DEST_XCORR;
      @(posedge clk);
      if (!burst_req_ready) fail("burst request not taken at once");
      @(negedge clk);
      burst_req_valid = 1'b0;
      wait_burst_done(200);
    end

    // overrun at the depth's edge
    stop_writes();
    edge_case(8, 0, 1'b0);
    edge_case(8, -1, 1'b1);
    edge_case(8, 1, 1'b0);
    edge_case($clog2(Depth) - 1, 0, 1'b0);
    if (overruns != 1) fail("overrun count after edge cases");

    $display("%0t phase: a burst that stalls", $time);
    // a burst that stalls deadline its words are overwritten
    begin
      logic [SIDX_W-1:0] start;
      int unsigned pulses_before;
      start = {head[SIDX_W-1:1], 1'b0} - (Depth - 2) + 16;
      pulses_before = overruns;
      check_data = 1'b0;
      burst_ready = 1'b0;
      request_burst(start, 8, 0, DEST_FFT);
      start_writes(FullRateGap, FullRateGap);
      wait_written(written + 64);
      burst_ready = 1'b1;
      wait_burst_done(10000);
      if (overruns != pulses_before + 1)
        fail($sformatf("stalled burst: %0d overrun pulses, expected 1", overruns - pulses_before));
      check_data = 1'b1;
    end

    $display("%0t phase: clear in mid-burst", $time);
    // clear in mid-burst, then a request in the first clock after it
    for (int k = 0; k < 6; k++) begin
      int unsigned pulses_before;
      request_burst(safe_start(512), 9, k % NUM_ANT, DEST_FFT);
      repeat ($urandom_range(300, 2)) @(posedge clk);
      if (k == 0) begin
        // the request meets the first clock after clear
        pulses_before = overruns;
        check_data = 1'b0;
        @(negedge clk);
        clear_next = 1'b1;
        @(negedge clk);
        written = 0;
        clear_next = 1'b0;
        @(negedge clk);
        burst_req_valid = 1'b1;
        burst_req.start = head - 15;
        burst_req.log2len = LOG2N_W'(4);
        burst_req.ant = 1'b0;
        burst_req.dest = DEST_FFT;
        @(posedge clk);
        if (!burst_req_ready) fail("request not taken in the first clock after clear");
        @(negedge clk);
        burst_req_valid = 1'b0;
        wait_burst_done(1000);
        repeat (4) @(posedge clk);
        if (overruns != pulses_before + 1) fail("burst of cleared samples without overrun");
        check_data = 1'b1;
      end else begin
        pulse_clear($urandom_range(3, 1));
        if (burst_valid) fail("beat after clear");
      end
      wait_written(Depth / 2 + 64);
    end

    $display("%0t phase: skew errors before their clear", $time);
    // The pairing restarts after each lost sample while the flush waits, so the next pair
    // jumps ahead. The taps across the jump are not specified, and the clear drops them.
    // Each jump leaves an even pair without its odd partner, and that pair must still be read
    // back, after a jump to an odd index and after one to an even index.
    stop_writes();
    check_taps = 1'b0;
    for (int k = 0; k < 2; k++) begin
      logic [SIDX_W-1:0] orphan;
      if (head[0]) begin
        start_writes(FullRateGap, FullRateGap);
        wait_written(written + 1);
        stop_writes();
      end
      orphan = head;
      if (orphan[0]) fail("skew jump set up after an odd pair");
      @(negedge clk);
      skew_error = 1'b1;
      @(negedge clk);
      skew_error = 1'b0;
      next_sidx += 10 + k;
      start_writes(FullRateGap, FullRateGap);
      wait_written(written + 20);
      stop_writes();
      request_burst(orphan - 1, 1, k % NUM_ANT, DEST_FFT);
      wait_burst_done(1000);
    end
    pulse_clear(2);
    check_taps = 1'b1;
    start_writes(FullRateGap, FullRateGap);
    wait_written(Depth / 2 + 64);

    $display("%0t phase: reset in mid-traffic", $time);
    // reset in mid-traffic, a pair in the first clock after it
    request_burst(safe_start(256), 8, 0, DEST_FFT);
    repeat (100) @(negedge clk);
    writing = 1'b0;
    rst_early_n = 1'b0;
    ref_mem.delete();
    written = 0;
    repeat (3) @(negedge clk);
    if (burst_req_ready) fail("request ready in reset");
    rst_early_n = 1'b1;
    @(negedge clk);
    if (!burst_req_ready) fail("request not ready in the first clock after reset");
    wr_valid = 1'b1;
    wr_pair  = random_pair();
    wr_sidx  = next_sidx;
    next_sidx++;
    @(negedge clk);
    wr_valid = 1'b0;
    repeat (8) @(negedge clk);
    start_writes(FullRateGap, FullRateGap);
    wait_written(Words + 40);
    request_burst(safe_start(1 << 8), 8, NUM_ANT - 1, DEST_FFT);
    wait_burst_done(4000);
    stop_writes();

    repeat (20) @(posedge clk);
    if (taps_checked < 1000) fail($sformatf("only %0d taps checked", taps_checked));
    if (errors == 0) begin
      $display("taps %0d bursts %0d overruns %0d worst first-beat latency %0d", taps_checked,
               bursts_done, overruns, worst_first_beat);
      $display("PASS sample_buffer");
    end else begin
      $display("FAIL sample_buffer %s", first_error);
      $error("sample buffer test failed");
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL sample_buffer watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
