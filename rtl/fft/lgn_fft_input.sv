module lgn_fft_input
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type fft_job_t = lgn_pkg::fft_job_t,
    parameter type burst_req_t = lgn_pkg::burst_req_t,
    parameter type burst_beat_t = lgn_pkg::burst_beat_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      job_valid,
    output logic                      job_ready,
    input  fft_job_t                  job,
    output logic                      burst_req_valid,
    input  logic                      burst_req_ready,
    output burst_req_t                burst_req,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  burst_beat_t               in,
    input  logic                      in_clip,
    input  logic                      pipe_empty,
    input  logic                      queue_room,
    input  logic                      advance,
    output logic                      take,
    output logic                      in_block,
    output logic        [LOG2N_W-1:0] log2n,
    output logic                      block_start,
    output logic                      block_ant,
    output logic signed [  EXP_W-1:0] block_exponent,
    output fft_job_t                  block_job,
    output cplx_t                     out_data,
    output logic                      out_sat,
    output logic                      out_clip,
    output logic                      out_mark
);

  localparam int unsigned NumAnt = CFG.num_ant;
  localparam int unsigned InW = CFG.in_w;
  localparam int unsigned LOG2_N_MAX = log2_n_max(CFG);
  localparam int unsigned CountW = LOG2_N_MAX;
  localparam int unsigned MantW = 16;
  localparam int unsigned QW = 4;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned Latency = 5;
  localparam int unsigned ProdW = DATA_W + MantW + 1;
  localparam int unsigned LowW = MantW / 2;
  localparam int unsigned PartW = DATA_W + LowW + 1;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [ProdW:0] aligned_t;
  typedef logic signed [PartW-1:0] part_t;

  logic busy;
  fft_job_t current;
  logic [2:0] requests;
  logic [2:0] request_count;
  logic [SIDX_W-1:0] burst_start;
  logic [CountW-1:0] burst_mask;
  logic [CountW-1:0] beat_count;
  logic beat_ant;
  logic [CountW-1:0] last_beat;
  logic first;
  logic [QW-1:0] ref_shift;

  logic [QW-1:0] tag_shift;
  logic [MantW-1:0] tag_mantissa;
  logic [QW-1:0] block_ref;

  cplx_t raw_data;
  logic [MantW-1:0] raw_mantissa;
  logic [ShiftW-1:0] raw_shift;
  part_t high_re;
  part_t low_re;
  part_t high_im;
  part_t low_im;
  logic [ShiftW-1:0] part_shift;
  prod_t prod_re;
  prod_t prod_im;
  logic [ShiftW-1:0] prod_shift;
  aligned_t aligned_re;
  aligned_t aligned_im;
  logic [1:0] part_sat;
  cplx_t scaled;
  logic [Latency-1:0] mark_pipe;
  logic [Latency-1:0] clip_pipe;
  logic kept;

  // the beat's sample index is not needed, the burst count gives the position
  logic unused_sidx;
  assign unused_sidx = ^in.sidx;

  // Job and burst requests. The job's size is compared with the pipeline's a clock ahead, which
  // is exact because the size on the job port never changes in the clock in which a job is
  // presented (the sequencer sets a frame's context clocks before its first job).
  logic size_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_match <= 1'b0;
    end else begin
      size_match <= (job_valid && job_ready) || (job.ctx.log2n == log2n);
    end
  end

  assign job_ready = !busy && !clear && queue_room && (pipe_empty || size_match);

  // a half job reads the second half of its window twice per antenna
  assign request_count = current.half ? 3'(2 * NumAnt) : 3'(NumAnt);
  assign burst_start = current.half ? current.start + (SIDX_W'(1) << (log2n - 1'b1)) :
      current.start;
  assign burst_mask = current.half ? last_beat >> 1 : last_beat;

  assign burst_req_valid = busy && !clear && (requests < request_count);
  assign burst_req = '{
          start: burst_start,
          log2len: current.half ? log2n - 1'b1 : log2n,
          ant: current.half ? requests[1] : requests[0],
          dest: DEST_FFT
      };

  assign in_ready = busy && !clear;
  assign take = in_valid && in_ready;
  assign first = beat_count == '0;
  assign in_block = busy && !first;
  assign last_beat = CountW'((1 << log2n) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      requests   <= '0;
      beat_count <= '0;
      beat_ant   <= 1'b0;
      log2n      <= LOG2N_W'(LOG2_N_MAX);
      ref_shift  <= '0;
    end else if (clear) begin
      busy       <= 1'b0;
      requests   <= '0;
      beat_count <= '0;
      beat_ant   <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        busy     <= 1'b1;
        requests <= '0;
        beat_ant <= 1'b0;
        log2n    <= job.ctx.log2n;
      end
      if (burst_req_valid && burst_req_ready) begin
        requests <= requests + 3'd1;
      end
      if (take) begin
        if (first) begin
          ref_shift <= tag_shift;
        end
        if (beat_count == last_beat) begin
          beat_count <= '0;
          beat_ant   <= 1'b1;
          if (beat_ant || NumAnt == 1) begin
            busy <= 1'b0;
          end
        end else begin
          beat_count <= beat_count + CountW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      current <= job;
    end
  end

  // block bookkeeping for the output side
  assign block_start = take && first;
  assign block_ant = beat_ant;
  assign block_job = current;
  assign block_ref = tag_shift;
  assign block_exponent = EXP_W'((32'(log2n) + 1) / 2 + InW - 15) - EXP_W'(block_ref);

  lgn_fft_gain_rom u_gain (
      .code    (in.tag),
      .shift   (tag_shift),
      .mantissa(tag_mantissa)
  );

  // The product is rounded at bit shift - 1 and shifted right by shift. The
  // shift is taken in one register and the rounding in the next, from
  // floor((v + 2^(s-1)) / 2^s) = floor((floor(v / 2^(s-1)) + 1) / 2), and a
  // shift of 0 is aligned one bit up so that the same rounding step keeps it.
  function automatic aligned_t align(prod_t value, logic [ShiftW-1:0] shift);
    if (shift == '0) begin
      return aligned_t'(value) <<< 1;
    end
    return aligned_t'(value) >>> (shift - ShiftW'(1));
  endfunction

  function automatic logic [DATA_W:0] fit(aligned_t value);
    prod_t rounded;
    logic  over;
    rounded = prod_t'((value + aligned_t'(1)) >>> 1);
    over = (rounded > prod_t'(2 ** (DATA_W - 1) - 1)) || (rounded < -prod_t'(2 ** (DATA_W - 1)));
    if (over) begin
      return {1'b1, rounded[ProdW-1], {(DATA_W - 1) {!rounded[ProdW-1]}}};
    end
    return {1'b0, rounded[DATA_W-1:0]};
  endfunction

  // an antenna left out of the frame enters as zeros
  assign kept = take && !current.ctx.ant_off[beat_ant];

  // gain compensation: half products, whole products, shift, rounding
  always_ff @(posedge clk) begin
    if (advance) begin
      raw_data     <= kept ? in.sample : '0;
      raw_mantissa <= take ? tag_mantissa : '0;
      raw_shift    <= ShiftW'(InW) + ShiftW'(tag_shift) - ShiftW'(first ? tag_shift : ref_shift);
      high_re      <= raw_data.re * $signed({1'b0, raw_mantissa[MantW-1:LowW]});
      low_re       <= raw_data.re * $signed({1'b0, raw_mantissa[LowW-1:0]});
      high_im      <= raw_data.im * $signed({1'b0, raw_mantissa[MantW-1:LowW]});
      low_im       <= raw_data.im * $signed({1'b0, raw_mantissa[LowW-1:0]});
      part_shift   <= raw_shift;
      prod_re      <= (prod_t'(high_re) <<< LowW) + prod_t'(low_re);
      prod_im      <= (prod_t'(high_im) <<< LowW) + prod_t'(low_im);
      prod_shift   <= part_shift;
      aligned_re   <= align(prod_re, prod_shift);
      aligned_im   <= align(prod_im, prod_shift);
      out_data     <= scaled;
      out_sat      <= part_sat[0] || part_sat[1];
    end
  end

  assign {part_sat[0], scaled.re} = fit(aligned_re);
  assign {part_sat[1], scaled.im} = fit(aligned_im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_pipe <= '0;
      clip_pipe <= '0;
    end else if (clear) begin
      mark_pipe <= '0;
      clip_pipe <= '0;
    end else if (advance) begin
      mark_pipe <= {mark_pipe[Latency-2:0], block_start};
      clip_pipe <= {clip_pipe[Latency-2:0], kept && in_clip};
    end
  end

  assign out_mark = mark_pipe[Latency-1];
  assign out_clip = clip_pipe[Latency-1];

`ifndef SYNTHESIS
  // the reset only disables the assertions here, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  job_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) job_valid && !job_ready |=> job_valid && $stable(
      job
  ))
  else $error("job changed while waiting");

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) burst_req_valid && !burst_req_ready |=> burst_req_valid && $stable(
      burst_req
  ))
  else $error("burst request changed while waiting");

  job_size_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear) job_valid |-> $stable(
      job.ctx.log2n
  ))
  else $error("job size changed in the clock in which the job is presented");

  job_size :
  assert property (@(posedge clk) disable iff (!rst_n || clear) job_valid |-> job.ctx.log2n >= LOG2N_W'(4) && job.ctx.log2n <= LOG2N_W'(LOG2_N_MAX))
  else $error("job frame size outside the build");

  beat_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear) take |-> in.first == ((beat_count & burst_mask) == '0) && in.last == ((beat_count & burst_mask) == burst_mask) && in.ant == beat_ant && in.dest == DEST_FFT)
  else $error("burst beat out of order");

  beat_requested :
  assert property (@(posedge clk) disable iff (!rst_n || clear) take |-> requests > (current.half ? 3'({beat_ant, beat_count > burst_mask}) : 3'(beat_ant)))
  else $error("burst beat before its request");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
