`timescale 1ns / 1ps

module tb_gate;
  import lgn_pkg::*;

  parameter int NUM_ANT = 1;

  logic clk = 1'b0;
  always #6.25 clk = ~clk;

  logic                                    rst_n;
  logic [     NUM_ANT-1:0]                 s_axis_tvalid;
  logic [     NUM_ANT-1:0]                 s_axis_tready;
  logic [     NUM_ANT-1:0][IN_TDATA_W-1:0] s_axis_tdata;
  logic [     NUM_ANT-1:0][    GAIN_W-1:0] gain_code;
  logic [     NUM_ANT-1:0]                 gain_update;
  logic                                    m_axis_tvalid;
  logic                                    m_axis_tready;
  logic [ OUT_TDATA_W-1:0]                 m_axis_tdata;
  logic [ OUT_TUSER_W-1:0]                 m_axis_tuser;
  logic                                    m_axis_tlast;
  logic                                    psel;
  logic                                    penable;
  logic                                    pwrite;
  logic [  APB_ADDR_W-1:0]                 paddr;
  logic [  APB_DATA_W-1:0]                 pwdata;
  logic [APB_DATA_W/8-1:0]                 pstrb;
  logic [             2:0]                 pprot;
  logic                                    pready;
  logic [  APB_DATA_W-1:0]                 prdata;
  logic                                    pslverr;
  logic                                    irq;

  // the netlist carries no parameters
  lgn_build dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .gain_code    (gain_code),
      .gain_update  (gain_update),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  localparam int IN_BITS = $bits(
      {
        rst_n,
        s_axis_tvalid,
        s_axis_tdata,
        m_axis_tready,
        psel,
        penable,
        pwrite,
        paddr,
        pwdata,
        pstrb,
        pprot
      }
  );
  localparam int OUT_BITS = $bits(
      {
        s_axis_tready,
        gain_code,
        gain_update,
        m_axis_tvalid,
        m_axis_tdata,
        m_axis_tuser,
        m_axis_tlast,
        pready,
        prdata,
        pslverr,
        irq
      }
  );

  logic [  IN_BITS-1:0] trace_in;
  logic [ OUT_BITS-1:0] trace_out;
  logic [ OUT_BITS-1:0] netlist_out;
  logic [ OUT_BITS-1:0] known;
  logic [4+2*NUM_ANT:0] control;

  assign netlist_out = {
    s_axis_tready,
    gain_code,
    gain_update,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    pready,
    prdata,
    pslverr,
    irq
  };
  assign control = {s_axis_tready, gain_update, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq};

  initial begin
    static string path;
    static int file;
    static longint cycle = 0;
    static longint compared = 0;
    static longint mismatches = 0;
    static longint unknown_controls = 0;
    static longint released_at = -1;
    static bit reset_seen = 1'b0;

    {rst_n, s_axis_tvalid, s_axis_tdata, m_axis_tready, psel, penable, pwrite, paddr, pwdata,
     pstrb, pprot} = 'x;
    if (!$value$plusargs("port_trace=%s", path)) path = "ports.trace";
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "gate run: cannot open %s", path);

    // replay the inputs of the RTL run, one line at each falling edge
    while ($fscanf(
        file, "%h %h\n", trace_in, trace_out
    ) == 2) begin
      @(negedge clk);
      {rst_n, s_axis_tvalid, s_axis_tdata, m_axis_tready, psel, penable, pwrite, paddr, pwdata,
       pstrb, pprot} = trace_in;
      #1;
      cycle++;
      if (rst_n === 1'b0) reset_seen = 1'b1;
      if (released_at < 0 && reset_seen && rst_n === 1'b1) released_at = cycle;
      if (released_at >= 0 && $isunknown(control)) begin
        unknown_controls++;
        if (unknown_controls <= 5)
          $error("cycle %0d: control output unknown after reset (%b)", cycle, control);
      end
      // outputs count from the first reset on, as nothing is known before it
      for (int i = 0; i < OUT_BITS; i++) known[i] = !$isunknown(trace_out[i]);
      if (!reset_seen) continue;
      if ((netlist_out & known) !== (trace_out & known)) begin
        mismatches++;
        if (mismatches <= 5)
          $error("cycle %0d: outputs %h, RTL run %h", cycle, netlist_out, trace_out);
      end
      compared++;
    end
    $fclose(file);

    $display(
        "gate run: %0d clocks compared, %0d mismatches, reset released at clock %0d, %0d clocks with an unknown control output after it",
        compared, mismatches, released_at, unknown_controls);
    if (compared == 0 || released_at < 0 || mismatches != 0 || unknown_controls != 0)
      $fatal(1, "gate run: FAIL");
    $display("gate run: PASS");
    $finish;
  end

endmodule
