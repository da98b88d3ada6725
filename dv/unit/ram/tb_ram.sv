module tb_ram;

  localparam int unsigned NumRams = 10;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk = 0;
  logic start = 0;
  logic [NumRams-1:0] done;
  int errors[NumRams];

  always #6.25 clk = !clk;

  // flop arrays, single macros, and width and depth tiling
  ram_checker #(
      .WORDS(64),
      .WIDTH(32)
  ) u_flop_64x32 (
      .clk,
      .start,
      .done  (done[0]),
      .errors(errors[0])
  );
  ram_checker #(
      .WORDS(100),
      .WIDTH(40)
  ) u_flop_100x40 (
      .clk,
      .start,
      .done  (done[1]),
      .errors(errors[1])
  );
  ram_checker #(
      .WORDS(2048),
      .WIDTH(120)
  ) u_sample_buf (
      .clk,
      .start,
      .done  (done[2]),
      .errors(errors[2])
  );
  ram_checker #(
      .WORDS(4096),
      .WIDTH(64)
  ) u_symbol_buf (
      .clk,
      .start,
      .done  (done[3]),
      .errors(errors[3])
  );
  ram_checker #(
      .WORDS(1024),
      .WIDTH(64)
  ) u_channel (
      .clk,
      .start,
      .done  (done[4]),
      .errors(errors[4])
  );
  ram_checker #(
      .WORDS(512),
      .WIDTH(64)
  ) u_pilot (
      .clk,
      .start,
      .done  (done[5]),
      .errors(errors[5])
  );
  ram_checker #(
      .WORDS(512),
      .WIDTH(32)
  ) u_delay (
      .clk,
      .start,
      .done  (done[6]),
      .errors(errors[6])
  );
  ram_checker #(
      .WORDS(128),
      .WIDTH(40)
  ) u_narrow_deep (
      .clk,
      .start,
      .done  (done[7]),
      .errors(errors[7])
  );
  ram_checker #(
      .WORDS(1536),
      .WIDTH(96)
  ) u_odd_rows (
      .clk,
      .start,
      .done  (done[8]),
      .errors(errors[8])
  );

  ram_checker #(
      .WORDS(64),
      .WIDTH(64)
  ) u_smallest_macro (
      .clk,
      .start,
      .done  (done[9]),
      .errors(errors[9])
  );

  initial begin
    int total;
    int cycles;
    repeat (4) @(posedge clk);
    start  = 1;
    cycles = 0;
    while (done != '1 && cycles < WatchdogCycles) begin
      @(posedge clk);
      cycles++;
    end
    total = 0;
    for (int i = 0; i < NumRams; i++) total += errors[i];
    if (done != '1) begin
      $display("FAIL ram watchdog after %0d cycles", cycles);
      $error("watchdog");
    end else if (total != 0) begin
      $display("FAIL ram %0d mismatches", total);
      $error("mismatch");
    end else begin
      $display("PASS ram");
    end
    $finish;
  end

endmodule
