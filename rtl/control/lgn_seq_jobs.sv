module lgn_seq_jobs
  import lgn_pkg::*;
#(
    parameter type fft_job_t   = lgn_pkg::fft_job_t,
    parameter type slot_desc_t = lgn_pkg::slot_desc_t,
    parameter type frame_ctx_t = lgn_pkg::frame_ctx_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      preamble_job,
    input  logic                      seed_job,
    input  logic                      half_job,
    input  logic                      signaling_job,
    input  logic                      data_job,
    input  logic        [ SLOT_W-1:0] slot,
    input  frame_ctx_t                ctx,
    input  logic signed [SHIFT_W-1:0] shift,
    input  logic        [ SIDX_W-1:0] start,
    input  logic        [  SYM_W-1:0] sym,
    output logic                      job_valid,
    input  logic                      job_ready,
    output fft_job_t                  job,
    input  logic                      claim_capture,
    input  logic                      claim_take,
    output slot_desc_t                desc_wr
);

  slot_desc_t desc_job;
  slot_desc_t desc_claim;

  // fft jobs
  always_comb begin
    job_valid = preamble_job || signaling_job || data_job;
    job       = '0;
    job.slot  = slot;
    job.ctx   = ctx;
    job.shift = shift;
    job.start = start;
    job.sym   = sym;
    // the seed job's symbol 1 marks its block for the pilot estimator
    if (preamble_job) begin
      job.kind  = SYM_PREAMBLE;
      job.sym   = seed_job ? SYM_W'(1) : '0;
      job.shift = '0;
      job.half  = half_job;
    end else if (signaling_job) begin
      job.kind = SYM_SIGNALING;
      job.sym  = '0;
    end else if (data_job) begin
      job.kind = SYM_DATA;
    end
  end

  // descriptor written with the allocation
  always_comb begin
    desc_job             = '0;
    desc_job.kind        = job.kind;
    desc_job.sym         = job.sym;
    desc_job.pilot_phase = job.sym[1:0];
    desc_job.shift       = job.shift;
    desc_job.ctx         = job.ctx;
  end

  // an early job's descriptor waits for its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_claim <= '0;
    end else if (claim_capture) begin
      desc_claim <= desc_job;
    end
  end

  assign desc_wr = claim_take ? desc_claim : desc_job;

`ifndef SYNTHESIS
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $onehot0(
      {preamble_job, signaling_job, data_job}
  ));

  a_half_seed :
  assert property (@(posedge clk) disable iff (!rst_n || clear) half_job |-> seed_job);

  a_claim_data :
  assert property (@(posedge clk) disable iff (!rst_n || clear) claim_capture |-> data_job);

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));
`endif

endmodule
