module lgn_port_record #(
    parameter int NUM_ANT = 1,
    parameter int GAIN_W  = 6,
    parameter int DATA_W  = 48,
    parameter int USER_W  = 32,
    parameter int ADDR_W  = 12,
    parameter int APB_W   = 32
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [NUM_ANT-1:0]             s_axis_tvalid,
    input logic [NUM_ANT-1:0]             s_axis_tready,
    input logic [NUM_ANT-1:0][GAIN_W-1:0] gain_code,
    input logic [NUM_ANT-1:0]             gain_update,
    input logic                           m_axis_tvalid,
    input logic                           m_axis_tready,
    input logic [ DATA_W-1:0]             m_axis_tdata,
    input logic [ USER_W-1:0]             m_axis_tuser,
    input logic                           m_axis_tlast,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic [ ADDR_W-1:0]             paddr,
    input logic [  APB_W-1:0]             pwdata,
    input logic                           pready,
    input logic [  APB_W-1:0]             prdata,
    input logic                           pslverr,
    input logic                           irq
);

  int file = 0;
  string path;
  longint cycle = 0;
  longint accepted[NUM_ANT];
  bit [NUM_ANT-1:0] ready_seen = '0;
  bit irq_seen = 1'b0;
  bit reset_seen = 1'b0;

  // The ports are read at the falling edge, where every transfer of the next
  // rising edge is settled, so no process of the testbench can race the record.
  task automatic record();
    forever begin
      @(negedge clk);
      cycle++;

      // hardware reset
      if (rst_n !== 1'b1 && !reset_seen) $fdisplay(file, "reset %0d", cycle);
      reset_seen = rst_n !== 1'b1;

      // input streams and gain ports
      for (int a = 0; a < NUM_ANT; a++) begin
        if ((s_axis_tready[a] === 1'b1) != ready_seen[a]) begin
          ready_seen[a] = !ready_seen[a];
          $fdisplay(file, "in%0d %0d %0d %0d", a, cycle, ready_seen[a], accepted[a]);
        end
        if (s_axis_tvalid[a] === 1'b1 && s_axis_tready[a] === 1'b1) accepted[a]++;
        if (gain_update[a] === 1'b1) $fdisplay(file, "gain%0d %0d %h", a, cycle, gain_code[a]);
      end

      // output stream
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1)
        $fdisplay(file, "out %0d %h %h %b", cycle, m_axis_tdata, m_axis_tuser, m_axis_tlast);

      // register port
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
        if (pwrite) $fdisplay(file, "write %0d %h %h %b", cycle, paddr, pwdata, pslverr);
        else $fdisplay(file, "read %0d %h %h %b", cycle, paddr, prdata, pslverr);
      end
      if (irq === 1'b1 && !irq_seen) $fdisplay(file, "irq %0d", cycle);
      irq_seen = irq === 1'b1;
    end
  endtask

  initial begin
    foreach (accepted[a]) accepted[a] = 0;
    if ($value$plusargs("port_record=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "port record: cannot open %s", path);
      fork
        record();
      join_none
    end
  end

  final begin
    if (file != 0) begin
      for (int a = 0; a < NUM_ANT; a++) $fdisplay(file, "end%0d %0d %0d", a, cycle, accepted[a]);
      $fclose(file);
    end
  end

endmodule

// Bound by the ports alone, so that a checkout whose testbench lacks this file
// can be given it as it is.
bind lgn_cofdm_rx lgn_port_record #(
    .NUM_ANT($bits(s_axis_tvalid)),
    .GAIN_W ($bits(gain_code) / $bits(s_axis_tvalid)),
    .DATA_W ($bits(m_axis_tdata)),
    .USER_W ($bits(m_axis_tuser)),
    .ADDR_W ($bits(paddr)),
    .APB_W  ($bits(prdata))
) u_port_record (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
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
    .pready       (pready),
    .prdata       (prdata),
    .pslverr      (pslverr),
    .irq          (irq)
);
