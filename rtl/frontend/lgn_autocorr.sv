module lgn_autocorr
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type pair_t = lgn_pkg::pair_t,
    localparam int unsigned ACC_W = 2 * CFG.in_w + log2_n_max(CFG) + 1,
    localparam int unsigned NORM_W = 18,
    localparam int unsigned SQ_W = 2 * NORM_W,
    localparam int unsigned EHALF_W = NORM_W - 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic        [LOG2N_W-1:0] log2n,
    input  logic        [        7:0] threshold,
    input  logic        [        3:0] limit_shift,
    input  logic                      blank,
    input  logic                      tap_valid,
    // gain tags and the bits above IN_W are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  pair_t                     tap_cur,
    input  pair_t                     tap_half,
    input  pair_t                     tap_full,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ SIDX_W-1:0] tap_sidx,
    input  logic        [LOG2N_W-1:0] tap_log2n,
    output logic                      metric_valid,
    output logic                      metric_above,
    output logic                      metric_full,
    output logic                      metric_blank,
    output logic signed [  ACC_W-1:0] metric_re,
    output logic signed [  ACC_W-1:0] metric_im,
    output logic        [ SIDX_W-1:0] metric_sidx,
    output logic                      halves_valid,
    output logic        [   SQ_W-1:0] halves_power,
    output logic        [EHALF_W-1:0] halves_r1,
    output logic        [EHALF_W-1:0] halves_r2,
    output logic        [ SIDX_W-1:0] halves_sidx
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned IN_W = CFG.in_w;
  localparam int unsigned PROD_W = 2 * IN_W + 1;
  localparam int unsigned TERM_W = PROD_W + 1;
  localparam int unsigned FILL_W = log2_n_max(CFG) + 2;
  localparam int unsigned SHIFT_BITS = $clog2(ACC_W);
  localparam int unsigned CMP_W = SQ_W + 16 + 1;
  localparam int unsigned NUM_STEPS = 5;
  localparam int unsigned BLOCK_W = 5;
  localparam int unsigned LEVEL_INDEX_W = 6;
  localparam int unsigned LEVEL_ENTRIES = 1 << LEVEL_INDEX_W;
  localparam int unsigned INDEX_SPAN_W = BLOCK_W + LEVEL_INDEX_W;
  localparam int unsigned POWER_W = 2 * IN_W + 1;
  localparam int unsigned ENERGY_W = POWER_W + BLOCK_W;
  localparam int unsigned EXCESS_W = 8;
  localparam int unsigned WIDE_W = IN_W + 8;
  localparam int LEVEL_BASE = 2 * (IN_W - 1) + BLOCK_W + $clog2(NA);
  localparam int SHIFT_LOW = -8;
  localparam int SHIFT_HIGH = 7;

  typedef enum logic [2:0] {
    OP_P_ADD,
    OP_P_SUB,
    OP_R1_ADD,
    OP_R1R2,
    OP_R2_SUB,
    OP_NONE
  } op_e;

  typedef struct packed {
    logic signed [IN_W-1:0] im;
    logic signed [IN_W-1:0] re;
  } small_t;

  // Samples are limited to +-C, C = 2^(IN_W-1-limit_shift), before they enter the sums. The
  // shift is taken only while the sums are empty, so a sample always meets the same limit
  // when it is added and when it is taken out again.
  logic [3:0] shift_q;
  logic signed [IN_W-1:0] limit_high;
  logic signed [IN_W-1:0] limit_low;

  typedef logic signed [3:0] level_shift_t;

  // x 2^g, then limited to +-C
  function automatic logic signed [IN_W-1:0] limited(logic signed [IN_W-1:0] part,
                                                     level_shift_t shift);
    logic signed [WIDE_W-1:0] wide;
    logic signed [4:0] amount;
    amount = 5'(shift);
    wide   = WIDE_W'(part);
    if (amount >= 0) wide = wide <<< amount;
    else wide = wide >>> (-amount);
    if (wide > WIDE_W'(limit_high)) return limit_high;
    if (wide < WIDE_W'(limit_low)) return limit_low;
    return IN_W'(wide);
  endfunction

  // level table: one shift per block of 32 samples
  level_shift_t level_table[LEVEL_ENTRIES];
  level_shift_t last_shift;
  logic [ENERGY_W-1:0] block_energy;
  logic meas_raw_valid;
  logic meas_power_valid;
  logic meas_close;
  logic [INDEX_SPAN_W-1:0] meas_raw_sidx;
  logic [INDEX_SPAN_W-1:0] meas_power_sidx;
  logic [LEVEL_INDEX_W-1:0] meas_close_entry;
  logic [3:0] meas_raw_k;
  logic [3:0] meas_power_k;
  logic [3:0] meas_close_k;
  small_t meas_raw[NA];
  logic [POWER_W-1:0] meas_power;

  always_ff @(posedge clk) begin
    if (tap_valid) begin
      for (int a = 0; a < NA; a++) begin
        meas_raw[a].re <= IN_W'(tap_cur.sample[a].re);
        meas_raw[a].im <= IN_W'(tap_cur.sample[a].im);
      end
      meas_raw_sidx <= tap_sidx[INDEX_SPAN_W-1:0];
      meas_raw_k    <= shift_q;
    end
    if (meas_raw_valid) begin
      logic [POWER_W-1:0] sum;
      sum = '0;
      for (int a = 0; a < NA; a++) begin
        sum = sum + POWER_W'(meas_raw[a].re * meas_raw[a].re) +
            POWER_W'(meas_raw[a].im * meas_raw[a].im);
      end
      meas_power      <= sum;
      meas_power_sidx <= meas_raw_sidx;
      meas_power_k    <= meas_raw_k;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_raw_valid   <= 1'b0;
      meas_power_valid <= 1'b0;
      meas_close       <= 1'b0;
      meas_close_entry <= '0;
      meas_close_k     <= '0;
      block_energy     <= '0;
    end else begin
      meas_raw_valid   <= tap_valid;
      meas_power_valid <= meas_raw_valid;
      meas_close       <= meas_power_valid && (meas_power_sidx[BLOCK_W-1:0] == '1);
      if (meas_power_valid) begin
        block_energy <= (meas_power_sidx[BLOCK_W-1:0] == '0) ? ENERGY_W'(meas_power) :
            block_energy + ENERGY_W'(meas_power);
        meas_close_entry <= meas_power_sidx[INDEX_SPAN_W-1:BLOCK_W];
        meas_close_k <= meas_power_k;
      end
    end
  end

  // The previous shift is kept while the excess stays within its band, so a level near the
  // boundary of two shifts does not flip the weight of alternate blocks.
  logic [5:0] energy_bits;
  logic signed [EXCESS_W-1:0] excess;
  logic signed [EXCESS_W-1:0] kept_low;
  logic keep_shift;
  level_shift_t block_shift;

  always_comb begin
    energy_bits = '0;
    for (int b = 0; b < ENERGY_W; b++) begin
      if (block_energy[b]) energy_bits = 6'(b + 1);
    end
    excess = EXCESS_W'(LEVEL_BASE) - EXCESS_W'(2 * meas_close_k) - EXCESS_W'(energy_bits);
    kept_low = EXCESS_W'(last_shift) <<< 1;
    keep_shift = (excess >= kept_low) && (excess <= kept_low + EXCESS_W'(2));
    if (keep_shift) block_shift = last_shift;
    else if ((excess >>> 1) > EXCESS_W'(SHIFT_HIGH)) block_shift = level_shift_t'(SHIFT_HIGH);
    else if ((excess >>> 1) < EXCESS_W'(SHIFT_LOW)) block_shift = level_shift_t'(SHIFT_LOW);
    else block_shift = level_shift_t'(excess >>> 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_shift <= '0;
      for (int e = 0; e < LEVEL_ENTRIES; e++) level_table[e] <= '0;
    end else if (meas_close) begin
      last_shift <= block_shift;
      level_table[meas_close_entry] <= block_shift;
    end
  end

  // each tap takes the shift of the block before its own
  // only the block bits of the tap indices are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INDEX_SPAN_W-1:0] half_sidx;
  logic [INDEX_SPAN_W-1:0] full_sidx;
  /* verilator lint_on UNUSEDSIGNAL */
  level_shift_t cur_shift;
  level_shift_t half_shift;
  level_shift_t full_shift;

  // A tap set placed before a change of log2n holds its taps at the old distance, and each
  // tap is scaled by the level of the block of the sample it holds.
  always_comb begin
    half_sidx  = tap_sidx[INDEX_SPAN_W-1:0] - (INDEX_SPAN_W'(1) << (tap_log2n - 1'b1));
    full_sidx  = tap_sidx[INDEX_SPAN_W-1:0] - (INDEX_SPAN_W'(1) << tap_log2n);
    cur_shift  = level_table[tap_sidx[INDEX_SPAN_W-1:BLOCK_W]-1'b1];
    half_shift = level_table[half_sidx[INDEX_SPAN_W-1:BLOCK_W]-1'b1];
    full_shift = level_table[full_sidx[INDEX_SPAN_W-1:BLOCK_W]-1'b1];
  end

  // tap capture and step sequence
  small_t cur_q[NA];
  small_t half_q[NA];
  small_t full_q[NA];
  logic [SIDX_W-1:0] sidx_q;
  logic [2:0] step;
  logic busy;
  logic blank_seen;
  logic blank_q;
  logic [LOG2N_W-1:0] log2n_q;
  logic restart;
  logic [FILL_W-1:0] fill;
  logic sub_enable;
  logic window_full;

  assign restart = clear || (log2n != log2n_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log2n_q <= '0;
    end else begin
      log2n_q <= log2n;
    end
  end

  assign limit_high = IN_W'((1 << (IN_W - 1 - int'(shift_q))) - 1);
  assign limit_low  = -IN_W'(1 << (IN_W - 1 - int'(shift_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else if (fill == '0) begin
      shift_q <= (limit_shift > 4'(IN_W - 2)) ? 4'(IN_W - 2) : limit_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_valid) begin
      for (int a = 0; a < NA; a++) begin
        cur_q[a].re  <= limited(IN_W'(tap_cur.sample[a].re), cur_shift);
        cur_q[a].im  <= limited(IN_W'(tap_cur.sample[a].im), cur_shift);
        half_q[a].re <= limited(IN_W'(tap_half.sample[a].re), half_shift);
        half_q[a].im <= limited(IN_W'(tap_half.sample[a].im), half_shift);
        full_q[a].re <= limited(IN_W'(tap_full.sample[a].re), full_shift);
        full_q[a].im <= limited(IN_W'(tap_full.sample[a].im), full_shift);
      end
      sidx_q <= tap_sidx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      step        <= '0;
      blank_seen  <= 1'b0;
      blank_q     <= 1'b0;
      fill        <= '0;
      sub_enable  <= 1'b0;
      window_full <= 1'b0;
    end else if (restart) begin
      busy        <= 1'b0;
      step        <= '0;
      blank_seen  <= 1'b0;
      blank_q     <= 1'b0;
      fill        <= '0;
      sub_enable  <= 1'b0;
      window_full <= 1'b0;
    end else begin
      if (tap_valid) begin
        busy        <= 1'b1;
        step        <= '0;
        blank_q     <= blank_seen || blank;
        blank_seen  <= 1'b0;
        sub_enable  <= (fill >= (FILL_W'(1) << (log2n - 1)));
        window_full <= (fill >= (FILL_W'(1) << log2n) - 1'b1);
        if (fill < (FILL_W'(1) << log2n)) fill <= fill + 1'b1;
      end else begin
        blank_seen <= blank_seen || blank;
        if (busy) begin
          step <= step + 1'b1;
          if (step == 3'(NUM_STEPS - 1)) busy <= 1'b0;
        end
      end
    end
  end

  // one conjugate product per antenna and step
  op_e op_m;
  small_t left_m[NA];
  small_t right_m[NA];

  always_comb begin
    op_m = busy ? op_e'(step) : OP_NONE;
    for (int a = 0; a < NA; a++) begin
      unique case (step)
        3'd0: begin
          left_m[a]  = cur_q[a];
          right_m[a] = half_q[a];
        end
        3'd1: begin
          left_m[a]  = half_q[a];
          right_m[a] = full_q[a];
        end
        3'd2: begin
          left_m[a]  = cur_q[a];
          right_m[a] = cur_q[a];
        end
        3'd3: begin
          left_m[a]  = half_q[a];
          right_m[a] = half_q[a];
        end
        default: begin
          left_m[a]  = full_q[a];
          right_m[a] = full_q[a];
        end
      endcase
    end
  end

  op_e op_p;
  logic signed [PROD_W-1:0] prod_rr[NA];
  logic signed [PROD_W-1:0] prod_ii[NA];
  logic signed [PROD_W-1:0] prod_ir[NA];
  logic signed [PROD_W-1:0] prod_ri[NA];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_p <= OP_NONE;
    end else begin
      op_p <= restart ? OP_NONE : op_m;
    end
  end

  for (genvar a = 0; a < NA; a++) begin : g_ant
    always_ff @(posedge clk) begin
      prod_rr[a] <= PROD_W'(left_m[a].re * right_m[a].re);
      prod_ii[a] <= PROD_W'(left_m[a].im * right_m[a].im);
      prod_ir[a] <= PROD_W'(left_m[a].im * right_m[a].re);
      prod_ri[a] <= PROD_W'(left_m[a].re * right_m[a].im);
    end
  end

  // sum over antennas
  op_e op_t;
  logic signed [TERM_W+1:0] term_re;
  logic signed [TERM_W+1:0] term_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_t <= OP_NONE;
    end else begin
      op_t <= restart ? OP_NONE : op_p;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [TERM_W+1:0] sum_re;
    logic signed [TERM_W+1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int a = 0; a < NA; a++) begin
      sum_re = sum_re + (TERM_W + 2)'(prod_rr[a]) + (TERM_W + 2)'(prod_ii[a]);
      sum_im = sum_im + (TERM_W + 2)'(prod_ir[a]) - (TERM_W + 2)'(prod_ri[a]);
    end
    term_re <= sum_re;
    term_im <= sum_im;
  end

  // running sums
  // Each sum adds its low half in the clock of its step and its high half, with
  // the carry, one clock later. The whole sum is formed only where it is read, so
  // every reader sees the value that one full adder would have given.
  typedef enum int unsigned {
    SUM_P_RE,
    SUM_P_IM,
    SUM_R1,
    SUM_R2
  } sum_e;

  localparam int unsigned NUM_SUMS = 4;
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  logic        [NUM_SUMS-1:0] add_t;
  logic        [NUM_SUMS-1:0] negate_t;
  logic        [   LOW_W-1:0] sum_low     [NUM_SUMS];
  logic        [  HIGH_W-1:0] sum_high    [NUM_SUMS];
  logic        [  HIGH_W-1:0] pend_high   [NUM_SUMS];
  logic        [NUM_SUMS-1:0] pend_carry;
  logic signed [   ACC_W-1:0] sum_value   [NUM_SUMS];
  logic signed [   ACC_W-1:0] acc_p_re;
  logic signed [   ACC_W-1:0] acc_p_im;
  logic signed [   ACC_W-1:0] acc_r1;
  logic signed [   ACC_W-1:0] acc_r2;
  logic signed [   ACC_W-1:0] term_re_ext;
  logic signed [   ACC_W-1:0] term_im_ext;
  logic                       sums_ready;

  assign term_re_ext = ACC_W'(term_re);
  assign term_im_ext = ACC_W'(term_im);

  // which sums take the term in the next clock, and with which sign; a
  // subtraction still waits for sub_enable in that clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_t    <= '0;
      negate_t <= '0;
    end else if (restart) begin
      add_t    <= '0;
      negate_t <= '0;
    end else begin
      add_t    <= '0;
      negate_t <= '0;
      unique case (op_p)
        OP_P_ADD: begin
          add_t[SUM_P_RE] <= 1'b1;
          add_t[SUM_P_IM] <= 1'b1;
        end
        OP_P_SUB: begin
          add_t[SUM_P_RE]    <= 1'b1;
          add_t[SUM_P_IM]    <= 1'b1;
          negate_t[SUM_P_RE] <= 1'b1;
          negate_t[SUM_P_IM] <= 1'b1;
        end
        OP_R1_ADD: add_t[SUM_R1] <= 1'b1;
        OP_R1R2: begin
          add_t[SUM_R1]    <= 1'b1;
          negate_t[SUM_R1] <= 1'b1;
          add_t[SUM_R2]    <= 1'b1;
        end
        OP_R2_SUB: begin
          add_t[SUM_R2]    <= 1'b1;
          negate_t[SUM_R2] <= 1'b1;
        end
        default:   ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_ready <= 1'b0;
    end else if (restart) begin
      sums_ready <= 1'b0;
    end else begin
      sums_ready <= (op_t == OP_R2_SUB);
    end
  end

  // a subtraction adds the complement of the term and a carry into the low half
  for (genvar s = 0; s < NUM_SUMS; s++) begin : g_sum
    logic [ACC_W-1:0] addend;
    logic [  LOW_W:0] low_next;
    logic             take;

    assign addend = ((s == SUM_P_IM) ? term_im_ext : term_re_ext) ^ {ACC_W{negate_t[s]}};
    assign low_next = (LOW_W + 1)'(sum_low[s]) + (LOW_W + 1)'(addend[LOW_W-1:0])
                      + (LOW_W + 1)'(negate_t[s]);
    assign take = add_t[s] && (!negate_t[s] || sub_enable);
    assign sum_value[s] = {sum_high[s] + pend_high[s] + HIGH_W'(pend_carry[s]), sum_low[s]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_low[s]    <= '0;
        sum_high[s]   <= '0;
        pend_high[s]  <= '0;
        pend_carry[s] <= 1'b0;
      end else if (restart) begin
        sum_low[s]    <= '0;
        sum_high[s]   <= '0;
        pend_high[s]  <= '0;
        pend_carry[s] <= 1'b0;
      end else begin
        sum_high[s] <= sum_high[s] + pend_high[s] + HIGH_W'(pend_carry[s]);
        if (take) begin
          sum_low[s]    <= low_next[LOW_W-1:0];
          pend_high[s]  <= addend[ACC_W-1:LOW_W];
          pend_carry[s] <= low_next[LOW_W];
        end else begin
          pend_high[s]  <= '0;
          pend_carry[s] <= 1'b0;
        end
      end
    end
  end

  assign acc_p_re = sum_value[SUM_P_RE];
  assign acc_p_im = sum_value[SUM_P_IM];
  assign acc_r1   = sum_value[SUM_R1];
  assign acc_r2   = sum_value[SUM_R2];

  // metric: |P|^2 x 2^16 >= threshold^2 x R1 x R2, after a common scale
  logic [4:0] valid_m;
  logic [SIDX_W-1:0] sidx_m[6];
  logic [5:0] blank_m;
  logic [5:0] full_m;
  logic signed [ACC_W-1:0] p_re_m[6];
  logic signed [ACC_W-1:0] p_im_m[6];
  logic [SHIFT_BITS-1:0] norm_shift;
  logic [SHIFT_BITS-1:0] norm_shift_q;
  logic [ACC_W-1:0] r1_m1;
  logic [ACC_W-1:0] r2_m1;
  logic signed [NORM_W-1:0] p_re_n;
  logic signed [NORM_W-1:0] p_im_n;
  logic [EHALF_W-1:0] r1_n;
  logic [EHALF_W-1:0] r2_n;
  logic [SQ_W-1:0] sq_re;
  logic [SQ_W-1:0] sq_im;
  logic [SQ_W-1:0] energy;
  logic nonzero_m3;
  logic [SQ_W-1:0] power;
  logic [15:0] thr_sq;
  logic [CMP_W-1:0] thr_lo;
  logic [CMP_W-1:0] thr_hi;
  logic nonzero_m4;
  logic [CMP_W-1:0] lhs;
  logic [CMP_W-1:0] rhs;
  logic nonzero_m5;

  always_comb begin
    logic [ACC_W-1:0] either;
    either = acc_r1 | acc_r2;
    norm_shift = '0;
    for (int b = EHALF_W; b < ACC_W; b++) begin
      if (either[b]) norm_shift = SHIFT_BITS'(b - EHALF_W + 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m <= '0;
      thr_sq  <= '0;
    end else begin
      valid_m <= restart ? '0 : {valid_m[3:0], sums_ready};
      thr_sq  <= threshold * threshold;
    end
  end

  always_ff @(posedge clk) begin
    // m0: snapshot and scale
    sidx_m[0]    <= sidx_q;
    blank_m[0]   <= blank_q;
    full_m[0]    <= window_full;
    p_re_m[0]    <= acc_p_re;
    p_im_m[0]    <= acc_p_im;
    r1_m1        <= acc_r1;
    r2_m1        <= acc_r2;
    norm_shift_q <= norm_shift;

    // m1: normalized values
    p_re_n       <= NORM_W'(p_re_m[0] >>> norm_shift_q);
    p_im_n       <= NORM_W'(p_im_m[0] >>> norm_shift_q);
    r1_n         <= EHALF_W'(r1_m1 >> norm_shift_q);
    r2_n         <= EHALF_W'(r2_m1 >> norm_shift_q);

    // m2: squares and energy product
    sq_re        <= SQ_W'(p_re_n * p_re_n);
    sq_im        <= SQ_W'(p_im_n * p_im_n);
    energy       <= SQ_W'(r1_n * r2_n);
    nonzero_m3   <= (r1_n != '0) && (r2_n != '0);

    // m3: power and threshold products
    power        <= sq_re + sq_im;
    thr_lo       <= CMP_W'(thr_sq * energy[EHALF_W-1:0]);
    thr_hi       <= CMP_W'(thr_sq * energy[SQ_W-1:EHALF_W]);
    nonzero_m4   <= nonzero_m3;

    // m4: both sides of the comparison
    lhs          <= CMP_W'(power) << 16;
    rhs          <= thr_lo + (thr_hi << EHALF_W);
    nonzero_m5   <= nonzero_m4;

    for (int s = 1; s < 6; s++) begin
      sidx_m[s]  <= sidx_m[s-1];
      blank_m[s] <= blank_m[s-1];
      full_m[s]  <= full_m[s-1];
      p_re_m[s]  <= p_re_m[s-1];
      p_im_m[s]  <= p_im_m[s-1];
    end
  end

  // m5: decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric_valid <= 1'b0;
      metric_above <= 1'b0;
    end else begin
      metric_valid <= valid_m[4] && !restart;
      metric_above <= nonzero_m5 && (lhs >= rhs);
    end
  end

  always_ff @(posedge clk) begin
    metric_full  <= full_m[4];
    metric_blank <= blank_m[4];
    metric_re    <= p_re_m[4];
    metric_im    <= p_im_m[4];
    metric_sidx  <= sidx_m[4];
  end

  // the energies hold from m2 until the next sample, so they meet the power of m3
  assign halves_valid = valid_m[3] && full_m[3];
  assign halves_power = power;
  assign halves_r1    = r1_n;
  assign halves_r2    = r2_n;
  assign halves_sidx  = sidx_m[3];

`ifndef SYNTHESIS
  a_tap_rate :
  assert property (@(posedge clk) disable iff (!rst_n || clear) tap_valid |-> !busy);
`endif

endmodule
