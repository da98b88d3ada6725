module tb_input_pair #(
    parameter int unsigned NUM_ANT = 2,
    parameter int unsigned IN_W = 12
);
  import lgn_pkg::*;

  localparam lgn_cfg_t Cfg = '{num_ant: NUM_ANT, n_max: 1024, in_w: IN_W};
  localparam int unsigned IndexW = 2 * IN_W;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned FifoDepth = 8;

  logic clk = 1'b0;
  logic rst_early_n = 1'b1;
  logic rst_n = 1'b0;
  logic clear_next = 1'b0;
  logic clear = 1'b0;

  logic [NUM_ANT-1:0] tvalid;
  logic [NUM_ANT-1:0] tready;
  logic [NUM_ANT-1:0][IN_TDATA_W-1:0] tdata;
  logic pair_valid;
  pair_t pair;
  logic [SIDX_W-1:0] pair_sidx;
  logic skew_error;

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

  lgn_input_pair #(
      .CFG   (Cfg),
      .pair_t(pair_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_early_n  (rst_early_n),
      .clear        (clear),
      .clear_next   (clear_next),
      .s_axis_tvalid(tvalid),
      .s_axis_tready(tready),
      .s_axis_tdata (tdata),
      .pair_valid   (pair_valid),
      .pair         (pair),
      .pair_sidx    (pair_sidx),
      .skew_error   (skew_error)
  );

  // sources: one sample per antenna in every slot of eight clocks, at a random clock
  // of the slot, so consecutive samples can be closer than eight clocks
  int credit[NUM_ANT];
  int unsigned sent[NUM_ANT];
  int unsigned offset[NUM_ANT];
  bit armed[NUM_ANT];
  int unsigned slot_clock;
  int pause_total[NUM_ANT];
  int pause_done[NUM_ANT];
  bit jitter = 1'b1;
  int errors = 0;
  int unsigned cycle = 0;

  function automatic logic [IN_TDATA_W-1:0] encode(int unsigned index, int unsigned ant);
    logic [IN_TDATA_W-1:0] word;
    word = IN_TDATA_W'($urandom());
    word[IN_W-1:0] = IN_W'(index);
    word[IN_LANE_W+IN_W-1:IN_LANE_W] = IN_W'(index >> IN_W);
    return word;
  endfunction

  function automatic int unsigned decode(cplx_t value, output logic sign_ok);
    logic [IN_W-1:0] re_bits;
    logic [IN_W-1:0] im_bits;
    re_bits = value.re[IN_W-1:0];
    im_bits = value.im[IN_W-1:0];
    sign_ok = (value.re >>> (IN_W - 1)) == (re_bits[IN_W-1] ? -1 : 0) &&
              (value.im >>> (IN_W - 1)) == (im_bits[IN_W-1] ? -1 : 0);
    return {8'd0, im_bits, re_bits};
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      tvalid <= '0;
      for (int a = 0; a < NUM_ANT; a++) begin
        credit[a] = 0;
        sent[a] = 0;
        armed[a] = 1'b0;
        pause_done[a] = pause_total[a];
      end
      slot_clock <= 0;
    end else begin
      slot_clock <= (slot_clock == 7) ? 0 : slot_clock + 1;
      for (int a = 0; a < NUM_ANT; a++) begin
        if (tvalid[a] && tready[a]) begin
          sent[a] = sent[a] + 1;
        end
        if (slot_clock == 0) begin
          credit[a] = credit[a] + 1 - (pause_total[a] - pause_done[a]);
          pause_done[a] = pause_total[a];
          if (credit[a] > 0 && !armed[a]) begin
            armed[a]  = 1'b1;
            offset[a] = jitter ? $urandom_range(0, 3) : 0;
            credit[a] = credit[a] - 1;
          end
        end
        // a valid once raised waits for ready, as the protocol requires
        if (!(tvalid[a] && !tready[a])) begin
          if (armed[a] && slot_clock >= offset[a]) begin
            tvalid[a] <= 1'b1;
            tdata[a]  <= encode(sent[a], a);
            armed[a] = 1'b0;
          end else begin
            tvalid[a] <= 1'b0;
          end
        end
      end
    end
  end

  // scoreboard
  int unsigned pairs = 0;
  int unsigned skew_events = 0;
  int unsigned expected_sidx = 0;
  int unsigned last_pair_cycle = 0;
  logic gap_allowed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_sidx <= 0;
      gap_allowed   <= 1'b0;
      if (tready != '0) begin
        $display("tready %b in reset at cycle %0d", tready, cycle);
        errors++;
      end
    end else begin
      if (clear) begin
        gap_allowed <= 1'b1;
      end
      if (skew_error) begin
        skew_events <= skew_events + 1;
        gap_allowed <= 1'b1;
      end
      if (tready != {NUM_ANT{!clear}}) begin
        $display("tready %b while clear %b at cycle %0d", tready, clear, cycle);
        errors++;
      end
      if (pair_valid) begin
        automatic int unsigned index[NUM_ANT];
        automatic logic sign_ok;
        pairs <= pairs + 1;
        if (cycle - last_pair_cycle < 8) begin
          $display("cycle %0d: pairs %0d clocks apart", cycle, cycle - last_pair_cycle);
          errors++;
        end
        last_pair_cycle <= cycle;
        for (int a = 0; a < NUM_ANT; a++) begin
          index[a] = decode(pair.sample[a], sign_ok);
          if (!sign_ok || index[a] != (pair_sidx & ((1 << IndexW) - 1))) begin
            $display("cycle %0d: antenna %0d sample %0d in pair %0d (sign %b)", cycle, a, index[a],
                     pair_sidx, sign_ok);
            errors++;
          end
        end
        if (NUM_ANT == 1 && pair.sample[1] != '0) begin
          $display("antenna 1 fields not zero");
          errors++;
        end
        if (pair.tag != '0) begin
          $display("tags not zero");
          errors++;
        end
        if (pair_sidx != expected_sidx && !(gap_allowed && pair_sidx > expected_sidx)) begin
          $display("cycle %0d: pair %0d, expected %0d", cycle, pair_sidx, expected_sidx);
          errors++;
        end
        expected_sidx <= pair_sidx + 1;
        gap_allowed   <= clear || skew_error;
      end
    end
  end

  task automatic run_samples(int unsigned samples);
    repeat (samples * 8) @(posedge clk);
  endtask

  // an antenna skips whole sample slots and falls behind
  task automatic pause(int unsigned ant, int unsigned samples);
    if (ant < NUM_ANT) begin
      pause_total[ant] += samples;
    end
  endtask

  task automatic pulse_clear(int unsigned clocks);
    @(negedge clk);
    clear_next = 1'b1;
    repeat (clocks) @(negedge clk);
    clear_next = 1'b0;
  endtask

  task automatic expect_skew_events(int unsigned count_before, bit expected, string label);
    if ((skew_events != count_before) != expected) begin
      $display("%s: skew events %0d -> %0d", label, count_before, skew_events);
      errors++;
    end
  endtask

  initial begin
    int unsigned events_before;
    int unsigned pairs_before;
    string reason;
    for (int a = 0; a < NUM_ANT; a++) begin
      pause_total[a] = 0;
      pause_done[a]  = 0;
    end
    rst_early_n = 1'b0;
    tvalid = '0;
    tdata = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_early_n   = 1'b1;

    // aligned streams with random valid patterns
    events_before = skew_events;
    run_samples(1500);
    expect_skew_events(events_before, 0, "aligned");

    // skew inside the fifo
    pause(1, 5);
    run_samples(1000);
    expect_skew_events(events_before, 0, "skew 5");

    // clear in mid-traffic while antenna 1 is five samples behind
    pairs_before = pairs;
    pulse_clear(3);
    run_samples(800);
    expect_skew_events(events_before, 0, "clear with skew 5");
    if (pairs - pairs_before < 700) begin
      $display("only %0d pairs after the clear", pairs - pairs_before);
      errors++;
    end

    // skew beyond the fifo
    events_before = skew_events;
    pause(1, FifoDepth + 4);
    run_samples(800);
    expect_skew_events(events_before, NUM_ANT > 1, "skew 12");

    // back to aligned after the skew flushes, with no clear
    pause(0, FifoDepth + 4 + 5);
    run_samples(200);
    events_before = skew_events;
    pairs_before  = pairs;
    run_samples(1000);
    expect_skew_events(events_before, 0, "realigned");
    if (pairs - pairs_before < 990) begin
      $display("only %0d pairs after realignment", pairs - pairs_before);
      errors++;
    end

    // clear while antenna 0 is the one behind
    pause(0, 5);
    run_samples(100);
    pairs_before = pairs;
    pulse_clear(2);
    run_samples(500);
    expect_skew_events(events_before, 0, "clear with antenna 0 behind");
    if (pairs - pairs_before < 480) begin
      $display("only %0d pairs after the second clear", pairs - pairs_before);
      errors++;
    end
    pause(1, 5);
    run_samples(100);

    // reset in mid-traffic, then traffic from the first clock after it
    @(negedge clk);
    rst_early_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_early_n  = 1'b1;
    pairs_before = pairs;
    run_samples(500);
    if (pairs - pairs_before < 490) begin
      $display("only %0d pairs after reset", pairs - pairs_before);
      errors++;
    end

    // Skew of exactly the queue depth, both antennas sending in the same clock of
    // their slots, so the later antenna's sample m meets the earlier one's m + 8.
    jitter = 1'b0;
    run_samples(20);
    events_before = skew_events;
    pairs_before  = pairs;
    pause(1, FifoDepth);
    run_samples(200);
    expect_skew_events(events_before, 0, "antenna 1 eight behind");
    if (pairs - pairs_before < 190) begin
      $display("only %0d pairs with antenna 1 eight behind", pairs - pairs_before);
      errors++;
    end
    pairs_before = pairs;
    pause(0, 2 * FifoDepth);
    run_samples(200);
    expect_skew_events(events_before, 0, "antenna 0 eight behind");
    if (pairs - pairs_before < 180) begin
      $display("only %0d pairs with antenna 0 eight behind", pairs - pairs_before);
      errors++;
    end

    // one more sample of skew is an error
    pause(1, FifoDepth);
    run_samples(100);
    events_before = skew_events;
    pause(1, FifoDepth + 1);
    run_samples(200);
    expect_skew_events(events_before, NUM_ANT > 1, "skew 9");

    if (errors != 0) begin
      $display("FAIL input_pair %0d errors", errors);
      $error("input_pair");
    end else begin
      $display("PASS input_pair (%0d pairs, %0d skew events)", pairs, skew_events);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL input_pair watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
