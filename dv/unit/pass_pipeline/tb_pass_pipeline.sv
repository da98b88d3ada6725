module tb_pass_pipeline;
  import lgn_pkg::*;

  localparam lgn_cfg_t CFG_TWO = '{num_ant: 2, n_max: 1024, in_w: 12};
  localparam lgn_cfg_t CFG_ONE = '{num_ant: 1, n_max: 256, in_w: 10};
  localparam lgn_cfg_t CFG_ONE_LARGE = '{num_ant: 1, n_max: 1024, in_w: 12};
  localparam longint WATCHDOG = 6_000_000;

  logic clk;
  logic rst_n;
  logic done_two;
  logic done_one;
  logic done_one_large;
  int   errors_two;
  int   errors_one;
  int   errors_one_large;

  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  tb_pass_env #(
      .CFG        (CFG_TWO),
      .NUM_SYMBOLS(24),
      .MER_TEST   (1'b1)
  ) u_env_two (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_two),
      .errors(errors_two)
  );

  tb_pass_env #(
      .CFG        (CFG_ONE),
      .NUM_SYMBOLS(24),
      .MER_TEST   (1'b0)
  ) u_env_one (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_one),
      .errors(errors_one)
  );

  tb_pass_env #(
      .CFG        (CFG_ONE_LARGE),
      .NUM_SYMBOLS(8),
      .MER_TEST   (1'b0)
  ) u_env_one_large (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_one_large),
      .errors(errors_one_large)
  );

  initial begin
    longint cycles;
    cycles = 0;
    while (!(done_two === 1'b1 && done_one === 1'b1 && done_one_large === 1'b1) && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG) begin
      $display("FAIL pass_pipeline watchdog after %0d clocks", cycles);
      $error("watchdog");
    end else if (errors_two + errors_one + errors_one_large != 0) begin
      $display("FAIL pass_pipeline %0d mismatches", errors_two + errors_one + errors_one_large);
      $error("mismatches");
    end else begin
      $display("PASS pass_pipeline");
    end
    $finish;
  end

endmodule
