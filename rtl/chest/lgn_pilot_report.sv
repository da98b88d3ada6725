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
    input  logic [                      1:0][              MAX_ANT-1:0] bank_off,

    input book_t [1:0] book,
    input logic [NUM_SLOTS-1:0][MAX_ANT-1:0] slot_gap,

    output logic                        report_valid,
    output pilot_report_t               report,
    output logic                        report_bank,
    output logic                        report_entry,
    output logic signed   [ANGLE_W-1:0] report_step,
    output logic signed   [ANGLE_W-1:0] report_advance,
    output logic                        report_advance_ok,
    output logic                        report_level_ok,
    output logic                        report_kept,
    output level_t                      report_level,
    output level_t                      report_residual,
    output logic          [LOG2N_W-1:0] report_log2n,
    output logic                        report_final
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned LOG2_NMAX = $clog2(CFG.n_max);
  localparam int unsigned COL_W = LOG2_NMAX - 1;
  localparam int unsigned ADDR_W = LOG2_NMAX - 2;
  localparam int unsigned ANT_W = $clog2(MAX_ANT);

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
  report_op_e op;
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
  // that holds its slot until its report is in, so one entry per slot leaves one to spare.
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

  logic sum_valid;
  report_op_e sum_kind;
  logic [ANT_W-1:0] sum_ant;
  report_sum_t sum_re;
  report_sum_t sum_im;
  logic turn_start;
  logic turn_done;
  cplx_t turn_phasor;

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
            op <= report_op_e'(op + 1'b1);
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

  // operands and their complex product
  logic op_valid;
  report_op_e op_kind;
  logic [ANT_W-1:0] op_kind_ant;
  report_operand_t op_a_re;
  report_operand_t op_a_im;
  report_operand_t op_b_re;
  report_operand_t op_b_im;

  lgn_pilot_operands #(
      .CFG(CFG)
  ) u_operands (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .load_column      (state == WALK_WAIT),
      .load_ref         (state == WALK_WAIT_REF),
      .column_data      (rd_data[bank]),
      .entry            (entry),
      .ref_entry        (ref_entry),
      .sum_valid        (sum_valid),
      .sum_kind         (sum_kind),
      .sum_ant          (sum_ant),
      .sum_re           (sum_re),
      .sum_im           (sum_im),
      .take_slope_phasor(state == WALK_SLOPE_WAIT),
      .take_cpe_phasor  (state == WALK_CPE_WAIT),
      .turn_done        (turn_done),
      .turn_phasor      (turn_phasor),
      .issue            (state == WALK_OPS),
      .op               (op),
      .op_ant           (op_ant),
      .seen             (seen),
      .step_column      (column >= COL_W'(6)),
      .op_valid         (op_valid),
      .op_kind          (op_kind),
      .op_kind_ant      (op_kind_ant),
      .op_a_re          (op_a_re),
      .op_a_im          (op_a_im),
      .op_b_re          (op_b_re),
      .op_b_im          (op_b_im)
  );

  lgn_pilot_product u_product (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .op_valid   (op_valid),
      .op_kind    (op_kind),
      .op_kind_ant(op_kind_ant),
      .op_a_re    (op_a_re),
      .op_a_im    (op_a_im),
      .op_b_re    (op_b_re),
      .op_b_im    (op_b_im),
      .sum_valid  (sum_valid),
      .sum_kind   (sum_kind),
      .sum_ant    (sum_ant),
      .sum_re     (sum_re),
      .sum_im     (sum_im)
  );

  // sums
  report_acc_t cpe_re;
  report_acc_t cpe_im;
  report_acc_t slope_re;
  report_acc_t slope_im;
  report_acc_t step_re;
  report_acc_t step_im;
  report_acc_t [MAX_ANT-1:0] noise_sum;
  report_acc_t [MAX_ANT-1:0] time_sum;
  report_acc_t [MAX_ANT-1:0] signal_sum;

  lgn_pilot_sums #(
      .CFG(CFG)
  ) u_sums (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (go),
      .sum_valid (sum_valid),
      .sum_kind  (sum_kind),
      .sum_ant   (sum_ant),
      .sum_re    (sum_re),
      .sum_im    (sum_im),
      .cpe_re    (cpe_re),
      .cpe_im    (cpe_im),
      .slope_re  (slope_re),
      .slope_im  (slope_im),
      .step_re   (step_re),
      .step_im   (step_im),
      .noise_sum (noise_sum),
      .time_sum  (time_sum),
      .signal_sum(signal_sum)
  );

  // angles
  logic signed [ANGLE_W-1:0] angle_out;
  logic [1:0] angle_out_kind;
  logic signed [ANGLE_W-1:0] cpe_angle;
  logic signed [ANGLE_W-1:0] slope_angle;
  logic signed [ANGLE_W-1:0] step_angle;

  lgn_pilot_angles u_angles (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .idle           (state == WALK_IDLE),
      .take_cpe       (state == WALK_CPE_ANGLE),
      .take_slope     (state == WALK_SLOPE_ANGLE),
      .take_step      (state == WALK_ANGLES),
      .cpe_re         (cpe_re),
      .cpe_im         (cpe_im),
      .slope_re       (slope_re),
      .slope_im       (slope_im),
      .step_re        (step_re),
      .step_im        (step_im),
      .angle_out_valid(angle_out_valid),
      .angle_out      (angle_out),
      .angle_out_kind (angle_out_kind),
      .angle_count    (angle_count),
      .cpe_angle      (cpe_angle),
      .slope_angle    (slope_angle),
      .step_angle     (step_angle)
  );

  // phase advance per symbol and step against the prediction
  localparam int unsigned RATE_PRODUCT_W = ANGLE_W + RATE_SCALE_W;
  localparam int unsigned PREDICT_W = ANGLE_W + SPAN_W + 1;

  tag_t now;
  tag_t old_time;
  tag_t ref_time;
  span_t old_span;
  span_t ref_span;
  logic old_turned;
  logic old_seed;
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
    old_seed <= kept_out(book[bank], sym[1:0], !entry, sym != '0);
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

  // common phase advance over four periods as a level, 2 L(abs(cpe)) - 5810; it
  // settles while the second pass runs
  localparam int unsigned CPE_MAG_W = ANGLE_W + 1;
  localparam int unsigned CPE_TOP_W = $clog2(CPE_MAG_W);
  localparam int signed ROTATION_OFFSET = 5810;

  function automatic logic [CPE_TOP_W-1:0] leading_one(logic [CPE_MAG_W-1:0] value);
    logic [CPE_TOP_W-1:0] position;
    position = '0;
    for (int i = 0; i < CPE_MAG_W; i++) if (value[i]) position = CPE_TOP_W'(i);
    return position;
  endfunction

  logic [CPE_MAG_W-1:0] cpe_magnitude;
  logic [CPE_TOP_W-1:0] cpe_top;
  level_t cpe_log;
  level_t rotation_level;

  always_ff @(posedge clk) begin
    cpe_magnitude <= cpe_value < 0 ? CPE_MAG_W'(-CPE_MAG_W'(cpe_value)) : CPE_MAG_W'(cpe_value);
    cpe_top <= leading_one(cpe_magnitude);
    cpe_log <= level_t'({cpe_top, 8'd0}) + level_t'(LOG2_TABLE[4'({cpe_magnitude, 4'd0}>>cpe_top)]);
    rotation_level <= (cpe_log <<< 1) - level_t'(ROTATION_OFFSET);
  end

  // noise and snr
  logic [NVAR_W-1:0] snr_value;
  logic [MAX_ANT-1:0] carries;
  logic [MAX_ANT-1:0] present;
  logic [MAX_ANT-1:0][NVAR_W-1:0] noise_value;
  logic time_level_ok;
  level_t time_level;

  lgn_pilot_level #(
      .CFG(CFG)
  ) u_level (
      .clk          (clk),
      .rst_n        (rst_n),
      .log2n        (log2n),
      .phase_zero   (sym[1:0] == '0),
      .ant_off      (bank_off[bank]),
      .noise_sum    (noise_sum),
      .time_sum     (time_sum),
      .signal_sum   (signal_sum),
      .curve_level  (book[bank].curve_level),
      .snr_value    (snr_value),
      .carries      (carries),
      .present      (present),
      .noise_value  (noise_value),
      .time_level_ok(time_level_ok),
      .time_level   (time_level)
  );

  // missing samples on every antenna that carries signal
  logic [MAX_ANT-1:0] gap_flags;
  logic lost;
  logic kept;
  logic [1:0] signaling_lost;
  logic gap_mark;

  assign gap_flags = slot_gap[slot];
  assign lost = carries != '0 && (carries & ~gap_flags) == '0;
  // The gap lowers the gapped antenna's own pilot level, often by more than the 12 dB of
  // carrying signal, so pilots are kept out for a gap on any antenna with pilot power.
  assign kept = (present & gap_flags) != '0;
  assign gap_mark = lost || (sym >= SYM_W'(1) && sym <= SYM_W'(3) && signaling_lost[bank]);

  // data symbols 1 to 3 hold the signaling symbol's pilots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signaling_lost <= '0;
    end else if (clear) begin
      signaling_lost <= '0;
    end else if (finish[FINISH_STAGES-1] && sym == '0) begin
      signaling_lost[bank] <= lost;
    end
  end

  // quality mark
  logic low;
  logic gapped;
  logic jump;
  logic misplaced;
  logic good;

  lgn_pilot_mark u_mark (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .snr_low    (snr_low),
      .phase_jump (phase_jump),
      .first      (sym == '0),
      .update     (finish[FINISH_STAGES-1]),
      .snr_value  (snr_value),
      .step_value (step_value),
      .slope_angle(slope_angle),
      .lost       (gap_mark),
      .low        (low),
      .gapped     (gapped),
      .jump       (jump),
      .misplaced  (misplaced),
      .good       (good)
  );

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
      report_level_ok <= 1'b0;
      report_kept <= 1'b0;
      report_level <= '0;
      report_residual <= '0;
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
        for (int a = 0; a < MAX_ANT; a++) begin
          report.noise_var[a] <= gap_flags[a] && !lost ? '1 : noise_value[a];
        end
        report_bank <= bank;
        report_entry <= entry;
        report_step <= step_value;
        // the advance since the previous symbol, less any jump, for held pilots
        report_advance <= jump ? advance_value - step_value : advance_value;
        report_advance_ok <= ref_span == span_t'(1) && !low && !gapped && !misplaced && !kept;
        report_log2n <= log2n;
        report_final <= final_window;
        report_kept <= kept;
        // a good symbol four periods after a pilot of its own, with no jump between
        report_level_ok <= good && !kept && time_level_ok && old_span == span_t'(4) && !old_seed &&
            !old_turned;
        report_level <= rotation_level > time_level ? rotation_level : time_level;
        report_residual <= time_level;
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
