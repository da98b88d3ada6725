module lgn_stage_check
  import lgn_pkg::*;
  import lgn_cofdm_regs_pkg::*;
#(
    parameter int NUM_ANT = 2,
    parameter int N_MAX = 1024,
    parameter int IN_W = 12
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tready,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic                    pready,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb
);

  import "DPI-C" function void lgn_rx_stage_check_start(
    int num_ant,
    int n_max,
    int in_w,
    int time_interp,
    int snr_low,
    int phase_jump
  );
  import "DPI-C" function void lgn_rx_stage_check_config(
    int time_interp,
    int snr_low,
    int phase_jump
  );
  import "DPI-C" function void lgn_rx_stage_check_reset(int hardware);
  import "DPI-C" function int lgn_rx_stage_check_mismatches();
  import "DPI-C" function string lgn_rx_stage_check_first();
  import "DPI-C" function int lgn_rx_stage_check_finish();
  import "DPI-C" function int lgn_rx_mid_selftest(
    int num_ant,
    int n_max,
    int in_w
  );

  // register fields the two stages read, from the apb port
  logic [APB_DATA_W-1:0] frame = LGN_FRAME_RESET;
  logic [APB_DATA_W-1:0] lock_level = LGN_LOCK_LEVEL_RESET;
  bit was_reset = 1'b0;
  bit was_clear = 1'b0;
  bit reported = 1'b0;

  function automatic logic [APB_DATA_W-1:0] merge(
      logic [APB_DATA_W-1:0] old, logic [APB_DATA_W-1:0] data, logic [APB_DATA_W/8-1:0] strobe);
    for (int b = 0; b < APB_DATA_W / 8; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function automatic void configure();
    lgn_rx_stage_check_config(int'(frame[LGN_FRAME_TIME_INTERP_LSB+:LGN_FRAME_TIME_INTERP_WIDTH]), int'(lock_level[15:0]),
                              int'(lock_level[31:16]));
  endfunction

  initial begin
    if (lgn_rx_mid_selftest(NUM_ANT, N_MAX, IN_W) != 0) $error("model self-test failed");
    lgn_rx_stage_check_start(NUM_ANT, N_MAX, IN_W, int'(frame[LGN_FRAME_TIME_INTERP_LSB+:LGN_FRAME_TIME_INTERP_WIDTH]),
                             int'(lock_level[15:0]), int'(lock_level[31:16]));
    lgn_stage_pkg::refresh();
  end

  // the comparison starts at the end of a reset, so a random start state
  // before the first reset is not compared
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      frame = LGN_FRAME_RESET;
      lock_level = LGN_LOCK_LEVEL_RESET;
      was_reset = 1'b1;
    end else if (rst_n === 1'b1) begin
      if (was_reset) begin
        lgn_rx_stage_check_reset(1);
        configure();
      end else if (tready !== 1'b1 && !was_clear) begin
        // a datapath clear holds the input ready low for two clocks
        lgn_rx_stage_check_reset(0);
      end
      was_clear = !was_reset && tready !== 1'b1;
      was_reset = 1'b0;
      if (psel && penable && pwrite && pready) begin
        if (paddr == LGN_REG_FRAME) frame = merge(frame, pwdata, pstrb);
        if (paddr == LGN_REG_LOCK_LEVEL) lock_level = merge(lock_level, pwdata, pstrb);
        configure();
      end
    end
    if (!reported && lgn_rx_stage_check_mismatches() != 0) begin
      $error("model stage mismatch: %s", lgn_rx_stage_check_first());
      reported = 1'b1;
    end
  end

  final begin
    automatic int mismatches;
    automatic string test_name = "";
    mismatches = lgn_rx_stage_check_finish();
    void'($value$plusargs("test=%s", test_name));
    if (mismatches != 0) $display("FAIL %s model stages: %0d mismatches", test_name, mismatches);
  end

endmodule

bind tb_top lgn_stage_check #(
    .NUM_ANT(NUM_ANT),
    .N_MAX  (N_MAX),
    .IN_W   (IN_W)
) u_stage_check (
    .clk    (clk),
    .rst_n  (ctl.rst_n),
    .tready (in_if.tready[0]),
    .psel   (apb_if.psel),
    .penable(apb_if.penable),
    .pwrite (apb_if.pwrite),
    .pready (apb_if.pready),
    .paddr  (apb_if.paddr),
    .pwdata (apb_if.pwdata),
    .pstrb  (apb_if.pstrb)
);
