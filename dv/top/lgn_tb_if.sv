interface lgn_ctl_if (
    input logic clk
);
  logic rst_n;
  logic irq;
endinterface

interface lgn_in_if
  import lgn_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic [MAX_ANT-1:0]                 tvalid;
  logic [MAX_ANT-1:0]                 tready;
  logic [MAX_ANT-1:0][IN_TDATA_W-1:0] tdata;
  logic [MAX_ANT-1:0][    GAIN_W-1:0] gain_code;
  logic [MAX_ANT-1:0]                 gain_update;

  // nothing is taken while the logic behind the port is in reset
  for (genvar ant = 0; ant < MAX_ANT; ant++) begin : g_ant
    a_no_ready_in_reset :
    assert property (@(posedge clk) !rst_n |-> !tready[ant])
    else $error("input %0d ready during hardware reset", ant);

    a_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      tvalid[ant] && !tready[ant] |=> tvalid[ant] && $stable(
        tdata[ant]
    ))
    else $error("input %0d driver withdrew a beat", ant);
  end

  // one line per antenna, because the coverage simulator merges the points of a generate loop
  c_gain_update_0 :
  cover property (@(posedge clk) disable iff (!rst_n) gain_update[0]);

  if (MAX_ANT > 1) begin : g_second
    c_gain_update_1 :
    cover property (@(posedge clk) disable iff (!rst_n) gain_update[1]);
  end
endinterface

interface lgn_out_if
  import lgn_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                   tvalid;
  logic                   tready;
  logic [OUT_TDATA_W-1:0] tdata;
  logic [OUT_TUSER_W-1:0] tuser;
  logic                   tlast;

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("output valid during hardware reset");

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("output beat withdrawn before acceptance");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ))
  else $error("output beat changed before acceptance");

  c_stalled_beat :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready ##1 tvalid && tready);

  c_frame_end_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) (tvalid && tlast && !tready) [* 200]);

  c_closing_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
    tvalid && tready && tlast && tuser[TUSER_END_LSB+:2] != END_NORMAL);

  covergroup cg_beat @(posedge clk iff (rst_n && tvalid && tready));
    cp_const: coverpoint tuser[TUSER_CONST_LSB+:2] {
      bins qpsk = {CONST_QPSK}; bins qam16 = {CONST_16QAM}; bins qam64 = {CONST_64QAM};
    }
    cp_start: coverpoint tuser[TUSER_FSTART_BIT];
    cp_erase: coverpoint tuser[TUSER_ERASE_BIT];
    cp_last: coverpoint tlast;
    cp_end: coverpoint tuser[TUSER_END_LSB+:2] {
      bins normal = {END_NORMAL}; bins overrun = {END_CUT_OVERRUN}; bins flush = {END_CUT_FLUSH};
    }
    x_const_start: cross cp_const, cp_start;
    x_const_last: cross cp_const, cp_last;
  endgroup

  cg_beat beat_coverage = new();
endinterface

interface lgn_apb_if
  import lgn_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic                    pready;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pslverr;
  logic                    abort;

  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("apb setup phase not followed by an access phase");

  // the driver abandons an access that times out, and reports that itself
  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready && !abort |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ))
  else $error("apb access withdrawn before pready");

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("apb read data unknown");
endinterface
