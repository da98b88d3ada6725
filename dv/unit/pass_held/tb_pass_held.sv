module tb_pass_held;
  import lgn_pkg::*;

  localparam lgn_cfg_t CFG_TWO = '{num_ant: 2, n_max: 1024, in_w: 12};
  localparam lgn_cfg_t CFG_ONE = '{num_ant: 1, n_max: 256, in_w: 10};
  localparam longint WATCHDOG = 6_000_000;

  logic clk;
  logic rst_n;
  logic done_two;
  logic done_one;
  int   errors_two;
  int   errors_one;

  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // held estimates only, with the variance of every later pass judged
  // against the true error of the estimate it follows
  tb_pass_env #(
      .CFG      (CFG_TWO),
      .HELD_ONLY(1'b1)
  ) u_env_two (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_two),
      .errors(errors_two)
  );

  tb_pass_env #(
      .CFG      (CFG_ONE),
      .HELD_ONLY(1'b1)
  ) u_env_one (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_one),
      .errors(errors_one)
  );

  initial begin
    longint cycles;
    cycles = 0;
    while (!(done_two === 1'b1 && done_one === 1'b1) && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG) begin
      $display("FAIL pass_held watchdog after %0d clocks", cycles);
      $error("watchdog");
    end else if (errors_two + errors_one != 0) begin
      $display("FAIL pass_held %0d mismatches", errors_two + errors_one);
      $error("mismatches");
    end else begin
      $display("PASS pass_held");
    end
    $finish;
  end

endmodule
