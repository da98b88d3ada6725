module tb_xcorr;
  import lgn_pkg::*;

  localparam lgn_cfg_t CFG = LGN_CFG_DEFAULT;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned RSP_TIMEOUT = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  always #6.25 clk = ~clk;

  logic        [7:0] threshold;
  logic        [7:0] window;
  logic              req_valid;
  logic              req_ready;
  xcorr_req_t        req;
  logic              rsp_valid;
  xcorr_rsp_t        rsp;
  logic              burst_req_valid;
  logic              burst_req_ready;
  burst_req_t        burst_req;
  logic              burst_valid;
  logic              burst_ready;
  burst_beat_t       burst;

  lgn_xcorr #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .threshold      (threshold),
      .window         (window),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req            (req),
      .rsp_valid      (rsp_valid),
      .rsp            (rsp),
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

  // derotated samples and gain tags of both antennas
  int sample_re[2][];
  int sample_im[2][];
  int sample_tag[2][];
  int num_samples;

  task automatic load_stream(string name);
    int fd, count, code;
    int values[6];
    fd = $fopen({name, "_in.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", name, "_in.txt"});
      num_samples = 0;
      return;
    end
    code = $fscanf(fd, "%d", count);
    for (int a = 0; a < 2; a++) begin
      sample_re[a]  = new[count];
      sample_im[a]  = new[count];
      sample_tag[a] = new[count];
    end
    for (int i = 0; i < count; i++) begin
      code = $fscanf(fd, "%d %d %d %d %d %d", values[0], values[1], values[2], values[3], values[4],
                     values[5]);
      for (int a = 0; a < 2; a++) begin
        sample_re[a][i]  = values[3*a];
        sample_im[a][i]  = values[3*a+1];
        sample_tag[a][i] = values[3*a+2];
      end
    end
    $fclose(fd);
    num_samples = count;
  endtask

  // burst source with random gaps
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
          int index;
          while ($urandom_range(
              99
          ) >= 80) begin
            burst_valid = 1'b0;
            @(negedge clk);
          end
          index = int'(request.start) + i;
          beat  = '0;
          if (index >= 0 && index < num_samples) begin
            beat.sample.re = 16'(sample_re[request.ant][index]);
            beat.sample.im = 16'(sample_im[request.ant][index]);
            beat.tag       = GAIN_W'(sample_tag[request.ant][index]);
          end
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

  task automatic run_case(string name, int size_log2, int guard_code, int size_window,
                          int first_threshold, int unsigned position, int unsigned start, bit exact,
                          int exp_ok, int exp_offset, int unsigned exp_position);
    int wait_clocks = 0;
    load_stream(name);
    @(negedge clk);
    window        = 8'(size_window);
    threshold     = 8'(first_threshold);
    req_valid     = 1'b1;
    req           = '0;
    req.position  = position;
    req.ctx.log2n = LOG2N_W'(size_log2);
    req.ctx.guard = guard_e'(guard_code);
    #1;
    while (!req_ready) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    while (!rsp_valid && wait_clocks < RSP_TIMEOUT) begin
      @(posedge clk);
      #1;
      wait_clocks++;
    end
    if (!rsp_valid) begin
      fail($sformatf("%s: no response", name));
      return;
    end
    $display("%s: N=%0d window %0d ok %0d offset %0d position %0d, true start %0d", name,
             1 << size_log2, size_window, rsp.ok, rsp.offset, rsp.position, start);
    if (rsp.ok != 1'(exp_ok) || rsp.offset != XCORR_OFFSET_W'(exp_offset) || rsp.position != exp_position)
      fail($sformatf(
           "%s: response ok %0d offset %0d position %0d, model %0d %0d %0d",
           name,
           rsp.ok,
           rsp.offset,
           rsp.position,
           exp_ok,
           exp_offset,
           exp_position
           ));
    if (exact && (!rsp.ok || rsp.position != start))
      fail($sformatf("%s: refined position %0d, true start %0d", name, rsp.position, start));
    @(negedge clk);
  endtask

  // watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL xcorr watchdog");
    $error("watchdog");
    $finish;
  end

  initial begin
    int fd, code, num_cases;
    string name;
    int size_log2, guard_code, size_window, first_threshold, exact, exp_ok, exp_offset;
    int unsigned position, start, exp_position;
    threshold = '0;
    window    = '0;
    req_valid = 1'b0;
    req       = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    if (CFG.in_w != 12 || CFG.num_ant != 2) fail("the model covers the default build only");
    fd = $fopen("cases.txt", "r");
    if (fd == 0) begin
      fail("cannot open cases.txt");
    end else begin
      code = $fscanf(fd, "%d", num_cases);
      for (int c = 0; c < num_cases; c++) begin
        code = $fscanf(
            fd,
            "%s %d %d %d %d %d %d",
            name,
            size_log2,
            guard_code,
            size_window,
            first_threshold,
            position,
            start
        );
        code = $fscanf(fd, "%d %d %d %d", exact, exp_ok, exp_offset, exp_position);
        run_case(name, size_log2, guard_code, size_window, first_threshold, position, start,
                 exact != 0, exp_ok, exp_offset, exp_position);
      end
      $fclose(fd);
      if (num_cases == 0) fail("no cases");
    end

    // a clear in mid-request leaves no response and the next request is served
    begin
      int stray;
      stray = 0;
      @(negedge clk);
      window        = 8'd96;
      threshold     = 8'd128;
      req_valid     = 1'b1;
      req           = '0;
      req.position  = 32'd1002;
      req.ctx.log2n = LOG2N_W'(9);
      req.ctx.guard = GUARD_1_16;
      @(negedge clk);
      req_valid = 1'b0;
      repeat (150) @(negedge clk);
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
      repeat (2000) begin
        @(posedge clk);
        #1;
        if (rsp_valid) stray++;
      end
      if (stray != 0) fail("response after a clear");
    end

    if (errors == 0) begin
      $display("PASS xcorr");
    end else begin
      $display("FAIL xcorr %s", first_failure);
      $error("xcorr failed");
    end
    $finish;
  end

endmodule
