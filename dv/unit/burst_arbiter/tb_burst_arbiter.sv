module tb_burst_arbiter;
  import lgn_pkg::*;

  localparam int unsigned Requests = 3000;
  localparam int unsigned WatchdogCycles = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic a_valid;
  logic a_ready;
  burst_req_t a_req;
  logic b_valid;
  logic b_ready;
  burst_req_t b_req;
  logic out_valid;
  logic out_ready;
  burst_req_t out_req;
  logic rst_out_n;

  always #6.25 clk = !clk;

  lgn_burst_arbiter #(
      .burst_req_t(burst_req_t)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .a_valid  (a_valid),
      .a_ready  (a_ready),
      .a_req    (a_req),
      .b_valid  (b_valid),
      .b_ready  (b_ready),
      .b_req    (b_req),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_req  (out_req)
  );

  lgn_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_out_n)
  );

  // requests carry their source in dest and a sequence number in start
  int unsigned sent[2];
  int unsigned taken[2];
  int errors = 0;
  int unsigned cycle = 0;
  int unsigned duty = 50;
  int unsigned clears = 0;
  int unsigned dropped = 0;
  bit pending[2];
  bit b_held = 1'b0;
  bit clear_next;

  task automatic fail(string text);
    if (errors < 10) $display("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  function automatic burst_req_t request(int unsigned source, int unsigned number);
    burst_req_t value;
    value = '0;
    value.start = SIDX_W'(number);
    value.dest = burst_dest_e'(source);
    value.log2len = LOG2N_W'($urandom());
    value.ant = 1'($urandom());
    return value;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      a_valid   <= 1'b0;
      b_valid   <= 1'b0;
      out_ready <= 1'b0;
      clear     <= 1'b0;
      sent[0]    = 0;
      sent[1]    = 0;
      taken[0]   = 0;
      taken[1]   = 0;
      pending[0] = 1'b0;
      pending[1] = 1'b0;
    end else begin
      if (clear) begin
        // the clear drops the registered requests and any request taken in its clock
        if (a_valid && a_ready) sent[0]++;
        if (b_valid && b_ready) sent[1]++;
        dropped += (sent[0] - taken[0]) + (sent[1] - taken[1]);
        taken[0]   = sent[0];
        taken[1]   = sent[1];
        pending[0] = 1'b0;
        pending[1] = 1'b0;
        b_held     = 1'b0;
      end else begin
        // one registered request per source, shown one clock after it is taken
        if (a_ready != !pending[0]) fail("a_ready does not follow the registered request");
        if (b_ready != !pending[1]) fail("b_ready does not follow the registered request");
        if (out_valid != (pending[0] || pending[1])) begin
          fail("out_valid does not follow the registered requests");
        end
        // sink: every request once, in order per source
        if (out_valid && out_ready) begin
          automatic int unsigned source = int'(out_req.dest);
          if (out_req.start != SIDX_W'(taken[source])) begin
            fail($sformatf(
                 "source %0d request %0d, expected %0d", source, out_req.start, taken[source]));
          end
          taken[source]++;
          pending[source] = 1'b0;
        end
        // b keeps the port only when it was presented first and is still waiting
        if (out_valid && out_req.dest == DEST_XCORR && pending[0] && !b_held) begin
          fail("b granted while a waits");
        end
        b_held = out_valid && !out_ready && out_req.dest == DEST_XCORR;
        if (a_valid && a_ready) begin
          sent[0]++;
          pending[0] = 1'b1;
        end
        if (b_valid && b_ready) begin
          sent[1]++;
          pending[1] = 1'b1;
        end
      end
      if (!(a_valid && !a_ready)) begin
        a_valid <= (sent[0] < Requests) && ($urandom_range(0, 99) < duty);
        a_req   <= request(0, sent[0]);
      end
      if (!(b_valid && !b_ready)) begin
        b_valid <= (sent[1] < Requests) && ($urandom_range(0, 99) < duty);
        b_req   <= request(1, sent[1]);
      end
      // the sink takes nothing during a clear, as the sample buffer does
      clear_next = ($urandom_range(0, 399) == 0);
      if (clear_next) clears++;
      clear     <= clear_next;
      out_ready <= ($urandom_range(0, 99) < 60) && !clear_next;
    end
  end

  initial begin
    a_valid = 1'b0;
    b_valid = 1'b0;
    a_req = '0;
    b_req = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    if (rst_out_n !== 1'b0) fail("synchronized reset not asserted");
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_out_n !== 1'b0) fail("synchronized reset released after one edge");
    @(posedge clk);
    #1;
    if (rst_out_n !== 1'b0) fail("synchronized reset released after two edges");
    @(posedge clk);
    #1;
    if (rst_out_n !== 1'b1) fail("synchronized reset not released after three edges");

    while (taken[0] < Requests || taken[1] < Requests) begin
      @(posedge clk);
      if (cycle > WatchdogCycles) break;
      duty = (cycle / 2000) % 2 == 0 ? 90 : 30;
    end
    if (taken[0] != Requests || taken[1] != Requests) fail("requests lost");
    if (dropped == 0) fail("no clear dropped a request");

    // reset asserts at once
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (rst_out_n !== 1'b0) fail("synchronized reset not asserted at once");

    if (errors != 0) begin
      $display("FAIL burst_arbiter %0d errors", errors);
      $error("burst_arbiter");
    end else begin
      $display("PASS burst_arbiter (%0d requests, %0d clears, %0d dropped)", taken[0] + taken[1],
               clears, dropped);
    end
    $finish;
  end

endmodule
