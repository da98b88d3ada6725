module lgn_level_step
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter int unsigned LEVEL_W = 8,
    parameter int unsigned PERIOD_W = 12
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic [   PERIOD_W-1:0]              period,
    input  logic                                frame_start,
    input  logic                                frame_bank,
    input  logic [     SIDX_W-1:0]              acq_start,
    input  logic [     SIDX_W-1:0]              acq_end,
    input  logic [     SIDX_W-1:0]              pair_sidx,
    input  logic [CFG.num_ant-1:0]              level_valid,
    input  logic [CFG.num_ant-1:0][LEVEL_W-1:0] level,
    input  logic [CFG.num_ant-1:0][ GAIN_W-1:0] gain_code,
    output logic                                step,
    output logic                                step_bank
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned BLOCK_LOG2 = 7;
  localparam int unsigned BLOCK_LEVELS = 8;
  localparam int unsigned LEAST_LEVELS = 4;
  localparam int unsigned COUNT_W = $clog2(BLOCK_LEVELS) + 1;
  localparam int unsigned REFERRED_W = LEVEL_W + 1;
  localparam int unsigned SUM_W = REFERRED_W + $clog2(BLOCK_LEVELS);
  localparam int unsigned PRODUCT_W = SUM_W + COUNT_W + 1;
  localparam int unsigned BLOCK_W = SIDX_W - BLOCK_LOG2;
  localparam int unsigned DEPTH_LOG2 = $clog2((5 * CFG.n_max / 2 + 512) >> BLOCK_LOG2);
  localparam int unsigned DEPTH = 2 ** DEPTH_LOG2;
  // 4 dB in quarter decibels, above what fading moves every antenna by in most frames
  localparam int unsigned STEP_MARGIN = 16;

  typedef logic [BLOCK_W-1:0] block_t;

  // blocks of 128 pairs on the pair index, each with the sum of its first eight levels
  block_t                                             block_now;
  block_t                                             block_open;
  logic   [      NA-1:0][REFERRED_W-1:0]              referred;
  logic   [      NA-1:0][   COUNT_W-1:0]              open_count;
  logic   [      NA-1:0][     SUM_W-1:0]              open_sum;
  logic   [   DEPTH-1:0][        NA-1:0][COUNT_W-1:0] ring_count;
  logic   [   DEPTH-1:0][        NA-1:0][  SUM_W-1:0] ring_sum;

  // the frame being acquired
  logic                                               armed;
  block_t                                             seed_block;
  block_t                                             data_block;
  block_t                                             data_last;
  block_t                                             data_next;
  block_t                                             data_lead;
  logic   [PERIOD_W-1:0]                              size;
  logic   [  SIDX_W-1:0]                              data_first;
  logic                                               closing;
  block_t                                             passed;
  logic                                               missed;
  block_t                                             late;
  logic                                               found;
  logic   [      NA-1:0]                              counted;
  logic   [      NA-1:0]                              up;
  logic   [      NA-1:0]                              down;

  assign block_now = block_t'(pair_sidx >> BLOCK_LOG2);

  // level referred to the antenna input, in quarter decibels below full scale at gain code 0
  for (genvar a = 0; a < NA; a++) begin : g_referred
    assign referred[a] = REFERRED_W'(level[a]) + (REFERRED_W'(gain_code[a]) << 2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_open <= '0;
      open_count <= '0;
      open_sum   <= '0;
      ring_count <= '0;
      ring_sum   <= '0;
    end else if (clear) begin
      block_open <= block_now;
      open_count <= '0;
      open_sum   <= '0;
      ring_count <= '0;
    end else if (block_now != block_open) begin
      for (int a = 0; a < NA; a++) begin
        ring_count[DEPTH_LOG2'(block_open)][a] <= open_count[a];
        ring_sum[DEPTH_LOG2'(block_open)][a] <= open_sum[a];
        open_count[a] <= COUNT_W'(level_valid[a]);
        open_sum[a] <= level_valid[a] ? SUM_W'(referred[a]) : '0;
      end
      block_open <= block_now;
    end else begin
      for (int a = 0; a < NA; a++) begin
        if (level_valid[a] && open_count[a] != COUNT_W'(BLOCK_LEVELS)) begin
          open_count[a] <= open_count[a] + 1'b1;
          open_sum[a]   <= open_sum[a] + SUM_W'(referred[a]);
        end
      end
    end
  end

  // FFT size of the frame, the highest set bit of its period
  always_comb begin
    size = '0;
    for (int b = 0; b < PERIOD_W; b++) if (period[b]) size = PERIOD_W'(1) << b;
  end

  // first data symbol's window, a period after the signaling window
  assign data_first = acq_end + SIDX_W'(period) - SIDX_W'(size);

  // A candidate can pass the cross-correlation after the first whole block of that window has
  // begun, so the block open then serves instead while it ends inside the window.
  assign data_next  = block_t'((data_first + SIDX_W'(2 ** BLOCK_LOG2 - 1)) >> BLOCK_LOG2);
  assign data_lead  = block_t'(block_now - data_next);

  // the first whole block of the seeding window, and a whole block of the first data symbol's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed      <= 1'b0;
      seed_block <= '0;
      data_block <= '0;
      data_last  <= '0;
      step       <= 1'b0;
      step_bank  <= 1'b0;
    end else if (clear) begin
      armed <= 1'b0;
      step  <= 1'b0;
    end else if (frame_start) begin
      seed_block <= block_t'((acq_start + SIDX_W'(2 ** BLOCK_LOG2 - 1)) >> BLOCK_LOG2);
      data_block <= data_lead[BLOCK_W-1] ? data_next : block_now;
      data_last  <= block_t'((data_first + SIDX_W'(size)) >> BLOCK_LOG2) - 1'b1;
      armed      <= 1'b1;
      step       <= 1'b0;
      step_bank  <= frame_bank;
    end else if (closing || missed) begin
      armed <= 1'b0;
      step  <= found;
    end
  end

  // judged as the first data symbol's block closes, against the seeding block in the ring
  assign closing = armed && block_open == data_block && block_now != block_open;

  // a candidate judged after that block has closed gives no result
  assign passed = block_t'(block_open - data_block);
  assign missed = armed && passed != '0 && !passed[BLOCK_W-1];
  assign late = block_t'(data_last - data_block);

  // means compared without a divide, each sum taken times the other block's count
  for (genvar a = 0; a < NA; a++) begin : g_compare
    logic [  COUNT_W-1:0] seed_count;
    logic [PRODUCT_W-1:0] seed_scaled;
    logic [PRODUCT_W-1:0] data_scaled;
    logic [PRODUCT_W-1:0] margin;
    assign seed_count = ring_count[DEPTH_LOG2'(seed_block)][a];
    assign seed_scaled = PRODUCT_W'(ring_sum[DEPTH_LOG2'(seed_block)][a]) *
        PRODUCT_W'(open_count[a]);
    assign data_scaled = PRODUCT_W'(open_sum[a]) * PRODUCT_W'(seed_count);
    assign margin = PRODUCT_W'(STEP_MARGIN) * PRODUCT_W'(seed_count) * PRODUCT_W'(open_count[a]);
    assign counted[a] = seed_count >= COUNT_W'(LEAST_LEVELS) &&
        open_count[a] >= COUNT_W'(LEAST_LEVELS);
    assign up[a] = seed_scaled > data_scaled + margin;
    assign down[a] = data_scaled > seed_scaled + margin;
  end

  assign found = closing && !late[BLOCK_W-1] && &counted &&
      block_t'(data_block - seed_block) < block_t'(DEPTH) && (&up || &down);

endmodule
