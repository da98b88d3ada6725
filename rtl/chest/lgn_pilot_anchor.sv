module lgn_pilot_anchor
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type anchor_t = logic,
    parameter int unsigned ANCHOR_DEPTH = 12
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic issue,
    input logic [$clog2(CFG.n_max)-2:0] issue_column,
    input logic issue_edge,
    input logic [CARRIER_W-1:0] half_span,
    input logic drift_on,
    input logic bank,
    input logic [1:0] edge_phase,
    input phase_plan_t [NUM_PHASES-1:0] plan,
    input chan_t [1:0][3:0][1:0][MAX_ANT-1:0] edge_value,
    input logic [1:0][2*CFG.num_ant*ENTRY_W-1:0] rd_data,

    input  logic                                 anchor_pop,
    output anchor_t                              anchor_head,
    output logic    [$clog2(ANCHOR_DEPTH+1)-1:0] anchor_count
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned COL_W = $clog2(CFG.n_max) - 1;
  localparam int unsigned DIFF_W = CH_W + 1;
  localparam int unsigned COUNT_W = $clog2(ANCHOR_DEPTH + 1);
  localparam int unsigned POINTER_W = $clog2(ANCHOR_DEPTH);
  localparam int unsigned CARRIER_K_W = CARRIER_W + 1;
  localparam int unsigned DRIFT_HALF_W = DRIFT_TURN_W / 2;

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

  // drift turn of both entries
  typedef logic signed [CARRIER_K_W-1:0] carrier_k_t;
  typedef logic signed [DRIFT_TURN_W-1:0] drift_low_t;
  typedef logic [DRIFT_HALF_W-1:0] drift_high_t;

  carrier_k_t pick_k;
  drift_turn_t [1:0] pick_drift;
  drift_low_t [1:0] turn_drift_low;
  drift_high_t [1:0] turn_drift_high;
  drift_turn_t [1:0] join_drift;
  logic signed [1:0][ANGLE_W-1:0] rot_theta;
  logic next_valid;
  logic [COL_W-1:0] next_column;
  logic [TIME_WEIGHT_W-1:0] next_weight;
  chan_t [MAX_ANT-1:0] next_value;
  logic signed [ANGLE_W-1:0] next_theta;
  logic drift_in_valid;
  chan_t [MAX_ANT-1:0] drift_in;
  logic signed [ANGLE_W-1:0] drift_in_angle;

  typedef struct packed {
    logic second;
    logic [COL_W-1:0] column;
    logic [TIME_WEIGHT_W-1:0] weight;
  } drift_user_t;

  drift_user_t drift_in_user;
  logic [MAX_ANT-1:0] drift_out_valid;
  chan_t [MAX_ANT-1:0] drift_out;
  drift_user_t [MAX_ANT-1:0] drift_out_user;
  logic signed [MAX_ANT-1:0][ANGLE_W-1:0] unused_angle;
  chan_t [MAX_ANT-1:0] drift_prev;
  logic blend_valid;
  logic [COL_W-1:0] blend_column;
  logic [TIME_WEIGHT_W-1:0] blend_weight;
  chan_t [MAX_ANT-1:0] blend_prev;
  diff_t [MAX_ANT-1:0][1:0] blend_diff;
  anchor_t blend_out;

  assign read_plan = plan[read_column[1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      pick_valid <= 1'b0;
      turn_valid <= 1'b0;
      join_valid <= 1'b0;
      rot_valid  <= 1'b0;
    end else if (clear) begin
      read_valid <= 1'b0;
      pick_valid <= 1'b0;
      turn_valid <= 1'b0;
      join_valid <= 1'b0;
      rot_valid  <= 1'b0;
    end else begin
      read_valid <= issue;
      pick_valid <= read_valid;
      turn_valid <= pick_valid;
      join_valid <= turn_valid;
      rot_valid  <= join_valid;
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
    pick_k        <= carrier_k_t'(3 * 32'(read_column)) - carrier_k_t'(half_span);
    pick_drift[0] <= read_edge ? '0 : read_plan.drift_prev;
    pick_drift[1] <= read_edge ? '0 : read_plan.drift_next;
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
    for (int e = 0; e < 2; e++) begin
      turn_drift_low[e] <= drift_low_t'(pick_k) * $signed({1'b0, pick_drift[e][DRIFT_HALF_W-1:0]});
      turn_drift_high[e] <= drift_high_t'(drift_low_t'(pick_k) * $signed(
          {1'b0, pick_drift[e][DRIFT_TURN_W-1:DRIFT_HALF_W]}
      ));
    end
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
    for (int e = 0; e < 2; e++) begin
      join_drift[e] <= drift_turn_t'(turn_drift_low[e]) +
          (drift_turn_t'(turn_drift_high[e]) << DRIFT_HALF_W) +
          (drift_turn_t'(1) << (DRIFT_FRAC - 1));
    end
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
    for (int e = 0; e < 2; e++) rot_theta[e] <= join_drift[e][DRIFT_TURN_W-1:DRIFT_FRAC];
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

  // The older entry enters the rotator in the clock after the common turn and the
  // newer one in the next clock, which the anchor walk keeps free.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (clear) begin
      next_valid <= 1'b0;
    end else begin
      next_valid <= rot_valid;
    end
  end

  always_ff @(posedge clk) begin
    next_column <= rot_column;
    next_weight <= rot_use_next ? rot_weight : '0;
    next_value  <= rot_next;
    next_theta  <= rot_theta[1];
  end

  always_comb begin
    drift_in_valid = drift_on && (rot_valid || next_valid);
    drift_in = rot_valid ? rot_prev : next_value;
    drift_in_angle = rot_valid ? rot_theta[0] : next_theta;
    drift_in_user.second = !rot_valid;
    drift_in_user.column = rot_valid ? rot_column : next_column;
    drift_in_user.weight = rot_valid ? (rot_use_next ? rot_weight : '0) : next_weight;
  end

  for (genvar a = 0; a < MAX_ANT; a++) begin : g_drift
    if (a < NA) begin : g_used
      lgn_cordic #(
          .VECTOR(1'b0),
          .USER_W($bits(drift_user_t))
      ) u_drift (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .in_valid (drift_in_valid),
          .in       (drift_in[a]),
          .in_angle (drift_in_angle),
          .in_user  (drift_in_user),
          .out_valid(drift_out_valid[a]),
          .out      (drift_out[a]),
          .out_angle(unused_angle[a]),
          .out_user (drift_out_user[a])
      );
    end else begin : g_unused
      assign drift_out_valid[a] = 1'b0;
      assign drift_out[a] = '0;
      assign drift_out_user[a] = '0;
      assign unused_angle[a] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (drift_out_valid[0] && !drift_out_user[0].second) drift_prev <= drift_out;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blend_valid <= 1'b0;
    end else if (clear) begin
      blend_valid <= 1'b0;
    end else begin
      blend_valid <= drift_on ? drift_out_valid[0] && drift_out_user[0].second : rot_valid;
    end
  end

  // a stream without a drift turn takes the short way, unrotated
  always_ff @(posedge clk) begin
    if (drift_on) begin
      blend_column <= drift_out_user[0].column;
      blend_weight <= drift_out_user[0].weight;
      for (int a = 0; a < MAX_ANT; a++) begin
        blend_prev[a] <= drift_prev[a];
        blend_diff[a][0] <= diff_t'(drift_out[a].re) - diff_t'(drift_prev[a].re);
        blend_diff[a][1] <= diff_t'(drift_out[a].im) - diff_t'(drift_prev[a].im);
      end
    end else begin
      blend_column <= rot_column;
      blend_weight <= rot_use_next ? rot_weight : '0;
      for (int a = 0; a < MAX_ANT; a++) begin
        blend_prev[a] <= rot_prev[a];
        blend_diff[a][0] <= diff_t'(rot_next[a].re) - diff_t'(rot_prev[a].re);
        blend_diff[a][1] <= diff_t'(rot_next[a].im) - diff_t'(rot_prev[a].im);
      end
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
  logic [POINTER_W-1:0] anchor_wr;
  logic [POINTER_W-1:0] anchor_rd;

  // 12 entries leave pointer values unused
  always_comb begin
    anchor_head = '0;
    for (int i = 0; i < ANCHOR_DEPTH; i++)
    if (anchor_rd == POINTER_W'(i)) anchor_head = anchor_mem[i];
  end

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
      if (anchor_in_valid) begin
        anchor_wr <= anchor_wr == POINTER_W'(ANCHOR_DEPTH - 1) ? '0 : anchor_wr + 1'b1;
      end
      if (anchor_pop)
        anchor_rd <= anchor_rd == POINTER_W'(ANCHOR_DEPTH - 1) ? '0 : anchor_rd + 1'b1;
      anchor_count <= anchor_count + COUNT_W'(anchor_in_valid) - COUNT_W'(anchor_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (anchor_in_valid) anchor_mem[anchor_wr] <= blend_out;
  end

  logic unused_plan;
  assign unused_plan = ^{read_plan.skip, drift_in, drift_out_valid, drift_out_user};

`ifndef SYNTHESIS
  a_anchor_room :
  assert property (@(posedge clk) disable iff (!rst_n) anchor_count <= COUNT_W'(ANCHOR_DEPTH));
  a_anchor_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    anchor_in_valid |-> anchor_count < COUNT_W'(ANCHOR_DEPTH) || anchor_pop);
  a_rotator_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear) drift_on && rot_valid |=> !rot_valid);
`endif

endmodule
