module lgn_hdr_combiner
  import lgn_pkg::*;
  import lgn_bch_pkg::*;
#(
    parameter type hdr_soft_t = lgn_pkg::hdr_soft_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      start,
    input  logic                      long_code,
    input  logic                      soft_valid,
    output logic                      soft_ready,
    input  hdr_soft_t                 soft_bit,
    output logic                      word_valid,
    output logic      [CODE_LONG-1:0] word
);

  // three copies at most reach one position, so two guard bits are enough
  localparam int unsigned MAX_COPIES = 3;
  localparam int unsigned COPIES_W = $clog2(MAX_COPIES + 1);
  localparam int unsigned ACC_W = SOFT_W + 2;

  logic accepting;
  logic [POSITION_W-1:0] position;
  logic [POSITION_W-1:0] last_position;
  logic take;
  logic [COPIES_W-1:0] copies;

  logic stage_valid;
  logic stage_last;
  logic [POSITION_W-1:0] stage_position;
  logic signed [SOFT_W-1:0] stage_value;

  logic signed [ACC_W-1:0] sum[CODE_LONG];
  logic signed [ACC_W-1:0] current;
  logic signed [ACC_W-1:0] updated;

  assign soft_ready = accepting;
  assign take = soft_valid && accepting;
  assign last_position = long_code ? POSITION_W'(CODE_LONG - 1) : POSITION_W'(CODE_SHORT - 1);

  // input acceptance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepting <= 1'b0;
      position  <= '0;
      copies    <= '0;
    end else if (clear) begin
      accepting <= 1'b0;
      position  <= '0;
      copies    <= '0;
    end else if (start) begin
      accepting <= 1'b1;
      position  <= '0;
      copies    <= '0;
    end else if (take) begin
      if (soft_bit.last) accepting <= 1'b0;
      if (position == last_position) begin
        position <= '0;
        copies   <= copies + 1'b1;
      end else begin
        position <= position + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_last  <= 1'b0;
      word_valid  <= 1'b0;
    end else if (clear || start) begin
      stage_valid <= 1'b0;
      stage_last  <= 1'b0;
      word_valid  <= 1'b0;
    end else begin
      stage_valid <= take;
      stage_last  <= take && soft_bit.last;
      word_valid  <= stage_valid && stage_last;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      stage_position <= position;
      stage_value    <= soft_bit.value;
    end
  end

  // accumulate per position, one shared adder
  always_comb begin
    current = '0;
    for (int i = 0; i < CODE_LONG; i++) begin
      current |= sum[i] & {ACC_W{stage_position == POSITION_W'(i)}};
    end
  end

  assign updated = current + ACC_W'(stage_value);

  always_ff @(posedge clk) begin
    for (int i = 0; i < CODE_LONG; i++) begin
      if (start) sum[i] <= '0;
      else if (stage_valid && stage_position == POSITION_W'(i)) sum[i] <= updated;
    end
  end

  // hard decision, a zero sum decides 0
  always_comb begin
    for (int i = 0; i < CODE_LONG; i++) word[i] = sum[i][ACC_W-1];
  end

`ifndef SYNTHESIS
  // assertions
  a_soft_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_valid && !soft_ready && !clear |=> soft_valid && $stable(
      soft_bit
  ));

  a_copies :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> copies < COPIES_W'(MAX_COPIES));

  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_n) position <= last_position);

  a_word_once :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> !accepting);
`endif

endmodule
