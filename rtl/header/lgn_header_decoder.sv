module lgn_header_decoder
  import lgn_pkg::*;
  import lgn_bch_pkg::*;
#(
    parameter type hdr_soft_t   = lgn_pkg::hdr_soft_t,
    parameter type hdr_result_t = lgn_pkg::hdr_result_t,
    parameter type frame_ctx_t  = lgn_pkg::frame_ctx_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    input  logic        start,
    // only the size and guard are taken from the frame context
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_ctx_t  ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        soft_valid,
    output logic        soft_ready,
    input  hdr_soft_t   soft_bit,
    output logic        result_valid,
    output hdr_result_t result
);

  localparam int unsigned CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam int unsigned INFO_BYTES_SHORT = HDR_INFO_SHORT / BYTE_W;
  localparam int unsigned INFO_BYTES_LONG = HDR_INFO_LONG / BYTE_W;
  localparam int unsigned SYND_INDEX_W = $clog2(NUM_SYND);
  localparam int unsigned COUNT_W = $clog2(CODE_LONG + 1);

  // header field positions, first bit of each field is its most significant
  localparam int unsigned FIELD_CONST = 0;
  localparam int unsigned FIELD_LENGTH = 2;
  localparam int unsigned FIELD_FFT = 10;
  localparam int unsigned FIELD_GUARD = 12;
  localparam int unsigned FIELD_COUNT = 14;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_COMBINE,
    ST_SYNDROME,
    ST_EVALUATE,
    ST_LOCATE,
    ST_SEARCH,
    ST_CHECK
  } state_e;

  state_e state;
  logic [LOG2N_W-1:0] log2n_q;
  guard_e guard_q;
  logic long_code;
  logic abort;

  logic word_valid;
  logic [CODE_LONG-1:0] word;
  logic [BYTE_INDEX_W-1:0] byte_index;
  logic [BYTE_INDEX_W-1:0] last_byte;

  gf_t remainder[NUM_MINPOLY];
  gf_t syndrome[NUM_SYND];

  logic locate_done;
  gf_t locator[BCH_T + 1];
  logic [DEGREE_W-1:0] degree;
  logic overflow;
  logic [DEGREE_W-1:0] degree_q;
  logic overflow_q;

  logic root_valid;
  logic [BYTE_W-1:0] root;
  logic [BYTE_INDEX_W-1:0] root_index;
  logic root_last;

  logic fixed_valid;
  logic fixed_last;
  logic [BYTE_W-1:0] fixed_byte;
  logic [BYTE_INDEX_W-1:0] fixed_index;
  logic [COUNT_W-1:0] root_count;
  logic [CODE_LONG-1:0] fixed;

  gf_t check_remainder[NUM_MINPOLY];
  logic check_zero;
  logic [CRC_W-1:0] crc;
  logic [CRC_W-1:0] crc_received;
  logic [BYTE_INDEX_W-1:0] info_bytes;

  hdr_result_t decoded;
  logic fields_legal;
  logic echo_match;
  logic [1:0] fft_expected;

  assign long_code = log2n_q >= LOG2N_W'(9);
  assign last_byte = long_code ? BYTE_INDEX_W'(BYTES_LONG - 1) : BYTE_INDEX_W'(BYTES_SHORT - 1);
  assign info_bytes = long_code ? BYTE_INDEX_W'(INFO_BYTES_LONG) : BYTE_INDEX_W'(INFO_BYTES_SHORT);
  assign abort = clear || start;

  function automatic logic [BYTE_W-1:0] word_byte(logic [CODE_LONG-1:0] bits,
                                                  logic [BYTE_INDEX_W-1:0] index);
    logic [BYTE_W*(2**BYTE_INDEX_W)-1:0] padded;
    logic [BYTE_W-1:0] slice;
    padded = (BYTE_W * (2 ** BYTE_INDEX_W))'(bits);
    slice  = padded[BYTE_W*index+:BYTE_W];
    for (int p = 0; p < BYTE_W; p++) word_byte[BYTE_W-1-p] = slice[p];
  endfunction

  function automatic logic [CRC_W-1:0] crc_step(logic [CRC_W-1:0] value, logic [BYTE_W-1:0] data);
    logic [CRC_W-1:0] shifted;
    shifted = value;
    for (int p = BYTE_W - 1; p >= 0; p--) begin
      if (shifted[CRC_W-1] ^ data[p]) shifted = {shifted[CRC_W-2:0], 1'b0} ^ CRC_POLY;
      else shifted = {shifted[CRC_W-2:0], 1'b0};
    end
    return shifted;
  endfunction

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      log2n_q    <= '0;
      guard_q    <= GUARD_1_4;
      byte_index <= '0;
      degree_q   <= '0;
      overflow_q <= 1'b0;
    end else if (clear) begin
      state      <= ST_IDLE;
      byte_index <= '0;
    end else if (start) begin
      state      <= ST_COMBINE;
      log2n_q    <= ctx.log2n;
      guard_q    <= ctx.guard;
      byte_index <= '0;
    end else begin
      case (state)
        ST_COMBINE: begin
          if (word_valid) state <= ST_SYNDROME;
        end
        ST_SYNDROME: begin
          byte_index <= byte_index + 1'b1;
          if (byte_index == last_byte) state <= ST_EVALUATE;
        end
        ST_EVALUATE: begin
          state <= ST_LOCATE;
        end
        ST_LOCATE: begin
          if (locate_done) begin
            degree_q   <= degree;
            overflow_q <= overflow;
            state      <= ST_SEARCH;
          end
        end
        ST_SEARCH: begin
          if (fixed_valid && fixed_last) state <= ST_CHECK;
        end
        ST_CHECK: begin
          state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // soft combining and decision
  lgn_hdr_combiner #(
      .hdr_soft_t(hdr_soft_t)
  ) u_combiner (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (start),
      .long_code (long_code),
      .soft_valid(soft_valid),
      .soft_ready(soft_ready),
      .soft_bit  (soft_bit),
      .word_valid(word_valid),
      .word      (word)
  );

  // syndromes
  lgn_bch_remainder u_syndrome_remainder (
      .clk       (clk),
      .rst_n     (rst_n),
      .init      (state == ST_COMBINE && word_valid),
      .data_valid(state == ST_SYNDROME),
      .data      (word_byte(word, byte_index)),
      .remainder (remainder)
  );

  always_comb begin
    for (int i = 0; i < NUM_SYND; i++) begin
      syndrome[i] =
          syndrome_eval(remainder[lgn_bch_tables_pkg::BCH_SYND_SOURCE[i]], SYND_INDEX_W'(i));
    end
  end

  // error locator
  lgn_bch_sibm u_sibm (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (abort),
      .load    (state == ST_EVALUATE),
      .syndrome(syndrome),
      .done    (locate_done),
      .locator (locator),
      .degree  (degree),
      .overflow(overflow)
  );

  // error positions
  lgn_bch_chien u_chien (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (abort),
      .load      (state == ST_LOCATE && locate_done),
      .long_code (long_code),
      .locator   (locator),
      .root_valid(root_valid),
      .root      (root),
      .root_index(root_index),
      .root_last (root_last)
  );

  // correction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixed_valid <= 1'b0;
      fixed_last  <= 1'b0;
      root_count  <= '0;
    end else if (abort) begin
      fixed_valid <= 1'b0;
      fixed_last  <= 1'b0;
      root_count  <= '0;
    end else begin
      fixed_valid <= root_valid;
      fixed_last  <= root_valid && root_last;
      if (root_valid) root_count <= root_count + COUNT_W'($countones(root));
    end
  end

  always_ff @(posedge clk) begin
    if (root_valid) begin
      fixed_byte  <= word_byte(word, root_index) ^ root;
      fixed_index <= root_index;
    end
    if (state == ST_LOCATE && locate_done) fixed <= '0;
    else if (fixed_valid) begin
      for (int p = 0; p < BYTE_W; p++) fixed[BYTE_W*fixed_index+p] <= fixed_byte[BYTE_W-1-p];
    end
  end

  // checks on the corrected word
  lgn_bch_remainder u_check_remainder (
      .clk       (clk),
      .rst_n     (rst_n),
      .init      (state == ST_LOCATE && locate_done),
      .data_valid(fixed_valid),
      .data      (fixed_byte),
      .remainder (check_remainder)
  );

  always_comb begin
    check_zero = 1'b1;
    for (int j = 0; j < NUM_MINPOLY; j++) begin
      if (check_remainder[j] != '0) check_zero = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc <= '1;
    else if (state == ST_LOCATE && locate_done) crc <= '1;
    else if (fixed_valid && fixed_index < info_bytes) crc <= crc_step(crc, fixed_byte);
  end

  always_comb begin
    for (int b = 0; b < CRC_W; b++) begin
      crc_received[CRC_W-1-b] = long_code ? fixed[HDR_INFO_LONG+b] : fixed[HDR_INFO_SHORT+b];
    end
  end

  // fields
  always_comb begin
    decoded = '0;
    decoded.constellation = const_e'({fixed[FIELD_CONST], fixed[FIELD_CONST+1]});
    for (int b = 0; b < SYM_W; b++) decoded.num_data[SYM_W-1-b] = fixed[FIELD_LENGTH+b];
    decoded.fft_code = {fixed[FIELD_FFT], fixed[FIELD_FFT+1]};
    decoded.guard = guard_e'({fixed[FIELD_GUARD], fixed[FIELD_GUARD+1]});
    for (int b = 0; b < FRAME_CNT_W; b++)
    decoded.frame_count[FRAME_CNT_W-1-b] = fixed[FIELD_COUNT+b];
    for (int b = 0; b < HDR_INFO_LONG; b++) begin
      if (long_code || b < HDR_INFO_SHORT) decoded.info[HDR_INFO_LONG-1-b] = fixed[b];
    end
    decoded.corrected = 4'(root_count);
  end

  // formal builds below N = 256 echo log2(N) - 5
  assign fft_expected = (log2n_q >= LOG2N_W'(8)) ? 2'(log2n_q - LOG2N_W'(8))
                                                         : 2'(log2n_q - LOG2N_W'(5));
  assign fields_legal = decoded.constellation != CONST_BPSK && decoded.num_data != '0 &&
      decoded.guard != GUARD_RSVD;
  assign echo_match = decoded.fft_code == fft_expected && decoded.guard == guard_q;

  // result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result       <= '0;
    end else if (abort) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= state == ST_CHECK;
      if (state == ST_CHECK) begin
        result <= '0;
        if (overflow_q) result.status <= HDR_FAIL_BCH;
        else if (COUNT_W'(degree_q) != root_count) result.status <= HDR_FAIL_ROOTS;
        else if (!check_zero) result.status <= HDR_FAIL_SYND;
        else if (crc != crc_received) result.status <= HDR_FAIL_CRC;
        else if (!fields_legal) result.status <= HDR_FAIL_FIELD;
        else if (!echo_match) result.status <= HDR_FAIL_ECHO;
        else result <= decoded;
      end
    end
  end

`ifndef SYNTHESIS
  // assertions
  // the reset in disable iff is not a synchronous use of rst_n
  /* verilator lint_off SYNCASYNCNET */
  a_ok_is_codeword :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && result.status == HDR_OK |-> check_zero && crc == crc_received);

  a_ok_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && result.status == HDR_OK |-> result.corrected <= 4'(BCH_T));

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> !result_valid);

  a_ready_combining :
  assert property (@(posedge clk) disable iff (!rst_n) soft_ready |-> state == ST_COMBINE);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
