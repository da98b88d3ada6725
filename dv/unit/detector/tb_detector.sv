module tb_detector;
  import lgn_pkg::*;

`ifdef LGN_UNIT_ONE_ANT
  localparam lgn_cfg_t CFG = '{num_ant: 1, n_max: 1024, in_w: 12};
`elsif LGN_UNIT_WIDE_INPUT
  localparam lgn_cfg_t CFG = '{num_ant: 2, n_max: 1024, in_w: 16};
`else
  localparam lgn_cfg_t CFG = LGN_CFG_DEFAULT;
`endif
  localparam int unsigned WATCHDOG = 8_000_000;
  localparam int unsigned SLOT_CLOCKS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  always #6.25 clk = ~clk;

  det_cfg_t                  cfg;
  logic                      enable;
  logic        [LOG2N_W-1:0] log2n;
  guard_e                    guard;
  logic                      blank;
  logic                      tap_valid;
  pair_t                     tap_cur;
  pair_t                     tap_half;
  pair_t                     tap_full;
  logic        [ SIDX_W-1:0] tap_sidx;
  logic        [LOG2N_W-1:0] tap_log2n;
  logic                      busy;
  logic                      det_valid;
  logic                      det_ready;
  detect_t                   det;
  logic                      xcorr_req_valid;
  logic                      xcorr_req_ready;
  xcorr_req_t                xcorr_req;
  logic                      xcorr_rsp_valid;
  xcorr_rsp_t                xcorr_rsp;
  logic                      burst_req_valid;
  logic                      burst_req_ready;
  burst_req_t                burst_req;
  logic                      burst_valid;
  logic                      burst_ready;
  burst_beat_t               burst;

  lgn_preamble_detector #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .cfg            (cfg),
      .enable         (enable),
      .log2n          (log2n),
      .guard          (guard),
      .blank          (blank),
      .agc_target     (8'(24 * (CFG.in_w - 10))),
      .tap_valid      (tap_valid),
      .tap_cur        (tap_cur),
      .tap_half       (tap_half),
      .tap_full       (tap_full),
      .tap_sidx       (tap_sidx),
      .tap_log2n      (tap_log2n),
      .busy           (busy),
      .det_valid      (det_valid),
      .det_ready      (det_ready),
      .det            (det),
      .xcorr_req_valid(xcorr_req_valid),
      .xcorr_req_ready(xcorr_req_ready),
      .xcorr_req      (xcorr_req),
      .xcorr_rsp_valid(xcorr_rsp_valid),
      .xcorr_rsp      (xcorr_rsp),
      .burst_req_valid(burst_req_valid),
      .burst_req_ready(burst_req_ready),
      .burst_req      (burst_req),
      .burst_valid    (burst_valid),
      .burst_ready    (burst_ready),
      .burst          (burst)
  );

  int errors = 0;
  string first_failure = "";

  task automatic fail(string msg);
    errors++;
    if (first_failure == "") first_failure = msg;
    $display("ERROR %s", msg);
  endtask

  // stimulus storage
  int sample_re[2][];
  int sample_im[2][];
  bit sample_blank[];
  int num_samples;

  task automatic load_stream(string name);
    int fd, count, code;
    int r0, i0, r1, i1, b;
    fd = $fopen({name, "_in.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", name, "_in.txt"});
      num_samples = 0;
      return;
    end
    code = $fscanf(fd, "%d", count);
    for (int a = 0; a < 2; a++) begin
      sample_re[a] = new[count];
      sample_im[a] = new[count];
    end
    sample_blank = new[count];
    for (int i = 0; i < count; i++) begin
      code = $fscanf(fd, "%d %d %d %d %d", r0, i0, r1, i1, b);
      sample_re[0][i] = r0;
      sample_im[0][i] = i0;
      sample_re[1][i] = r1;
      sample_im[1][i] = i1;
      sample_blank[i] = (b != 0);
    end
    $fclose(fd);
    num_samples = count;
  endtask

  function automatic pair_t pair_at(int index);
    pair_t pair;
    pair = '0;
    if (index >= 0 && index < num_samples) begin
      for (int a = 0; a < CFG.num_ant; a++) begin
        pair.sample[a].re = 16'(sample_re[a][index]);
        pair.sample[a].im = 16'(sample_im[a][index]);
      end
    end
    return pair;
  endfunction

  // detections taken from the fifo
  detect_t got_q[$];
  int ready_duty = 70;
  bit hold_ready = 1'b0;

  // the agc hold covers every detection up to the clock it reaches the fifo output
  logic busy_q;
  logic det_valid_q;

  always @(posedge clk) begin
    busy_q      <= busy;
    det_valid_q <= det_valid;
    if (rst_n && !clear && det_valid && !det_valid_q && !busy_q)
      fail("detection presented without the agc hold in the clock before");
  end

  always @(posedge clk) begin
    if (rst_n && det_valid && det_ready) got_q.push_back(det);
    det_ready <= !hold_ready && ($urandom_range(99) < ready_duty);
  end

  task automatic restart_detector(int size_log2);
    log2n <= LOG2N_W'(size_log2);
    clear <= 1'b1;
    repeat (2) @(posedge clk);
    clear <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // detection cases
  int total_frames = 0;
  int total_hits = 0;

  task automatic run_detection(string name, int size_log2, int guard_code, int threshold,
                               int plateau_min, int unsigned base, bit hold, int allowed);
    int fd, code, count, expected_count;
    int unsigned position;
    int angle, guard_len, hits, worst_angle;
    int unsigned exp_position[$];
    int exp_angle[$];
    int n;
    n = 1 << size_log2;
    load_stream(name);
    guard           <= guard_e'(guard_code);
    cfg.threshold   <= 8'(threshold);
    cfg.plateau_min <= 10'(plateau_min);
    hold_ready = hold;
    got_q.delete();

    // The level table outlives a clear, and the model starts every case with an empty one.
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    restart_detector(size_log2);

    for (int i = 0; i < num_samples; i++) begin
      tap_valid <= 1'b1;
      tap_cur   <= pair_at(i);
      tap_half  <= pair_at(i - n / 2);
      tap_full  <= pair_at(i - n);
      tap_sidx  <= base + i;
      tap_log2n <= log2n;
      blank     <= sample_blank[i];
      @(posedge clk);
      tap_valid <= 1'b0;
      repeat (SLOT_CLOCKS - 1) @(posedge clk);
    end
    blank <= 1'b0;
    repeat (200) @(posedge clk);
    hold_ready = 1'b0;
    repeat (100) @(posedge clk);

    // against the model, exactly
    fd   = $fopen({name, (CFG.num_ant > 1) ? "_exp.txt" : "_exp1.txt"}, "r");
    code = $fscanf(fd, "%d", expected_count);
    for (int i = 0; i < expected_count; i++) begin
      code = $fscanf(fd, "%d %d", position, angle);
      exp_position.push_back(position);
      exp_angle.push_back(angle);
    end
    $fclose(fd);
    if (hold && expected_count > 4) expected_count = 4;
    if (got_q.size() != expected_count) begin
      fail($sformatf("%s: %0d detections, model gives %0d", name, got_q.size(), expected_count));
    end
    for (int i = 0; i < expected_count && i < got_q.size(); i++) begin
      if (got_q[i].position != exp_position[i] || got_q[i].frac_cfo != 16'(exp_angle[i])) begin
        fail($sformatf(
             "%s: detection %0d at %0d angle %0d, model %0d angle %0d",
             name,
             i,
             got_q[i].position,
             got_q[i].frac_cfo,
             exp_position[i],
             exp_angle[i]
             ));
      end
    end

    // against the transmitted frames
    fd = $fopen({name, "_truth.txt"}, "r");
    code = $fscanf(fd, "%d", count);
    hits = 0;
    worst_angle = 0;
    for (int f = 0; f < count; f++) begin
      code = $fscanf(fd, "%d %d %d", position, angle, guard_len);
      if (allowed > 0) check_coarse(name, position - guard_len / 2, n, allowed);
      foreach (got_q[i]) begin
        int signed error;
        int angle_error;
        error = int'(got_q[i].position - position);
        if (error >= -guard_len - n / 16 && error <= n / 16) begin
          hits++;
          angle_error = int'(16'(got_q[i].frac_cfo - 16'(angle)));
          if (angle_error >= 32768) angle_error -= 65536;
          if (angle_error < 0) angle_error = -angle_error;
          if (angle_error > worst_angle) worst_angle = angle_error;
          break;
        end
      end
    end
    $fclose(fd);
    $display("%s: N=%0d frames %0d detected %0d, detections %0d, largest angle error %0d", name, n,
             count, hits, got_q.size(), worst_angle);
    if (!hold) begin
      total_frames += count;
      total_hits += hits;
    end
    if (count == 0 && got_q.size() != 0) fail($sformatf("%s: detection on noise", name));
  endtask

  // the detection nearest the middle of the cyclic prefix lies within the allowed coarse error
  task automatic check_coarse(string name, int unsigned middle, int n, int allowed);
    int nearest = n;
    foreach (got_q[i]) begin
      int error = int'(got_q[i].position - middle);
      if ((error < 0 ? -error : error) < (nearest < 0 ? -nearest : nearest)) nearest = error;
    end
    $display("%s: coarse error %0d from the middle of the cyclic prefix", name, nearest);
    if (nearest < -allowed || nearest > allowed)
      fail($sformatf("%s: coarse error %0d beyond %0d", name, nearest, allowed));
  endtask

  // burst source for the cross-correlation
  int burst_duty = 80;

  initial begin
    burst_req_ready = 1'b0;
    burst_valid     = 1'b0;
    burst           = '0;
    forever begin
      @(negedge clk);
      if (burst_req_valid && rst_n) begin
        burst_req_t request;
        int length;
        repeat ($urandom_range(3)) @(negedge clk);
        request = burst_req;
        burst_req_ready = 1'b1;
        @(negedge clk);
        burst_req_ready = 1'b0;
        length = 1 << request.log2len;
        for (int i = 0; i < length; i++) begin
          burst_beat_t beat;
          pair_t pair;
          while ($urandom_range(
              99
          ) >= burst_duty) begin
            burst_valid = 1'b0;
            @(negedge clk);
          end
          pair        = pair_at(int'(request.start) + i);
          beat        = '0;
          beat.sample = pair.sample[request.ant];
          beat.sidx   = request.start + i;
          beat.ant    = request.ant;
          beat.dest   = DEST_XCORR;
          beat.first  = (i == 0);
          beat.last   = (i == length - 1);
          burst_valid = 1'b1;
          burst       = beat;
          #1;
          while (!burst_ready) begin
            @(negedge clk);
            #1;
          end
          @(negedge clk);
        end
        burst_valid = 1'b0;
      end
    end
  end

  task automatic run_xcorr(string name, int size_log2, int guard_code, int window, int threshold,
                           int unsigned coarse, int exp_ok, int exp_offset,
                           int unsigned exp_position, int unsigned start);
    int guard;
    load_stream(name);
    cfg.xcorr_window    <= 8'(window);
    cfg.xcorr_threshold <= 8'(threshold);
    @(negedge clk);
    xcorr_req_valid     = 1'b1;
    xcorr_req           = '0;
    xcorr_req.position  = coarse;
    xcorr_req.ctx.log2n = LOG2N_W'(size_log2);
    xcorr_req.ctx.guard = guard_e'(guard_code);
    #1;
    while (!xcorr_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    xcorr_req_valid = 1'b0;
    guard = 0;
    while (!xcorr_rsp_valid && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    if (!xcorr_rsp_valid) begin
      fail({name, ": no cross-correlation response"});
      return;
    end
    $display("%s: N=%0d window %0d ok %0d offset %0d position %0d, true start %0d", name,
             1 << size_log2, window, xcorr_rsp.ok, xcorr_rsp.offset, xcorr_rsp.position, start);
    if (xcorr_rsp.ok != 1'(exp_ok) || xcorr_rsp.offset != SHIFT_W'(exp_offset) ||
        xcorr_rsp.position != exp_position) begin
      fail($sformatf(
           "%s: response ok %0d offset %0d position %0d, model %0d %0d %0d",
           name,
           xcorr_rsp.ok,
           xcorr_rsp.offset,
           xcorr_rsp.position,
           exp_ok,
           exp_offset,
           exp_position
           ));
    end
    if (CFG.num_ant > 1 && exp_ok != 0 &&
        (int'(xcorr_rsp.position - start) > 2 || int'(start - xcorr_rsp.position) > 2))
    begin
      fail($sformatf("%s: refined position %0d, true start %0d", name, xcorr_rsp.position, start));
    end
    @(posedge clk);
  endtask

  // watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL detector watchdog");
    $error("watchdog");
    $finish;
  end

  initial begin
    int fd, code, num_cases;
    string kind, name;
    int size_log2, threshold, plateau_min, hold, guard_code, window, exp_ok, exp_offset, allowed;
    int unsigned base, coarse, exp_position, start;
    int one_ok, one_offset, threshold_one;
    int unsigned one_position;
    int wide_ok, wide_offset;
    int unsigned wide_position;
    cfg             = '0;
    enable          = 1'b1;
    log2n           = LOG2N_W'(8);
    guard           = GUARD_1_16;
    blank           = 1'b0;
    tap_valid       = 1'b0;
    tap_cur         = '0;
    tap_half        = '0;
    tap_full        = '0;
    tap_sidx        = '0;
    tap_log2n       = LOG2N_W'(8);
    xcorr_req_valid = 1'b0;
    xcorr_req       = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    fd = $fopen("cases.txt", "r");
    if (fd == 0) begin
      fail("cannot open cases.txt");
    end else begin
      code = $fscanf(fd, "%d", num_cases);
      for (int c = 0; c < num_cases; c++) begin
        code = $fscanf(fd, "%s %s", kind, name);
        if (kind == "ac") begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d",
              size_log2,
              guard_code,
              threshold,
              plateau_min,
              base,
              hold,
              threshold_one,
              allowed
          );
          if (CFG.num_ant == 1) threshold = threshold_one;
          run_detection(name, size_log2, guard_code, threshold, plateau_min, base, hold != 0,
                        allowed);
        end else begin
          code = $fscanf(fd, "%d %d %d %d %d %d", size_log2, guard_code, window, threshold, coarse,
                         start);
          code = $fscanf(fd, "%d %d %d", exp_ok, exp_offset, exp_position);
          code = $fscanf(fd, "%d %d %d", one_ok, one_offset, one_position);
          code = $fscanf(fd, "%d %d %d", wide_ok, wide_offset, wide_position);
          if (CFG.num_ant == 1) begin
            exp_ok       = one_ok;
            exp_offset   = one_offset;
            exp_position = one_position;
          end else if (CFG.in_w == 16) begin
            exp_ok       = wide_ok;
            exp_offset   = wide_offset;
            exp_position = wide_position;
          end
          run_xcorr(name, size_log2, guard_code, window, threshold, coarse, exp_ok, exp_offset,
                    exp_position, start);
        end
      end
      $fclose(fd);
    end

    $display("frames %0d detected %0d", total_frames, total_hits);
    if (CFG.num_ant > 1 && total_hits * 100 < total_frames * 90) fail("detection rate below 90%");
    if (errors == 0) begin
      $display("PASS detector");
    end else begin
      $display("FAIL detector %s", first_failure);
      $error("detector failed");
    end
    $finish;
  end

endmodule
