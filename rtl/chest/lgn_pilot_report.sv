module lgn_pilot_report
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type pilot_report_t = lgn_pkg::pilot_report_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic [ NVAR_W-1:0] snr_low,
    input logic [ANGLE_W-1:0] phase_jump,
    input logic               start,
    input logic               start_bank,
    input logic               start_entry,
    input logic [  SYM_W-1:0] start_sym,
    input logic [ SLOT_W-1:0] start_slot,
    input logic [LOG2N_W-1:0] start_log2n,
    input logic               start_final,

    output logic                                                        rd_valid,
    output logic                                                        rd_bank,
    output logic [$clog2(CFG.n_max / 4)-1:0]                            rd_addr,
    input  logic                                                        rd_grant,
    input  logic [                      1:0][2*CFG.num_ant*ENTRY_W-1:0] rd_data,

    input book_t [1:0] book,

    output logic                        report_valid,
    output pilot_report_t               report,
    output logic                        report_bank,
    output logic                        report_entry,
    output logic signed   [ANGLE_W-1:0] report_step,
    output logic signed   [ANGLE_W-1:0] report_advance,
    output logic                        report_advance_ok,
    output logic          [LOG2N_W-1:0] report_log2n,
    output logic                        report_final
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned LOG2_NMAX = $clog2(CFG.n_max);
  localparam int unsigned COL_W = LOG2_NMAX - 1;
  localparam int unsigned ADDR_W = LOG2_NMAX - 2;
  localparam int unsigned ANT_W = $clog2(MAX_ANT);
  localparam int unsigned ACC_W = 44;
  // the residuals of near full-scale pilots turned by up to 45 degrees reach
  // about +-79,000, so operands carry two bits above the pilot width
  localparam int unsigned OPERAND_W = CH_W + 2;
  localparam int unsigned PROD_W = 2 * OPERAND_W + 1;
  localparam int unsigned POS_W = $clog2(ACC_W);
  localparam int unsigned LOG_W = 16;

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [LOG_W-1:0] log_t;

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_WAIT,
    WALK_READ_REF,
    WALK_WAIT_REF,
    WALK_OPS,
    WALK_GAP,
    WALK_SLOPE_DRAIN,
    WALK_SLOPE_ANGLE,
    WALK_SLOPE_WAIT,
    WALK_CPE_ANGLE,
    WALK_CPE_WAIT,
    WALK_DRAIN,
    WALK_ANGLES,
    WALK_ANGLE_WAIT,
    WALK_FINISH
  } walk_state_e;

  typedef enum logic [3:0] {
    OP_CPE,
    OP_SLOPE,
    OP_STEP,
    OP_DOWN,
    OP_UP,
    OP_OLD,
    OP_TIME,
    OP_SIGNAL,
    OP_NOISE
  } op_e;

  localparam int unsigned SUM_W = PROD_W + 1;
  typedef logic signed [SUM_W-1:0] sum_t;

  logic sum_valid;
  op_e sum_kind;
  logic [ANT_W-1:0] sum_ant;
  sum_t sum_re;
  sum_t sum_im;

  localparam int unsigned FINISH_STAGES = 4;
  // idle clocks before the residuals across the carriers, so that the last
  // antenna's residual comes six clocks after its turn up
  localparam int unsigned GAP_CLOCKS = (3 * NA < 5) ? 5 - 3 * NA : 0;

  walk_state_e state;
  logic angle_out_valid;
  logic [FINISH_STAGES-1:0] finish;
  logic bank;
  logic entry;
  logic [SYM_W-1:0] sym;
  logic [SLOT_W-1:0] slot;
  logic [LOG2N_W-1:0] log2n;
  logic final_window;
  logic [COL_W-1:0] column;
  logic [COL_W-1:0] last_column;
  logic [1:0] seen;
  logic [ANT_W-1:0] op_ant;
  op_e op;
  logic op_last;
  logic [3:0] drain;
  logic [1:0] angle_count;
  logic second;
  logic [1:0] ref_phase;
  logic ref_entry;

  assign last_column = COL_W'(((CARRIER_W + 1)'(1) << log2n) >> 2) - COL_W'(4) + COL_W'(sym[1:0]);
  // the first pass takes the phase sums, the second the noise around the measured slope
  assign op_last = second ? (op == OP_NOISE && 32'(op_ant) == NA - 1) :
      (op == OP_STEP && 32'(op_ant) == NA - 1);

  // A start that meets a walk in progress waits in the queue. A queued mark belongs to a symbol
  // that holds its slot until its report is in, or to a cut frame, after which only the next
  // frame's signaling symbol can be marked before its header, so one entry per slot suffices.
  localparam int unsigned QUEUE_DEPTH = NUM_SLOTS;

  typedef struct packed {
    logic bank;
    logic entry;
    logic [SYM_W-1:0] sym;
    logic [SLOT_W-1:0] slot;
    logic [LOG2N_W-1:0] log2n;
    logic final_window;
  } mark_t;

  mark_t start_mark;
  mark_t queued;
  mark_t go_mark;
  logic queued_valid;
  logic queue_ready;
  logic queue_push;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  logic go;

  always_comb begin
    start_mark = '{
        bank: start_bank,
        entry: start_entry,
        sym: start_sym,
        slot: start_slot,
        log2n: start_log2n,
        final_window: start_final
    };
    go = state == WALK_IDLE && (queued_valid || start);
    go_mark = queued_valid ? queued : start_mark;
    queue_push = start && !(go && !queued_valid);
  end

  lgn_fifo #(
      .T    (mark_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (queue_push),
      .in_ready (queue_ready),
      .in       (start_mark),
      .out_valid(queued_valid),
      .out_ready(go),
      .out      (queued),
      .count    (queue_count)
  );

  // column values
  chan_t [MAX_ANT-1:0] fresh;
  chan_t [MAX_ANT-1:0] stale;
  chan_t [MAX_ANT-1:0] fresh_prev;
  chan_t [MAX_ANT-1:0] neighbour;
  chan_t [MAX_ANT-1:0] neighbour_prev;
  operand_t [MAX_ANT-1:0][1:0] turned_down;
  operand_t [MAX_ANT-1:0][2:0][1:0] turned_up;
  operand_t [MAX_ANT-1:0][1:0][1:0] turned_old;
  logic turn_start;
  logic turn_done;
  cplx_t turn_phasor;
  cplx_t slope_phasor;
  cplx_t cpe_phasor;

  function automatic logic [COL_W-1:0] first_column(logic [1:0] phase);
    return (phase == '0) ? COL_W'(4) : COL_W'(phase);
  endfunction

  // the pilots of the previous symbol sit one column lower
  assign ref_phase = sym[1:0] - 2'd1;
  assign ref_entry = book[bank].newest[ref_phase];
  assign rd_valid  = state == WALK_READ && column <= last_column || state == WALK_READ_REF;
  assign rd_bank   = bank;
  assign rd_addr   = (state == WALK_READ_REF) ? ADDR_W'(column - 1'b1) : ADDR_W'(column);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
      bank <= 1'b0;
      sym <= '0;
      slot <= '0;
      log2n <= '0;
      final_window <= 1'b0;
      column <= '0;
      seen <= '0;
      op_ant <= '0;
      op <= OP_CPE;
      drain <= '0;
      second <= 1'b0;
    end else if (clear) begin
      state <= WALK_IDLE;
      seen <= '0;
      op_ant <= '0;
      op <= OP_CPE;
      second <= 1'b0;
    end else begin
      unique case (state)
        WALK_IDLE: begin
          if (go) begin
            state <= WALK_READ;
            bank <= go_mark.bank;
            entry <= go_mark.entry;
            sym <= go_mark.sym;
            slot <= go_mark.slot;
            log2n <= go_mark.log2n;
            final_window <= go_mark.final_window;
            column <= first_column(go_mark.sym[1:0]);
            seen <= '0;
            second <= 1'b0;
          end
        end
        WALK_READ: begin
          if (column > last_column) begin
            state <= second ? WALK_DRAIN : WALK_SLOPE_DRAIN;
            drain <= '0;
          end else if (rd_grant) begin
            state <= WALK_WAIT;
          end
        end
        WALK_WAIT: begin
          state <= second ? WALK_OPS : WALK_READ_REF;
          op <= second ? OP_DOWN : OP_CPE;
          op_ant <= '0;
        end
        WALK_READ_REF:    if (rd_grant) state <= WALK_WAIT_REF;
        WALK_WAIT_REF:    state <= WALK_OPS;
        WALK_OPS: begin
          if (op_last) begin
            state  <= WALK_READ;
            column <= column + COL_W'(4);
            if (seen != 2'd2) seen <= seen + 1'b1;
          end else if (op == OP_OLD && 32'(op_ant) == NA - 1) begin
            op <= OP_TIME;
            op_ant <= '0;
          end else if (op == OP_TIME && 32'(op_ant) == NA - 1) begin
            op <= OP_SIGNAL;
            op_ant <= '0;
          end else if (op == OP_SIGNAL && 32'(op_ant) == NA - 1) begin
            // the turned values come back from the multiplier six clocks after
            // their operation, which one antenna must wait out before its residual
            if (GAP_CLOCKS > 0) state <= WALK_GAP;
            drain  <= '0;
            op     <= OP_NOISE;
            op_ant <= '0;
          end else if (op == OP_STEP) begin
            op <= OP_CPE;
            op_ant <= op_ant + 1'b1;
          end else if (op == OP_OLD) begin
            op <= OP_DOWN;
            op_ant <= op_ant + 1'b1;
          end else if (op == OP_TIME || op == OP_SIGNAL || op == OP_NOISE) begin
            op_ant <= op_ant + 1'b1;
          end else begin
            op <= op_e'(op + 1'b1);
          end
        end
        WALK_GAP: begin
          drain <= drain + 1'b1;
          if (32'(drain) == GAP_CLOCKS - 1) state <= WALK_OPS;
        end
        WALK_SLOPE_DRAIN: begin
          drain <= drain + 1'b1;
          if (drain == 4'd7) state <= WALK_SLOPE_ANGLE;
        end
        WALK_SLOPE_ANGLE: state <= WALK_SLOPE_WAIT;
        WALK_SLOPE_WAIT:  if (turn_done) state <= WALK_CPE_ANGLE;
        WALK_CPE_ANGLE:   state <= WALK_CPE_WAIT;
        WALK_CPE_WAIT: begin
          if (turn_done) begin
            state  <= WALK_READ;
            second <= 1'b1;
            column <= first_column(sym[1:0]);
            seen   <= '0;
          end
        end
        WALK_DRAIN: begin
          drain <= drain + 1'b1;
          if (drain == 4'd7) begin
            state <= WALK_ANGLES;
            drain <= '0;
          end
        end
        // the angle of the step sum, the others having been taken between the passes
        WALK_ANGLES:      state <= WALK_ANGLE_WAIT;
        WALK_ANGLE_WAIT:  if (angle_out_valid) state <= WALK_FINISH;
        WALK_FINISH: begin
          if (finish[FINISH_STAGES-1]) state <= WALK_IDLE;
        end
        default:          state <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == WALK_WAIT) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        if (a < NA) begin
          fresh[a] <= rd_data[bank][(32'(entry)*NA+a)*ENTRY_W+:ENTRY_W];
          stale[a] <= rd_data[bank][(32'(!entry)*NA+a)*ENTRY_W+:ENTRY_W];
        end else begin
          fresh[a] <= '0;
          stale[a] <= '0;
        end
        fresh_prev[a]    <= fresh[a];
        turned_up[a][2]  <= turned_up[a][1];
        turned_up[a][1]  <= turned_up[a][0];
        turned_old[a][1] <= turned_old[a][0];
      end
    end
    if (sum_valid) begin
      unique case (sum_kind)
        OP_DOWN: begin
          turned_down[sum_ant][0] <= operand_t'((sum_re + sum_t'(2 ** 14)) >>> 15);
          turned_down[sum_ant][1] <= operand_t'((sum_im + sum_t'(2 ** 14)) >>> 15);
        end
        OP_UP: begin
          turned_up[sum_ant][0][0] <= operand_t'((sum_re + sum_t'(2 ** 14)) >>> 15);
          turned_up[sum_ant][0][1] <= operand_t'((sum_im + sum_t'(2 ** 14)) >>> 15);
        end
        OP_OLD: begin
          turned_old[sum_ant][0][0] <= operand_t'((sum_re + sum_t'(2 ** 14)) >>> 15);
          turned_old[sum_ant][0][1] <= operand_t'((sum_im + sum_t'(2 ** 14)) >>> 15);
        end
        default: ;
      endcase
    end
    if (state == WALK_SLOPE_WAIT && turn_done) slope_phasor <= turn_phasor;
    if (state == WALK_CPE_WAIT && turn_done) cpe_phasor <= turn_phasor;
    if (state == WALK_WAIT_REF) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        neighbour[a] <= (a < NA) ? rd_data[bank][(32'(ref_entry)*NA+a)*ENTRY_W+:ENTRY_W] : '0;
        neighbour_prev[a] <= neighbour[a];
      end
    end
  end

  // one complex product per clock
  logic op_valid;
  operand_t op_a_re;
  operand_t op_a_im;
  operand_t op_b_re;
  operand_t op_b_im;
  op_e op_kind;
  logic [ANT_W-1:0] op_kind_ant;
  operand_t residual_re;
  operand_t residual_im;
  operand_t drift_re;
  operand_t drift_im;
  operand_t guess_re;
  operand_t guess_im;
  logic step_term;

  always_comb begin
    // neighbours turned towards the middle pilot by the symbol's own slope
    residual_re = operand_t'(fresh_prev[op_ant].re) -
                  ((turned_up[op_ant][2][0] + turned_down[op_ant][0]) >>> 1);
    residual_im = operand_t'(fresh_prev[op_ant].im) -
                  ((turned_up[op_ant][2][1] + turned_down[op_ant][1]) >>> 1);
    // the same pilot against the older pilot of its carrier turned by the advance
    drift_re = operand_t'(fresh_prev[op_ant].re) - turned_old[op_ant][1][0];
    drift_im = operand_t'(fresh_prev[op_ant].im) - turned_old[op_ant][1][1];
    // previous symbol at the pilot before, three quarters from its column below
    guess_re = operand_t'(neighbour_prev[op_ant].re) +
               ((operand_t'(neighbour[op_ant].re) - operand_t'(neighbour_prev[op_ant].re)) >>> 2);
    guess_im = operand_t'(neighbour_prev[op_ant].im) +
               ((operand_t'(neighbour[op_ant].im) - operand_t'(neighbour_prev[op_ant].im)) >>> 2);
    step_term = seen != '0 && column >= COL_W'(6);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else if (clear) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= state == WALK_OPS && (op == OP_CPE || (op == OP_SLOPE && seen != '0) ||
                                        (op == OP_STEP && step_term) || op == OP_DOWN ||
                                        op == OP_UP || op == OP_OLD || seen == 2'd2);
    end
  end

  always_ff @(posedge clk) begin
    op_kind <= op;
    op_kind_ant <= op_ant;
    unique case (op)
      OP_CPE: begin
        op_a_re <= operand_t'(fresh[op_ant].re);
        op_a_im <= operand_t'(fresh[op_ant].im);
        op_b_re <= operand_t'(stale[op_ant].re);
        op_b_im <= operand_t'(stale[op_ant].im);
      end
      OP_SLOPE: begin
        op_a_re <= operand_t'(fresh[op_ant].re);
        op_a_im <= operand_t'(fresh[op_ant].im);
        op_b_re <= operand_t'(fresh_prev[op_ant].re);
        op_b_im <= operand_t'(fresh_prev[op_ant].im);
      end
      OP_STEP: begin
        op_a_re <= operand_t'(fresh_prev[op_ant].re);
        op_a_im <= operand_t'(fresh_prev[op_ant].im);
        op_b_re <= guess_re;
        op_b_im <= guess_im;
      end
      OP_DOWN: begin
        op_a_re <= operand_t'(fresh[op_ant].re);
        op_a_im <= operand_t'(fresh[op_ant].im);
        op_b_re <= operand_t'(slope_phasor.re);
        op_b_im <= operand_t'(slope_phasor.im);
      end
      OP_UP: begin
        op_a_re <= operand_t'(fresh[op_ant].re);
        op_a_im <= operand_t'(fresh[op_ant].im);
        op_b_re <= operand_t'(slope_phasor.re);
        op_b_im <= -operand_t'(slope_phasor.im);
      end
      OP_OLD: begin
        op_a_re <= operand_t'(stale[op_ant].re);
        op_a_im <= operand_t'(stale[op_ant].im);
        op_b_re <= operand_t'(cpe_phasor.re);
        op_b_im <= -operand_t'(cpe_phasor.im);
      end
      OP_NOISE: begin
        op_a_re <= residual_re;
        op_a_im <= residual_im;
        op_b_re <= residual_re;
        op_b_im <= residual_im;
      end
      OP_TIME: begin
        op_a_re <= drift_re;
        op_a_im <= drift_im;
        op_b_re <= drift_re;
        op_b_im <= drift_im;
      end
      default: begin
        op_a_re <= operand_t'(fresh_prev[op_ant].re);
        op_a_im <= operand_t'(fresh_prev[op_ant].im);
        op_b_re <= operand_t'(fresh_prev[op_ant].re);
        op_b_im <= operand_t'(fresh_prev[op_ant].im);
      end
    endcase
  end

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

  // accumulators, each added in two halves
  acc_t cpe_re;
  acc_t cpe_im;
  acc_t slope_re;
  acc_t slope_im;
  acc_t step_re;
  acc_t step_im;
  acc_t [MAX_ANT-1:0] noise_sum;
  acc_t [MAX_ANT-1:0] time_sum;
  acc_t [MAX_ANT-1:0] signal_sum;
  logic acc_clear;

  assign acc_clear = clear || go;

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_cpe_re (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_CPE),
      .addend(sum_re),
      .sum   (cpe_re)
  );

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_cpe_im (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_CPE),
      .addend(sum_im),
      .sum   (cpe_im)
  );

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_slope_re (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_SLOPE),
      .addend(sum_re),
      .sum   (slope_re)
  );

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_slope_im (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_SLOPE),
      .addend(sum_im),
      .sum   (slope_im)
  );

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_step_re (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_STEP),
      .addend(sum_re),
      .sum   (step_re)
  );

  lgn_pilot_acc #(
      .IN_W (SUM_W),
      .ACC_W(ACC_W)
  ) u_step_im (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (acc_clear),
      .add   (sum_valid && sum_kind == OP_STEP),
      .addend(sum_im),
      .sum   (step_im)
  );

  for (genvar a = 0; a < MAX_ANT; a++) begin : g_power
    if (a < NA) begin : g_used
      lgn_pilot_acc #(
          .IN_W (SUM_W),
          .ACC_W(ACC_W)
      ) u_noise (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (acc_clear),
          .add   (sum_valid && sum_kind == OP_NOISE && 32'(sum_ant) == a),
          .addend(sum_re),
          .sum   (noise_sum[a])
      );

      lgn_pilot_acc #(
          .IN_W (SUM_W),
          .ACC_W(ACC_W)
      ) u_time (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (acc_clear),
          .add   (sum_valid && sum_kind == OP_TIME && 32'(sum_ant) == a),
          .addend(sum_re),
          .sum   (time_sum[a])
      );

      lgn_pilot_acc #(
          .IN_W (SUM_W),
          .ACC_W(ACC_W)
      ) u_signal (
          .clk   (clk),
          .rst_n (rst_n),
          .clear (acc_clear),
          .add   (sum_valid && sum_kind == OP_SIGNAL && 32'(sum_ant) == a),
          .addend(sum_re),
          .sum   (signal_sum[a])
      );
    end else begin : g_unused
      assign noise_sum[a]  = '0;
      assign time_sum[a]   = '0;
      assign signal_sum[a] = '0;
    end
  end

  // angles
  function automatic logic [POS_W-1:0] top_bit(logic [ACC_W-1:0] value);
    logic [POS_W-1:0] position;
    position = '0;
    for (int i = 0; i < ACC_W; i++) if (value[i]) position = POS_W'(i);
    return position;
  endfunction

  function automatic logic [ACC_W-1:0] magnitude_bits(acc_t value);
    return value[ACC_W-1] ? ~value : value;
  endfunction

  // the shift that leaves the larger part with 15 bits and a sign
  function automatic logic [POS_W-1:0] norm_shift(acc_t re, acc_t im);
    logic [POS_W-1:0] position;
    position = top_bit(magnitude_bits(re) | magnitude_bits(im));
    return (position > POS_W'(14)) ? position - POS_W'(14) : '0;
  endfunction

  // the sum is chosen and its shift found in one clock, and shifted in the next
  logic pick_valid;
  logic [1:0] pick_kind;
  acc_t pick_re;
  acc_t pick_im;
  logic [POS_W-1:0] pick_shift;

  logic angle_in_valid;
  cplx_t angle_in;
  logic [1:0] angle_in_kind;
  logic signed [ANGLE_W-1:0] angle_out;
  logic [1:0] angle_out_kind;
  logic signed [ANGLE_W-1:0] cpe_angle;
  logic signed [ANGLE_W-1:0] slope_angle;
  logic signed [ANGLE_W-1:0] step_angle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_kind <= '0;
      angle_in_valid <= 1'b0;
      angle_in_kind <= '0;
    end else if (clear) begin
      pick_valid <= 1'b0;
      pick_kind <= '0;
      angle_in_valid <= 1'b0;
      angle_in_kind <= '0;
    end else begin
      pick_valid <= state == WALK_ANGLES || state == WALK_SLOPE_ANGLE || state == WALK_CPE_ANGLE;
      pick_kind <= (state == WALK_SLOPE_ANGLE) ? 2'd1 : (state == WALK_CPE_ANGLE) ? 2'd0 : 2'd2;
      angle_in_valid <= pick_valid;
      angle_in_kind <= pick_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (state == WALK_SLOPE_ANGLE) begin
      pick_re <= slope_re;
      pick_im <= slope_im;
      pick_shift <= norm_shift(slope_re, slope_im);
    end else if (state == WALK_CPE_ANGLE) begin
      pick_re <= cpe_re;
      pick_im <= cpe_im;
      pick_shift <= norm_shift(cpe_re, cpe_im);
    end else begin
      pick_re <= step_re;
      pick_im <= step_im;
      pick_shift <= norm_shift(step_re, step_im);
    end
    angle_in.re <= DATA_W'(pick_re >>> pick_shift);
    angle_in.im <= DATA_W'(pick_im >>> pick_shift);
  end

  lgn_pilot_vector #(
      .USER_W(2)
  ) u_angle (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .start   (angle_in_valid),
      .in      (angle_in),
      .in_user (angle_in_kind),
      .done    (angle_out_valid),
      .angle   (angle_out),
      .out_user(angle_out_kind)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_count <= '0;
      cpe_angle   <= '0;
      slope_angle <= '0;
      step_angle  <= '0;
    end else if (clear || state == WALK_IDLE) begin
      angle_count <= '0;
    end else if (angle_out_valid) begin
      angle_count <= angle_count + 1'b1;
      unique case (angle_out_kind)
        2'd0: cpe_angle <= angle_out;
        2'd1: slope_angle <= angle_out;
        default: step_angle <= angle_out;
      endcase
    end
  end

  // phase advance per symbol and step against the prediction
  localparam int unsigned RATE_PRODUCT_W = ANGLE_W + RATE_SCALE_W;
  localparam int unsigned PREDICT_W = ANGLE_W + SPAN_W + 1;

  tag_t now;
  tag_t old_time;
  tag_t ref_time;
  span_t old_span;
  span_t ref_span;
  logic old_turned;
  logic ref_turned;
  logic signed [ANGLE_W-1:0] advance;
  logic signed [ANGLE_W-1:0] predicted;
  logic signed [ANGLE_W-1:0] ref_angle;
  logic signed [ANGLE_W+RATE_SCALE_W-8-1:0] rate_upper;
  logic signed [ANGLE_W+9-1:0] rate_lower;
  logic signed [RATE_PRODUCT_W-1:0] rate_product;
  rate_scale_t old_scale;
  logic signed [ANGLE_W-1:0] cpe_value;
  logic signed [ANGLE_W-1:0] step_value;
  logic signed [ANGLE_W-1:0] advance_value;

  assign now = tag_t'({1'b0, sym});

  // unit vectors of the slope and of the advance for the second pass
  assign turn_start = angle_out_valid && angle_out_kind != 2'd2;

  lgn_pilot_phasor u_turn_phasor (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .start (turn_start),
      .angle (angle_out),
      .done  (turn_done),
      .phasor(turn_phasor)
  );
  assign old_time = entry_time(book[bank], sym[1:0], !entry);
  assign ref_time = entry_time(book[bank], ref_phase, ref_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish <= '0;
    end else if (clear) begin
      finish <= '0;
    end else begin
      finish <= {
        finish[FINISH_STAGES-2:0], state == WALK_FINISH && angle_count == 2'd3 && finish == '0
      };
    end
  end

  always_ff @(posedge clk) begin
    old_span <= span_of(now, old_time);
    ref_span <= span_of(now, ref_time);
    old_turned <= behind_jump(book[bank], old_time, now);
    ref_turned <= behind_jump(book[bank], ref_time, now);

    advance <= cpe_angle - (old_turned ? book[bank].jump_angle : '0);
    predicted <= ANGLE_W'($signed({1'b0, ref_span}) * PREDICT_W'(book[bank].rate));
    ref_angle <= ref_turned ? book[bank].jump_angle : '0;

    old_scale <= rate_scale(old_span);
    rate_upper <= advance * $signed(old_scale[RATE_SCALE_W-1:8]);
    rate_lower <= advance * $signed({1'b0, old_scale[7:0]});
    rate_product <= (RATE_PRODUCT_W'(rate_upper) <<< 8) + RATE_PRODUCT_W'(rate_lower);
    step_value <= step_angle - predicted - ref_angle;
    advance_value <= step_angle - ref_angle;
  end

  assign cpe_value = ANGLE_W'(rate_product >>> 16);

  // noise and snr
  // log2 in 1/256, the leading one found in one clock and the fraction read in the next
  function automatic log_t log2_q8(logic [ACC_W-1:0] value, logic [POS_W-1:0] position);
    logic [3:0] fraction;
    fraction = 4'({value, 4'd0} >> position);
    return log_t'({position, 8'd0}) + log_t'(LOG2_TABLE[fraction]);
  endfunction

  // these stages settle while the angles are computed
  localparam int unsigned DB_W = LOG_W + 12;
  logic [MAX_ANT-1:0] signal_zero;
  logic [MAX_ANT-1:0] noise_zero;
  logic [MAX_ANT-1:0] time_zero;
  logic [MAX_ANT-1:0][POS_W-1:0] signal_top;
  logic [MAX_ANT-1:0][POS_W-1:0] noise_top;
  logic [MAX_ANT-1:0][POS_W-1:0] time_top;
  log_t [MAX_ANT-1:0] signal_log;
  log_t [MAX_ANT-1:0] noise_log;
  log_t [MAX_ANT-1:0] time_log;
  logic [MAX_ANT-1:0] use_time;
  logic [MAX_ANT-1:0] time_lower;
  logic by_time;
  logic [MAX_ANT-1:0] level_zero;
  logic [MAX_ANT-1:0] level_signal_zero;
  log_t [MAX_ANT-1:0] level_signal_log;
  log_t [MAX_ANT-1:0] level_log;
  log_t [MAX_ANT-1:0] ratio_log;
  logic [MAX_ANT-1:0] ratio_used;
  logic unbounded;
  log_t ratio_high;
  log_t ratio_gap;
  logic ratio_both;
  log_t combined_log;
  logic combined_none;
  logic combined_unbounded;
  logic signed [DB_W-1:0] snr_db;
  logic snr_none;
  logic snr_unbounded;
  logic [NVAR_W-1:0] snr_value;
  logic [MAX_ANT-1:0][NVAR_W-1:0] noise_value;

  always_comb begin
    for (int a = 0; a < MAX_ANT; a++) begin
      time_lower[a] = a >= NA || time_log[a] + log_t'(TIME_MARGIN_LOG2) < noise_log[a];
    end
    by_time = &time_lower;
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      signal_zero[a] <= a >= NA || signal_sum[a] == '0;
      noise_zero[a]  <= noise_sum[a] == '0;
      time_zero[a]   <= time_sum[a] == '0;
      signal_top[a]  <= top_bit(signal_sum[a]);
      noise_top[a]   <= top_bit(noise_sum[a]);
      time_top[a]    <= top_bit(time_sum[a]);
      signal_log[a]  <= log2_q8(signal_sum[a], signal_top[a]);
      noise_log[a]   <= log2_q8(noise_sum[a], noise_top[a]);
      time_log[a]    <= log2_q8(time_sum[a], time_top[a]) - log_t'(TIME_RESIDUAL_LOG2);
    end

    // The residual across time only where it is less than half the one across the
    // carriers, so that two estimates of plain noise do not bias the level low,
    // and on every antenna or none, so that the combining weights of the antennas
    // come from one kind of estimate.
    for (int a = 0; a < MAX_ANT; a++) begin
      use_time[a] <= by_time;
      level_zero[a] <= by_time ? time_zero[a] : noise_zero[a];
      level_log[a] <= by_time ? time_log[a] : noise_log[a];
      level_signal_zero[a] <= signal_zero[a];
      level_signal_log[a] <= signal_log[a];
    end

    unbounded <= |(~level_signal_zero & level_zero);
    for (int a = 0; a < MAX_ANT; a++) begin
      ratio_used[a] <= !level_signal_zero[a];
      ratio_log[a]  <= level_signal_log[a] - level_log[a];
    end

    // the antennas are combined as the sum of their ratios
    combined_none <= ratio_used == '0;
    combined_unbounded <= unbounded;
    ratio_both <= &ratio_used;
    if (!ratio_used[0] || (ratio_used[MAX_ANT-1] && ratio_log[MAX_ANT-1] > ratio_log[0])) begin
      ratio_high <= ratio_log[MAX_ANT-1];
      ratio_gap  <= ratio_log[MAX_ANT-1] - ratio_log[0];
    end else begin
      ratio_high <= ratio_log[0];
      ratio_gap  <= ratio_log[0] - ratio_log[MAX_ANT-1];
    end

    snr_none <= combined_none;
    snr_unbounded <= combined_unbounded;
    if (ratio_both && ratio_gap < log_t'(2048)) begin
      combined_log <= ratio_high + log_t'(LOG_ADD_TABLE[ratio_gap[10:5]]);
    end else begin
      combined_log <= ratio_high;
    end

    // signed throughout, so a ratio below the residual gain clamps to 0 dB
    snr_db <= (DB_W'(combined_log - log_t'(RESIDUAL_LOG2)) * $signed(
        DB_W'(DB_PER_LOG2)
    ) + $signed(
        DB_W'(128)
    )) >>> 8;

    if (snr_unbounded) snr_value <= '1;
    else if (snr_none || snr_db < 0) snr_value <= '0;
    else if (snr_db > DB_W'(2 ** NVAR_W - 1)) snr_value <= '1;
    else snr_value <= NVAR_W'(snr_db);
  end

  // reduce, scale and limit in clocks of their own
  localparam int unsigned NOISE_PRODUCT_W = 24 + NV_SCALE_W;
  logic [MAX_ANT-1:0][23:0] noise_reduced;
  logic [MAX_ANT-1:0][NV_SCALE_W-1:0] noise_factor;
  // the 24-bit value in two halves, each product narrow enough for one clock
  logic [MAX_ANT-1:0][3:0][20:0] noise_bytes;
  logic [MAX_ANT-1:0][23+NV_SCALE_W-8:0] noise_upper;
  logic [MAX_ANT-1:0][23+8:0] noise_lower;
  logic [MAX_ANT-1:0][NOISE_PRODUCT_W-1:0] noise_product;

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      noise_factor[a] <= use_time[a] ? time_noise_scale(
          log2n, sym[1:0] == '0
      ) : noise_scale(
          log2n, sym[1:0] == '0
      );
      if (use_time[a]) begin
        if ((time_sum[a] >>> 8) > acc_t'(2 ** 24 - 1)) noise_reduced[a] <= '1;
        else noise_reduced[a] <= 24'(time_sum[a] >>> 8);
      end else begin
        if ((noise_sum[a] >>> 8) > acc_t'(2 ** 24 - 1)) noise_reduced[a] <= '1;
        else noise_reduced[a] <= 24'(noise_sum[a] >>> 8);
      end
      noise_bytes[a][0] <= 21'(noise_reduced[a][11:0] * noise_factor[a][NV_SCALE_W-1:8]);
      noise_bytes[a][1] <= 21'(noise_reduced[a][23:12] * noise_factor[a][NV_SCALE_W-1:8]);
      noise_bytes[a][2] <= 21'(noise_reduced[a][11:0] * noise_factor[a][7:0]);
      noise_bytes[a][3] <= 21'(noise_reduced[a][23:12] * noise_factor[a][7:0]);
      noise_upper[a] <= ((23 + NV_SCALE_W - 7)'(noise_bytes[a][1]) << 12) +
          (23 + NV_SCALE_W - 7)'(noise_bytes[a][0]);
      noise_lower[a] <= (32'(noise_bytes[a][3]) << 12) + 32'(noise_bytes[a][2]);
      noise_product[a] <= (NOISE_PRODUCT_W'(noise_upper[a]) << 8) + NOISE_PRODUCT_W'(noise_lower[a]);
      if (a >= NA) noise_value[a] <= '0;
      else if ((noise_product[a] >> 16) > NOISE_PRODUCT_W'(2 ** NVAR_W - 1)) noise_value[a] <= '1;
      else noise_value[a] <= NVAR_W'(noise_product[a] >> 16);
    end
  end

  // quality mark
  localparam logic [NVAR_W-1:0] SNR_DROP = NVAR_W'(15 * 256);
  localparam logic [NVAR_W-1:0] SNR_CAP = NVAR_W'(12 * 256);

  logic low;
  logic [ANGLE_W:0] step_size;
  logic jump;
  logic misplaced;
  logic good;

  // history of earlier reports
  logic [NVAR_W-1:0] snr_recent;
  logic [NVAR_W-1:0] drop_base;
  logic [NVAR_W-1:0] drop_cap;
  logic [NVAR_W-1:0] drop_level;
  logic signed [NVAR_W:0] snr_error;
  logic [ANGLE_W-1:0] step_spread;
  logic [ANGLE_W+2:0] jump_limit;
  logic [ANGLE_W:0] step_magnitude;
  logic signed [ANGLE_W+1:0] spread_error;
  logic signed [ANGLE_W-1:0] slope_ref;
  logic slope_known;
  logic signed [ANGLE_W-1:0] slope_shift;
  logic [ANGLE_W:0] shift_size;

  always_ff @(posedge clk) begin
    drop_base <= (snr_recent > SNR_DROP) ? snr_recent - SNR_DROP : '0;
    if (snr_low == '0) drop_cap <= '0;
    else if (snr_low > ~SNR_CAP) drop_cap <= '1;
    else drop_cap <= snr_low + SNR_CAP;
    drop_level <= (drop_base < drop_cap) ? drop_base : drop_cap;
    snr_error <= $signed({1'b0, snr_value}) - $signed({1'b0, snr_recent});
    step_magnitude <= step_size;
    spread_error <= $signed({1'b0, step_magnitude}) - $signed({2'b0, step_spread});
    jump_limit <= ({3'b0, step_spread} << 3) > (ANGLE_W + 3)'(phase_jump) ?
        {3'b0, step_spread} << 3 : (ANGLE_W + 3)'(phase_jump);
    slope_shift <= slope_angle - slope_ref;
  end

  always_comb begin
    low = snr_value < snr_low || (sym != '0 && snr_value < drop_level);
    step_size = step_value[ANGLE_W-1] ? -(ANGLE_W + 1)'(step_value) : (ANGLE_W + 1)'(step_value);
    shift_size = slope_shift[ANGLE_W-1] ? -(ANGLE_W + 1)'(slope_shift) :
        (ANGLE_W + 1)'(slope_shift);
    jump = sym != '0 && !low && (ANGLE_W + 3)'(step_size) > jump_limit;
    misplaced = sym != '0 && slope_known && !low && shift_size > (ANGLE_W + 1)'(phase_jump);
    good = !low && !jump && !misplaced;
  end

  // A window slip turns the phase slope across the pilots, so the slope is held from the last
  // good symbol and a symbol that has moved away from it is marked bad. The common-phase step
  // limit rises to eight times the mean step of the frame's good symbols, because a fast fade
  // turns the common phase by more than the register's limit from one symbol to the next.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_recent  <= '0;
      step_spread <= '0;
      slope_ref   <= '0;
      slope_known <= 1'b0;
    end else if (clear) begin
      snr_recent  <= '0;
      step_spread <= '0;
      slope_known <= 1'b0;
    end else if (finish[FINISH_STAGES-1]) begin
      if (sym == '0) begin
        snr_recent <= snr_value;
      end else if (snr_value >= snr_low) begin
        snr_recent <= NVAR_W'($signed({1'b0, snr_recent}) + (snr_error >>> 2));
      end

      // the mean rises quickly and falls slowly, because a fade that rests for a few symbols
      // does not make the next fast one a jump
      if (sym == '0) begin
        step_spread <= '0;
      end else if (good && !spread_error[ANGLE_W+1]) begin
        step_spread <= ANGLE_W'($signed({2'b0, step_spread}) + (spread_error >>> 1));
      end else if (good) begin
        step_spread <= ANGLE_W'($signed({2'b0, step_spread}) + (spread_error >>> 4));
      end

      if (sym == '0 || !slope_known) begin
        slope_ref   <= slope_angle;
        slope_known <= !low;
      end else if (good) begin
        slope_ref <= slope_angle;
      end
    end
  end

  // report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
      report <= '0;
      report_bank <= 1'b0;
      report_entry <= 1'b0;
      report_step <= '0;
      report_advance <= '0;
      report_advance_ok <= 1'b0;
      report_log2n <= '0;
      report_final <= 1'b0;
    end else if (clear) begin
      report_valid <= 1'b0;
    end else begin
      report_valid <= finish[FINISH_STAGES-1];
      if (finish[FINISH_STAGES-1]) begin
        report <= '0;
        report.sym <= sym;
        report.slot <= slot;
        report.bad <= !good;
        report.jump <= jump;
        report.cpe <= cpe_value;
        report.slope <= slope_angle;
        report.snr <= snr_value;
        report.noise_var <= noise_value;
        report_bank <= bank;
        report_entry <= entry;
        report_step <= step_value;
        // the advance since the previous symbol, less any jump, for held pilots
        report_advance <= jump ? advance_value - step_value : advance_value;
        report_advance_ok <= ref_span == span_t'(1) && !low && !misplaced;
        report_log2n <= log2n;
        report_final <= final_window;
      end
    end
  end

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready);
  a_queue_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == WALK_IDLE && queue_count != '0 && !clear |=> state == WALK_READ);
  a_report_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |=> !report_valid);
`endif

endmodule
