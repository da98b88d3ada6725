module lgn_pilot_angles
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic idle,
    input logic take_cpe,
    input logic take_slope,
    input logic take_step,

    input report_acc_t cpe_re,
    input report_acc_t cpe_im,
    input report_acc_t slope_re,
    input report_acc_t slope_im,
    input report_acc_t step_re,
    input report_acc_t step_im,

    output logic                      angle_out_valid,
    output logic signed [ANGLE_W-1:0] angle_out,
    output logic        [        1:0] angle_out_kind,
    output logic        [        1:0] angle_count,
    output logic signed [ANGLE_W-1:0] cpe_angle,
    output logic signed [ANGLE_W-1:0] slope_angle,
    output logic signed [ANGLE_W-1:0] step_angle
);

  localparam int unsigned ACC_W = REPORT_ACC_W;
  localparam int unsigned POS_W = REPORT_POS_W;

  typedef report_acc_t acc_t;

  function automatic logic [ACC_W-1:0] magnitude_bits(acc_t value);
    return value[ACC_W-1] ? ~value : value;
  endfunction

  // the shift that leaves the larger part with 15 bits and a sign
  function automatic logic [POS_W-1:0] norm_shift(acc_t re, acc_t im);
    logic [POS_W-1:0] position;
    position = top_bit(magnitude_bits(re) | magnitude_bits(im));
    return (position > POS_W'(14)) ? position - POS_W'(14) : '0;
  endfunction

  // the sum is chosen and its shift found in one clock, and shifted in the next
  logic pick_valid;
  logic [1:0] pick_kind;
  acc_t pick_re;
  acc_t pick_im;
  logic [POS_W-1:0] pick_shift;

  logic angle_in_valid;
  cplx_t angle_in;
  logic [1:0] angle_in_kind;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_kind <= '0;
      angle_in_valid <= 1'b0;
      angle_in_kind <= '0;
    end else if (clear) begin
      pick_valid <= 1'b0;
      pick_kind <= '0;
      angle_in_valid <= 1'b0;
      angle_in_kind <= '0;
    end else begin
      pick_valid <= take_step || take_slope || take_cpe;
      pick_kind <= take_slope ? 2'd1 : take_cpe ? 2'd0 : 2'd2;
      angle_in_valid <= pick_valid;
      angle_in_kind <= pick_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (take_slope) begin
      pick_re <= slope_re;
      pick_im <= slope_im;
      pick_shift <= norm_shift(slope_re, slope_im);
    end else if (take_cpe) begin
      pick_re <= cpe_re;
      pick_im <= cpe_im;
      pick_shift <= norm_shift(cpe_re, cpe_im);
    end else begin
      pick_re <= step_re;
      pick_im <= step_im;
      pick_shift <= norm_shift(step_re, step_im);
    end
    angle_in.re <= DATA_W'(pick_re >>> pick_shift);
    angle_in.im <= DATA_W'(pick_im >>> pick_shift);
  end

  lgn_pilot_vector #(
      .USER_W(2)
  ) u_angle (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .start   (angle_in_valid),
      .in      (angle_in),
      .in_user (angle_in_kind),
      .done    (angle_out_valid),
      .angle   (angle_out),
      .out_user(angle_out_kind)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_count <= '0;
      cpe_angle   <= '0;
      slope_angle <= '0;
      step_angle  <= '0;
    end else if (clear || idle) begin
      angle_count <= '0;
    end else if (angle_out_valid) begin
      angle_count <= angle_count + 1'b1;
      unique case (angle_out_kind)
        2'd0: cpe_angle <= angle_out;
        2'd1: slope_angle <= angle_out;
        default: step_angle <= angle_out;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_one_sum :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({take_cpe, take_slope, take_step}));
  a_angle_kind :
  assert property (@(posedge clk) disable iff (!rst_n) angle_out_valid |-> angle_out_kind != 2'd3);
`endif

endmodule
