module lgn_pilot_product
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                                  op_valid,
    input report_op_e                            op_kind,
    input logic            [$clog2(MAX_ANT)-1:0] op_kind_ant,
    input report_operand_t                       op_a_re,
    input report_operand_t                       op_a_im,
    input report_operand_t                       op_b_re,
    input report_operand_t                       op_b_im,

    output logic                              sum_valid,
    output report_op_e                        sum_kind,
    output logic        [$clog2(MAX_ANT)-1:0] sum_ant,
    output report_sum_t                       sum_re,
    output report_sum_t                       sum_im
);

  localparam int unsigned ANT_W = $clog2(MAX_ANT);
  localparam int unsigned OPERAND_W = REPORT_OPERAND_W;
  localparam int unsigned PROD_W = REPORT_PROD_W;
  localparam int unsigned SUM_W = REPORT_SUM_W;

  typedef report_operand_t operand_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef report_sum_t sum_t;
  typedef report_op_e op_e;

  // a times conj(b), each product from two narrow ones over the low 9 bits of b
  localparam int unsigned LOW_BITS = 9;

  typedef logic signed [PROD_W-1:0] half_t;

  function automatic half_t upper_product(operand_t a, logic signed [OPERAND_W-LOW_BITS-1:0] high);
    return half_t'(a) * half_t'(high);
  endfunction

  function automatic half_t lower_product(operand_t a, logic [LOW_BITS-1:0] low);
    return half_t'(a) * $signed({1'b0, low});
  endfunction

  logic half_valid;
  op_e half_kind;
  logic [ANT_W-1:0] half_ant;
  half_t [3:0] upper;
  half_t [3:0] lower;
  logic mult_valid;
  op_e mult_kind;
  logic [ANT_W-1:0] mult_ant;
  prod_t [3:0] partial;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid <= 1'b0;
      mult_valid <= 1'b0;
    end else if (clear) begin
      half_valid <= 1'b0;
      mult_valid <= 1'b0;
    end else begin
      half_valid <= op_valid;
      mult_valid <= half_valid;
    end
  end

  always_ff @(posedge clk) begin
    half_kind <= op_kind;
    half_ant  <= op_kind_ant;
    upper[0]  <= upper_product(op_a_re, op_b_re[OPERAND_W-1:LOW_BITS]);
    lower[0]  <= lower_product(op_a_re, op_b_re[LOW_BITS-1:0]);
    upper[1]  <= upper_product(op_a_im, op_b_im[OPERAND_W-1:LOW_BITS]);
    lower[1]  <= lower_product(op_a_im, op_b_im[LOW_BITS-1:0]);
    upper[2]  <= upper_product(op_a_im, op_b_re[OPERAND_W-1:LOW_BITS]);
    lower[2]  <= lower_product(op_a_im, op_b_re[LOW_BITS-1:0]);
    upper[3]  <= upper_product(op_a_re, op_b_im[OPERAND_W-1:LOW_BITS]);
    lower[3]  <= lower_product(op_a_re, op_b_im[LOW_BITS-1:0]);

    mult_kind <= half_kind;
    mult_ant  <= half_ant;
    for (int k = 0; k < 4; k++) partial[k] <= (upper[k] <<< LOW_BITS) + lower[k];
  end

  // the two partial products are added low half first, the carry taken into
  // the high half in the next clock
  localparam int unsigned SPLIT = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - SPLIT;

  logic split_valid;
  op_e split_kind;
  logic [ANT_W-1:0] split_ant;
  logic [SPLIT:0] low_re;
  logic [SPLIT:0] low_im;
  logic [1:0][HIGH_W-1:0] high_re;
  logic [1:0][HIGH_W-1:0] high_im;
  sum_t [3:0] extended;

  // the difference adds the complement of the subtrahend, inverted at its own width
  logic [SPLIT-1:0] inverted_low;

  always_comb begin
    for (int k = 0; k < 4; k++) extended[k] = sum_t'(partial[k]);
    inverted_low = ~extended[3][SPLIT-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid <= 1'b0;
      sum_valid   <= 1'b0;
    end else if (clear) begin
      split_valid <= 1'b0;
      sum_valid   <= 1'b0;
    end else begin
      split_valid <= mult_valid;
      sum_valid   <= split_valid;
    end
  end

  always_ff @(posedge clk) begin
    split_kind <= mult_kind;
    split_ant <= mult_ant;
    low_re <= (SPLIT + 1)'(extended[0][SPLIT-1:0]) + (SPLIT + 1)'(extended[1][SPLIT-1:0]);
    low_im <= (SPLIT + 1)'(extended[2][SPLIT-1:0]) + (SPLIT + 1)'(inverted_low) + (SPLIT + 1)'(1);
    high_re[0] <= extended[0][SUM_W-1:SPLIT];
    high_re[1] <= extended[1][SUM_W-1:SPLIT];
    high_im[0] <= extended[2][SUM_W-1:SPLIT];
    high_im[1] <= ~extended[3][SUM_W-1:SPLIT];

    sum_kind <= split_kind;
    sum_ant <= split_ant;
    sum_re <= {high_re[0] + high_re[1] + HIGH_W'(low_re[SPLIT]), low_re[SPLIT-1:0]};
    sum_im <= {high_im[0] + high_im[1] + HIGH_W'(low_im[SPLIT]), low_im[SPLIT-1:0]};
  end

`ifndef SYNTHESIS
  a_sum_follows :
  assert property (@(posedge clk) disable iff (!rst_n || clear) op_valid |-> ##4 sum_valid);
`endif

endmodule
