module lgn_pilot_freq
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type anchor_t = logic,
    parameter type chest_beat_t = lgn_pkg::chest_beat_t,
    parameter int unsigned ANCHOR_DEPTH = 12
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                                accept,
    input logic                                busy,
    input logic        [          LOG2N_W-1:0] log2n,
    input logic        [                  1:0] phase,
    input logic signed [          SHIFT_W-1:0] shift,
    input logic        [        CARRIER_W-1:0] back_off,
    input logic        [        CARRIER_W-1:0] half_span,
    input logic        [$clog2(CFG.n_max)-2:0] last_column,
    input logic signed [            EXP_W-1:0] exponent,

    input  anchor_t                              anchor_head,
    input  logic    [$clog2(ANCHOR_DEPTH+1)-1:0] anchor_count,
    output logic                                 anchor_pop,

    output logic        chest_valid,
    input  logic        chest_ready,
    output chest_beat_t chest,
    output logic        stream_end
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned COL_W = $clog2(CFG.n_max) - 1;
  // deep enough for the beats in flight from the weighting to the queue at full rate
  localparam int unsigned OUT_DEPTH = 24;
  localparam int unsigned CNT_W = $clog2(OUT_DEPTH) + 1;
  localparam int unsigned PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned DIFF_W = CH_W + 1;
  localparam int unsigned TURN_W = CARRIER_W + SHIFT_W + 2;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TURN_W-1:0] turn_t;

  // frequency interpolation
  anchor_t left;
  anchor_t right;
  logic have_left;
  logic have_right;
  logic left_last;
  logic [3:0] step;
  logic [5:0] weight_index;
  logic [CARRIER_W-1:0] carrier;
  logic [3:0] carrier_mod;
  logic emit;
  logic advance;
  logic pop_left;
  logic pop_right;
  logic [CNT_W-1:0] out_credit;
  logic out_pop;

  function automatic logic [3:0] step_of(logic [COL_W-1:0] gap);
    unique case (gap)
      COL_W'(1): return 4'd12;
      COL_W'(2): return 4'd6;
      COL_W'(3): return 4'd4;
      default:   return 4'd3;
    endcase
  endfunction

  always_comb begin
    emit = have_left && (have_right || left_last) && out_credit < CNT_W'(OUT_DEPTH);
    advance = emit && !left_last && 7'(weight_index) + 7'(step) == 7'(WEIGHT_STEPS);
    pop_left = busy && !have_left && anchor_count != '0;
    pop_right = have_left && !left_last && (!have_right || advance) && anchor_count != '0;
    anchor_pop = pop_left || pop_right;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_left <= 1'b0;
      have_right <= 1'b0;
      left_last <= 1'b0;
      weight_index <= '0;
      carrier <= '0;
      carrier_mod <= '0;
    end else if (clear || accept) begin
      have_left <= 1'b0;
      have_right <= 1'b0;
      left_last <= 1'b0;
      weight_index <= '0;
      carrier <= '0;
      carrier_mod <= '0;
    end else begin
      if (pop_left) left_last <= anchor_head.column == last_column;
      else if (advance) left_last <= right.column == last_column;
      if (emit) begin
        carrier <= carrier + 1'b1;
        carrier_mod <= (carrier_mod == 4'd11) ? '0 : carrier_mod + 1'b1;
        weight_index <= advance ? '0 : weight_index + 6'(step);
      end
      if (emit && left_last) begin
        have_left <= 1'b0;
      end else if (pop_left) begin
        have_left <= 1'b1;
      end else if (advance) begin
        have_left <= 1'b1;
      end
      if (pop_right) begin
        have_right <= 1'b1;
      end else if (advance) begin
        have_right <= 1'b0;
      end
    end
  end

  // the step of the next segment is set when its right anchor arrives
  always_ff @(posedge clk) begin
    if (pop_left) left <= anchor_head;
    else if (advance) left <= right;
    if (pop_right) begin
      right <= anchor_head;
      step  <= step_of(anchor_head.column - (advance ? right.column : left.column));
    end
  end

  // weighting
  localparam int unsigned WPROD_W = DIFF_W + WEIGHT_W + 1;
  typedef logic signed [WPROD_W-1:0] wprod_t;

  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    logic pilot;
    logic last;
  } tag_t;

  logic [2:0] lane_valid;
  tag_t [2:0] lane_tag;
  turn_t [1:0] lane_turn;
  chan_t [1:0][MAX_ANT-1:0] lane_base;
  diff_t [MAX_ANT-1:0][1:0] lane_diff;
  weight_t lane_weight;
  wprod_t [MAX_ANT-1:0][1:0] lane_high;
  wprod_t [MAX_ANT-1:0][1:0] lane_low;
  chan_t [MAX_ANT-1:0] lane_h;
  logic signed [ANGLE_W-1:0] lane_angle;
  turn_t turn_step;
  turn_t turn;

  // the ramp turn k (sigma - B) steps by sigma - B per carrier, from carrier 0 at k = -C0
  assign turn_step = turn_t'(shift) - turn_t'(back_off);

  always_ff @(posedge clk) begin
    if (carrier == '0 && !emit) turn <= -(turn_t'(half_span) * turn_step);
    else if (emit) turn <= turn + turn_step;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= '0;
    end else if (clear) begin
      lane_valid <= '0;
    end else begin
      lane_valid <= {lane_valid[1:0], emit};
    end
  end

  always_ff @(posedge clk) begin
    lane_tag[0].carrier <= carrier;
    // from the carrier itself, as a skipped column starts no segment
    lane_tag[0].pilot <= carrier == '0 || left_last || carrier_mod == {phase, 1'b0} + 4'(phase);
    lane_tag[0].last <= left_last;
    lane_turn[0] <= turn;
    lane_weight <= left_last ? '0 : WEIGHT_TABLE[weight_index];
    for (int a = 0; a < MAX_ANT; a++) begin
      lane_base[0][a] <= left.h[a];
      if (left_last) begin
        lane_diff[a] <= '0;
      end else begin
        lane_diff[a][0] <= diff_t'(right.h[a].re) - diff_t'(left.h[a].re);
        lane_diff[a][1] <= diff_t'(right.h[a].im) - diff_t'(left.h[a].im);
      end
    end

    lane_tag[1]  <= lane_tag[0];
    lane_turn[1] <= lane_turn[0];
    lane_base[1] <= lane_base[0];
    for (int a = 0; a < MAX_ANT; a++) begin
      for (int part = 0; part < 2; part++) begin
        lane_high[a][part] <= wprod_t'(lane_diff[a][part]) * $signed(
            {1'b0, lane_weight[WEIGHT_W-1:8]}
        );
        lane_low[a][part] <= wprod_t'(lane_diff[a][part]) * $signed({1'b0, lane_weight[7:0]});
      end
    end

    lane_tag[2] <= lane_tag[1];
    lane_angle <= ANGLE_W'((TURN_W'(lane_turn[1]) &
                            ((TURN_W'(1) << log2n) - TURN_W'(1))) << (ANGLE_W - 32'(log2n)));
    for (int a = 0; a < MAX_ANT; a++) begin
      lane_h[a].re <= CH_W'((wprod_t'(lane_base[1][a].re) <<< WEIGHT_FRAC) +
                            (lane_high[a][0] <<< 8) + lane_low[a][0] +
                            (wprod_t'(1) <<< (WEIGHT_FRAC - 1)) >>> WEIGHT_FRAC);
      lane_h[a].im <= CH_W'((wprod_t'(lane_base[1][a].im) <<< WEIGHT_FRAC) +
                            (lane_high[a][1] <<< 8) + lane_low[a][1] +
                            (wprod_t'(1) <<< (WEIGHT_FRAC - 1)) >>> WEIGHT_FRAC);
    end
  end

  // window ramp, one rotator per antenna
  logic signed [MAX_ANT-1:0][ANGLE_W-1:0] unused_angle;
  logic [MAX_ANT-1:0] ramp_valid;
  cplx_t [MAX_ANT-1:0] ramp_out;
  tag_t [MAX_ANT-1:0] ramp_tag;

  for (genvar a = 0; a < MAX_ANT; a++) begin : g_ramp
    if (a < NA) begin : g_used
      lgn_cordic #(
          .VECTOR(1'b0),
          .USER_W($bits(tag_t))
      ) u_ramp (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .in_valid (lane_valid[2]),
          .in       (lane_h[a]),
          .in_angle (lane_angle),
          .in_user  (lane_tag[2]),
          .out_valid(ramp_valid[a]),
          .out      (ramp_out[a]),
          .out_angle(unused_angle[a]),
          .out_user (ramp_tag[a])
      );
    end else begin : g_unused
      assign ramp_valid[a] = 1'b0;
      assign ramp_out[a] = '0;
      assign ramp_tag[a] = '0;
      assign unused_angle[a] = '0;
    end
  end

  // output queue, read into a head register so the port is driven from flops
  typedef struct packed {
    chan_t [MAX_ANT-1:0] h;
    tag_t tag;
  } out_entry_t;

  out_entry_t [OUT_DEPTH-1:0] out_mem;
  logic [PTR_W-1:0] out_wr;
  logic [PTR_W-1:0] out_rd;
  logic [CNT_W-1:0] out_count;
  logic head_valid;
  logic head_load;
  out_entry_t head;

  assign out_pop = head_valid && chest_ready;
  assign head_load = out_count != '0 && (!head_valid || out_pop);
  assign stream_end = out_pop && head.tag.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr <= '0;
      out_rd <= '0;
      out_count <= '0;
      out_credit <= '0;
      head_valid <= 1'b0;
    end else if (clear) begin
      out_wr <= '0;
      out_rd <= '0;
      out_count <= '0;
      out_credit <= '0;
      head_valid <= 1'b0;
    end else begin
      if (ramp_valid[0]) out_wr <= (out_wr == PTR_W'(OUT_DEPTH - 1)) ? '0 : out_wr + 1'b1;
      if (head_load) out_rd <= (out_rd == PTR_W'(OUT_DEPTH - 1)) ? '0 : out_rd + 1'b1;
      out_count  <= out_count + CNT_W'(ramp_valid[0]) - CNT_W'(head_load);
      out_credit <= out_credit + CNT_W'(emit) - CNT_W'(out_pop);
      if (head_load) head_valid <= 1'b1;
      else if (out_pop) head_valid <= 1'b0;
    end
  end

  // entries chosen by compare, as 24 entries leave pointer values unused
  out_entry_t out_read;

  always_comb begin
    out_read = out_mem[0];
    for (int i = 1; i < OUT_DEPTH; i++) if (out_rd == PTR_W'(i)) out_read = out_mem[i];
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < OUT_DEPTH; i++) begin
      if (ramp_valid[0] && out_wr == PTR_W'(i)) begin
        out_mem[i].tag <= ramp_tag[0];
        for (int a = 0; a < MAX_ANT; a++) out_mem[i].h[a] <= ramp_out[a];
      end
    end
    if (head_load) head <= out_read;
  end

  always_comb begin
    chest_valid = head_valid;
    chest = '0;
    chest.h = head.h;
    chest.exponent = exponent;
    chest.carrier = head.tag.carrier;
    chest.pilot = head.tag.pilot;
    chest.last = head.tag.last;
  end

  logic unused_lanes;
  assign unused_lanes = ^{ramp_valid, ramp_tag, lane_h};

`ifndef SYNTHESIS
  a_chest_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    chest_valid && !chest_ready |=> chest_valid && $stable(
      chest
  ));
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= CNT_W'(OUT_DEPTH));
  a_anchor_gap :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    pop_right |-> anchor_head.column - (advance ? right.column : left.column) <= COL_W'(4))
  else $error("anchors more than four columns apart");
  a_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n) out_count + CNT_W'(head_valid) <= out_credit);

  // carriers leave in order, K of them per stream
  logic [CARRIER_W-1:0] expected_carrier;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_carrier <= '0;
    end else if (clear) begin
      expected_carrier <= '0;
    end else if (out_pop) begin
      expected_carrier <= chest.last ? '0 : expected_carrier + 1'b1;
    end
  end

  a_carrier_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    chest_valid |-> chest.carrier == expected_carrier);
  a_last_carrier :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    chest_valid |-> chest.last == (chest.carrier == {half_span[CARRIER_W-2:0], 1'b0}));
`endif

endmodule
