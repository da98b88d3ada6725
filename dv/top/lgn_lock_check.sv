module lgn_lock_check
  import lgn_pkg::*;
#(
    parameter int NUM_ANT = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb
);

  import "DPI-C" function void lgn_lock_open(
    int num_ant,
    int probe_driven,
    int probe_reports
  );
  import "DPI-C" function void lgn_lock_reset(longint cycle);
  import "DPI-C" function void lgn_lock_write(
    longint cycle,
    int addr,
    int unsigned data,
    int strobe
  );
  import "DPI-C" function int lgn_lock_finish();

  longint cycle = 0;
  bit enabled = 1'b0;
  bit setup_seen = 1'b0;

  // +lock_probe_timeline drives the supervisor from the design's acquisition
  // and timeline, +lock_probe_reports from the design's pilot reports
  initial begin
    enabled = !$test$plusargs("no_lock_model");
    if (enabled)
      lgn_lock_open(NUM_ANT, int'($test$plusargs("lock_probe_timeline")), int'($test$plusargs(
                    "lock_probe_reports")));
    lgn_stage_pkg::refresh();
  end

  // a write acts in its first access clock, the clock after its setup clock
  always @(posedge clk) begin
    cycle++;
    if (enabled) begin
      if (rst_n !== 1'b1) lgn_lock_reset(cycle);
      else if (psel && penable && pwrite && setup_seen)
        lgn_lock_write(cycle, int'(paddr), pwdata, int'(pstrb));
    end
    setup_seen <= psel && !penable;
  end

  final begin
    automatic string test_name = "";
    if (enabled && lgn_lock_finish() != 0) begin
      void'($value$plusargs("test=%s", test_name));
      $display("FAIL %s lock supervisor model: state changes differ from the lock probe",
               test_name);
      $error("lock supervisor model mismatch");
    end
  end

endmodule

bind tb_top lgn_lock_check #(
    .NUM_ANT(NUM_ANT)
) u_lock_check (
    .clk    (clk),
    .rst_n  (ctl.rst_n),
    .psel   (apb_if.psel),
    .penable(apb_if.penable),
    .pwrite (apb_if.pwrite),
    .paddr  (apb_if.paddr),
    .pwdata (apb_if.pwdata),
    .pstrb  (apb_if.pstrb)
);
