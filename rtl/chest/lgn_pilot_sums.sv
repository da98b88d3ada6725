module lgn_pilot_sums
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,

    input logic                              sum_valid,
    input report_op_e                        sum_kind,
    input logic        [$clog2(MAX_ANT)-1:0] sum_ant,
    input report_sum_t                       sum_re,
    input report_sum_t                       sum_im,

    output report_acc_t               cpe_re,
    output report_acc_t               cpe_im,
    output report_acc_t               slope_re,
    output report_acc_t               slope_im,
    output report_acc_t               step_re,
    output report_acc_t               step_im,
    output report_acc_t [MAX_ANT-1:0] noise_sum,
    output report_acc_t [MAX_ANT-1:0] time_sum,
    output report_acc_t [MAX_ANT-1:0] signal_sum
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned ACC_W = REPORT_ACC_W;
  localparam int unsigned SUM_W = REPORT_SUM_W;

  // each added in two halves, and emptied when a walk starts
  logic acc_clear;

  assign acc_clear = clear || start;

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_cpe_re (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_CPE),
      .addend(sum_re),
      .sum   (cpe_re)
  );

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_cpe_im (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_CPE),
      .addend(sum_im),
      .sum   (cpe_im)
  );

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_slope_re (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_SLOPE),
      .addend(sum_re),
      .sum   (slope_re)
  );

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_slope_im (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_SLOPE),
      .addend(sum_im),
      .sum   (slope_im)
  );

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_step_re (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_STEP),
      .addend(sum_re),
      .sum   (step_re)
  );

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_step_im (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_STEP),
      .addend(sum_im),
      .sum   (step_im)
  );

  for (genvar a = 0; a < MAX_ANT; a++) begin : g_power
    if (a < NA) begin : g_used
      lgn_pilot_acc #(
          .IN_W (SUM_W),
          .ACC_W(ACC_W)
      ) u_noise (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (acc_clear),
          .add   (sum_valid && sum_kind == OP_NOISE && 32'(sum_ant) == a),
          .addend(sum_re),
          .sum   (noise_sum[a])
      );

      lgn_pilot_acc #(
          .IN_W (SUM_W),
          .ACC_W(ACC_W)
      ) u_time (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (acc_clear),
          .add   (sum_valid && sum_kind == OP_TIME && 32'(sum_ant) == a),
          .addend(sum_re),
          .sum   (time_sum[a])
      );

      lgn_pilot_acc #(
          .IN_W (SUM_W),
          .ACC_W(ACC_W)
      ) u_signal (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (acc_clear),
          .add   (sum_valid && sum_kind == OP_SIGNAL && 32'(sum_ant) == a),
          .addend(sum_re),
          .sum   (signal_sum[a])
      );
    end else begin : g_unused
      assign noise_sum[a]  = '0;
      assign time_sum[a]   = '0;
      assign signal_sum[a] = '0;
    end
  end

`ifndef SYNTHESIS
  for (genvar a = 0; a < MAX_ANT; a++) begin : g_check
    a_power_positive :
    assert property (@(posedge clk) disable iff (!rst_n)
      !noise_sum[a][ACC_W-1] && !time_sum[a][ACC_W-1] && !signal_sum[a][ACC_W-1]);
  end
`endif

endmodule
