module lgn_agc_level #(
    parameter int unsigned POWER_W = 24,
    parameter int unsigned FULL_SCALE_LOG2 = 22,
    parameter int unsigned WINDOW_LOG2_W = 4,
    parameter int unsigned LEVEL_W = 16,
    parameter bit PEAK = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic power_valid,
    input logic [POWER_W-1:0] power,
    input logic clipped,
    input logic window_last,
    input logic [WINDOW_LOG2_W-1:0] window_log2,
    output logic level_valid,
    output logic signed [LEVEL_W-1:0] level,
    output logic level_clipped
);

  localparam int unsigned MaxWindowLog2 = (1 << WINDOW_LOG2_W) - 1;
  localparam int unsigned SumW = POWER_W + MaxWindowLog2;
  localparam int unsigned LowW = SumW / 2;
  localparam int unsigned HighW = SumW - LowW;
  localparam int unsigned MsbW = $clog2(SumW);
  localparam int unsigned MantW = lgn_pkg::LOG_MANT_W;
  localparam int unsigned FracW = lgn_pkg::LOG_FRAC_W;
  localparam int unsigned Log2W = LEVEL_W;
  localparam int unsigned ScaleW = 13;
  localparam int unsigned ProductW = Log2W + ScaleW;

  // 4 x 10 log10(2) / 256 in units of 2^-16
  localparam logic signed [ScaleW-1:0] QuarterDbPerLog2 = 13'sd3083;

  // split accumulator
  logic [LowW-1:0] sum_low;
  logic [HighW-1:0] sum_high;
  logic carry;
  logic clip_any;
  logic [LowW:0] low_next;
  logic [POWER_W-1:0] addend;
  logic close_add;
  logic close_carry;
  logic [WINDOW_LOG2_W-1:0] close_log2;

  assign addend   = power_valid ? power : '0;
  assign low_next = {1'b0, sum_low} + (LowW + 1)'(addend[LowW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_low <= '0;
      sum_high <= '0;
      carry <= 1'b0;
      clip_any <= 1'b0;
      close_add <= 1'b0;
      close_carry <= 1'b0;
      close_log2 <= '0;
    end else if (flush || close_carry) begin
      sum_low <= '0;
      sum_high <= '0;
      carry <= 1'b0;
      clip_any <= 1'b0;
      close_add <= 1'b0;
      close_carry <= 1'b0;
    end else begin
      sum_low <= low_next[LowW-1:0];
      carry <= low_next[LowW];
      sum_high <= sum_high + HighW'(addend[POWER_W-1:LowW]) + HighW'(carry);
      clip_any <= clip_any || (power_valid && clipped);
      close_add <= power_valid && window_last;
      close_carry <= close_add;
      if (power_valid && window_last) begin
        close_log2 <= window_log2;
      end
    end
  end

  // strongest sample of the window, in place of the sum
  logic [POWER_W-1:0] peak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak <= '0;
    end else if (flush || close_carry) begin
      peak <= '0;
    end else if (power_valid && power > peak) begin
      peak <= power;
    end
  end

  // leading one
  logic [SumW-1:0] sum;
  logic [MsbW-1:0] msb;
  logic stage_msb;
  logic [SumW-1:0] sum_q;
  logic [MsbW-1:0] msb_q;
  logic clip_q;
  logic [WINDOW_LOG2_W-1:0] log2_q;

  assign sum = PEAK ? SumW'(peak) : {sum_high, sum_low};

  always_comb begin
    msb = '0;
    for (int b = 1; b < SumW; b++) begin
      if (sum[b]) begin
        msb = MsbW'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_msb <= 1'b0;
    end else begin
      stage_msb <= close_carry && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (close_carry) begin
      sum_q  <= sum;
      msb_q  <= msb;
      clip_q <= clip_any;
      log2_q <= close_log2;
    end
  end

  // mantissa
  logic stage_mant;
  // only the bits just below the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SumW-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MantW-1:0] mant_q;
  logic [MsbW-1:0] msb_m;

  assign normalized = sum_q << (MsbW'(SumW - 1) - msb_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_mant <= 1'b0;
    end else begin
      stage_mant <= stage_msb && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_msb) begin
      mant_q <= normalized[SumW-2-:MantW];
      msb_m  <= msb_q;
    end
  end

  // log2 of the mean power relative to full scale, 8 fraction bits
  logic stage_log2;
  logic signed [Log2W-1:0] exponent;
  logic signed [Log2W-1:0] log2_value;

  assign exponent = Log2W'(msb_m) - Log2W'(log2_q) - Log2W'(FULL_SCALE_LOG2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_log2 <= 1'b0;
    end else begin
      stage_log2 <= stage_mant && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_mant) begin
      log2_value <= (exponent <<< FracW) + Log2W'(lgn_pkg::log2_frac(mant_q));
    end
  end

  // quarter decibels
  logic signed [ProductW-1:0] product;

  assign product = ProductW'(log2_value) * ProductW'(QuarterDbPerLog2) + ProductW'(1 << 15);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid <= 1'b0;
    end else begin
      level_valid <= stage_log2 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_log2) begin
      level <= LEVEL_W'(product >>> 16);
      level_clipped <= clip_q;
    end
  end

`ifndef SYNTHESIS
  a_window_closed :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      close_add || close_carry |-> !power_valid)
  else $error("power arrived while a window was closing");

  a_sum_fits :
  assert property (@(posedge clk) disable iff (!rst_n || flush) close_carry |-> carry == 1'b0)
  else $error("carry left in a closed window");
`endif

endmodule
