module tb_output;
  import lgn_pkg::*;

  localparam int unsigned WatchdogCycles = 2000000;

  typedef struct packed {
    logic [OUT_TDATA_W-1:0] tdata;
    logic [OUT_TUSER_W-1:0] tuser;
    logic                   tlast;
  } axis_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear_next = 1'b0;
  logic clear = 1'b0;
  logic in_valid;
  logic in_ready;
  llr_beat_t in_beat;
  logic [LOG2N_W-1:0] frame_log2n;
  logic close_req = 1'b0;
  end_status_e close_status = END_CUT_FLUSH;
  logic close_done;
  logic frame_open;
  logic frame_sent;
  logic tvalid;
  logic tready;
  logic [OUT_TDATA_W-1:0] tdata;
  logic [OUT_TUSER_W-1:0] tuser;
  logic tlast;

  always #6.25 clk = !clk;

  lgn_output #(
      .CFG       (LGN_CFG_DEFAULT),
      .llr_beat_t(llr_beat_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_next   (clear_next),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in           (in_beat),
      .frame_log2n  (frame_log2n),
      .close_req    (close_req),
      .close_status (close_status),
      .close_done   (close_done),
      .frame_open   (frame_open),
      .frame_sent   (frame_sent),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata (tdata),
      .m_axis_tuser (tuser),
      .m_axis_tlast (tlast)
  );

  // the unit registers its clear from clear_next, and the checks follow that copy
  always @(posedge clk) clear <= clear_next;

  // waveform grid
  function automatic bit is_pilot(int unsigned carrier, int unsigned sym, int unsigned n);
    int unsigned k_last;
    k_last = 3 * n / 4;
    return carrier == 0 || carrier == k_last || (carrier % 12) == 3 * (sym % 4);
  endfunction

  function automatic int unsigned lanes_used(const_e constellation);
    case (constellation)
      CONST_QPSK:  return 2;
      CONST_16QAM: return 4;
      CONST_64QAM: return 6;
      default:     return 1;
    endcase
  endfunction

  // expected beat on the output, written from the beat format
  function automatic axis_t expect_beat(llr_beat_t beat);
    axis_t word;
    word = '0;
    for (int lane = 0; lane < lanes_used(beat.constellation); lane++) begin
      word.tdata[lane*8+:8] = 8'($signed(beat.llr[lane]));
    end
    word.tuser[7:0] = beat.sym;
    word.tuser[17:8] = beat.carrier;
    word.tuser[25:18] = beat.csi;
    word.tuser[27:26] = beat.constellation;
    word.tuser[28] = beat.frame_start;
    word.tuser[29] = beat.erasure;
    word.tuser[31:30] = beat.last ? beat.end_status : 2'd0;
    word.tlast = beat.last;
    return word;
  endfunction

  llr_beat_t pending[$];
  axis_t expected[$];
  int unsigned release_count = 0;
  int unsigned pushed = 0;
  llr_beat_t last_pushed;
  int errors = 0;
  int unsigned cycle = 0;
  int unsigned taken = 0;
  int unsigned frames_sent = 0;
  int unsigned close_dones = 0;
  int unsigned done_cycle = 0;
  int unsigned tlast_cycle = 0;
  int unsigned ready_duty = 70;
  bit stall = 1'b0;

  task automatic fail(string text);
    if (errors < 10) $display("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // input driver, held while not ready as the protocol requires
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || clear) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        last_pushed = in_beat;
        expected.push_back(expect_beat(in_beat));
        pushed++;
      end
      if (!(in_valid && !in_ready)) begin
        if (pending.size() > 0 && pushed < release_count && $urandom_range(0, 3) != 0) begin
          in_valid <= 1'b1;
          in_beat  <= pending.pop_front();
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // output sink and scoreboard
  axis_t presented;
  logic  was_waiting = 1'b0;
  logic  tlast_taken = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
      was_waiting <= 1'b0;
      tlast_taken = 1'b0;
    end else begin
      if (was_waiting && (!tvalid || {tdata, tuser, tlast} != presented)) begin
        fail("a presented beat was withdrawn or changed");
      end
      was_waiting <= tvalid && !tready;
      presented   <= {tdata, tuser, tlast};
      if (tvalid && tready) begin
        taken++;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected beat %h %h %b", tdata, tuser, tlast));
        end else begin
          if ({tdata, tuser, tlast} != expected[0]) begin
            fail($sformatf(
                 "beat %h %h %b, expected %h %h %b",
                 tdata,
                 tuser,
                 tlast,
                 expected[0].tdata,
                 expected[0].tuser,
                 expected[0].tlast
                 ));
          end
          void'(expected.pop_front());
        end
      end
      if (frame_sent != tlast_taken) begin
        fail("frame_sent does not follow the tlast handshake by one clock");
      end
      tlast_taken = tvalid && tready && tlast;
      if (frame_sent) frames_sent++;
      if (close_done) begin
        close_dones++;
        done_cycle = cycle;
      end
      if (tvalid && tready && tlast) tlast_cycle = cycle;
      // a clear empties the fifo, only the beat on the port stays
      if (clear) begin
        if (tvalid && !tready) begin
          while (expected.size() > 1) void'(expected.pop_back());
        end else begin
          expected.delete();
        end
      end
      tready <= !stall && ($urandom_range(0, 99) < ready_duty);
    end
  end

  // one frame of data carriers, all symbols whole
  task automatic queue_frame(int unsigned log2n, int unsigned symbols, const_e constellation);
    int unsigned n;
    bit first;
    llr_beat_t beat;
    n = 1 << log2n;
    first = 1'b1;
    frame_log2n = LOG2N_W'(log2n);
    for (int unsigned s = 1; s <= symbols; s++) begin
      for (int unsigned c = 0; c <= 3 * n / 4; c++) begin
        if (!is_pilot(c, s, n)) begin
          beat = '0;
          for (int lane = 0; lane < LLR_LANES; lane++) beat.llr[lane] = LLR_W'($urandom());
          beat.sym = SYM_W'(s);
          beat.carrier = CARRIER_W'(c);
          beat.csi = CSI_W'($urandom());
          beat.constellation = constellation;
          beat.frame_start = first;
          beat.erasure = ($urandom_range(0, 15) == 0);
          beat.end_status = end_status_e'($urandom_range(0, 3));
          first = 1'b0;
          pending.push_back(beat);
        end
      end
    end
    pending[pending.size()-1].last = 1'b1;
    pending[pending.size()-1].end_status = END_NORMAL;
  endtask

  // the next data carrier after the last beat taken in
  function automatic axis_t closing_beat(llr_beat_t last, int unsigned log2n, end_status_e status);
    llr_beat_t   beat;
    int unsigned n;
    int unsigned c;
    n = 1 << log2n;
    beat = '0;
    beat.sym = last.sym;
    beat.constellation = last.constellation;
    beat.erasure = 1'b1;
    beat.last = 1'b1;
    beat.end_status = status;
    c = last.carrier + 1;
    while (c <= 3 * n / 4 && is_pilot(c, last.sym, n)) c++;
    if (c > 3 * n / 4) begin
      beat.sym = last.sym + 1;
      c = 1;
    end
    beat.carrier = CARRIER_W'(c);
    return expect_beat(beat);
  endfunction

  task automatic wait_drained(int unsigned limit);
    int unsigned clocks = 0;
    while ((expected.size() != 0 || pending.size() != 0 || in_valid) && clocks < limit) begin
      @(posedge clk);
      clocks++;
    end
    if (clocks >= limit) fail("output did not drain");
  endtask

  // close after a given number of beats of a new frame, with the output stalled
  task automatic close_mid_frame(int unsigned log2n, int unsigned symbols, int unsigned beats,
                                 int unsigned stall_clocks);
    int unsigned dones;
    int unsigned wait_clocks;
    queue_frame(log2n, symbols, const_e'($urandom_range(0, 2)));
    release_count = pushed + beats;
    while (pushed < release_count) @(posedge clk);
    repeat (3) @(posedge clk);
    stall = 1'b1;
    repeat (4) @(posedge clk);
    dones = close_dones;
    close_status = ($urandom_range(0, 1) == 1) ? END_CUT_FLUSH : END_CUT_OVERRUN;
    @(negedge clk);
    close_req = 1'b1;
    @(negedge clk);
    close_req = 1'b0;
    expected.push_back(closing_beat(last_pushed, log2n, close_status));
    repeat (stall_clocks) @(posedge clk);
    if (close_dones != dones) fail("close_done before the closing beat was sent");
    stall = 1'b0;
    wait_clocks = 0;
    while (close_dones == dones && wait_clocks < 5000) begin
      @(posedge clk);
      wait_clocks++;
    end
    if (close_dones != dones + 1) fail("no close_done");
    if (done_cycle != tlast_cycle + 1) fail("close_done not in the clock after the closing beat");
    if (expected.size() != 0) fail("close_done before every beat was sent");
    if (frame_open) fail("frame still open after close_done");
    // the datapath reset follows, and drops what the driver still holds
    @(negedge clk);
    clear_next = 1'b1;
    @(negedge clk);
    pending.delete();
    clear_next = 1'b0;
    @(negedge clk);
    release_count = pushed;
  endtask

  // close requested in the clock in which a frame's first beat is taken, before frame_open rises
  task automatic close_at_first_beat(int unsigned log2n);
    int unsigned dones;
    int unsigned wait_clocks;
    queue_frame(log2n, 2, CONST_QPSK);
    release_count = pushed + 1;
    dones = close_dones;
    close_status = END_CUT_FLUSH;
    wait_clocks = 0;
    @(negedge clk);
    while (!(in_valid && in_ready && in_beat.frame_start) && wait_clocks < 100) begin
      @(negedge clk);
      wait_clocks++;
    end
    if (wait_clocks >= 100) fail("first beat not offered");
    close_req = 1'b1;
    if (frame_open) fail("frame open before its first beat is taken");
    @(negedge clk);
    close_req = 1'b0;
    if (!frame_open) fail("frame not open in the clock after its first beat");
    expected.push_back(closing_beat(last_pushed, log2n, close_status));
    wait_clocks = 0;
    while (close_dones == dones && wait_clocks < 5000) begin
      @(posedge clk);
      wait_clocks++;
    end
    if (close_dones != dones + 1) fail("no close_done after a close at the first beat");
    if (expected.size() != 0) fail("first beat or closing beat not sent");
    @(negedge clk);
    clear_next = 1'b1;
    @(negedge clk);
    pending.delete();
    clear_next = 1'b0;
    @(negedge clk);
    release_count = pushed;
  endtask

  initial begin
    int unsigned dones;
    int unsigned log2n;
    in_valid = 1'b0;
    in_beat = '0;
    frame_log2n = LOG2N_W'(8);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // whole frames under random backpressure and long stalls
    for (int f = 0; f < 12; f++) begin
      log2n = $urandom_range(0, 1) ? 8 : 5;
      ready_duty = $urandom_range(30, 100);
      queue_frame(log2n, $urandom_range(1, 3), const_e'($urandom_range(0, 2)));
      release_count = pushed + pending.size();
      if (f % 4 == 3) begin
        repeat ($urandom_range(100, 400)) @(posedge clk);
        stall = 1'b1;
        repeat (2000) @(posedge clk);
        stall = 1'b0;
      end
      wait_drained(200000);
    end
    if (frames_sent != 12) fail($sformatf("%0d frames sent", frames_sent));

    // close with no frame open answers at once
    dones = close_dones;
    @(negedge clk);
    close_req = 1'b1;
    @(negedge clk);
    close_req = 1'b0;
    @(posedge clk);
    #1;
    if (close_dones != dones + 1) fail("close_done not at once with no frame open");

    // closes in mid-frame: before a pilot, at a symbol's last data carrier, at random points
    ready_duty = 60;
    close_mid_frame(8, 3, 2, 50);
    close_mid_frame(8, 3, 175, 100);
    close_mid_frame(8, 3, 176 + 175, 10);
    close_mid_frame(5, 4, 23, 10);
    close_mid_frame(8, 2, 1, 0);
    for (int i = 0; i < 8; i++) begin
      close_mid_frame(8, 3, $urandom_range(1, 3 * 175 - 1), $urandom_range(0, 300));
    end
    close_at_first_beat(8);
    close_at_first_beat(5);

    // clear while a mid-frame beat is stalled on the port
    ready_duty = 100;
    queue_frame(8, 2, CONST_16QAM);
    release_count = pushed + 100;
    while (pushed < release_count) @(posedge clk);
    stall = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    clear_next = 1'b1;
    @(negedge clk);
    pending.delete();
    @(negedge clk);
    clear_next = 1'b0;
    @(negedge clk);
    release_count = pushed;
    repeat (50) @(posedge clk);
    if (!tvalid) fail("stalled beat withdrawn by clear");
    stall = 1'b0;
    wait_drained(1000);

    // hardware reset in mid-frame, then a beat in the first clock after it
    queue_frame(8, 1, CONST_QPSK);
    release_count = pushed + 60;
    while (pushed < 20 + release_count - 60) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    pending.delete();
    expected.delete();
    @(negedge clk);
    if (tvalid) fail("tvalid during reset");
    rst_n = 1'b1;
    in_valid = 1'b1;
    in_beat = '0;
    in_beat.frame_start = 1'b1;
    in_beat.carrier = CARRIER_W'(1);
    in_beat.sym = SYM_W'(1);
    in_beat.last = 1'b1;
    @(posedge clk);
    #1;
    if (!in_ready) fail("no input transfer in the first clock after reset");
    repeat (2) @(posedge clk);
    wait_drained(1000);

    if (errors != 0) begin
      $display("FAIL output %0d errors", errors);
      $error("output");
    end else begin
      $display("PASS output (%0d beats, %0d frames, %0d closes)", taken, frames_sent, close_dones);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL output watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
