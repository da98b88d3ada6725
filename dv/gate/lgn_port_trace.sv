module lgn_port_trace #(
    parameter int unsigned IN_BITS  = 1,
    parameter int unsigned OUT_BITS = 1
) (
    input logic                clk,
    input logic [ IN_BITS-1:0] inputs,
    input logic [OUT_BITS-1:0] outputs
);

  int file = 0;
  string path;

  initial begin
    if (!$value$plusargs("port_trace=%s", path)) path = "ports.trace";
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "port trace: cannot open %s", path);
  end

  // inputs are driven on the rising edge, so both sides are stable here
  always @(negedge clk) $fdisplay(file, "%h %h", inputs, outputs);

  final $fclose(file);

endmodule

bind lgn_cofdm_rx lgn_port_trace #(
    .IN_BITS($bits(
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
    )),
    .OUT_BITS($bits(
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
    ))
) u_port_trace (
    .clk(clk),
    .inputs({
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
    }),
    .outputs({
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
    })
);
