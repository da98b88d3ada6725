module lgn_pilot_plan
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                       start,
    input logic   [TIME_INTERP_W-1:0] start_mode,
    input logic                       start_data,
    input logic   [        SYM_W-1:0] start_sym,
    input logic   [        SYM_W-1:0] start_num_data,
    input drift_t                     start_drift,
    input book_t                      book,

    output logic                         done,
    output logic                         linear,
    output logic                         drift_on,
    output phase_plan_t [NUM_PHASES-1:0] plan
);

  localparam int unsigned ANGLE_PRODUCT_W = ANGLE_W + SPAN_W + 1;
  localparam int unsigned BIAS_PRODUCT_W = ANGLE_W + 2 + RATE_SCALE_W;

  typedef enum logic [3:0] {
    PLAN_IDLE,
    PLAN_JITTER,
    PLAN_SPREAD,
    PLAN_COST,
    PLAN_TERM,
    PLAN_DECIDE,
    PLAN_CHOOSE,
    PLAN_BIAS,
    PLAN_BIAS_SCALE,
    PLAN_BIAS_JOIN,
    PLAN_BIAS_END,
    PLAN_ANGLE,
    PLAN_SUM,
    PLAN_PICK,
    PLAN_CHECK,
    PLAN_WAIT
  } plan_state_e;

  plan_state_e state;

  localparam logic [1:0] COST_HOLD = 2'd0;
  localparam logic [1:0] COST_INTERP = 2'd1;
  localparam logic [1:0] COST_EXTRAP = 2'd2;
  logic [1:0] phase;
  logic signed [ANGLE_W-1:0] jump_angle;
  tag_t now;
  tag_t num_data;
  logic interp;
  logic automatic_mode;
  logic data;
  term_t [NUM_PHASES-1:0] cost;
  logic [1:0] cost_case[NUM_PHASES];
  logic [3:0] cost_arg[NUM_PHASES];
  logic [NUM_PHASES-1:0] cost_valid;
  logic [ANGLE_W:0] jitter_max;
  logic [ANGLE_W:0] jitter_size[HISTORY];
  logic [$clog2(ANGLE_W+1)-1:0] jitter_top;
  term_t jitter_term;
  logic frequency_only;
  logic signed [SPAN_W:0] hold_span[NUM_PHASES];
  logic signed [ANGLE_W-1:0] hold_rate[NUM_PHASES];
  logic own_reported;
  logic own_bridged;
  logic [NUM_PHASES-1:0] turned;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [ANGLE_W-1:0] fallback;
  logic signed [ANGLE_W-1:0] sum;
  tag_t sum_index;
  span_t sum_count;
  logic sum_ok;
  logic sum_back;
  logic [1:0] last_phase;
  logic last_entry;
  tag_t last_old;
  tag_t last_span;
  logic last_across;
  logic last_ok;
  tag_t bias_index;
  logic [2:0] bias_count;
  logic signed [ANGLE_W+1:0] bias_sum;
  logic bias_ok;
  rate_scale_t bias_scale;
  logic signed [ANGLE_W-1:0] bias_rate;
  logic signed [BIAS_PRODUCT_W-1:0] bias_upper;
  logic signed [BIAS_PRODUCT_W-1:0] bias_lower;
  logic signed [BIAS_PRODUCT_W-1:0] bias_product;
  logic signed [ANGLE_W-1:0] bias;
  logic signed [ANGLE_W-1:0] correction;
  logic phasor_start;
  logic phasor_done;
  cplx_t phasor;
  drift_t drift;
  tag_t age_prev[NUM_PHASES];
  tag_t age_next[NUM_PHASES];
  tag_t age[2];
  drift_turn_t [1:0] drift_low;
  drift_turn_t [1:0] drift_high;

  // a held pilot is turned by the advance that the nearer report measured
  assign own_reported = !book.seed[now[1:0]][book.newest[now[1:0]]] &&
      book.tag[now[1:0]][book.newest[now[1:0]]] == now;

  // the last report, good and not across a jump, with the span of its rate
  assign last_phase = book.reported[1:0];
  assign last_entry = book.newest[last_phase];
  assign last_old = entry_time(book, last_phase, !last_entry);
  assign last_span = book.reported - last_old;
  assign last_across = behind_jump(book, last_old, book.reported);
  assign last_ok = !book.seed[last_phase][last_entry] &&
      book.tag[last_phase][last_entry] == book.reported && last_span >= tag_t'(1) &&
      last_span <= tag_t'(HISTORY_SPAN) && !last_across;

  // the symbol's own columns are never bridged, so anchors stay at most four
  // columns apart; a bad symbol before its phase's first good pilot keeps the seed
  assign own_bridged = kept_out(book, now[1:0], book.newest[now[1:0]], data);

  // The largest error exceeds the frequency level when any one of them does, so the
  // terms are compared side by side rather than reduced to their largest first.
  always_comb begin
    term_t threshold;
    logic  any_valid;
    logic  any_above;
    threshold = term_t'(book.freq_level) + term_t'(FREQ_MARGIN);
    any_valid = cost_valid != '0;
    any_above = jitter_term > threshold;
    for (int p = 0; p < NUM_PHASES; p++) if (cost_valid[p] && cost[p] > threshold) any_above = 1'b1;
    frequency_only = book.time_valid && any_valid && book.freq_flat && any_above;
  end

  assign linear = interp;

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PLAN_IDLE;
      phase <= '0;
    end else if (clear) begin
      state <= PLAN_IDLE;
    end else begin
      unique case (state)
        PLAN_IDLE: if (start) state <= PLAN_JITTER;
        PLAN_JITTER: state <= PLAN_SPREAD;
        PLAN_SPREAD: state <= PLAN_COST;
        PLAN_COST: state <= PLAN_TERM;
        PLAN_TERM: state <= PLAN_DECIDE;
        PLAN_DECIDE: state <= PLAN_CHOOSE;
        PLAN_CHOOSE: begin
          state <= PLAN_BIAS;
          phase <= '0;
        end
        PLAN_BIAS: if (bias_count <= 3'd1) state <= PLAN_BIAS_SCALE;
        PLAN_BIAS_SCALE: state <= PLAN_BIAS_JOIN;
        PLAN_BIAS_JOIN: state <= PLAN_BIAS_END;
        PLAN_BIAS_END: state <= PLAN_ANGLE;
        PLAN_ANGLE: state <= PLAN_SUM;
        PLAN_SUM: if (sum_count == '0) state <= PLAN_PICK;
        PLAN_PICK: state <= PLAN_CHECK;
        PLAN_CHECK: begin
          if (angle != '0) begin
            state <= PLAN_WAIT;
          end else if (phase == 2'(NUM_PHASES - 1)) begin
            state <= PLAN_IDLE;
          end else begin
            state <= PLAN_ANGLE;
            phase <= phase + 1'b1;
          end
        end
        PLAN_WAIT: begin
          if (phasor_done) begin
            if (phase == 2'(NUM_PHASES - 1)) begin
              state <= PLAN_IDLE;
            end else begin
              state <= PLAN_ANGLE;
              phase <= phase + 1'b1;
            end
          end
        end
        default: state <= PLAN_IDLE;
      endcase
    end
  end

  // which entries a column of each pilot phase is built from, then the phasor of
  // each phase with a correction, by an iterative rotation of a unit vector
  always_ff @(posedge clk) begin
    if (start) begin
      now <= tag_t'({1'b0, start_sym});
      num_data <= tag_t'({1'b0, start_num_data});
      interp <= start_data && start_mode != TIME_INTERP_NONE;
      automatic_mode <= start_data && start_mode[1];
      data <= start_data;
      drift <= start_drift;
    end

    // largest step of the recent advances from the rate, which interpolated columns
    // are not turned for
    if (state == PLAN_JITTER) begin
      for (int k = 0; k < HISTORY; k++) begin
        logic signed [ANGLE_W-1:0] deviation;
        deviation = book.advance[k] - book.rate;
        jitter_size[k] <= !book.advance_ok[k] ? '0 : deviation < 0 ?
            (ANGLE_W + 1)'(-(ANGLE_W + 1)'(deviation)) : (ANGLE_W + 1)'(deviation);
      end
    end
    // the largest by a tree of compares rather than a chain of eight
    if (state == PLAN_SPREAD) begin
      logic [ANGLE_W:0] level[HISTORY];
      for (int k = 0; k < HISTORY; k++) level[k] = jitter_size[k];
      for (int width = HISTORY / 2; width >= 1; width /= 2) begin
        for (int k = 0; k < width; k++) begin
          level[k] = level[2*k] > level[2*k+1] ? level[2*k] : level[2*k+1];
        end
      end
      jitter_max <= level[0];
    end
    if (state == PLAN_COST) begin
      jitter_top <= '0;
      for (int i = 0; i <= ANGLE_W; i++) if (jitter_max[i]) jitter_top <= ($clog2(ANGLE_W + 1))'(i);
    end
    if (state == PLAN_TERM) begin
      jitter_term <= ((term_t'({jitter_top, 8'd0}) + term_t'(LOG2_TABLE[4'({jitter_max, 4'd0} >>
          jitter_top)])) <<< 1) - term_t'(JITTER_OFFSET);
    end

    // error of each phase in linear mode, from the case that linear mode would take,
    // found in PLAN_COST and looked up in PLAN_TERM
    if (state == PLAN_COST) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        logic  newer;
        logic  older;
        tag_t  newer_tag;
        tag_t  older_tag;
        tag_t  held_time;
        span_t held_span;
        logic  ahead;
        logic  across_jump;
        logic  past_last;
        logic  held_seed;
        newer = book.newest[p];
        older = !newer;
        newer_tag = book.tag[p][newer];
        older_tag = book.tag[p][older];
        ahead = newer_tag > now;
        across_jump = book.jump_valid && now < book.jump_sym && book.jump_sym <= newer_tag;
        past_last = newer_tag < now && now - newer_tag <= tag_t'(3) &&
            newer_tag + tag_t'(4) > num_data;
        held_time = ahead ? entry_time(book, 2'(p), older) : entry_time(book, 2'(p), newer);
        held_span = span_of(now, held_time);
        held_seed = ahead ? kept_out(book, 2'(p), older, data) : kept_out(book, 2'(p), newer, data);
        cost_valid[p] <= 1'b1;
        if (ahead && kept_out(book, 2'(p), older, data) && !across_jump) begin
          cost_case[p] <= COST_HOLD;
          cost_arg[p]  <= span_of(newer_tag, now) > span_t'(8) ? 4'd8 : 4'(span_of(newer_tag, now));
        end else if (ahead && newer_tag - older_tag <= tag_t'(8) && !across_jump) begin
          // the symbol's own pilot as the older entry takes no error
          cost_valid[p] <= now != older_tag;
          cost_case[p]  <= COST_INTERP;
          cost_arg[p]   <= {newer_tag - older_tag != tag_t'(4), 3'(now - older_tag)};
        end else if (past_last && !kept_out(
                book, 2'(p), newer, data
            ) && !kept_out(
                book, 2'(p), older, data
            ) && newer_tag - older_tag == tag_t'(4) && !behind_jump(
                book, older_tag, now
            )) begin
          cost_case[p] <= COST_EXTRAP;
          cost_arg[p]  <= 4'(now - newer_tag);
        end else begin
          cost_valid[p] <= held_span != '0 && !(!own_bridged && held_seed);
          cost_case[p]  <= COST_HOLD;
          cost_arg[p]   <= held_span > span_t'(8) ? 4'd8 : 4'(held_span);
        end
      end
    end
    if (state == PLAN_TERM) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        unique case (cost_case[p])
          COST_INTERP:
          cost[p] <= (term_t'(book.time_level) <<< 1) + interp_term(
              cost_arg[p][3], cost_arg[p][2:0]
          );
          COST_EXTRAP: cost[p] <= (term_t'(book.time_level) <<< 1) + extrap_term(cost_arg[p][1:0]);
          // a hold is turned by the common phase, so only the residual counts
          default: cost[p] <= term_t'(book.residual_level) + hold_term(cost_arg[p]);
        endcase
      end
    end

    // frequency only where the preamble estimate is flat and linear would err more
    if (state == PLAN_DECIDE && automatic_mode) interp <= !frequency_only;
    // the book of the bank is read live, as no report of a symbol that a plan
    // reads can arrive while it runs, but the jump angle is held with the choice
    if (state == PLAN_CHOOSE) begin
      jump_angle <= book.jump_angle;
      for (int p = 0; p < NUM_PHASES; p++) begin
        logic newer;
        logic older;
        tag_t newer_tag;
        tag_t older_tag;
        tag_t held_time;
        logic ahead;
        logic across_jump;
        logic past_last;
        newer = book.newest[p];
        older = !newer;
        newer_tag = book.tag[p][newer];
        older_tag = book.tag[p][older];
        ahead = newer_tag > now;
        across_jump = book.jump_valid && now < book.jump_sym && book.jump_sym <= newer_tag;
        past_last = newer_tag < now && now - newer_tag <= tag_t'(3) &&
            newer_tag + tag_t'(4) > num_data;
        plan[p].rotate <= 1'b0;
        plan[p].phasor <= '0;
        plan[p].skip   <= 1'b0;
        // a data symbol never takes the seed, whose preamble may have met a gain step
        if (interp && ahead && data && kept_out(book, 2'(p), older, data) && !across_jump) begin
          plan[p].prev_entry <= newer;
          plan[p].use_next <= 1'b0;
          plan[p].weight <= '0;
          hold_span[p] <= -(SPAN_W + 1)'(span_of(newer_tag, now));
          hold_rate[p] <= book.newest_cpe[p];
          turned[p] <= 1'b0;
          age_prev[p] <= now - newer_tag;
          age_next[p] <= '0;
        end else if (interp && ahead && newer_tag - older_tag <= tag_t'(8) && !across_jump) begin
          plan[p].prev_entry <= older;
          plan[p].use_next <= 1'b1;
          plan[p].weight <= (newer_tag - older_tag == tag_t'(4)) ?
              TIME_WEIGHT_W'((now - older_tag) <<< 1) : TIME_WEIGHT_W'(now - older_tag);
          hold_span[p] <= '0;
          hold_rate[p] <= '0;
          turned[p] <= behind_jump(book, entry_time(book, 2'(p), older), now);
          age_prev[p] <= now - entry_time(book, 2'(p), older);
          age_next[p] <= now - entry_time(book, 2'(p), newer);
        end else if (interp && past_last && !kept_out(
                book, 2'(p), newer, data
            ) && !kept_out(
                book, 2'(p), older, data
            ) && newer_tag - older_tag == tag_t'(4) && !behind_jump(
                book, older_tag, now
            )) begin
          // the phase has no later pilot in the frame, so its last two pilots
          // are extrapolated as the floating-point receiver does
          plan[p].prev_entry <= older;
          plan[p].use_next <= 1'b1;
          plan[p].weight <= TIME_WEIGHT_W'((now - older_tag) <<< 1);
          hold_span[p] <= '0;
          hold_rate[p] <= '0;
          turned[p] <= 1'b0;
          age_prev[p] <= now - older_tag;
          age_next[p] <= now - newer_tag;
        end else begin
          held_time = ahead ? entry_time(book, 2'(p), older) : entry_time(book, 2'(p), newer);
          plan[p].prev_entry <= ahead ? older : newer;
          plan[p].skip <= data && !own_bridged && (ahead ? kept_out(
              book, 2'(p), older, data
          ) : kept_out(
              book, 2'(p), newer, data
          ));
          plan[p].use_next <= 1'b0;
          plan[p].weight <= '0;
          hold_span[p] <= (SPAN_W + 1)'(span_of(now, held_time));
          hold_rate[p] <= own_reported ? book.newest_cpe[now[1:0]] : book.rate;
          turned[p] <= behind_jump(book, held_time, now);
          age_prev[p] <= now - held_time;
          age_next[p] <= '0;
        end
      end
    end

    // The advance measured against the previous symbol's pilots, interpolated
    // across 12 carriers, is biased on a long echo at N = 256. The advances over
    // the span of the last report, less that report's rate measured on its own
    // carriers, give the bias per symbol, which a short hold takes out.
    unique case (state)
      PLAN_CHOOSE: begin
        bias_index <= last_old + tag_t'(1);
        bias_count <= last_ok ? 3'(last_span) : 3'd0;
        bias_sum <= '0;
        bias_ok <= last_ok;
        bias_scale <= rate_scale(span_t'(last_span));
        bias_rate <= book.newest_cpe[last_phase];
      end
      PLAN_BIAS: begin
        if (bias_count != '0) begin
          bias_sum <= bias_sum + (ANGLE_W + 2)'($signed(book.advance[bias_index[2:0]]));
          bias_ok <= bias_ok && book.advance_ok[bias_index[2:0]];
          bias_index <= bias_index + tag_t'(1);
          bias_count <= bias_count - 1'b1;
        end
      end
      // the product from two narrow ones, joined in the next clock
      PLAN_BIAS_SCALE: begin
        bias_upper <= BIAS_PRODUCT_W'(bias_sum) * BIAS_PRODUCT_W'($signed(
            bias_scale[RATE_SCALE_W-1:9]
        ));
        bias_lower <= BIAS_PRODUCT_W'(bias_sum) * $signed({1'b0, bias_scale[8:0]});
      end
      PLAN_BIAS_JOIN: bias_product <= (bias_upper <<< 9) + bias_lower;
      PLAN_BIAS_END: bias <= bias_ok ? ANGLE_W'(bias_product >>> 16) - bias_rate : '0;
      default: ;
    endcase

    // the advances measured symbol by symbol are summed over a short hold, and the
    // reported rate times the span stands in for a longer one
    unique case (state)
      PLAN_ANGLE: begin
        fallback <= ANGLE_W'(ANGLE_PRODUCT_W'($signed(
            hold_span[phase]
        )) * ANGLE_PRODUCT_W'(hold_rate[phase])) + (turned[phase] ? jump_angle : '0);
        correction <= ANGLE_W'(ANGLE_PRODUCT_W'($signed(
            hold_span[phase]
        )) * ANGLE_PRODUCT_W'(bias));
        sum <= turned[phase] ? jump_angle : '0;
        sum_back <= hold_span[phase] < 0;
        if (hold_span[phase] < 0) begin
          sum_index <= now + tag_t'(1);
          sum_count <= span_t'(-hold_span[phase]);
          sum_ok <= -hold_span[phase] <= (SPAN_W + 1)'(HISTORY_SPAN);
        end else begin
          sum_index <= now - tag_t'(hold_span[phase]) + tag_t'(1);
          sum_count <= span_t'(hold_span[phase]);
          sum_ok <= hold_span[phase] <= (SPAN_W + 1)'(HISTORY_SPAN);
        end
      end
      PLAN_SUM: begin
        if (sum_count != '0) begin
          if (!sum_ok) begin
            sum_count <= '0;
          end else begin
            sum <= sum_back ? sum - book.advance[sum_index[2:0]] :
                sum + book.advance[sum_index[2:0]];
            sum_ok <= book.advance_ok[sum_index[2:0]];
            sum_index <= sum_index + tag_t'(1);
            sum_count <= sum_count - 1'b1;
          end
        end
      end
      PLAN_PICK: angle <= sum_ok ? sum - correction : fallback;
      default:   ;
    endcase

    // delay drift over each entry's age, from two narrow products joined in PLAN_PICK
    if (state == PLAN_ANGLE) begin
      age[0] <= age_prev[phase];
      age[1] <= age_next[phase];
    end
    if (state == PLAN_SUM) begin
      for (int e = 0; e < 2; e++) begin
        drift_low[e] <= DRIFT_TURN_W'($signed(
            {1'b0, drift[DRIFT_W/2-1:0]}
        )) * DRIFT_TURN_W'(age[e]);
        drift_high[e] <= DRIFT_TURN_W'($signed(drift[DRIFT_W-1:DRIFT_W/2])) * DRIFT_TURN_W'(age[e]);
      end
    end
    if (state == PLAN_PICK) begin
      plan[phase].drift_prev <= drift_low[0] + (drift_high[0] << (DRIFT_W / 2));
      plan[phase].drift_next <= drift_low[1] + (drift_high[1] << (DRIFT_W / 2));
    end

    if (state == PLAN_WAIT && phasor_done) begin
      plan[phase].rotate <= 1'b1;
      plan[phase].phasor <= phasor;
    end
  end

  // streams with a drift turn go through the anchor path's rotator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_on <= 1'b0;
    end else if (state == PLAN_CHOOSE) begin
      drift_on <= interp && data && drift != '0;
    end
  end

  // unit vector of each correction
  assign phasor_start = state == PLAN_CHECK && angle != '0;

  lgn_pilot_phasor u_phasor (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .start (phasor_start),
      .angle (angle),
      .done  (phasor_done),
      .phasor(phasor)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (clear) begin
      done <= 1'b0;
    end else begin
      done <= phase == 2'(NUM_PHASES - 1) &&
          ((state == PLAN_WAIT && phasor_done) || (state == PLAN_CHECK && angle == '0));
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n || clear) start |-> state == PLAN_IDLE);

endmodule
