module lgn_header_decoder_check
  import lgn_pkg::*;
  import lgn_bch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic long_code,
    input logic search_load,
    input logic result_valid,
    // only the status and the correction count are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input hdr_result_t result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic check_zero,
    input logic [15:0] crc,
    input logic [15:0] crc_received,
    input logic fixed_valid,
    input logic fixed_last,
    input logic [BYTE_INDEX_W-1:0] fixed_index,
    input logic [CODE_LONG-1:0] word,
    input logic [CODE_LONG-1:0] fixed
);

  localparam int unsigned CountW = $clog2(CODE_LONG + 1);

  logic [BYTE_INDEX_W-1:0] last_byte;
  logic [BYTE_INDEX_W:0] bytes_fixed;
  logic [CountW-1:0] flipped;
  logic header_good;

  assign last_byte   = long_code ? BYTE_INDEX_W'(BYTES_LONG - 1) : BYTE_INDEX_W'(BYTES_SHORT - 1);
  assign header_good = result_valid && result.status == HDR_OK;

  // corrected bytes since the search was loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bytes_fixed <= '0;
    else if (abort || search_load) bytes_fixed <= '0;
    else if (fixed_valid) bytes_fixed <= bytes_fixed + 1'b1;
  end

  // positions the correction changed
  always_comb begin
    flipped = '0;
    for (int i = 0; i < CODE_LONG; i++) begin
      if (long_code || i < CODE_SHORT) flipped += CountW'(fixed[i] ^ word[i]);
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      c_good : cover (header_good);
      if (header_good) begin
        a_good_codeword : assert (check_zero && crc == crc_received);
        a_good_all_bytes : assert (bytes_fixed == {1'b0, last_byte} + 1'b1);
`ifdef HEADER_DISTANCE
        a_good_distance : assert (flipped <= CountW'(BCH_T) && 4'(flipped) == result.corrected);
`endif
      end
      if (fixed_valid) begin
        a_byte_order :
        assert (fixed_index == bytes_fixed[BYTE_INDEX_W-1:0] &&
            fixed_last == (fixed_index == last_byte));
      end
    end
  end
`else
  // the reset in disable iff is not a synchronous use of rst_n
  /* verilator lint_off SYNCASYNCNET */
  a_good_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) header_good |-> check_zero && crc == crc_received);

  a_good_all_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) header_good |-> bytes_fixed == {1'b0, last_byte} + 1'b1);

  a_good_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
    header_good |-> flipped <= CountW'(BCH_T) && 4'(flipped) == result.corrected);

  a_byte_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fixed_valid |-> fixed_index == bytes_fixed[BYTE_INDEX_W-1:0] && fixed_last == (fixed_index == last_byte));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind lgn_header_decoder lgn_header_decoder_check u_formal_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .abort       (abort),
    .long_code   (long_code),
    .search_load (state == ST_LOCATE && locate_done),
    .result_valid(result_valid),
    .result      (result),
    .check_zero  (check_zero),
    .crc         (crc),
    .crc_received(crc_received),
    .fixed_valid (fixed_valid),
    .fixed_last  (fixed_last),
    .fixed_index (fixed_index),
    .word        (word),
    .fixed       (fixed)
);
