module tb_header_decoder;
  import lgn_pkg::*;

  localparam int unsigned MAX_SOFT = 704;
  localparam int unsigned CASE_TIMEOUT = 4000;
  localparam longint unsigned WATCHDOG = 4_000_000;
  localparam int unsigned QUIET_AFTER_CLEAR = 300;
  localparam int unsigned ACTION_NONE = 0;
  localparam int unsigned ACTION_CLEAR = 1;
  localparam int unsigned ACTION_RESET = 2;
  localparam int unsigned ACTION_RESTART = 3;

  // documented latency from the last soft value to result_valid
  localparam int unsigned LATENCY_SHORT = 59;
  localparam int unsigned LATENCY_LONG = 77;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic start = 1'b0;
  frame_ctx_t ctx = '0;
  logic soft_valid = 1'b0;
  logic soft_ready;
  hdr_soft_t soft_bit = '0;
  logic result_valid;
  hdr_result_t result;

  always #5 clk = ~clk;

  lgn_header_decoder dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .start       (start),
      .ctx         (ctx),
      .soft_valid  (soft_valid),
      .soft_ready  (soft_ready),
      .soft_bit    (soft_bit),
      .result_valid(result_valid),
      .result      (result)
  );

  // cycle count and handshake seen at each edge
  longint unsigned cycle = 0;
  longint unsigned last_cycle = 0;
  logic fired = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    fired <= soft_valid && soft_ready;
    if (soft_valid && soft_ready && soft_bit.last) last_cycle <= cycle + 1;
  end

  // case data
  int fd;
  int unsigned num_cases;
  int unsigned log2n;
  int unsigned guard;
  int unsigned num_soft;
  int unsigned action;
  int unsigned action_at;
  logic [7:0] soft_value[MAX_SOFT];
  int unsigned exp_status;
  int unsigned exp_constellation;
  int unsigned exp_length;
  int unsigned exp_fft;
  int unsigned exp_guard;
  int unsigned exp_count;
  logic [HDR_INFO_LONG-1:0] exp_info;
  int unsigned exp_corrected;
  logic [HDR_INFO_LONG-1:0] sent_info;

  // tallies
  int unsigned failures = 0;
  int unsigned checked = 0;
  int unsigned miscorrected = 0;
  int unsigned corrected_seen[9];
  int unsigned status_seen[8];
  int unsigned interruptions[4];
  int latency_short = -1;
  int latency_long = -1;
  string first_failure = "";

  function automatic void fail(string reason);
    failures++;
    if (first_failure == "") first_failure = reason;
    $display("case error: %s", reason);
  endfunction

  // one attempt, interrupted by clear, reset or a new start when action is set
  task automatic run_case(int unsigned index, int unsigned action, bit immediate,
                          output bit interrupted);
    int unsigned sent;
    int unsigned waited;
    longint unsigned start_cycle;
    int latency;
    int unsigned code_len;

    interrupted = 1'b0;
    if (!immediate) @(negedge clk);
    start <= 1'b1;
    soft_valid <= 1'b0;
    ctx <= '0;
    ctx.log2n <= LOG2N_W'(log2n);
    ctx.guard <= guard_e'(guard);
    ctx.constellation <= const_e'($urandom_range(0, 3));
    ctx.num_data <= SYM_W'($urandom);
    @(negedge clk);
    start <= 1'b0;
    start_cycle = cycle;
    sent = 0;
    waited = 0;

    // soft values with random gaps
    while (!result_valid) begin
      if (fired) sent++;
      if (action != ACTION_NONE && cycle - start_cycle == longint'(action_at)) begin
        interrupted = 1'b1;
        if (action == ACTION_CLEAR) begin
          clear <= 1'b1;
          soft_valid <= 1'b0;
          @(negedge clk);
          clear <= 1'b0;
          repeat (QUIET_AFTER_CLEAR) begin
            if (result_valid) fail($sformatf("case %0d result after clear", index));
            @(negedge clk);
          end
        end else if (action == ACTION_RESET) begin
          rst_n <= 1'b0;
          soft_valid <= 1'b0;
          repeat (2) @(negedge clk);
          rst_n <= 1'b1;
        end else begin
          soft_valid <= 1'b0;
        end
        return;
      end
      if (sent < num_soft) begin
        if (soft_valid && !fired) begin
          // hold the presented value
        end else if ($urandom_range(0, 99) < 75) begin
          soft_valid <= 1'b1;
          soft_bit.value <= soft_value[sent];
          soft_bit.last <= sent == num_soft - 1;
        end else begin
          soft_valid <= 1'b0;
        end
      end else begin
        soft_valid <= 1'b0;
      end
      waited++;
      if (waited > CASE_TIMEOUT) begin
        fail($sformatf("case %0d timed out", index));
        return;
      end
      @(negedge clk);
    end
    if (sent < num_soft) fail($sformatf("case %0d result before the last soft value", index));

    // result
    checked++;
    code_len = log2n >= 9 ? 248 : 176;
    latency  = int'(cycle - last_cycle);
    if (code_len == 176) begin
      if (latency_short < 0) latency_short = latency;
      else if (latency != latency_short) fail($sformatf("case %0d latency %0d", index, latency));
    end else begin
      if (latency_long < 0) latency_long = latency;
      else if (latency != latency_long) fail($sformatf("case %0d latency %0d", index, latency));
    end
    status_seen[result.status]++;
    if (result.status == HDR_OK && result.info != sent_info) miscorrected++;
    if (result.status != hdr_status_e'(exp_status)) begin
      fail($sformatf("case %0d status %0d, expected %0d", index, result.status, exp_status));
    end
    if (exp_status != HDR_OK) begin
      if (result.constellation != '0 || result.num_data != '0 || result.info != '0 ||
          result.corrected != '0 || result.frame_count != '0) begin
        fail($sformatf("case %0d fields not zero on failure", index));
      end
    end else begin
      corrected_seen[result.corrected]++;
      if (result.constellation != const_e'(exp_constellation) ||
          result.num_data != SYM_W'(exp_length) || result.fft_code != 2'(exp_fft) ||
          result.guard != guard_e'(exp_guard) || result.frame_count != FRAME_CNT_W'(exp_count)) begin
        fail($sformatf("case %0d fields differ", index));
      end
      if (result.info != exp_info) fail($sformatf("case %0d info differs", index));
      if (result.corrected != 4'(exp_corrected)) begin
        fail($sformatf(
             "case %0d corrected %0d, expected %0d", index, result.corrected, exp_corrected));
      end
    end
    @(negedge clk);
    if (result_valid) fail($sformatf("case %0d result longer than one clock", index));
  endtask

  // watchdog
  initial begin
    wait (cycle == WATCHDOG);
    $display("FAIL header_decoder watchdog");
    $error("watchdog");
    $finish;
  end

  initial begin
    int unsigned value;
    int status;
    bit interrupted;

    fd = $fopen("vectors.txt", "r");
    if (fd == 0) begin
      $display("FAIL header_decoder no vectors.txt");
      $error("no vectors");
      $finish;
    end
    status = $fscanf(fd, "%d", num_cases);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int unsigned index = 0; index < num_cases; index++) begin
      status = $fscanf(fd, "%d %d %d %d %d", log2n, guard, num_soft, action, action_at);
      for (int unsigned j = 0; j < num_soft; j++) begin
        status = $fscanf(fd, "%h", value);
        soft_value[j] = 8'(value);
      end
      status = $fscanf(
          fd,
          "%d %d %d %d %d %d %h %d %h",
          exp_status,
          exp_constellation,
          exp_length,
          exp_fft,
          exp_guard,
          exp_count,
          exp_info,
          exp_corrected,
          sent_info
      );
      if (status != 9) begin
        fail($sformatf("case %0d unreadable", index));
        break;
      end
      run_case(index, action, 1'b0, interrupted);
      if (interrupted) begin
        // the new start comes with the withdrawal of the stream, or in the first clock out of reset
        interruptions[action]++;
        run_case(index, ACTION_NONE, action != ACTION_CLEAR, interrupted);
      end
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    $fclose(fd);

    $display("LATENCY n=176 %0d", latency_short);
    $display("LATENCY n=248 %0d", latency_long);
    $display("checked %0d results, %0d clears, %0d resets, %0d restarts", checked,
             interruptions[ACTION_CLEAR], interruptions[ACTION_RESET],
             interruptions[ACTION_RESTART]);
    $display("miscorrections passing the CRC %0d", miscorrected);
    for (int i = 0; i <= 8; i++) $display("corrected %0d bits: %0d headers", i, corrected_seen[i]);
    for (int i = 0; i < 7; i++) $display("status %0d: %0d results", i, status_seen[i]);
    if (LATENCY_SHORT != 0 && latency_short != int'(LATENCY_SHORT)) fail("short latency");
    if (LATENCY_LONG != 0 && latency_long != int'(LATENCY_LONG)) fail("long latency");
    if (miscorrected != 0) fail("miscorrection passed the CRC");
    if (checked == 0) fail("nothing checked");
    if (failures == 0) begin
      $display("PASS header_decoder");
    end else begin
      $display("FAIL header_decoder %s", first_failure);
      $error("%0d failures", failures);
    end
    $finish;
  end

endmodule
