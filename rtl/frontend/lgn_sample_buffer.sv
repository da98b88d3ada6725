module lgn_sample_buffer
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type pair_t = lgn_pkg::pair_t,
    parameter type burst_req_t = lgn_pkg::burst_req_t,
    parameter type burst_beat_t = lgn_pkg::burst_beat_t
) (
    input logic clk,
    input logic rst_n,
    input logic rst_early_n,
    input logic clear_next,
    input logic wr_valid,
    input pair_t wr_pair,
    input logic [SIDX_W-1:0] wr_sidx,
    input logic skew_error,
    input logic [LOG2N_W-1:0] log2n,
    output logic tap_valid,
    output pair_t tap_cur,
    output pair_t tap_half,
    output pair_t tap_full,
    output logic [SIDX_W-1:0] tap_sidx,
    output logic [LOG2N_W-1:0] tap_log2n,
    input logic burst_req_valid,
    output logic burst_req_ready,
    input burst_req_t burst_req,
    output logic burst_valid,
    input logic burst_ready,
    output burst_beat_t burst,
    output logic overrun
);

  // The unit registers its own clear from the clear of the next clock, so that no path from a
  // port passes through it and the clear port drives one flop.
  logic clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear <= 1'b0;
    end else begin
      clear <= clear_next;
    end
  end

  localparam int unsigned NumAnt = CFG.num_ant;
  localparam int unsigned InW = CFG.in_w;
  localparam int unsigned Depth = sample_depth(CFG);
  localparam int unsigned DepthW = $clog2(Depth);
  localparam int unsigned Words = Depth / 2;
  localparam int unsigned AddrW = DepthW - 1;
  localparam int unsigned WordIdxW = SIDX_W - 1;
  localparam int unsigned LaneBits = 2 * InW + GAIN_W;
  localparam int unsigned PairBits = NumAnt * LaneBits;
  localparam int unsigned WordBits = 2 * PairBits;
  localparam int unsigned FillW = DepthW + 1;
  localparam int unsigned LenW = DepthW + 1;
  localparam int unsigned FifoWords = 4;
  localparam int unsigned FifoPtrW = $clog2(FifoWords);
  localparam int unsigned FifoCountW = FifoPtrW + 1;
  localparam int unsigned PrimeWords = 3;
  localparam int unsigned MinLog2N = 5;

  typedef logic [LaneBits-1:0] lane_t;
  typedef logic [PairBits-1:0] packed_pair_t;
  typedef logic [WordBits-1:0] word_t;

  typedef enum logic [1:0] {
    OP_NONE,
    OP_TAP_HALF,
    OP_TAP_FULL,
    OP_BURST
  } read_op_e;

  // packing
  function automatic packed_pair_t pack_pair(pair_t pair);
    packed_pair_t packed_bits;
    for (int a = 0; a < NumAnt; a++) begin
      packed_bits[a*LaneBits+:LaneBits] = {
        pair.tag[a], pair.sample[a].im[InW-1:0], pair.sample[a].re[InW-1:0]
      };
    end
    return packed_bits;
  endfunction

  function automatic cplx_t unpack_sample(logic [2*InW-1:0] lane);
    cplx_t value;
    logic signed [InW-1:0] re;
    logic signed [InW-1:0] im;
    re = lane[InW-1:0];
    im = lane[2*InW-1:InW];
    value.re = DATA_W'(re);
    value.im = DATA_W'(im);
    return value;
  endfunction

  function automatic pair_t unpack_pair(packed_pair_t packed_bits);
    pair_t pair;
    pair = '0;
    for (int a = 0; a < NumAnt; a++) begin
      pair.sample[a] = unpack_sample(packed_bits[a*LaneBits+:2*InW]);
      pair.tag[a] = packed_bits[a*LaneBits+2*InW+:GAIN_W];
    end
    return pair;
  endfunction

  // input register
  logic in_valid;
  packed_pair_t in_pair;
  logic [SIDX_W-1:0] in_sidx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= wr_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid && !clear) begin
      in_pair <= pack_pair(wr_pair);
      in_sidx <= wr_sidx;
    end
  end

  // write side state
  logic even_held;
  packed_pair_t even_pair;
  logic [WordIdxW-1:0] even_word;
  logic [SIDX_W-1:0] head_sidx;
  logic head_valid;
  logic [FillW-1:0] fill;
  logic write_slot;
  logic partner_held;
  logic orphan_now;
  logic orphan_pending;
  logic orphan_write;

  assign write_slot   = in_valid && in_sidx[0];
  assign partner_held = even_held && (even_word == in_sidx[SIDX_W-1:1]);

  // a pair taken just before clear still moves the head, but counts as older than the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_held <= 1'b0;
      even_pair <= '0;
      even_word <= '0;
      head_sidx <= '0;
      head_valid <= 1'b0;
      fill <= '0;
    end else begin
      if (in_valid) begin
        head_sidx  <= in_sidx;
        head_valid <= 1'b1;
      end
      if (clear) begin
        even_held <= 1'b0;
        even_pair <= '0;
        fill <= '0;
      end else if (in_valid) begin
        even_held <= !in_sidx[0];
        if (!in_sidx[0]) begin
          even_pair <= in_pair;
          even_word <= in_sidx[SIDX_W-1:1];
        end
        if (fill != FillW'(Depth)) begin
          fill <= fill + 1'b1;
        end
      end
    end
  end

  // tap addresses
  logic [SIDX_W-1:0] half_dist;
  logic [DepthW-1:0] half_sidx;
  logic [DepthW-1:0] full_sidx;
  logic tap_stage2;
  logic tap_stage3;
  logic tap_stage4;
  logic [AddrW-1:0] half_addr;
  logic [LOG2N_W-1:0] placed_log2n;
  logic [AddrW-1:0] full_addr;
  logic half_upper;
  logic full_upper;
  logic half_ok;
  logic full_ok;

  assign half_dist = SIDX_W'(1) << (log2n - 1'b1);
  assign half_sidx = in_sidx[DepthW-1:0] - half_dist[DepthW-1:0];
  assign full_sidx = in_sidx[DepthW-1:0] - DepthW'(half_dist << 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_stage2 <= 1'b0;
      tap_stage3 <= 1'b0;
      tap_stage4 <= 1'b0;
    end else if (clear) begin
      tap_stage2 <= 1'b0;
      tap_stage3 <= 1'b0;
      tap_stage4 <= 1'b0;
    end else begin
      tap_stage2 <= in_valid;
      tap_stage3 <= tap_stage2;
      tap_stage4 <= tap_stage3;
    end
  end

  // After a skew error the indices jump, and a held even pair whose odd partner never comes
  // is written alone: at once when an even pair replaces it, or in the first clock after the
  // taps of an odd pair, while the register still holds it.
  assign orphan_now = in_valid && even_held && !in_sidx[0];
  assign orphan_write = orphan_now || (orphan_pending && !write_slot && !tap_stage2 && !tap_stage3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orphan_pending <= 1'b0;
    end else if (clear) begin
      orphan_pending <= 1'b0;
    end else if (write_slot && even_held && !partner_held) begin
      orphan_pending <= 1'b1;
    end else if (orphan_write) begin
      orphan_pending <= 1'b0;
    end
  end

  // inclusive compare because the fill count here excludes the pair in in_sidx
  always_ff @(posedge clk) begin
    if (in_valid) begin
      half_addr <= half_sidx[DepthW-1:1];
      placed_log2n <= log2n;
      full_addr <= full_sidx[DepthW-1:1];
      half_upper <= half_sidx[0];
      full_upper <= full_sidx[0];
      half_ok <= FillW'(half_dist) <= fill;
      full_ok <= FillW'(half_dist << 1) <= fill;
    end
  end

  // burst control
  logic burst_busy;
  logic busy_next;
  logic req_ready;
  logic [SIDX_W-1:0] start_sidx;
  logic burst_ant;
  burst_dest_e burst_dest;
  logic [WordIdxW-1:0] read_word;
  logic [LenW-1:0] words_left;
  logic read_first;
  logic [SIDX_W-1:0] beat_sidx;
  logic [LenW-1:0] beats_left;
  logic beat_first;
  logic primed;
  logic overrun_seen;
  logic burst_accept;
  logic beat_fire;
  logic beat_last;
  logic [LenW-1:0] req_len;

  // fifo of the selected antenna, two lanes per word
  logic [1:0][LaneBits-1:0] fifo_mem[FifoWords];
  logic [FifoPtrW-1:0] fifo_wr_ptr;
  logic [FifoPtrW-1:0] fifo_rd_ptr;
  logic [FifoCountW-1:0] fifo_count;
  logic fifo_push;
  logic fifo_pop;
  logic [1:0][LaneBits-1:0] push_word;

  // port arbitration
  logic port_taken;
  logic burst_read;
  logic ram_ce;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  word_t ram_wdata;
  word_t ram_rdata;
  read_op_e read_op;
  logic read_bypass;
  logic burst_pending;

  assign port_taken = write_slot || orphan_write || tap_stage2 || tap_stage3;
  assign burst_read = burst_busy && (words_left != '0) && !port_taken && !clear &&
      (fifo_count + FifoCountW'(burst_pending) < FifoCountW'(FifoWords));

  always_comb begin
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = read_word[AddrW-1:0];
    ram_wdata = {in_pair, partner_held ? even_pair : packed_pair_t'('0)};
    if (write_slot) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = in_sidx[DepthW-1:1];
    end else if (orphan_write) begin
      ram_ce    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = even_word[AddrW-1:0];
      ram_wdata = {packed_pair_t'('0), even_pair};
    end else if (tap_stage2) begin
      ram_ce   = 1'b1;
      ram_addr = half_addr;
    end else if (tap_stage3) begin
      ram_ce   = 1'b1;
      ram_addr = full_addr;
    end else if (burst_read) begin
      ram_ce = 1'b1;
    end
  end

  lgn_ram_sp #(
      .WORDS(Words),
      .WIDTH(WordBits)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wmask({WordBits{1'b1}}),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_op <= OP_NONE;
      read_bypass <= 1'b0;
    end else if (clear) begin
      read_op <= OP_NONE;
      read_bypass <= 1'b0;
    end else begin
      if (tap_stage2) begin
        read_op <= OP_TAP_HALF;
      end else if (tap_stage3) begin
        read_op <= OP_TAP_FULL;
      end else if (burst_read) begin
        read_op <= OP_BURST;
      end else begin
        read_op <= OP_NONE;
      end
      read_bypass <= burst_read && (even_held || orphan_pending) && (read_word == even_word);
    end
  end

  assign burst_pending = (read_op == OP_BURST);

  // the even pair of the word being assembled is not in the ram yet and comes from its register
  always_comb begin
    packed_pair_t lower;
    packed_pair_t upper;
    lower = read_bypass ? even_pair : ram_rdata[PairBits-1:0];
    upper = ram_rdata[WordBits-1:PairBits];
    push_word[0] = lower[LaneBits-1:0];
    push_word[1] = upper[LaneBits-1:0];
    if (NumAnt > 1 && burst_ant) begin
      push_word[0] = lower[PairBits-1-:LaneBits];
      push_word[1] = upper[PairBits-1-:LaneBits];
    end
  end

  assign fifo_push = burst_pending;

  // taps
  packed_pair_t half_data;

  always_ff @(posedge clk) begin
    if (read_op == OP_TAP_HALF) begin
      half_data <= '0;
      if (half_ok) begin
        half_data <= half_upper ? ram_rdata[WordBits-1:PairBits] : ram_rdata[PairBits-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid <= 1'b0;
    end else if (clear) begin
      tap_valid <= 1'b0;
    end else begin
      tap_valid <= tap_stage4;
    end
  end

  // the input register is reloaded four clocks on at the earliest and still holds this pair
  always_ff @(posedge clk) begin
    if (tap_stage4) begin
      tap_cur   <= unpack_pair(in_pair);
      tap_sidx  <= in_sidx;
      tap_log2n <= placed_log2n;
      tap_half  <= unpack_pair(half_data);
      tap_full  <= '0;
      if (full_ok) begin
        tap_full <=
            unpack_pair(full_upper ? ram_rdata[WordBits-1:PairBits] : ram_rdata[PairBits-1:0]);
      end
    end
  end

  // burst request
  assign burst_accept = burst_req_valid && burst_req_ready;

  always_comb begin
    busy_next = burst_busy;
    if (clear) begin
      busy_next = 1'b0;
    end else if (burst_accept) begin
      busy_next = 1'b1;
    end else if (beat_fire && beat_last) begin
      busy_next = 1'b0;
    end
  end

  // Ready is loaded one clock ahead, from the reset stage before rst_n and the clear of the
  // next clock, so a request is still taken in the first clock after a reset or a clear.
  always_ff @(posedge clk or negedge rst_early_n) begin
    if (!rst_early_n) begin
      req_ready <= 1'b0;
    end else begin
      req_ready <= !busy_next && !clear_next;
    end
  end

  assign burst_req_ready = req_ready;
  assign req_len = LenW'(1) << burst_req.log2len;

  // beats
  lane_t head_lane;

  assign head_lane = fifo_mem[fifo_rd_ptr][beat_sidx[0]];
  // hold the first beat until a few words are in hand, or the slots of a pair could starve the burst
  assign burst_valid = burst_busy && !clear && (fifo_count != '0) &&
      (primed || fifo_count >= FifoCountW'(PrimeWords) || (words_left == '0 && !burst_pending));
  assign beat_fire = burst_valid && burst_ready;
  assign beat_last = (beats_left == LenW'(1));
  assign fifo_pop = beat_fire && (beat_sidx[0] || beat_last);

  always_comb begin
    burst = '0;
    burst.sample = unpack_sample(head_lane[2*InW-1:0]);
    burst.tag = head_lane[2*InW+:GAIN_W];
    burst.sidx = beat_sidx;
    burst.ant = burst_ant;
    burst.dest = burst_dest;
    burst.first = beat_first;
    burst.last = beat_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_busy <= 1'b0;
      start_sidx <= '0;
      burst_ant <= 1'b0;
      burst_dest <= DEST_FFT;
      read_word <= '0;
      words_left <= '0;
      read_first <= 1'b0;
      beat_sidx <= '0;
      beats_left <= '0;
      beat_first <= 1'b0;
      primed <= 1'b0;
    end else if (clear) begin
      burst_busy <= 1'b0;
      words_left <= '0;
      beats_left <= '0;
    end else begin
      if (burst_accept) begin
        burst_busy <= 1'b1;
        start_sidx <= burst_req.start;
        burst_ant <= burst_req.ant;
        burst_dest <= burst_req.dest;
        read_word <= burst_req.start[SIDX_W-1:1];
        words_left <= (LenW'(burst_req.start[0]) + req_len + 1'b1) >> 1;
        read_first <= 1'b1;
        beat_sidx <= burst_req.start;
        beats_left <= req_len;
        beat_first <= 1'b1;
        primed <= 1'b0;
      end
      if (burst_read) begin
        read_word  <= read_word + 1'b1;
        words_left <= words_left - 1'b1;
        read_first <= 1'b0;
      end
      if (beat_fire) begin
        primed <= 1'b1;
        beat_sidx <= beat_sidx + 1'b1;
        beats_left <= beats_left - 1'b1;
        beat_first <= 1'b0;
        if (beat_last) begin
          burst_busy <= 1'b0;
        end
      end
    end
  end

  // fifo
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count  <= '0;
    end else if (clear) begin
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count  <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
      fifo_count <= fifo_count + FifoCountW'(fifo_push) - FifoCountW'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= push_word;
    end
  end

  // overrun check, one clock behind each burst read
  logic [SIDX_W-1:0] head_now;
  logic [FillW-1:0] fill_now;
  logic check_valid;
  logic [SIDX_W-1:0] check_dist;
  logic [WordIdxW-1:0] check_word_dist;
  logic [FillW-1:0] check_fill;
  logic [SIDX_W-1:0] check_sidx;

  // a pair still in the input register counts as written, and its word's old contents as gone
  assign head_now   = in_valid ? in_sidx : head_sidx;
  assign fill_now   = (in_valid && fill != FillW'(Depth)) ? fill + 1'b1 : fill;
  assign check_sidx = read_first ? start_sidx : {read_word, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_dist <= '0;
      check_word_dist <= '0;
      check_fill <= '0;
      overrun <= 1'b0;
      overrun_seen <= 1'b0;
    end else if (clear) begin
      check_valid <= 1'b0;
      overrun <= 1'b0;
      overrun_seen <= 1'b0;
    end else begin
      check_valid <= burst_read;
      check_dist <= head_now - check_sidx;
      check_word_dist <= head_now[SIDX_W-1:1] - check_sidx[SIDX_W-1:1];
      check_fill <= fill_now;
      overrun <= 1'b0;
      if (burst_accept) begin
        overrun_seen <= 1'b0;
      end else if (check_valid && !overrun_seen &&
                   (check_dist >= SIDX_W'(check_fill) || check_word_dist >= WordIdxW'(Words))) begin
        overrun <= 1'b1;
        overrun_seen <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic [SIDX_W-1:0] req_end;
  logic [SIDX_W-1:0] last_write_clock;

  assign req_end = burst_req.start + SIDX_W'(req_len) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_clock <= '1;
    end else if (wr_valid) begin
      last_write_clock <= '0;
    end else if (last_write_clock != '1) begin
      last_write_clock <= last_write_clock + 1'b1;
    end
  end

  a_pair_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> last_write_clock >= 3)
  else $error("pairs closer than four clocks");

  // A skew error restarts the pairing after the lost sample without a clear, and its flush
  // can wait for a stalled output, so the first pair after it may jump ahead.
  logic skew_jump;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_jump <= 1'b0;
    end else if (clear) begin
      skew_jump <= 1'b0;
    end else if (skew_error) begin
      skew_jump <= 1'b1;
    end else if (wr_valid) begin
      skew_jump <= 1'b0;
    end
  end

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      wr_valid && (fill != '0) && !skew_jump |-> wr_sidx == head_sidx + 1'b1)
  else $error("pair index not consecutive");

  a_pair_skew_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      wr_valid && (fill != '0) && skew_jump |-> !(wr_sidx - head_sidx - 1'b1 >= 32'h8000_0000))
  else $error("pair index behind after a skew error");

  a_log2n_range :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      in_valid |-> 32'(log2n) >= MinLog2N && 32'(log2n) <= log2_n_max(
      CFG
  ))
  else $error("search size out of range");

  a_req_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_accept |-> (in_valid || head_valid) && !(head_now - req_end >= 32'h8000_0000))
  else $error("burst asks for a sample not yet written");

  a_req_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_accept |-> 32'(burst_req.log2len) < DepthW)
  else $error("burst longer than half the buffer");

  a_req_ant :
  assert property (@(posedge clk) disable iff (!rst_n) burst_accept |-> 32'(burst_req.ant) < NumAnt)
  else $error("burst for an antenna that is not built");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      burst_valid && !burst_ready |=> burst_valid && $stable(
      burst
  ))
  else $error("beat changed while stalled");

  a_req_ready_when_idle :
  assert property (@(posedge clk) burst_req_ready == (rst_n && !burst_busy && !clear))
  else $error("request ready out of step with the burst state");

  a_req_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) burst_req_ready |-> !burst_valid)
  else $error("request taken during a burst");

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      fifo_push |-> (fifo_count < FifoCountW'(FifoWords)) || fifo_pop)
  else $error("burst fifo overflow");

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fifo_pop |-> fifo_count != '0)
  else $error("burst fifo underflow");

  a_burst_drained :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      beat_fire && beat_last |-> (words_left == '0) && !burst_pending && (fifo_count == 1))
  else $error("burst ended with words left");

  a_port_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {write_slot, orphan_write, tap_stage2, tap_stage3}
  ))
  else $error("port slots overlap");

  a_tap_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !clear) ##1 (!clear) [*4] |=> tap_valid)
  else $error("tap missing five clocks after its pair");

  a_overrun_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) overrun |=> !overrun)
  else $error("overrun longer than one clock");
`endif

endmodule
