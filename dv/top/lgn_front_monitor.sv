// Feeds the front end of the transaction model from the top-level ports and
// compares the gain ports with it.
module lgn_front_monitor
  import lgn_pkg::*;
#(
    parameter int NUM_ANT = 2,
    parameter int N_MAX = 1024,
    parameter int IN_W = 12
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [     MAX_ANT-1:0]                 tvalid,
    input logic [     MAX_ANT-1:0]                 tready,
    input logic [     MAX_ANT-1:0][IN_TDATA_W-1:0] tdata,
    input logic [     MAX_ANT-1:0][    GAIN_W-1:0] gain_code,
    input logic [     MAX_ANT-1:0]                 gain_update,
    input logic                                    psel,
    input logic                                    penable,
    input logic                                    pwrite,
    input logic [  APB_ADDR_W-1:0]                 paddr,
    input logic [  APB_DATA_W-1:0]                 pwdata,
    input logic [APB_DATA_W/8-1:0]                 pstrb
);

  import "DPI-C" function void lgn_front_open(
    int num_ant,
    int n_max,
    int in_w,
    int forced_detection
  );
  import "DPI-C" function int lgn_front_clock(
    longint cycle,
    int rst_n,
    int tvalid,
    int tready,
    int unsigned tdata0,
    int unsigned tdata1,
    int gain_update,
    int gain_code0,
    int gain_code1,
    int apb_write,
    int paddr,
    int unsigned pwdata,
    int pstrb
  );
  import "DPI-C" function int lgn_front_finish();
  import "DPI-C" function string lgn_front_first();

  logic setup_seen = 1'b0;
  longint cycle = 0;
  bit write;
  bit sample_rst_n;
  logic [MAX_ANT-1:0] sample_tvalid;
  logic [MAX_ANT-1:0] sample_tready;
  logic [MAX_ANT-1:0][IN_TDATA_W-1:0] sample_tdata;
  logic [MAX_ANT-1:0] sample_update;
  logic [MAX_ANT-1:0][GAIN_W-1:0] sample_code;
  logic [APB_ADDR_W-1:0] sample_paddr;
  logic [APB_DATA_W-1:0] sample_pwdata;
  logic [APB_DATA_W/8-1:0] sample_pstrb;
  string test_name = "";
  bit det_forced = 1'b0;
  bit enabled = 1'b1;
  bit reported = 1'b0;

  // the reach, edge and random acquisition tests, and +force_coarse, force the detection at the
  // queue's output
  function automatic bit forces_detection(string name);
    string reach = name.substr(0, 11);
    string random = name.substr(0, 10);
    string edge_run = name.substr(0, 8);
    return reach == "xcorr_reach_" || random == "acq_random_" || edge_run == "acq_edge_";
  endfunction

  // +no_front_model leaves the model out, to measure its cost
  initial begin
    enabled = !$test$plusargs("no_front_model");
    if ($value$plusargs("test=%s", test_name)) det_forced = forces_detection(test_name);
    if ($test$plusargs("force_coarse")) det_forced = 1'b1;
    if (enabled) lgn_front_open(NUM_ANT, N_MAX, IN_W, int'(det_forced));
  end

  // The ports are sampled at the rising edge and handed to the model at the
  // falling edge, once every stage probe event of the clock has been
  // delivered, because the model reads the sequencer model's AGC gate of that
  // clock. A write acts in its first access clock.
  always @(posedge clk) begin
    cycle++;
    write = psel && penable && pwrite && setup_seen;
    sample_rst_n = rst_n === 1'b1;
    sample_tvalid = tvalid & {MAX_ANT{1'b1}};
    sample_tready = tready;
    sample_tdata = tdata;
    sample_update = gain_update;
    sample_code = gain_code;
    sample_paddr = paddr;
    sample_pwdata = pwdata;
    sample_pstrb = pstrb;
    setup_seen <= psel && !penable;
  end

  always @(negedge clk) begin
    if (enabled && cycle > 0) begin
      if (lgn_front_clock(
              cycle,
              int'(sample_rst_n),
              int'(sample_tvalid),
              int'(sample_tready),
              sample_tdata[0],
              sample_tdata[1],
              int'(sample_update),
              int'(sample_code[0]),
              int'(sample_code[1]),
              int'(write),
              int'(sample_paddr),
              sample_pwdata,
              int'(sample_pstrb)
          ) != 0 && !reported) begin
        $error("front end model mismatch: %s", lgn_front_first());
        reported = 1'b1;
      end
    end
  end

  final begin
    if (enabled && lgn_front_finish() != 0) $error("front end model mismatch");
  end

endmodule
