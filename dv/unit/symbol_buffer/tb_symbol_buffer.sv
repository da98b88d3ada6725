`timescale 1ns / 1ps

module tb_symbol_buffer #(
    parameter int NUM_ANT = 2,
    parameter int N_MAX   = 1024,
    parameter int CYCLES  = 40000
);
  import lgn_pkg::*;

  localparam lgn_cfg_t CFG = '{num_ant: NUM_ANT, n_max: N_MAX, in_w: 12};
  localparam int LATENCY = 2;
  localparam longint WATCHDOG = 10 * CYCLES + 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear_next = 1'b0;
  logic clear = 1'b0;
  logic wr_valid = 1'b0;
  fft_beat_t wr = '0;
  fft_job_t wr_job = '0;
  logic done_valid = 1'b0;
  fft_done_t done = '0;
  logic report_valid = 1'b0;
  pilot_report_t report = '0;
  logic desc_wr_valid = 1'b0;
  logic [SLOT_W-1:0] desc_wr_slot = '0;
  slot_desc_t desc_wr = '0;
  slot_desc_t [NUM_SLOTS-1:0] desc;
  logic [NUM_SLOTS-1:0] slot_busy = '1;
  logic rd_a_valid = 1'b0;
  logic rd_a_ready;
  symbuf_req_t rd_a = '0;
  logic rsp_a_valid;
  symbuf_rsp_t rsp_a;
  logic rd_b_valid = 1'b0;
  logic rd_b_ready;
  symbuf_req_t rd_b = '0;
  logic rsp_b_valid;
  symbuf_rsp_t rsp_b;

  always #6.25 clk = !clk;

  lgn_symbol_buffer #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_next   (clear_next),
      .wr_valid     (wr_valid),
      .wr           (wr),
      .wr_job       (wr_job),
      .done_valid   (done_valid),
      .done         (done),
      .report_valid (report_valid),
      .report       (report),
      .desc_wr_valid(desc_wr_valid),
      .desc_wr_slot (desc_wr_slot),
      .desc_wr      (desc_wr),
      .desc         (desc),
      .slot_busy    (slot_busy),
      .rd_a_valid   (rd_a_valid),
      .rd_a_ready   (rd_a_ready),
      .rd_a         (rd_a),
      .rsp_a_valid  (rsp_a_valid),
      .rsp_a        (rsp_a),
      .rd_b_valid   (rd_b_valid),
      .rd_b_ready   (rd_b_ready),
      .rd_b         (rd_b),
      .rsp_b_valid  (rsp_b_valid),
      .rsp_b        (rsp_b)
  );

  // the unit registers its clear from clear_next, and the checks follow that copy
  always @(posedge clk) clear <= clear_next;

  // model memory, one entry per antenna half, written marks
  cplx_t model[NUM_SLOTS*N_MAX][2];
  bit written[NUM_SLOTS*N_MAX][2];
  slot_desc_t model_desc[NUM_SLOTS];

  typedef struct {
    longint due;
    bit [1:0] known;
    cplx_t data[2];
  } expect_t;

  expect_t expect_a[$];
  expect_t expect_b[$];

  int errors = 0;
  string first_error = "";
  longint cycle = 0;
  int reads_a = 0;
  int reads_b = 0;
  int writes = 0;
  int collisions = 0;
  int dropped = 0;
  int phase = 0;
  int delayed = 0;
  bit stopping = 1'b0;

  // the unit's access registers: last clock's write beat and one waiting read per port
  bit write_pending = 1'b0;
  int write_index;
  bit write_ant;
  cplx_t write_data;
  bit wait_a = 1'b0;
  bit wait_b = 1'b0;
  symbuf_req_t wait_a_req;
  symbuf_req_t wait_b_req;

  function automatic void fail(input string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= 10) $display("ERROR %0t: %s", $time, what);
  endfunction

  function automatic int index_of(symbuf_req_t req);
    return int'(req.slot) * N_MAX + int'(req.bin);
  endfunction

  // the response of a read served in this clock
  function automatic expect_t expected(symbuf_req_t req);
    expect_t e;
    int i = index_of(req);
    e.due = cycle + LATENCY;
    for (int a = 0; a < 2; a++) begin
      e.known[a] = written[i][a];
      e.data[a]  = model[i][a];
    end
    return e;
  endfunction

  function automatic void compare(string port, expect_t e, symbuf_rsp_t rsp);
    if (e.due != cycle)
      fail($sformatf("port %s response at %0d, expected at %0d", port, cycle, e.due));
    for (int a = 0; a < 2; a++) begin
      if (a < NUM_ANT && e.known[a] && rsp.data[a] != e.data[a])
        fail($sformatf("port %s antenna %0d data %h, expected %h", port, a, rsp.data[a], e.data[a]
             ));
      if (a >= NUM_ANT && rsp.data[a] != '0) fail("antenna 1 of a one-antenna build is not zero");
    end
  endfunction

  function automatic symbuf_req_t random_req();
    symbuf_req_t r;
    r.slot = SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
    r.bin  = CARRIER_W'($urandom_range(0, N_MAX - 1));
    return r;
  endfunction

  // four stimulus phases, from mixed traffic to full-rate reads, write bursts and collisions
  int wr_percent;
  int a_percent;
  int b_percent;
  always_comb begin
    case (phase)
      0: begin
        wr_percent = 30;
        a_percent  = 40;
        b_percent  = 40;
      end
      1: begin
        wr_percent = 10;
        a_percent  = 100;
        b_percent  = 100;
      end
      2: begin
        wr_percent = 90;
        a_percent  = 50;
        b_percent  = 50;
      end
      default: begin
        wr_percent = 50;
        a_percent  = 70;
        b_percent  = 90;
      end
    endcase
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      automatic bit take_a = rd_a_valid && rd_a_ready;
      automatic bit take_b = rd_b_valid && rd_b_ready;
      automatic logic [SLOT_W-1:0] next_slot = SLOT_W'($urandom_range(0, NUM_SLOTS - 1));

      // ready and priority rules
      if (rd_a_ready != (!clear && (!wait_a || !write_pending)))
        fail("port a ready breaks the priority rule");
      if (rd_b_ready != (!clear && (!wait_b || (!write_pending && !wait_a))))
        fail("port b ready breaks the priority rule");

      // responses
      if (clear && (rsp_a_valid || rsp_b_valid)) fail("response while clear is high");
      if (rsp_a_valid) begin
        if (expect_a.size() == 0) fail("port a response with no request");
        else compare("a", expect_a.pop_front(), rsp_a);
      end
      if (rsp_b_valid) begin
        if (expect_b.size() == 0) fail("port b response with no request");
        else compare("b", expect_b.pop_front(), rsp_b);
      end
      if (expect_a.size() > 0 && expect_a[0].due < cycle) fail("port a response missing");
      if (expect_b.size() > 0 && expect_b[0].due < cycle) fail("port b response missing");

      // the RAM serves last clock's write, else the waiting read of a, else that of b
      if (write_pending) begin
        model[write_index][write_ant]   = write_data;
        written[write_index][write_ant] = 1'b1;
      end else if (!clear && wait_a) begin
        expect_a.push_back(expected(wait_a_req));
        wait_a = 1'b0;
      end else if (!clear && wait_b) begin
        expect_b.push_back(expected(wait_b_req));
        wait_b = 1'b0;
      end
      if (clear) begin
        dropped += expect_a.size() + expect_b.size() + int'(wait_a) + int'(wait_b);
        expect_a.delete();
        expect_b.delete();
        wait_a = 1'b0;
        wait_b = 1'b0;
      end

      // requests taken this clock wait at least until the next
      if (take_a) begin
        if (!clear) delayed += int'(wr_valid);
        wait_a = 1'b1;
        wait_a_req = rd_a;
        reads_a++;
      end
      if (take_b) begin
        wait_b = 1'b1;
        wait_b_req = rd_b;
        reads_b++;
      end
      write_pending = wr_valid && !clear;
      if (write_pending) begin
        write_index = int'(wr_job.slot) * N_MAX + int'(wr.bin);
        write_ant   = wr.ant;
        write_data  = wr.data;
        writes++;
      end

      // descriptor model
      if (clear) begin
        for (int s = 0; s < NUM_SLOTS; s++) model_desc[s] = '0;
      end else begin
        if (desc_wr_valid) model_desc[desc_wr_slot] = desc_wr;
        if (done_valid) model_desc[done.slot].exponent = done.exponent;
        if (report_valid) begin
          model_desc[report.slot].noise_var = report.noise_var;
          model_desc[report.slot].bad = report.bad;
        end
        if (desc_wr_valid && ((done_valid && done.slot == desc_wr_slot) ||
                              (report_valid && report.slot == desc_wr_slot)))
          collisions++;
      end

      // next requests, held while not taken
      if (!rd_a_valid || take_a) begin
        rd_a_valid <= !stopping && ($urandom_range(1, 100) <= a_percent);
        rd_a <= random_req();
      end
      if (!rd_b_valid || take_b) begin
        rd_b_valid <= !stopping && ($urandom_range(1, 100) <= b_percent);
        rd_b <= random_req();
      end
      wr_valid <= ($urandom_range(1, 100) <= wr_percent);
      wr.data <= $urandom();
      wr.bin <= CARRIER_W'($urandom_range(0, N_MAX - 1));
      wr.ant <= 1'($urandom_range(0, NUM_ANT - 1));
      wr_job.slot <= SLOT_W'($urandom_range(0, NUM_SLOTS - 1));

      desc_wr_valid <= ($urandom_range(0, 7) == 0);
      desc_wr_slot <= next_slot;
      desc_wr <= {$urandom(), $urandom(), $urandom(), $urandom()};
      done_valid <= ($urandom_range(0, 5) == 0);
      done.slot <= (phase == 3) ? next_slot : SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
      done.exponent <= $urandom();
      report_valid <= ($urandom_range(0, 5) == 0);
      report.slot <= (phase == 3) ? next_slot : SLOT_W'($urandom_range(0, NUM_SLOTS - 1));
      report.noise_var <= {$urandom(), $urandom()};
      report.bad <= 1'($urandom_range(0, 1));
    end
  end

  // descriptors as seen after each clock
  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (desc[s] != model_desc[s]) fail($sformatf("descriptor %0d differs from the model", s));
      end
    end
  end

  initial begin : main
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int p = 0; p < 4; p++) begin
      phase = p;
      repeat (CYCLES / 5) @(posedge clk);
    end

    // clear with reads in flight drops their responses
    @(posedge clk);
    clear_next <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    clear_next <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (rsp_a_valid || rsp_b_valid) fail("response after clear");
    phase = 0;
    repeat (CYCLES / 5) @(posedge clk);

    stopping = 1'b1;
    repeat (LATENCY + 20) @(posedge clk);
    if (expect_a.size() != 0 || expect_b.size() != 0 || wait_a || wait_b)
      fail("responses still owed at the end");
    $display("writes %0d, port a reads %0d (%0d taken with a write), port b reads %0d, ", writes,
             reads_a, delayed, reads_b, "descriptor collisions %0d, dropped by clear %0d", collisions,
             dropped);
    if (reads_a == 0 || reads_b == 0 || collisions == 0 || delayed == 0 || dropped == 0)
      fail("traffic did not cover every port");
    if (errors == 0) begin
      $display("PASS symbol_buffer");
    end else begin
      $display("FAIL symbol_buffer %s", first_error);
      $error("symbol_buffer testbench failed");
    end
    $finish;
  end

  initial begin : watchdog
    wait (cycle > WATCHDOG);
    $display("FAIL symbol_buffer watchdog expired");
    $error("symbol_buffer testbench hung");
    $finish;
  end

endmodule
