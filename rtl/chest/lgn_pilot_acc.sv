module lgn_pilot_acc #(
    parameter int unsigned IN_W  = 36,
    parameter int unsigned ACC_W = 44
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic                    add,
    input  logic signed [ IN_W-1:0] addend,
    output logic signed [ACC_W-1:0] sum
);

  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  // the carry of the low half reaches the high half one clock later, so the
  // sum is whole one clock after the last addend
  typedef logic signed [ACC_W-1:0] wide_t;

  wide_t extended;
  logic [LOW_W-1:0] low;
  logic [HIGH_W-1:0] high;
  logic carry;
  logic [LOW_W:0] low_next;

  assign extended = add ? wide_t'(addend) : '0;
  assign low_next = (LOW_W + 1)'(low) + (LOW_W + 1)'(extended[LOW_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low   <= '0;
      high  <= '0;
      carry <= 1'b0;
    end else if (clear) begin
      low   <= '0;
      high  <= '0;
      carry <= 1'b0;
    end else begin
      low   <= low_next[LOW_W-1:0];
      carry <= low_next[LOW_W];
      high  <= high + extended[ACC_W-1:LOW_W] + HIGH_W'(carry);
    end
  end

  assign sum = {high, low};

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) add |-> !$isunknown(addend));

endmodule
