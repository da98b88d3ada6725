module lgn_pilot_interp
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type chest_req_t = lgn_pkg::chest_req_t,
    parameter type chest_beat_t = lgn_pkg::chest_beat_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic time_interp,

    input  logic       req_valid,
    output logic       req_ready,
    input  chest_req_t req,

    input exponent_t [1:0]                        exponent_ref,
    input book_t     [1:0]                        book,
    input chan_t     [1:0][3:0][1:0][MAX_ANT-1:0] edge_value,

    output logic                                                        rd_valid,
    output logic                                                        rd_bank,
    output logic [$clog2(CFG.n_max / 4)-1:0]                            rd_addr,
    input  logic                                                        rd_grant,
    input  logic [                      1:0][2*CFG.num_ant*ENTRY_W-1:0] rd_data,

    output logic        chest_valid,
    input  logic        chest_ready,
    output chest_beat_t chest
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned LOG2_NMAX = $clog2(CFG.n_max);
  localparam int unsigned COL_W = LOG2_NMAX - 1;
  localparam int unsigned ADDR_W = LOG2_NMAX - 2;
  localparam int unsigned ANCHOR_DEPTH = 4;
  // deep enough for the beats in flight from the weighting to the queue at full rate
  localparam int unsigned OUT_DEPTH = 24;
  localparam int unsigned CNT_W = $clog2(OUT_DEPTH) + 1;
  localparam int unsigned PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned DIFF_W = CH_W + 1;
  localparam int unsigned TURN_W = CARRIER_W + SHIFT_W + 2;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TURN_W-1:0] turn_t;

  typedef struct packed {
    logic [COL_W-1:0] column;
    chan_t [MAX_ANT-1:0] h;
  } anchor_t;

  // stream context
  logic busy;
  logic bank;
  logic [LOG2N_W-1:0] log2n;
  logic [1:0] phase;
  logic [SYM_W-1:0] sym;
  logic data_symbol;
  logic interpolate;
  logic signed [SHIFT_W-1:0] shift;
  logic [CARRIER_W-1:0] back_off;
  logic signed [EXP_W-1:0] exponent;
  logic [COL_W-1:0] last_column;
  logic [CARRIER_W-1:0] half_span;
  logic stream_end;
  logic accept;
  logic req_interp;
  lgn_pilot_pkg::tag_t req_needed;
  logic req_reported;

  // a data symbol waits for the marks of the symbols it interpolates towards
  always_comb begin
    req_interp = time_interp && req.desc.kind == SYM_DATA;
    if (req_interp && req.desc.sym + SYM_W'(3) <= req.desc.ctx.num_data &&
        req.desc.sym <= SYM_W'(2 ** SYM_W - 4)) begin
      req_needed = lgn_pilot_pkg::tag_t'({1'b0, req.desc.sym}) + lgn_pilot_pkg::tag_t'(3);
    end else if (req_interp) begin
      req_needed = lgn_pilot_pkg::tag_t'({1'b0, req.desc.ctx.num_data});
    end else begin
      req_needed = lgn_pilot_pkg::tag_t'({1'b0, req.desc.sym});
    end
    req_reported = book[req.desc.ctx.parity].reported >= req_needed;
  end

  assign accept = req_valid && req_ready && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready <= 1'b0;
    end else if (clear) begin
      req_ready <= 1'b0;
    end else begin
      req_ready <= req_valid && !req_ready && !busy && req_reported;
    end
  end

  assign last_column = COL_W'(((CARRIER_W + 1)'(1) << log2n) >> 2);
  assign half_span   = CARRIER_W'(((CARRIER_W + 2)'(3) << log2n) >> 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      bank <= 1'b0;
      log2n <= '0;
      phase <= '0;
      sym <= '0;
      data_symbol <= 1'b0;
      interpolate <= 1'b0;
      shift <= '0;
      back_off <= '0;
      exponent <= '0;
    end else if (clear) begin
      busy <= 1'b0;
    end else if (accept) begin
      busy <= 1'b1;
      bank <= req.desc.ctx.parity;
      log2n <= req.desc.ctx.log2n;
      phase <= req.desc.pilot_phase;
      sym <= req.desc.sym;
      data_symbol <= req.desc.kind == SYM_DATA;
      interpolate <= time_interp && req.desc.kind == SYM_DATA;
      shift <= req.desc.shift;
      back_off <= CARRIER_W'(((CARRIER_W + 1)'(1) << req.desc.ctx.log2n) >> (5 + 32'(req.desc.ctx.guard)));
      exponent <= exponent_ref[req.desc.ctx.parity];
    end else if (stream_end) begin
      busy <= 1'b0;
    end
  end

  // per-phase plan: entries, weights and phasors
  logic plan_done;
  phase_plan_t [NUM_PHASES-1:0] plan;

  lgn_pilot_plan u_plan (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .start         (accept),
      .start_interp  (time_interp && req.desc.kind == SYM_DATA),
      .start_data    (req.desc.kind == SYM_DATA),
      .start_sym     (req.desc.sym),
      .start_num_data(req.desc.ctx.num_data),
      .book          (book[bank]),
      .done          (plan_done),
      .plan          (plan)
  );

  // anchor walk
  logic issuing;
  logic issue_done;
  logic [COL_W-1:0] issue_column;
  logic [COL_W-1:0] next_column;
  logic issue_edge;
  logic issue_ok;
  logic issue_skip;
  logic issue;
  logic [2:0] anchor_credit;
  logic anchor_pop;

  always_comb begin
    issue_edge = issue_column == '0 || issue_column == last_column;
    if (!data_symbol || interpolate) begin
      next_column = issue_column + 1'b1;
    end else if (issue_column == '0) begin
      next_column = (phase == '0) ? COL_W'(4) : COL_W'(phase);
    end else if (issue_column + COL_W'(4) > last_column) begin
      next_column = last_column;
    end else begin
      next_column = issue_column + COL_W'(4);
    end
    // a column with nothing but the seed is bridged by frequency interpolation
    issue_skip = issuing && !issue_done && !issue_edge && plan[issue_column[1:0]].skip;
    issue_ok = issuing && !issue_done && !issue_skip && anchor_credit < 3'(ANCHOR_DEPTH);
    rd_valid = issue_ok && !issue_edge;
    rd_bank = bank;
    rd_addr = ADDR_W'(issue_column);
    issue = issue_ok && (issue_edge || rd_grant);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      issue_done <= 1'b0;
      issue_column <= '0;
      anchor_credit <= '0;
    end else if (clear) begin
      issuing <= 1'b0;
      issue_done <= 1'b0;
      issue_column <= '0;
      anchor_credit <= '0;
    end else begin
      if (accept) begin
        issuing <= 1'b0;
        issue_done <= 1'b0;
        issue_column <= '0;
      end else if (plan_done && busy) begin
        issuing <= 1'b1;
      end else if (issue || issue_skip) begin
        if (issue_column == last_column) begin
          issue_done <= 1'b1;
          issuing <= 1'b0;
        end
        issue_column <= next_column;
      end
      anchor_credit <= anchor_credit + 3'(issue) - 3'(anchor_pop);
    end
  end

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
        pick_prev[a] <= edge_value[bank][sym[1:0]][read_side][a];
        pick_next[a] <= edge_value[bank][sym[1:0]][read_side][a];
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
  logic [2:0] anchor_count;
  anchor_t anchor_head;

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

  // checks
  logic unused_inputs;
  assign unused_inputs = ^{req.sym, req.slot, sym[SYM_W-1:2], read_plan.skip, req.desc.exponent, req.desc.noise_var, req.desc.bad,
                           req.desc.ctx.constellation, ramp_valid, ramp_tag, lane_h};

  assert property (@(posedge clk) disable iff (!rst_n || clear)
    chest_valid && !chest_ready |=> chest_valid && $stable(
      chest
  ));
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= CNT_W'(OUT_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    pop_right |-> anchor_head.column - (advance ? right.column : left.column) <= COL_W'(4))
  else $error("anchors more than four columns apart");
  assert property (@(posedge clk) disable iff (!rst_n) anchor_count <= 3'(ANCHOR_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) out_count + CNT_W'(head_valid) <= out_credit);
  assert property (@(posedge clk) disable iff (!rst_n) anchor_in_valid |-> anchor_count < 3'(ANCHOR_DEPTH) || anchor_pop);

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

  assert property (@(posedge clk) disable iff (!rst_n || clear)
    chest_valid |-> chest.carrier == expected_carrier);
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    chest_valid |-> chest.last == (chest.carrier == {half_span[CARRIER_W-2:0], 1'b0}));
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    req_valid && req_ready |-> !chest_valid);

`ifndef SYNTHESIS
  // stream progress, so a stream that stops short is caught here rather than as a hung pass
  localparam int unsigned STALL_LIMIT = 16 * CFG.n_max;
  localparam int unsigned STALL_W = $clog2(STALL_LIMIT + 1);

  logic [STALL_W-1:0] stall_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count <= '0;
    end else if (clear || !busy || chest_valid) begin
      stall_count <= '0;
    end else if (stall_count != STALL_W'(STALL_LIMIT)) begin
      stall_count <= stall_count + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || clear)
    stall_count != STALL_W'(STALL_LIMIT))
  else $error("estimate stream gave no beat for %0d clocks", STALL_LIMIT);
`endif

endmodule
