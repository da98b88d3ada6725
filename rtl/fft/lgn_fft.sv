module lgn_fft
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type fft_job_t = lgn_pkg::fft_job_t,
    parameter type burst_req_t = lgn_pkg::burst_req_t,
    parameter type burst_beat_t = lgn_pkg::burst_beat_t,
    parameter type fft_beat_t = lgn_pkg::fft_beat_t,
    parameter type fft_done_t = lgn_pkg::fft_done_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear_next,
    input  logic        job_valid,
    output logic        job_ready,
    input  fft_job_t    job,
    output logic        burst_req_valid,
    input  logic        burst_req_ready,
    output burst_req_t  burst_req,
    input  logic        in_valid,
    output logic        in_ready,
    input  burst_beat_t in,
    input  logic        in_clip,
    output logic        out_valid,
    output fft_beat_t   out,
    output fft_job_t    out_job,
    output logic        done_valid,
    output fft_done_t   done,
    output logic        saturated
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
  localparam int unsigned LOG2_N_MAX = log2_n_max(CFG);
  localparam int unsigned NumStages = LOG2_N_MAX;
  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned PosW = LOG2_N_MAX;

  typedef struct packed {
    fft_job_t job;
    logic ant;
    logic signed [EXP_W-1:0] exponent;
  } block_t;

  logic advance;
  logic take;
  logic in_block;
  logic [LOG2N_W-1:0] log2n;
  logic block_start;
  logic block_ant;
  logic signed [EXP_W-1:0] block_exponent;
  fft_job_t block_job;
  logic pipe_empty;
  logic queue_room;

  cplx_t chain_data[NumStages+1];
  logic chain_sat[NumStages+1];
  logic chain_mark[NumStages+1];

  block_t queue[Depth];
  logic [PtrW-1:0] head;
  logic [PtrW-1:0] tail;
  logic [PtrW:0] blocks;
  block_t current;
  logic block_end;

  logic [PosW-1:0] count;
  logic [PosW-1:0] position;
  logic counting;
  logic beat_live;
  logic [PosW-1:0] last_position;
  logic [CARRIER_W-1:0] bin;
  logic job_sat;
  logic chain_clip;
  logic [PosW-1:0] range_count;
  logic [PosW-1:0] range_over;
  logic [PosW-1:0] range_position;
  logic range_counting;
  logic range_live;
  logic range_beat;
  logic [PosW:0] range_total;
  logic [Depth-1:0] block_over;
  logic [PtrW-1:0] range_ptr;
  logic [MAX_ANT-1:0] job_over;
  logic [Depth-1:0] block_gap;
  logic [PtrW-1:0] gap_ptr;
  logic [MAX_ANT-1:0] job_gap;
  logic done_pending;
  logic signed [EXP_W-1:0] first_exponent;
  logic out_beat;
  logic done_pulse;
  logic done_sat;

  // the pipeline steps on every beat taken, and drains between blocks
  assign advance = take || (!in_block && !pipe_empty);
  assign pipe_empty = blocks == '0;
  assign queue_room = 32'(blocks) + NumAnt <= Depth;

  lgn_fft_input #(
      .CFG         (CFG),
      .fft_job_t   (fft_job_t),
      .burst_req_t (burst_req_t),
      .burst_beat_t(burst_beat_t)
  ) u_input (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .burst_req_valid(burst_req_valid),
      .burst_req_ready(burst_req_ready),
      .burst_req      (burst_req),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in             (in),
      .pipe_empty     (pipe_empty),
      .queue_room     (queue_room),
      .advance        (advance),
      .take           (take),
      .in_block       (in_block),
      .log2n          (log2n),
      .block_start    (block_start),
      .block_ant      (block_ant),
      .block_exponent (block_exponent),
      .block_job      (block_job),
      .out_data       (chain_data[0]),
      .in_clip        (in_clip),
      .out_sat        (chain_sat[0]),
      .out_clip       (chain_clip),
      .out_mark       (chain_mark[0])
  );

  // radix-2^2 stages, largest delay first, rotator after every second stage
  for (genvar i = 0; i < NumStages; i++) begin : g_stage
    localparam int unsigned Log2Delay = NumStages - 1 - i;

    cplx_t stage_data;
    logic  stage_sat;
    logic  stage_mark;

    lgn_fft_stage #(
        .LOG2_N_MAX(LOG2_N_MAX),
        .LOG2_DELAY(Log2Delay)
    ) u_stage (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (clear),
        .advance (advance),
        .log2n   (log2n),
        .in_data (chain_data[i]),
        .in_sat  (chain_sat[i]),
        .in_mark (chain_mark[i]),
        .out_data(stage_data),
        .out_sat (stage_sat),
        .out_mark(stage_mark)
    );

    if (Log2Delay % 2 == 0 && Log2Delay >= 2) begin : g_rotator
      lgn_fft_rotator #(
          .LOG2_N_MAX(LOG2_N_MAX),
          .LOG2_DELAY(Log2Delay)
      ) u_rotator (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (clear),
          .advance (advance),
          .log2n   (log2n),
          .in_data (stage_data),
          .in_sat  (stage_sat),
          .in_mark (stage_mark),
          .out_data(chain_data[i+1]),
          .out_sat (chain_sat[i+1]),
          .out_mark(chain_mark[i+1])
      );
    end else begin : g_direct
      assign chain_data[i+1] = stage_data;
      assign chain_sat[i+1]  = stage_sat;
      assign chain_mark[i+1] = stage_mark;
    end
  end

  // blocks in flight, pushed at their first input beat and popped after their last output beat
  assign current = queue[head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head   <= '0;
      tail   <= '0;
      blocks <= '0;
    end else if (clear) begin
      head   <= '0;
      tail   <= '0;
      blocks <= '0;
    end else begin
      if (block_start) begin
        tail <= tail + PtrW'(1);
      end
      if (block_end) begin
        head <= head + PtrW'(1);
      end
      blocks <= blocks + (PtrW + 1)'(block_start) - (PtrW + 1)'(block_end);
    end
  end

  always_ff @(posedge clk) begin
    if (block_start) begin
      queue[tail] <= '{job: block_job, ant: block_ant, exponent: block_exponent};
    end
  end

  // Samples clipped at the converter or clamped by the compensation are counted per block as it
  // leaves the compensation, and a block with N/4 or more is out of range.
  assign range_position = chain_mark[0] ? '0 : range_count;
  assign range_live = advance && (chain_mark[0] || range_counting);
  assign range_beat = chain_sat[0] || chain_clip;
  assign range_total = (PosW + 1)'(chain_mark[0] ? '0 : range_over) + (PosW + 1)'(range_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_count    <= '0;
      range_counting <= 1'b0;
      range_over     <= '0;
      range_ptr      <= '0;
    end else if (clear) begin
      range_count    <= '0;
      range_counting <= 1'b0;
      range_over     <= '0;
      range_ptr      <= '0;
    end else if (range_live) begin
      range_count <= range_position + PosW'(1);
      range_over  <= PosW'(range_total);
      if (chain_mark[0]) begin
        range_counting <= 1'b1;
      end
      if (range_position == last_position) begin
        range_counting <= 1'b0;
        range_ptr      <= range_ptr + PtrW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (range_live && range_position == last_position) begin
      block_over[range_ptr] <= range_total >= (PosW + 1)'((1 << log2n) >> 2);
    end
  end

  // gap check
  // The pipeline runs on the beats that leave the compensation rather than on advance, so a
  // block's flag is in the queue long before its last beat leaves the stages.
  localparam int unsigned PowerW = 25;
  localparam int unsigned DeltaW = PowerW + 1;
  localparam int unsigned Run4W = PowerW + 2;
  localparam int unsigned Run8W = PowerW + 3;
  localparam int unsigned RefW = PowerW + 6;
  localparam int unsigned LineLen = 72;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [PosW-1:0] position;
  } gap_tag_t;

  gap_tag_t gap_tag[8];
  logic [DATA_W-1:0] magnitude_re;
  logic [DATA_W-1:0] magnitude_im;
  logic [DATA_W+7:0] half_re[2];
  logic [DATA_W+7:0] half_im[2];
  logic [2*DATA_W-1:0] square_re;
  logic [2*DATA_W-1:0] square_im;
  logic [PowerW-1:0] power;
  logic [PowerW-1:0] power_line[LineLen];
  logic [PowerW-1:0] leave_4;
  logic [PowerW-1:0] leave_8;
  logic [PowerW-1:0] leave_64;
  logic [PowerW-1:0] leave_68;
  logic [PowerW-1:0] leave_72;
  logic signed [DeltaW-1:0] delta_head_4;
  logic signed [DeltaW-1:0] delta_head_8;
  logic signed [DeltaW-1:0] delta_before;
  logic signed [DeltaW-1:0] delta_after;
  logic signed [DeltaW-1:0] delta_tail_8;
  logic signed [DeltaW-1:0] delta_tail_4;
  logic [Run4W-1:0] run_head_4;
  logic [Run8W-1:0] run_head_8;
  logic [RefW-1:0] ref_before;
  logic [RefW-1:0] ref_after;
  logic [Run8W-1:0] run_tail_8;
  logic [Run4W-1:0] run_tail_4;
  logic gap_hit;
  logic gap_seen;
  logic gap_block;

  assign gap_tag[0] = '{
          valid: range_live,
          first: chain_mark[0],
          last: range_position == last_position,
          position: range_position
      };

  // magnitudes
  always_ff @(posedge clk) begin
    magnitude_re <= chain_data[0].re[DATA_W-1] ? DATA_W'(-chain_data[0].re) : DATA_W'(chain_data[0].re);
    magnitude_im <= chain_data[0].im[DATA_W-1] ? DATA_W'(-chain_data[0].im) : DATA_W'(chain_data[0].im);
  end

  // squares from 16 x 8 halves, then the power
  always_ff @(posedge clk) begin
    half_re[0] <= magnitude_re * magnitude_re[7:0];
    half_re[1] <= magnitude_re * magnitude_re[DATA_W-1:8];
    half_im[0] <= magnitude_im * magnitude_im[7:0];
    half_im[1] <= magnitude_im * magnitude_im[DATA_W-1:8];
    square_re  <= (2 * DATA_W)'(half_re[0]) + ((2 * DATA_W)'(half_re[1]) << 8);
    square_im  <= (2 * DATA_W)'(half_im[0]) + ((2 * DATA_W)'(half_im[1]) << 8);
    power      <= PowerW'(((2 * DATA_W + 1)'(square_re) + (2 * DATA_W + 1)'(square_im)) >> 7);
  end

  // samples leaving each sum, zero before the block's first sample
  assign leave_4  = 32'(gap_tag[4].position) >= 32'd4 ? power_line[3] : '0;
  assign leave_8  = 32'(gap_tag[4].position) >= 32'd8 ? power_line[7] : '0;
  assign leave_64 = 32'(gap_tag[4].position) >= 32'd64 ? power_line[63] : '0;
  assign leave_68 = 32'(gap_tag[4].position) >= 32'd68 ? power_line[67] : '0;
  assign leave_72 = 32'(gap_tag[4].position) >= 32'd72 ? power_line[71] : '0;

  // power line and the change of each sum
  always_ff @(posedge clk) begin
    if (gap_tag[4].valid) begin
      power_line[0] <= power;
      for (int i = 1; i < LineLen; i++) power_line[i] <= power_line[i-1];
      delta_head_4 <= DeltaW'(power) - DeltaW'(leave_4);
      delta_head_8 <= DeltaW'(power) - DeltaW'(leave_8);
      delta_after  <= DeltaW'(power) - DeltaW'(leave_64);
      delta_before <= DeltaW'(leave_8) - DeltaW'(leave_72);
      delta_tail_8 <= DeltaW'(leave_64) - DeltaW'(leave_72);
      delta_tail_4 <= DeltaW'(leave_68) - DeltaW'(leave_72);
    end
  end

  // running sums, restarted at each block
  always_ff @(posedge clk) begin
    if (gap_tag[5].valid) begin
      run_head_4 <= (gap_tag[5].first ? '0 : run_head_4) + Run4W'(delta_head_4);
      run_head_8 <= (gap_tag[5].first ? '0 : run_head_8) + Run8W'(delta_head_8);
      ref_before <= (gap_tag[5].first ? '0 : ref_before) + RefW'(delta_before);
      ref_after  <= (gap_tag[5].first ? '0 : ref_after) + RefW'(delta_after);
      run_tail_8 <= (gap_tag[5].first ? '0 : run_tail_8) + Run8W'(delta_tail_8);
      run_tail_4 <= (gap_tag[5].first ? '0 : run_tail_4) + Run4W'(delta_tail_4);
    end
  end

  // runs at either end of the last 72 samples against the 64 beside them
  always_ff @(posedge clk) begin
    gap_hit <= 32'(gap_tag[6].position) >= LineLen - 1 &&
        (RefW'(run_head_8) < (ref_before >> 9) || RefW'(run_head_4) < (ref_before >> 14) ||
         RefW'(run_tail_8) < (ref_after >> 9) || RefW'(run_tail_4) < (ref_after >> 14));
  end

  for (genvar i = 1; i < 8; i++) begin : g_gap_tag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gap_tag[i] <= '0;
      end else if (clear) begin
        gap_tag[i] <= '0;
      end else begin
        gap_tag[i] <= gap_tag[i-1];
      end
    end
  end

  // flag of each block into the queue, in block order
  assign gap_block = gap_hit || (!gap_tag[7].first && gap_seen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_seen <= 1'b0;
      gap_ptr  <= '0;
    end else if (clear) begin
      gap_seen <= 1'b0;
      gap_ptr  <= '0;
    end else if (gap_tag[7].valid) begin
      gap_seen <= gap_block;
      if (gap_tag[7].last) begin
        gap_ptr <= gap_ptr + PtrW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gap_tag[7].valid && gap_tag[7].last) begin
      block_gap[gap_ptr] <= gap_block;
    end
  end

  // output positions count from the block marker, bins are their bit reverse
  assign position = chain_mark[NumStages] ? '0 : count;
  assign beat_live = advance && (chain_mark[NumStages] || counting);
  assign last_position = PosW'((1 << log2n) - 1);
  assign block_end = beat_live && position == last_position;

  always_comb begin
    bin = '0;
    for (int b = 0; b < LOG2_N_MAX; b++) begin
      if (LOG2N_W'(b) < log2n) begin
        bin[log2n-LOG2N_W'(b+1)] = position[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count    <= '0;
      counting <= 1'b0;
    end else if (clear) begin
      count    <= '0;
      counting <= 1'b0;
    end else if (advance) begin
      count <= position + PosW'(1);
      if (chain_mark[NumStages]) begin
        counting <= 1'b1;
      end else if (block_end) begin
        counting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat <= 1'b0;
    end else begin
      out_beat <= beat_live && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_live) begin
      out <= '{
          data: chain_data[NumStages],
          bin: bin,
          ant: current.ant,
          exponent: current.exponent,
          first: position == '0,
          last: block_end
      };
      out_job <= current.job;
    end
  end

  // a beat or completion registered as clear rises is withheld, so nothing leaves during clear
  assign out_valid  = out_beat && !clear;
  assign done_valid = done_pulse && !clear;
  assign saturated  = done_sat && !clear;

  // job completion after the last beat of its last block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_sat        <= 1'b0;
      job_over       <= '0;
      job_gap        <= '0;
      done_pending   <= 1'b0;
      done_pulse     <= 1'b0;
      done_sat       <= 1'b0;
      done           <= '0;
      first_exponent <= '0;
    end else if (clear) begin
      job_sat      <= 1'b0;
      job_over     <= '0;
      job_gap      <= '0;
      done_pending <= 1'b0;
      done_pulse   <= 1'b0;
      done_sat     <= 1'b0;
    end else begin
      done_pulse <= 1'b0;
      done_sat   <= 1'b0;
      if (beat_live) begin
        job_sat <= job_sat || chain_sat[NumStages];
      end
      if (block_end) begin
        job_over[current.ant] <= job_over[current.ant] || block_over[head];
        job_gap[current.ant]  <= job_gap[current.ant] || block_gap[head];
      end
      if (block_end && current.ant == 1'(NumAnt - 1)) begin
        done_pending <= 1'b1;
      end else if (block_end) begin
        first_exponent <= current.exponent;
      end
      if (done_pending) begin
        done_pending   <= 1'b0;
        done_pulse     <= 1'b1;
        done_sat       <= job_sat;
        job_sat        <= beat_live && chain_sat[NumStages];
        done.slot      <= out_job.slot;
        done.saturated <= job_sat;
        done.overrange <= job_over;
        done.gap       <= job_gap;
        job_over       <= '0;
        job_gap        <= '0;
        if (NumAnt == 1) begin
          done.exponent <= '{'0, out.exponent};
        end else begin
          done.exponent <= '{out.exponent, first_exponent};
        end
      end
    end
  end

`ifndef SYNTHESIS
  // the reset only disables the assertions here, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || clear) blocks <= (PtrW + 1)'(Depth))
  else $error("block queue overflow");

  output_has_block :
  assert property (@(posedge clk) disable iff (!rst_n || clear) beat_live |-> !pipe_empty)
  else $error("output beat with no block in flight");

  clip_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n || clear) done_pending |-> !block_end)
  else $error("block end in the clock that completes the job before it");

  size_steady :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !pipe_empty |=> $stable(log2n))
  else $error("frame size changed with blocks in flight");

  done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || clear) done_pulse |-> $past(
      out_beat && out.last, 1
  ))
  else $error("done without a last beat");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
