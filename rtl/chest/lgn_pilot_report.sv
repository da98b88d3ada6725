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

    input logic               start,
    input logic               start_bank,
    input logic [  SYM_W-1:0] start_sym,
    input logic [ SLOT_W-1:0] start_slot,
    input logic [LOG2N_W-1:0] start_log2n,

    output logic                                                        rd_valid,
    output logic                                                        rd_bank,
    output logic [$clog2(CFG.n_max / 4)-1:0]                            rd_addr,
    input  logic                                                        rd_grant,
    input  logic [                      1:0][2*CFG.num_ant*ENTRY_W-1:0] rd_data,

    output logic          report_valid,
    output pilot_report_t report
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned LOG2_NMAX = $clog2(CFG.n_max);
  localparam int unsigned COL_W = LOG2_NMAX - 1;
  localparam int unsigned ADDR_W = LOG2_NMAX - 2;
  localparam int unsigned ANT_W = $clog2(MAX_ANT);
  localparam int unsigned ACC_W = 44;
  localparam int unsigned OPERAND_W = CH_W + 1;
  localparam int unsigned PROD_W = 2 * OPERAND_W + 1;
  localparam int unsigned POS_W = $clog2(ACC_W);
  localparam int unsigned LOG_W = 16;

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [LOG_W-1:0] log_t;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_WAIT,
    WALK_OPS,
    WALK_DRAIN,
    WALK_ANGLES,
    WALK_FINISH
  } walk_state_e;

  typedef enum logic [1:0] {
    OP_CPE,
    OP_SLOPE,
    OP_NOISE,
    OP_SIGNAL
  } op_e;

  walk_state_e state;
  logic bank;
  logic [SYM_W-1:0] sym;
  logic [SLOT_W-1:0] slot;
  logic [LOG2N_W-1:0] log2n;
  logic [COL_W-1:0] column;
  logic [COL_W-1:0] last_column;
  logic [1:0] seen;
  logic [ANT_W-1:0] op_ant;
  op_e op;
  logic op_last;
  logic [3:0] drain;
  logic [1:0] angle_count;

  assign last_column = COL_W'(((CARRIER_W + 1)'(1) << log2n) >> 2) - COL_W'(4) + COL_W'(sym[1:0]);
  assign op_last = op == OP_SIGNAL && 32'(op_ant) == NA - 1;

  // a start that meets a walk in progress waits in one entry
  logic pending;
  logic pending_bank;
  logic [SYM_W-1:0] pending_sym;
  logic [SLOT_W-1:0] pending_slot;
  logic [LOG2N_W-1:0] pending_log2n;
  logic go;
  logic go_bank;
  logic [SYM_W-1:0] go_sym;
  logic [SLOT_W-1:0] go_slot;
  logic [LOG2N_W-1:0] go_log2n;

  always_comb begin
    go = state == WALK_IDLE && (pending || start);
    go_bank = pending ? pending_bank : start_bank;
    go_sym = pending ? pending_sym : start_sym;
    go_slot = pending ? pending_slot : start_slot;
    go_log2n = pending ? pending_log2n : start_log2n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (clear) begin
      pending <= 1'b0;
    end else if (start && !(go && !pending)) begin
      pending <= 1'b1;
    end else if (go) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start && !(go && !pending)) begin
      pending_bank  <= start_bank;
      pending_sym   <= start_sym;
      pending_slot  <= start_slot;
      pending_log2n <= start_log2n;
    end
  end

  // column values
  chan_t [MAX_ANT-1:0] fresh;
  chan_t [MAX_ANT-1:0] stale;
  chan_t [MAX_ANT-1:0] fresh_prev;
  chan_t [MAX_ANT-1:0] fresh_prev2;

  assign rd_valid = state == WALK_READ;
  assign rd_bank  = bank;
  assign rd_addr  = ADDR_W'(column);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
      bank <= 1'b0;
      sym <= '0;
      slot <= '0;
      log2n <= '0;
      column <= '0;
      seen <= '0;
      op_ant <= '0;
      op <= OP_CPE;
      drain <= '0;
    end else if (clear) begin
      state <= WALK_IDLE;
      seen <= '0;
      op_ant <= '0;
      op <= OP_CPE;
    end else begin
      unique case (state)
        WALK_IDLE: begin
          if (go) begin
            state <= WALK_READ;
            bank <= go_bank;
            sym <= go_sym;
            slot <= go_slot;
            log2n <= go_log2n;
            column <= (go_sym[1:0] == '0) ? COL_W'(4) : COL_W'(go_sym[1:0]);
            seen <= '0;
          end
        end
        WALK_READ: begin
          if (column > last_column) begin
            state <= WALK_DRAIN;
            drain <= '0;
          end else if (rd_grant) begin
            state <= WALK_WAIT;
          end
        end
        WALK_WAIT: begin
          state <= WALK_OPS;
          op <= OP_CPE;
          op_ant <= '0;
        end
        WALK_OPS: begin
          if (op_last) begin
            state  <= WALK_READ;
            column <= column + COL_W'(4);
            if (seen != 2'd2) seen <= seen + 1'b1;
          end else if (op == OP_SIGNAL) begin
            op <= OP_CPE;
            op_ant <= op_ant + 1'b1;
          end else begin
            op <= op_e'(op + 1'b1);
          end
        end
        WALK_DRAIN: begin
          drain <= drain + 1'b1;
          if (drain == 4'd3) begin
            state <= WALK_ANGLES;
            drain <= '0;
          end
        end
        WALK_ANGLES: begin
          drain <= drain + 1'b1;
          if (drain == 4'd1) state <= WALK_FINISH;
        end
        WALK_FINISH: begin
          if (angle_count == 2'd2) state <= WALK_IDLE;
        end
        default: state <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == WALK_WAIT) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        if (a < NA) begin
          fresh[a] <= rd_data[bank][(32'(sym[2])*NA+a)*ENTRY_W+:ENTRY_W];
          stale[a] <= rd_data[bank][(32'(!sym[2])*NA+a)*ENTRY_W+:ENTRY_W];
        end else begin
          fresh[a] <= '0;
          stale[a] <= '0;
        end
        fresh_prev[a]  <= fresh[a];
        fresh_prev2[a] <= fresh_prev[a];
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

  always_comb begin
    residual_re = operand_t'(fresh_prev[op_ant].re) -
                  ((operand_t'(fresh_prev2[op_ant].re) + operand_t'(fresh[op_ant].re)) >>> 1);
    residual_im = operand_t'(fresh_prev[op_ant].im) -
                  ((operand_t'(fresh_prev2[op_ant].im) + operand_t'(fresh[op_ant].im)) >>> 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else if (clear) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= state == WALK_OPS &&
                  (op == OP_CPE || (op == OP_SLOPE && seen != '0) || seen == 2'd2);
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
      OP_NOISE: begin
        op_a_re <= residual_re;
        op_a_im <= residual_im;
        op_b_re <= residual_re;
        op_b_im <= residual_im;
      end
      default: begin
        op_a_re <= operand_t'(fresh_prev[op_ant].re);
        op_a_im <= operand_t'(fresh_prev[op_ant].im);
        op_b_re <= operand_t'(fresh_prev[op_ant].re);
        op_b_im <= operand_t'(fresh_prev[op_ant].im);
      end
    endcase
  end

  // a times conj(b)
  logic mult_valid;
  op_e mult_kind;
  logic [ANT_W-1:0] mult_ant;
  prod_t [3:0] partial;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_valid <= 1'b0;
    end else if (clear) begin
      mult_valid <= 1'b0;
    end else begin
      mult_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    mult_kind  <= op_kind;
    mult_ant   <= op_kind_ant;
    partial[0] <= prod_t'(op_a_re) * prod_t'(op_b_re);
    partial[1] <= prod_t'(op_a_im) * prod_t'(op_b_im);
    partial[2] <= prod_t'(op_a_im) * prod_t'(op_b_re);
    partial[3] <= prod_t'(op_a_re) * prod_t'(op_b_im);
  end

  // accumulators
  acc_t cpe_re;
  acc_t cpe_im;
  acc_t slope_re;
  acc_t slope_im;
  acc_t [MAX_ANT-1:0] noise_sum;
  acc_t [MAX_ANT-1:0] signal_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpe_re <= '0;
      cpe_im <= '0;
      slope_re <= '0;
      slope_im <= '0;
      noise_sum <= '0;
      signal_sum <= '0;
    end else if (clear || go) begin
      cpe_re <= '0;
      cpe_im <= '0;
      slope_re <= '0;
      slope_im <= '0;
      noise_sum <= '0;
      signal_sum <= '0;
    end else if (mult_valid) begin
      unique case (mult_kind)
        OP_CPE: begin
          cpe_re <= cpe_re + acc_t'(partial[0]) + acc_t'(partial[1]);
          cpe_im <= cpe_im + acc_t'(partial[2]) - acc_t'(partial[3]);
        end
        OP_SLOPE: begin
          slope_re <= slope_re + acc_t'(partial[0]) + acc_t'(partial[1]);
          slope_im <= slope_im + acc_t'(partial[2]) - acc_t'(partial[3]);
        end
        OP_NOISE:
        noise_sum[mult_ant] <= noise_sum[mult_ant] + acc_t'(partial[0]) + acc_t'(partial[1]);
        default:
        signal_sum[mult_ant] <= signal_sum[mult_ant] + acc_t'(partial[0]) + acc_t'(partial[1]);
      endcase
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

  function automatic cplx_t normalize(acc_t re, acc_t im);
    logic [POS_W-1:0] position;
    logic [POS_W-1:0] shift;
    cplx_t result;
    position = top_bit(magnitude_bits(re) | magnitude_bits(im));
    shift = (position > POS_W'(14)) ? position - POS_W'(14) : '0;
    result.re = DATA_W'(re >>> shift);
    result.im = DATA_W'(im >>> shift);
    return result;
  endfunction

  cplx_t unused_vector;
  logic angle_in_valid;
  cplx_t angle_in;
  logic angle_in_slope;
  logic angle_out_valid;
  logic signed [ANGLE_W-1:0] angle_out;
  logic angle_out_slope;
  logic signed [ANGLE_W-1:0] cpe_angle;

  // the old pilots are four symbols back, or the preamble seed for the first symbols
  localparam int unsigned CPE_PRODUCT_W = ANGLE_W + 18;
  logic signed [17:0] cpe_scale;

  always_comb begin
    if (sym > SYM_W'(3)) begin
      cpe_scale = 18'sd16384;
    end else begin
      unique case (sym[1:0])
        2'd0: cpe_scale = 18'sd65536;
        2'd1: cpe_scale = 18'sd32768;
        2'd2: cpe_scale = 18'sd21845;
        default: cpe_scale = 18'sd16384;
      endcase
    end
  end
  logic signed [ANGLE_W-1:0] slope_angle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_in_valid <= 1'b0;
      angle_in_slope <= 1'b0;
    end else if (clear) begin
      angle_in_valid <= 1'b0;
      angle_in_slope <= 1'b0;
    end else begin
      angle_in_valid <= state == WALK_ANGLES;
      angle_in_slope <= drain != '0;
    end
  end

  always_ff @(posedge clk) begin
    angle_in <= (drain != '0) ? normalize(slope_re, slope_im) : normalize(cpe_re, cpe_im);
  end

  lgn_cordic #(
      .VECTOR(1'b1),
      .USER_W(1)
  ) u_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (angle_in_valid),
      .in       (angle_in),
      .in_angle ('0),
      .in_user  (angle_in_slope),
      .out_valid(angle_out_valid),
      .out      (unused_vector),
      .out_angle(angle_out),
      .out_user (angle_out_slope)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_count <= '0;
      cpe_angle   <= '0;
      slope_angle <= '0;
    end else if (clear || state == WALK_IDLE) begin
      angle_count <= '0;
    end else if (angle_out_valid) begin
      angle_count <= angle_count + 1'b1;
      if (angle_out_slope) slope_angle <= angle_out;
      else cpe_angle <= ANGLE_W'((CPE_PRODUCT_W'(angle_out) * CPE_PRODUCT_W'(cpe_scale)) >>> 16);
    end
  end

  // noise and snr
  function automatic log_t log2_q8(logic [ACC_W-1:0] value);
    logic [POS_W-1:0] position;
    logic [3:0] fraction;
    position = top_bit(value);
    fraction = 4'({value, 4'd0} >> position);
    return log_t'({position, 8'd0}) + log_t'(LOG2_TABLE[fraction]);
  endfunction

  // these stages settle while the angles are computed
  logic [ACC_W-1:0] noise_total;
  logic [ACC_W-1:0] signal_total;
  log_t noise_log;
  log_t signal_log;
  log_t snr_log;
  logic signed [LOG_W+11:0] snr_db;
  logic [NVAR_W-1:0] snr_value;
  logic [MAX_ANT-1:0][NVAR_W-1:0] noise_value;

  always_ff @(posedge clk) begin
    noise_total  <= '0;
    signal_total <= '0;
    if (NA > 1) begin
      noise_total  <= noise_sum[0] + noise_sum[NA-1];
      signal_total <= signal_sum[0] + signal_sum[NA-1];
    end else begin
      noise_total  <= noise_sum[0];
      signal_total <= signal_sum[0];
    end
    noise_log  <= log2_q8(noise_total);
    signal_log <= log2_q8(signal_total);
  end

  always_comb begin
    snr_log = signal_log - noise_log - log_t'(RESIDUAL_LOG2);
    snr_db  = ((LOG_W + 12)'(snr_log) * (LOG_W + 12)'(DB_PER_LOG2) + (LOG_W + 12)'(128)) >>> 8;
    if (noise_total == '0) snr_value = '1;
    else if (signal_total == '0 || snr_db < 0) snr_value = '0;
    else if (snr_db > (LOG_W + 12)'(2 ** NVAR_W - 1)) snr_value = '1;
    else snr_value = NVAR_W'(snr_db);
  end

  logic [MAX_ANT-1:0][23:0] noise_reduced;

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      logic [ 24+NV_SCALE_W-1:0] product;
      logic [24+NV_SCALE_W-17:0] scaled;
      if ((noise_sum[a] >>> 8) > acc_t'(2 ** 24 - 1)) noise_reduced[a] <= '1;
      else noise_reduced[a] <= 24'(noise_sum[a] >>> 8);
      product = (24 + NV_SCALE_W)'(noise_reduced[a]) *
          (24 + NV_SCALE_W)'(noise_scale(log2n, sym[1:0] == '0));
      scaled = (24 + NV_SCALE_W - 16)'(product >> 16);
      noise_value[a] <= (a < NA) ? ((scaled > (24 + NV_SCALE_W - 16)'(2 ** NVAR_W - 1)) ?
                                    '1 : NVAR_W'(scaled)) : '0;
    end
  end

  // report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
      report <= '0;
    end else if (clear) begin
      report_valid <= 1'b0;
    end else begin
      report_valid <= state == WALK_FINISH && angle_count == 2'd2;
      if (state == WALK_FINISH && angle_count == 2'd2) begin
        report <= '0;
        report.sym <= sym;
        report.slot <= slot;
        report.bad <= 1'b0;
        report.cpe <= cpe_angle;
        report.slope <= slope_angle;
        report.snr <= snr_value;
        report.noise_var <= noise_value;
      end
    end
  end

  // checks
  assert property (@(posedge clk) disable iff (!rst_n) start && pending |-> go);
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |=> !report_valid);

endmodule
