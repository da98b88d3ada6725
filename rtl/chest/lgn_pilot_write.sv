module lgn_pilot_write
  import lgn_pkg::*;
  import lgn_pilot_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type fft_beat_t = lgn_pkg::fft_beat_t,
    parameter type fft_job_t = lgn_pkg::fft_job_t,
    parameter type int_cfo_t = lgn_pkg::int_cfo_t,
    parameter type xcorr_rsp_t = lgn_pkg::xcorr_rsp_t,
    parameter type fft_done_t = lgn_pkg::fft_done_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic      fft_valid,
    input fft_beat_t fft,
    input fft_job_t  fft_job,
    input logic      fft_done_valid,
    // only the range flags of a preamble block's completion are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input fft_done_t fft_done,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic       int_cfo_valid,
    input int_cfo_t   int_cfo,
    input logic       xcorr_valid,
    // the halves check of the response is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input xcorr_rsp_t xcorr,
    /* verilator lint_on UNUSEDSIGNAL */

    input  exponent_t   [      1:0] exponent_ref,
    input  book_t       [      1:0] book,
    output logic                    exponent_ref_valid,
    output logic                    exponent_ref_bank,
    output logic signed [EXP_W-1:0] exponent_ref_value,

    output logic                             bank_wr_valid,
    output logic                             bank_wr_bank,
    output logic [$clog2(CFG.n_max / 4)-1:0] bank_wr_addr,
    output logic [2*CFG.num_ant*ENTRY_W-1:0] bank_wr_mask,
    output logic [2*CFG.num_ant*ENTRY_W-1:0] bank_wr_data,

    output logic                        edge_wr_valid,
    output logic                        edge_wr_bank,
    output logic  [                1:0] edge_wr_symbol,
    output logic                        edge_wr_side,
    output logic  [$clog2(MAX_ANT)-1:0] edge_wr_ant,
    output chan_t                       edge_wr_value,

    output logic               report_start,
    output logic               report_bank,
    output logic               report_entry,
    output logic [  SYM_W-1:0] report_sym,
    output logic [ SLOT_W-1:0] report_slot,
    output logic [LOG2N_W-1:0] report_log2n,
    output logic               report_final,

    output logic seed_busy,
    output logic seed_start,

    output logic                          seed_out_valid,
    output logic                          seed_out_bank,
    output logic  [$clog2(CFG.n_max)-2:0] seed_out_column,
    output logic  [  $clog2(MAX_ANT)-1:0] seed_out_ant,
    output logic                          seed_out_counted,
    output logic  [$clog2(CFG.n_max)-2:0] seed_last_column,
    output chan_t                         seed_out_value
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned LOG2_NMAX = $clog2(CFG.n_max);
  localparam int unsigned COL_W = LOG2_NMAX - 1;
  localparam int unsigned ADDR_W = LOG2_NMAX - 2;
  localparam int unsigned PRE_ADDR_W = LOG2_NMAX - 1;
  localparam int unsigned PRE_W = NA * ENTRY_W;
  localparam int unsigned ANT_W = $clog2(MAX_ANT);
  localparam int unsigned BIN_W = CARRIER_W + 1;
  localparam int unsigned TURN_W = BIN_W + SHIFT_W + 2;

  typedef logic signed [BIN_W-1:0] bin_t;
  typedef logic signed [TURN_W-1:0] turn_t;

  // what a value needs once it is rotated
  typedef struct packed {
    logic seed;
    logic write;
    logic mark;
    logic at_edge;
    logic side;
    logic bank;
    logic [COL_W-1:0] column;
    logic parity;
    logic [ANT_W-1:0] ant;
    logic [SYM_W-1:0] sym;
    logic [SLOT_W-1:0] slot;
    logic [LOG2N_W-1:0] log2n;
    logic final_window;
  } target_t;

  // what the ramp rotator carries for each value
  typedef struct packed {
    logic seed;
    logic write;
    logic mark;
    logic at_edge;
    logic side;
    logic bank;
    logic [COL_W-1:0] column;
    logic parity;
    logic [ANT_W-1:0] ant;
    logic [1:0] phase;
  } written_t;

  // per-beat job carried through the pipeline
  typedef struct packed {
    target_t target;
    cplx_t value;
    logic negate;
    logic signed [EXP_W:0] align;
    bin_t bin_index;
    logic signed [SHIFT_W+1:0] delay;
    turn_t turn;
  } job_t;

  function automatic logic signed [ANGLE_W-1:0] turn_to_angle(turn_t turn,
                                                              logic [LOG2N_W-1:0] log2n);
    logic [TURN_W-1:0] wrapped;
    wrapped = TURN_W'(turn) & ((TURN_W'(1) << log2n) - TURN_W'(1));
    return ANGLE_W'(wrapped << (ANGLE_W - 32'(log2n)));
  endfunction

  // snoop register
  logic      snoop_valid;
  fft_beat_t snoop;
  fft_job_t  snoop_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_valid <= 1'b0;
    end else if (clear) begin
      snoop_valid <= 1'b0;
    end else begin
      snoop_valid <= fft_valid;
    end
  end

  // the signed bin and the carrier are formed on the way into the snoop register
  logic [CARRIER_W:0] in_size;
  bin_t in_bin;
  bin_t in_carrier;
  bin_t bin_signed;
  bin_t carrier_signed;

  always_comb begin
    in_size = (CARRIER_W + 1)'(1) << fft_job.ctx.log2n;
    if (fft.bin >= CARRIER_W'(in_size >> 1)) begin
      in_bin = bin_t'({1'b0, fft.bin}) - bin_t'(in_size);
    end else begin
      in_bin = bin_t'({1'b0, fft.bin});
    end
    in_carrier = in_bin + bin_t'((in_size >> 2) + (in_size >> 3));
  end

  always_ff @(posedge clk) begin
    snoop <= fft;
    snoop_job <= fft_job;
    bin_signed <= in_bin;
    carrier_signed <= in_carrier;
  end

  // carrier decode
  logic [CARRIER_W:0] size;
  logic [CARRIER_W-1:0] half_span;
  logic active;
  logic [CARRIER_W-1:0] carrier;
  logic [CARRIER_W-1:0] column_full;
  logic on_grid;
  logic is_edge;
  logic is_pilot;
  logic is_preamble;
  logic last_block;
  logic [CARRIER_W-1:0] back_off;

  always_comb begin
    size = (CARRIER_W + 1)'(1) << snoop_job.ctx.log2n;
    half_span = CARRIER_W'((size >> 2) + (size >> 3));
    active = carrier_signed >= 0 && carrier_signed <= bin_t'({half_span, 1'b0});
    carrier = carrier_signed[CARRIER_W-1:0];
    column_full = third(carrier);
    on_grid = carrier == column_full + (column_full << 1);
    is_edge = carrier == '0 || carrier == {half_span[CARRIER_W-2:0], 1'b0};
    is_preamble = snoop_job.kind == SYM_PREAMBLE;
    is_pilot = snoop_valid && !is_preamble && active && on_grid &&
               (is_edge || column_full[1:0] == snoop_job.sym[1:0]);
    last_block = snoop.last && 32'(snoop.ant) == NA - 1;
    back_off = CARRIER_W'(size >> (5 + 32'(snoop_job.ctx.guard)));
  end

  // preamble store
  logic [PRE_ADDR_W-1:0] pre_addr;
  logic pre_ce;
  logic pre_we;
  logic [PRE_W-1:0] pre_mask;
  logic [PRE_W-1:0] pre_wdata;
  logic [PRE_W-1:0] pre_rdata;
  logic [PRE_ADDR_W-1:0] seed_addr;
  logic seed_read;

  always_comb begin
    pre_we = snoop_valid && is_preamble && !snoop.bin[0];
    pre_ce = pre_we || seed_read;
    pre_addr = pre_we ? snoop.bin[PRE_ADDR_W:1] : seed_addr;
    pre_mask = '0;
    pre_wdata = '0;
    for (int a = 0; a < NA; a++) begin
      pre_wdata[a*ENTRY_W+:ENTRY_W] = snoop.data;
      if (32'(snoop.ant) == a) pre_mask[a*ENTRY_W+:ENTRY_W] = '1;
    end
  end

  lgn_ram_sp #(
      .WORDS(CFG.n_max / 2),
      .WIDTH(PRE_W)
  ) u_preamble_ram (
      .clk  (clk),
      .ce   (pre_ce),
      .we   (pre_we),
      .addr (pre_addr),
      .wmask(pre_mask),
      .wdata(pre_wdata),
      .rdata(pre_rdata)
  );

  // preamble bookkeeping
  exponent_t [MAX_ANT-1:0] pre_exponent;
  logic pre_bank;
  logic [LOG2N_W-1:0] pre_log2n;
  logic pre_complete;
  logic pre_usable;
  logic cfo_seen;
  logic signed [INT_CFO_W-1:0] cfo_offset;
  logic xcorr_seen;
  logic signed [XCORR_OFFSET_W-1:0] timing_offset;
  logic seed_block;
  logic [MAX_ANT-1:0] pre_over;
  logic [1:0] pre_guard;
  logic in_prefix;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_complete <= 1'b0;
      pre_usable <= 1'b0;
      cfo_seen <= 1'b0;
      xcorr_seen <= 1'b0;
      pre_exponent <= '0;
      pre_bank <= 1'b0;
      pre_log2n <= '0;
      pre_guard <= '0;
      cfo_offset <= '0;
      timing_offset <= '0;
      seed_block <= 1'b0;
      pre_over <= '0;
    end else if (clear) begin
      pre_complete <= 1'b0;
      cfo_seen <= 1'b0;
      xcorr_seen <= 1'b0;
      seed_block <= 1'b0;
    end else begin
      if (snoop_valid && is_preamble) begin
        pre_exponent[snoop.ant] <= snoop.exponent;
        pre_bank <= snoop_job.ctx.parity;
        pre_log2n <= snoop_job.ctx.log2n;
        pre_guard <= 2'(snoop_job.ctx.guard);
        // the second transform, at the refined position with the whole offset removed, seeds
        if (snoop.first && snoop.ant == 1'b0) begin
          pre_complete <= 1'b0;
          seed_block   <= snoop_job.sym == SYM_W'(1) && cfo_seen && xcorr_seen;
          if (snoop_job.sym == SYM_W'(1) && cfo_seen && xcorr_seen) begin
            cfo_offset <= '0;
            timing_offset <= XCORR_OFFSET_W'(back_off);
          end else begin
            cfo_seen   <= 1'b0;
            xcorr_seen <= 1'b0;
          end
        end else if (last_block) begin
          // a block out of range seeds nothing, its half seed job follows
          pre_complete <= 1'b1;
          pre_usable   <= snoop_job.half || fft_done.overrange == '0;
          pre_over     <= fft_done.overrange;
        end
      end else if (seed_start) begin
        pre_complete <= 1'b0;
        cfo_seen <= 1'b0;
        xcorr_seen <= 1'b0;
        seed_block <= 1'b0;
      end else begin
        if (int_cfo_valid && int_cfo.ok) begin
          cfo_seen   <= 1'b1;
          cfo_offset <= int_cfo.offset;
        end
        if (xcorr_valid && xcorr.ok) begin
          xcorr_seen <= 1'b1;
          timing_offset <= xcorr.offset;
        end
      end
    end
  end

  // seed walk
  typedef enum logic [2:0] {
    SEED_IDLE,
    SEED_READ,
    SEED_WAIT,
    SEED_EMIT,
    SEED_GAP
  } seed_state_e;

  seed_state_e seed_state;
  logic [COL_W-1:0] seed_column;
  logic [ANT_W-1:0] seed_ant;
  logic [MAX_ANT*ENTRY_W-1:0] seed_hold;
  logic seed_inject;
  logic decoded_beat;
  logic [COL_W-1:0] last_column;
  bin_t seed_k;
  bin_t seed_bin;
  logic signed [EXP_W-1:0] pre_max;
  logic [MAX_ANT-1:0] pre_counted;
  logic pre_found;
  logic [MAX_ANT-1:0] seed_counted;
  logic [CARRIER_W:0] pre_size;

  always_comb begin
    pre_size = (CARRIER_W + 1)'(1) << pre_log2n;
    last_column = COL_W'(pre_size >> 2);
    in_prefix = !timing_offset[XCORR_OFFSET_W-1] &&
        (32'(timing_offset) <= 32'(pre_size >> (2 + 32'(pre_guard))));
    seed_k = bin_t'(seed_column) + (bin_t'(seed_column) <<< 1) -
             bin_t'((pre_size >> 2) + (pre_size >> 3));
    seed_bin = (seed_k + bin_t'(cfo_offset)) & bin_t'(pre_size - (CARRIER_W + 1)'(1));
    seed_addr = PRE_ADDR_W'(seed_bin >>> 1);
    seed_read = seed_state == SEED_READ;
    seed_start = seed_state == SEED_IDLE && pre_complete && pre_usable &&
                 (seed_block || in_prefix) && cfo_seen && xcorr_seen;
    // a seed value also needs the next write slot for its odd neighbour, so it
    // waits for two clocks without FFT beats
    seed_inject = seed_state == SEED_EMIT && !decoded_beat && !snoop_valid;

    // antennas out of range in the seeding block stay out of E and the flatness sums
    pre_counted = '0;
    for (int a = 0; a < NA; a++) pre_counted[a] = !pre_over[a] || pre_over[NA-1:0] == '1;
    pre_max   = '0;
    pre_found = 1'b0;
    for (int a = 0; a < NA; a++) begin
      if (pre_counted[a] && (!pre_found || pre_exponent[a] > pre_max)) begin
        pre_max   = pre_exponent[a];
        pre_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_state <= SEED_IDLE;
      seed_column <= '0;
      seed_ant <= '0;
      seed_counted <= '0;
    end else if (clear) begin
      seed_state <= SEED_IDLE;
      seed_column <= '0;
      seed_ant <= '0;
    end else begin
      unique case (seed_state)
        SEED_IDLE: begin
          if (seed_start) begin
            seed_state   <= SEED_READ;
            seed_column  <= '0;
            seed_counted <= pre_counted;
          end
        end
        SEED_READ: seed_state <= SEED_WAIT;
        SEED_WAIT: begin
          seed_state <= SEED_EMIT;
          seed_ant   <= '0;
        end
        SEED_EMIT: if (seed_inject) seed_state <= SEED_GAP;
        SEED_GAP: begin
          if (32'(seed_ant) == NA - 1) begin
            if (seed_column >= last_column) begin
              seed_state <= SEED_IDLE;
            end else begin
              seed_state  <= SEED_READ;
              seed_column <= seed_column + COL_W'(2);
            end
          end else begin
            seed_state <= SEED_EMIT;
            seed_ant   <= seed_ant + 1'b1;
          end
        end
        default:   seed_state <= SEED_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (seed_state == SEED_WAIT) seed_hold <= (MAX_ANT * ENTRY_W)'(pre_rdata);
  end

  assign seed_busy = seed_state != SEED_IDLE;
  assign exponent_ref_valid = seed_start;
  assign exponent_ref_bank = pre_bank;
  assign exponent_ref_value = pre_max;

  // decoded beat, registered before the pipeline entry
  logic beat_valid;
  job_t beat;
  logic decoded_valid;
  job_t decoded;

  always_comb begin
    beat = '0;
    beat_valid = snoop_valid && (is_pilot || (last_block && !is_preamble));
    begin
      beat.value = snoop.data;
      beat.negate = PILOT_SEQ[carrier];
      beat.target.write = is_pilot;
      beat.target.mark = last_block;
      beat.target.at_edge = is_edge;
      beat.target.side = carrier != '0;
      beat.target.bank = snoop_job.ctx.parity;
      beat.target.column = COL_W'(column_full);
      beat.target.parity = !book[snoop_job.ctx.parity].newest[snoop_job.sym[1:0]];
      beat.target.ant = snoop.ant;
      beat.target.sym = snoop_job.sym;
      beat.target.slot = snoop_job.slot;
      beat.target.log2n = snoop_job.ctx.log2n;
      beat.target.final_window = snoop_job.ctx.num_data == '0 ||
          9'(snoop_job.sym) + 9'd4 > 9'(snoop_job.ctx.num_data);
      beat.align = (EXP_W + 1)'(snoop.exponent) - (EXP_W + 1)'(exponent_ref[snoop_job.ctx.parity]);
      beat.bin_index = bin_signed;
      beat.delay = (SHIFT_W + 2)'(back_off) - (SHIFT_W + 2)'(snoop_job.shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_valid <= 1'b0;
      decoded_beat  <= 1'b0;
    end else if (clear) begin
      decoded_valid <= 1'b0;
      decoded_beat  <= 1'b0;
    end else begin
      decoded_valid <= beat_valid;
      decoded_beat  <= snoop_valid;
    end
  end

  always_ff @(posedge clk) begin
    decoded <= beat;
  end

  // pipeline entry, a seed value only in a clock that no beat can take
  logic entry_valid;
  job_t entry;

  always_comb begin
    entry = '0;
    entry_valid = 1'b0;
    if (decoded_valid) begin
      entry_valid = 1'b1;
      entry = decoded;
    end else if (seed_inject) begin
      entry_valid = 1'b1;
      entry.value = seed_hold[seed_ant*ENTRY_W+:ENTRY_W];
      entry.negate = PREAMBLE_SEQ[9'(seed_column)+9'(seed_column>>1)];
      entry.target.seed = 1'b1;
      entry.target.write = 1'b1;
      entry.target.at_edge = seed_column == '0 || seed_column == last_column;
      entry.target.bank = pre_bank;
      entry.target.column = seed_column;
      entry.target.parity = 1'b1;
      entry.target.ant = seed_ant;
      entry.target.log2n = pre_log2n;
      entry.align = (EXP_W + 1)'(pre_exponent[seed_ant]) - (EXP_W + 1)'(pre_max);
      entry.bin_index = seed_k;
      entry.delay = (SHIFT_W + 2)'(timing_offset);
    end
  end

  // scale, sign and alignment
  localparam int unsigned PRODUCT_W = DATA_W + SCALE_W + 1;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [CH_W+7:0] wide_t;

  logic [4:0] stage_valid;
  job_t [4:0] stage;
  product_t product_re;
  product_t product_im;
  wide_t scaled_re;
  wide_t scaled_im;
  chan_t aligned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (clear) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[3:0], entry_valid};
    end
  end

  // a right shift by n rounds as ((v >> (n - 1)) + 1) >> 1, so the shift and
  // the rounding add fall in clocks of their own
  function automatic wide_t align_shift(wide_t value, logic signed [EXP_W:0] align);
    wide_t result;
    if (align >= 0) begin
      if (align > 8)
        result = (value == 0) ? '0 : (value < 0 ? -wide_t'(2 ** 15) : wide_t'(2 ** 15));
      else result = value <<< align;
    end else if (align < -16) begin
      result = '0;
    end else begin
      result = value >>> (-align - 1);
    end
    return result;
  endfunction

  wide_t shifted_re;
  wide_t shifted_im;
  logic  round_half;

  always_ff @(posedge clk) begin
    stage[0] <= entry;

    stage[1] <= stage[0];
    stage[1].turn <= turn_t'(stage[0].bin_index) * turn_t'(stage[0].delay);
    product_re <= product_t'(stage[0].value.re) *
                  product_t'({1'b0, stage[0].target.seed ? SEED_SCALE : PILOT_SCALE});
    product_im <= product_t'(stage[0].value.im) *
                  product_t'({1'b0, stage[0].target.seed ? SEED_SCALE : PILOT_SCALE});

    stage[2] <= stage[1];
    if (stage[1].negate) begin
      scaled_re <= -wide_t'((product_re + product_t'(2 ** 14)) >>> 15);
      scaled_im <= -wide_t'((product_im + product_t'(2 ** 14)) >>> 15);
    end else begin
      scaled_re <= wide_t'((product_re + product_t'(2 ** 14)) >>> 15);
      scaled_im <= wide_t'((product_im + product_t'(2 ** 14)) >>> 15);
    end

    stage[3]   <= stage[2];
    shifted_re <= align_shift(scaled_re, stage[2].align);
    shifted_im <= align_shift(scaled_im, stage[2].align);
    round_half <= stage[2].align < 0 && stage[2].align >= -16;

    stage[4]   <= stage[3];
    if (round_half) begin
      aligned.re <= saturate((shifted_re + wide_t'(1)) >>> 1);
      aligned.im <= saturate((shifted_im + wide_t'(1)) >>> 1);
    end else begin
      aligned.re <= saturate(shifted_re);
      aligned.im <= saturate(shifted_im);
    end
  end

  // window ramp
  logic signed [ANGLE_W-1:0] ramp_angle;
  logic rotated_valid;
  logic signed [ANGLE_W-1:0] unused_angle;
  cplx_t rotated;
  written_t ramp_job;
  written_t rotated_job;

  always_comb begin
    ramp_job.seed = stage[4].target.seed;
    ramp_job.write = stage[4].target.write;
    ramp_job.mark = stage[4].target.mark;
    ramp_job.at_edge = stage[4].target.at_edge;
    ramp_job.side = stage[4].target.side;
    ramp_job.bank = stage[4].target.bank;
    ramp_job.column = stage[4].target.column;
    ramp_job.parity = stage[4].target.parity;
    ramp_job.ant = stage[4].target.ant;
    ramp_job.phase = stage[4].target.sym[1:0];
  end

  assign ramp_angle = turn_to_angle(stage[4].turn, stage[4].target.log2n);

  lgn_cordic #(
      .VECTOR(1'b0),
      .USER_W($bits(written_t))
  ) u_ramp (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (stage_valid[4]),
      .in       (aligned),
      .in_angle (ramp_angle),
      .in_user  (ramp_job),
      .out_valid(rotated_valid),
      .out      (rotated),
      .out_angle(unused_angle),
      .out_user (rotated_job)
  );

  // memory write
  chan_t [MAX_ANT-1:0] previous_seed;
  logic average_pending;
  logic [ADDR_W-1:0] average_column;
  logic [ANT_W-1:0] average_ant;
  logic average_bank;
  chan_t average_value;
  logic write_now;

  assign write_now = rotated_valid && rotated_job.write && !rotated_job.at_edge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average_pending <= 1'b0;
    end else if (clear) begin
      average_pending <= 1'b0;
    end else begin
      average_pending <= rotated_valid && rotated_job.seed && rotated_job.column != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rotated_valid && rotated_job.seed) begin
      previous_seed[rotated_job.ant] <= rotated;
      average_column <= ADDR_W'(rotated_job.column - 1'b1);
      average_ant <= rotated_job.ant;
      average_bank <= rotated_job.bank;
      average_value.re <= CH_W'((CH_W + 1)'(previous_seed[rotated_job.ant].re) +
                                (CH_W + 1)'(rotated.re) >>> 1);
      average_value.im <= CH_W'((CH_W + 1)'(previous_seed[rotated_job.ant].im) +
                                (CH_W + 1)'(rotated.im) >>> 1);
    end
  end

  // the write is registered, so every mask pin has a flop of its own
  logic write_valid;
  logic write_bank;
  logic [ADDR_W-1:0] write_addr;
  logic [2*NA*ENTRY_W-1:0] write_mask;
  chan_t write_value;
  chan_t write_data;

  always_comb begin
    write_valid = 1'b0;
    write_bank  = rotated_job.bank;
    write_addr  = ADDR_W'(rotated_job.column);
    write_mask  = '0;
    write_value = write_now ? rotated : average_value;
    if (write_now) begin
      write_valid = 1'b1;
      write_mask[(32'(rotated_job.parity)*NA+32'(rotated_job.ant))*ENTRY_W+:ENTRY_W] = '1;
    end else if (average_pending) begin
      write_valid = 1'b1;
      write_bank = average_bank;
      write_addr = average_column;
      write_mask[(NA+32'(average_ant))*ENTRY_W+:ENTRY_W] = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_wr_valid <= 1'b0;
    end else if (clear) begin
      bank_wr_valid <= 1'b0;
    end else begin
      bank_wr_valid <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    bank_wr_bank <= write_bank;
    bank_wr_addr <= write_addr;
    bank_wr_mask <= write_mask;
    write_data   <= write_value;
  end

  always_comb begin
    for (int e = 0; e < 2 * NA; e++) bank_wr_data[e*ENTRY_W+:ENTRY_W] = write_data;
  end

  assign seed_out_valid = rotated_valid && rotated_job.seed;
  assign seed_out_bank = rotated_job.bank;
  assign seed_out_column = rotated_job.column;
  assign seed_out_ant = rotated_job.ant;
  assign seed_out_counted = seed_counted[rotated_job.ant];
  assign seed_last_column = last_column;
  assign seed_out_value = rotated;

  assign edge_wr_valid = rotated_valid && rotated_job.write && rotated_job.at_edge && !rotated_job.seed;
  assign edge_wr_bank = rotated_job.bank;
  assign edge_wr_symbol = rotated_job.phase;
  assign edge_wr_side = rotated_job.side;
  assign edge_wr_ant = rotated_job.ant;
  assign edge_wr_value = rotated;

  assign report_start = rotated_valid && rotated_job.mark;
  assign report_bank = rotated_job.bank;
  assign report_entry = rotated_job.parity;
  // one block ends at a time, so its symbol waits here rather than in the rotator
  logic [SYM_W-1:0] mark_sym;
  logic [SLOT_W-1:0] mark_slot;
  logic [LOG2N_W-1:0] mark_log2n;
  logic mark_final;

  always_ff @(posedge clk) begin
    if (stage_valid[4] && stage[4].target.mark) begin
      mark_sym   <= stage[4].target.sym;
      mark_slot  <= stage[4].target.slot;
      mark_log2n <= stage[4].target.log2n;
      mark_final <= stage[4].target.final_window;
    end
  end

  assign report_sym   = mark_sym;
  assign report_slot  = mark_slot;
  assign report_log2n = mark_log2n;
  assign report_final = mark_final;

  // checks
  logic unused_fields;
  assign unused_fields = ^{xcorr.position, snoop_job.start, snoop_job.half, snoop_job.ctx.constellation,
                           seed_bin[0], seed_bin[BIN_W-1], stage[4].value, stage[4].negate,
                           stage[4].align, stage[4].bin_index, stage[4].delay,
                           rotated_job.column[COL_W-1], stage[4].target.sym[SYM_W-1:2]};

  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> !average_pending);
  assert property (@(posedge clk) disable iff (!rst_n) seed_inject |-> !decoded_valid && !snoop_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
    snoop_valid && is_pilot |-> carrier <= {half_span[CARRIER_W-2:0], 1'b0});
  assert property (@(posedge clk) disable iff (!rst_n) seed_inject |-> !$past(seed_inject));

`ifndef SYNTHESIS
  a_done_with_last :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      snoop_valid && is_preamble && last_block |-> fft_done_valid);
`endif

endmodule
