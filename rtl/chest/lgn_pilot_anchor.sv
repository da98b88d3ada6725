module lgn_pilot_anchor
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type anchor_t = logic,
    parameter int unsigned ANCHOR_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic issue,
    input logic [$clog2(CFG.n_max)-2:0] issue_column,
    input logic issue_edge,
    input logic bank,
    input logic [1:0] edge_phase,
    input phase_plan_t [NUM_PHASES-1:0] plan,
    input chan_t [1:0][3:0][1:0][MAX_ANT-1:0] edge_value,
    input logic [1:0][2*CFG.num_ant*ENTRY_W-1:0] rd_data,

    input  logic          anchor_pop,
    output anchor_t       anchor_head,
    output logic    [2:0] anchor_count
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned COL_W = $clog2(CFG.n_max) - 1;
  localparam int unsigned DIFF_W = CH_W + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;

  // time interpolation
  localparam int unsigned ROT_W = 2 * CH_W + 1;
  typedef logic signed [ROT_W-1:0] turn_product_t;
  typedef logic signed [ROT_W:0] turn_sum_t;

  logic read_valid;
  logic [COL_W-1:0] read_column;
  logic read_edge;
  logic read_side;
  phase_plan_t read_plan;
  logic pick_valid;
  logic [COL_W-1:0] pick_column;
  logic pick_use_next;
  logic [TIME_WEIGHT_W-1:0] pick_weight;
  logic pick_rotate;
  cplx_t pick_phasor;
  chan_t [MAX_ANT-1:0] pick_prev;
  chan_t [MAX_ANT-1:0] pick_next;
  logic turn_valid;
  logic [COL_W-1:0] turn_column;
  logic turn_use_next;
  logic [TIME_WEIGHT_W-1:0] turn_weight;
  logic turn_rotate;
  chan_t [MAX_ANT-1:0] turn_prev;
  chan_t [MAX_ANT-1:0] turn_next;
  turn_product_t [MAX_ANT-1:0][3:0] turn_upper;
  turn_product_t [MAX_ANT-1:0][3:0] turn_lower;
  logic join_valid;
  logic [COL_W-1:0] join_column;
  logic join_use_next;
  logic [TIME_WEIGHT_W-1:0] join_weight;
  logic join_rotate;
  chan_t [MAX_ANT-1:0] join_prev;
  chan_t [MAX_ANT-1:0] join_next;
  turn_product_t [MAX_ANT-1:0][3:0] turn_product;
  logic rot_valid;
  logic [COL_W-1:0] rot_column;
  logic rot_use_next;
  logic [TIME_WEIGHT_W-1:0] rot_weight;
  chan_t [MAX_ANT-1:0] rot_prev;
  chan_t [MAX_ANT-1:0] rot_next;
  logic blend_valid;
  logic [COL_W-1:0] blend_column;
  logic [TIME_WEIGHT_W-1:0] blend_weight;
  chan_t [MAX_ANT-1:0] blend_prev;
  diff_t [MAX_ANT-1:0][1:0] blend_diff;
  anchor_t blend_out;

  assign read_plan = plan[read_column[1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      pick_valid  <= 1'b0;
      turn_valid  <= 1'b0;
      join_valid  <= 1'b0;
      rot_valid   <= 1'b0;
      blend_valid <= 1'b0;
    end else if (clear) begin
      read_valid  <= 1'b0;
      pick_valid  <= 1'b0;
      turn_valid  <= 1'b0;
      join_valid  <= 1'b0;
      rot_valid   <= 1'b0;
      blend_valid <= 1'b0;
    end else begin
      read_valid  <= issue;
      pick_valid  <= read_valid;
      turn_valid  <= pick_valid;
      join_valid  <= turn_valid;
      rot_valid   <= join_valid;
      blend_valid <= rot_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_column <= issue_column;
    read_edge   <= issue_edge;
    read_side   <= issue_column != '0;
  end

  // entries of the column, or the symbol's own edge pilot
  always_ff @(posedge clk) begin
    pick_column   <= read_column;
    pick_use_next <= read_plan.use_next && !read_edge;
    pick_weight   <= read_plan.weight;
    pick_rotate   <= read_plan.rotate && !read_edge;
    pick_phasor   <= read_plan.phasor;
    for (int a = 0; a < MAX_ANT; a++) begin
      if (a >= NA) begin
        pick_prev[a] <= '0;
        pick_next[a] <= '0;
      end else if (read_edge) begin
        pick_prev[a] <= edge_value[bank][edge_phase][read_side][a];
        pick_next[a] <= edge_value[bank][edge_phase][read_side][a];
      end else if (read_plan.use_next) begin
        pick_prev[a] <= rd_data[bank][(32'(read_plan.prev_entry)*NA+a)*ENTRY_W+:ENTRY_W];
        pick_next[a] <= rd_data[bank][(32'(!read_plan.prev_entry)*NA+a)*ENTRY_W+:ENTRY_W];
      end else begin
        pick_prev[a] <= rd_data[bank][(32'(read_plan.prev_entry)*NA+a)*ENTRY_W+:ENTRY_W];
        pick_next[a] <= rd_data[bank][(32'(read_plan.prev_entry)*NA+a)*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // held pilots are turned by the phasor of their phase
  always_ff @(posedge clk) begin
    turn_column   <= pick_column;
    turn_use_next <= pick_use_next;
    turn_weight   <= pick_weight;
    turn_rotate   <= pick_rotate;
    turn_prev     <= pick_prev;
    turn_next     <= pick_next;
    for (int a = 0; a < MAX_ANT; a++) begin
      turn_upper[a][0] <= ROT_W'(pick_prev[a].re) * ROT_W'($signed(pick_phasor.re[15:8]));
      turn_lower[a][0] <= ROT_W'(pick_prev[a].re) * $signed({1'b0, pick_phasor.re[7:0]});
      turn_upper[a][1] <= ROT_W'(pick_prev[a].im) * ROT_W'($signed(pick_phasor.im[15:8]));
      turn_lower[a][1] <= ROT_W'(pick_prev[a].im) * $signed({1'b0, pick_phasor.im[7:0]});
      turn_upper[a][2] <= ROT_W'(pick_prev[a].re) * ROT_W'($signed(pick_phasor.im[15:8]));
      turn_lower[a][2] <= ROT_W'(pick_prev[a].re) * $signed({1'b0, pick_phasor.im[7:0]});
      turn_upper[a][3] <= ROT_W'(pick_prev[a].im) * ROT_W'($signed(pick_phasor.re[15:8]));
      turn_lower[a][3] <= ROT_W'(pick_prev[a].im) * $signed({1'b0, pick_phasor.re[7:0]});
    end
  end

  // each product from its two byte products
  always_ff @(posedge clk) begin
    join_column   <= turn_column;
    join_use_next <= turn_use_next;
    join_weight   <= turn_weight;
    join_rotate   <= turn_rotate;
    join_prev     <= turn_prev;
    join_next     <= turn_next;
    for (int a = 0; a < MAX_ANT; a++) begin
      for (int k = 0; k < 4; k++) turn_product[a][k] <= (turn_upper[a][k] <<< 8) + turn_lower[a][k];
    end
  end

  always_ff @(posedge clk) begin
    rot_column   <= join_column;
    rot_use_next <= join_use_next;
    rot_weight   <= join_weight;
    rot_next     <= join_next;
    for (int a = 0; a < MAX_ANT; a++) begin
      if (join_rotate) begin
        rot_prev[a].re <= saturate(
            (CH_W + 8)'((turn_sum_t'(turn_product[a][0]) -
                                                turn_sum_t'(turn_product[a][1]) +
                                                turn_sum_t'(2 ** 14)) >>> 15)
        );
        rot_prev[a].im <= saturate(
            (CH_W + 8)'((turn_sum_t'(turn_product[a][2]) +
                                                turn_sum_t'(turn_product[a][3]) +
                                                turn_sum_t'(2 ** 14)) >>> 15)
        );
      end else begin
        rot_prev[a] <= join_prev[a];
      end
    end
  end

  always_ff @(posedge clk) begin
    blend_column <= rot_column;
    blend_weight <= rot_use_next ? rot_weight : '0;
    for (int a = 0; a < MAX_ANT; a++) begin
      blend_prev[a] <= rot_prev[a];
      blend_diff[a][0] <= diff_t'(rot_next[a].re) - diff_t'(rot_prev[a].re);
      blend_diff[a][1] <= diff_t'(rot_next[a].im) - diff_t'(rot_prev[a].im);
    end
  end

  // the step in eighths is registered and added to prev on the way into the queue
  typedef logic signed [DIFF_W+3:0] step_t;

  function automatic step_t eighth_step(diff_t diff, logic [TIME_WEIGHT_W-1:0] eighths);
    return ((DIFF_W + 4)'(diff) * $signed({1'b0, eighths}) + (DIFF_W + 4)'(4)) >>> 3;
  endfunction

  logic [COL_W-1:0] step_column;
  chan_t [MAX_ANT-1:0] step_prev;
  step_t [MAX_ANT-1:0][1:0] step_value;

  always_ff @(posedge clk) begin
    step_column <= blend_column;
    for (int a = 0; a < MAX_ANT; a++) begin
      step_prev[a] <= blend_prev[a];
      step_value[a][0] <= eighth_step(blend_diff[a][0], blend_weight);
      step_value[a][1] <= eighth_step(blend_diff[a][1], blend_weight);
    end
  end

  always_comb begin
    blend_out.column = step_column;
    for (int a = 0; a < MAX_ANT; a++) begin
      blend_out.h[a].re = saturate((CH_W + 8)'(step_t'(step_prev[a].re) + step_value[a][0]));
      blend_out.h[a].im = saturate((CH_W + 8)'(step_t'(step_prev[a].im) + step_value[a][1]));
    end
  end

  // anchor queue
  logic anchor_in_valid;
  anchor_t [ANCHOR_DEPTH-1:0] anchor_mem;
  logic [1:0] anchor_wr;
  logic [1:0] anchor_rd;

  assign anchor_head = anchor_mem[anchor_rd];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_wr <= '0;
      anchor_rd <= '0;
      anchor_count <= '0;
      anchor_in_valid <= 1'b0;
    end else if (clear) begin
      anchor_wr <= '0;
      anchor_rd <= '0;
      anchor_count <= '0;
      anchor_in_valid <= 1'b0;
    end else begin
      anchor_in_valid <= blend_valid;
      if (anchor_in_valid) anchor_wr <= anchor_wr + 1'b1;
      if (anchor_pop) anchor_rd <= anchor_rd + 1'b1;
      anchor_count <= anchor_count + 3'(anchor_in_valid) - 3'(anchor_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (anchor_in_valid) anchor_mem[anchor_wr] <= blend_out;
  end

  logic unused_plan;
  assign unused_plan = read_plan.skip;

`ifndef SYNTHESIS
  a_anchor_room :
  assert property (@(posedge clk) disable iff (!rst_n) anchor_count <= 3'(ANCHOR_DEPTH));
  a_anchor_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    anchor_in_valid |-> anchor_count < 3'(ANCHOR_DEPTH) || anchor_pop);
`endif

endmodule
