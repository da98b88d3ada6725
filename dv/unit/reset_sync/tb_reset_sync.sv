`timescale 1ns / 1ps

module tb_reset_sync;

  // Interface, Resets: the reset ends this many rising edges after rst_n rises
  localparam int unsigned ReleaseEdges = 3;
  localparam realtime Period = 12.5ns;

  logic clk = 1'b0;
  logic rst_in_n = 1'b0;
  logic rst_out_n;
  logic rst_early_n;
  int errors = 0;
  int unsigned trials = 0;

  always #6.25 clk = !clk;

  lgn_reset_sync u_dut (
      .clk        (clk),
      .rst_in_n   (rst_in_n),
      .rst_out_n  (rst_out_n),
      .rst_early_n(rst_early_n)
  );

  // outputs change only at a rising edge, except when rst_in_n falls
  logic out_before = 1'b0;
  logic early_before = 1'b0;
  always @(rst_out_n or rst_early_n) begin
    if (rst_in_n === 1'b1 && clk === 1'b0 && $realtime > 0) begin
      $display("%t: outputs changed between edges (out %b early %b)", $realtime, rst_out_n,
               rst_early_n);
      errors++;
    end
  end

  task automatic check_asserted(string label);
    #1ps;
    if (rst_out_n !== 1'b0 || rst_early_n !== 1'b0) begin
      $display("%s: out %b early %b right after rst_in_n fell", label, rst_out_n, rst_early_n);
      errors++;
    end
  endtask

  // edges from the rise of rst_in_n to each release
  task automatic count_release(string label);
    int edges = 0;
    int early_edge = -1;
    int out_edge = -1;
    while (out_edge < 0 && edges < 8) begin
      @(posedge clk);
      edges++;
      #1ps;
      if (early_edge < 0 && rst_early_n === 1'b1) early_edge = edges;
      if (out_edge < 0 && rst_out_n === 1'b1) out_edge = edges;
    end
    trials++;
    if (out_edge != ReleaseEdges) begin
      $display("%s: reset released at edge %0d after rst_in_n rose, expected %0d", label, out_edge,
               ReleaseEdges);
      errors++;
    end
    // The input ready flops take the early release and must be high in the first clock after
    // the reset ends, so it leads by one edge.
    if (early_edge != out_edge - 1) begin
      $display("%s: early release at edge %0d, reset released at edge %0d", label, early_edge,
               out_edge);
      errors++;
    end
    // The first edge after rst_in_n rises can fall in the recovery window, so only a flop
    // that samples an already synchronized value may release logic.
    if (early_edge < 2) begin
      $display("%s: early release at edge %0d follows rst_in_n through one flop only", label,
               early_edge);
      errors++;
    end
  endtask

  task automatic release_at(realtime lead, string label);
    @(posedge clk);
    #(Period - lead);
    rst_in_n = 1'b1;
    count_release(label);
  endtask

  initial begin
    static realtime leads[5] = '{1ps, 100ps, 6.25ns, 12ns, 12.499ns};
    foreach (leads[i]) begin
      automatic string label = $sformatf("release %0.3f ns before an edge", leads[i]);
      repeat (3) @(posedge clk);
      #(2ns + 1ns * i);
      rst_in_n = 1'b0;
      check_asserted(label);
      repeat (4) @(posedge clk);
      release_at(leads[i], label);
    end

    // a low pulse shorter than a clock still resets and releases as above
    repeat (3) @(negedge clk);
    #1ns;
    rst_in_n = 1'b0;
    check_asserted("short pulse");
    #2ns;
    rst_in_n = 1'b1;
    count_release("short pulse");

    if (errors != 0) begin
      $display("FAIL reset_sync %0d errors", errors);
      $error("reset_sync");
    end else begin
      $display("PASS reset_sync (%0d releases)", trials);
    end
    $finish;
  end

  initial begin
    #100us;
    $display("FAIL reset_sync watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
