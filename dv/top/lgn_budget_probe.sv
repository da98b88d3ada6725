// Symbol budget records, written by probes bound to the FFT and the pass
// pipeline at their specified ports and read by the budget tests.
package lgn_budget_pkg;
  import lgn_pkg::*;

  typedef struct {
    int     sym;
    int     log2n;
    int     guard;
    longint period;
    longint fft_clocks;
    longint pass_clocks;
    longint pass_busy;
    longint pass_start;
  } symbol_budget_t;

  int num_ant = 2;
  symbol_budget_t symbols[$];
  int unmatched = 0;

  // data-symbol FFT input time per slot, from job acceptance to the last input beat
  longint fft_accept[NUM_SLOTS];
  longint fft_clocks[NUM_SLOTS];
  int fft_sym[NUM_SLOTS];
  bit fft_data[NUM_SLOTS];

  function automatic longint symbol_period(int log2n, int guard);
    int size = 1 << log2n;
    return 64'(8 * (size + (size >> (2 + guard))));
  endfunction

  function automatic void clear();
    symbols.delete();
    unmatched = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      fft_clocks[slot] = -1;
      fft_data[slot]   = 1'b0;
    end
  endfunction
endpackage

module lgn_budget_fft_probe
  import lgn_pkg::*;
  import lgn_budget_pkg::*;
(
    input logic        clk,
    input logic        job_valid,
    input logic        job_ready,
    input fft_job_t    job,
    input logic        in_valid,
    input logic        in_ready,
    input burst_beat_t in_beat,
    input logic        done_valid
);

  longint cycle = 0;
  int blocks_left = 0;
  int slot = 0;

  always @(posedge clk) begin
    cycle++;
    if (job_valid === 1'b1 && job_ready === 1'b1) begin
      slot = int'(job.slot);
      fft_accept[slot] = cycle;
      fft_clocks[slot] = -1;
      fft_sym[slot] = int'(job.sym);
      fft_data[slot] = job.kind == SYM_DATA;
      blocks_left = num_ant;
    end
    if (in_valid === 1'b1 && in_ready === 1'b1 && in_beat.last === 1'b1 && blocks_left > 0) begin
      blocks_left--;
      if (blocks_left == 0) fft_clocks[slot] = cycle - fft_accept[slot] + 1;
    end
  end

endmodule

module lgn_budget_pass_probe
  import lgn_pkg::*;
  import lgn_budget_pkg::*;
(
    input logic      clk,
    input logic      pass_valid,
    input logic      pass_ready,
    input pass_req_t pass,
    input logic      pass_done
);

  longint cycle = 0;
  longint first_pass[NUM_SLOTS];
  longint busy_clocks[NUM_SLOTS];
  longint symbol_fft[NUM_SLOTS];
  longint accepted_at = 0;
  pass_req_t current;
  bit busy = 1'b0;

  always @(posedge clk) begin
    cycle++;

    // one pass at a time: pass_done ends the pass accepted last
    if (pass_done === 1'b1 && busy) begin
      busy = 1'b0;
      busy_clocks[int'(current.slot)] += cycle - accepted_at + 1;
      if (current.final_pass && current.kind == SYM_DATA) begin
        automatic int slot = int'(current.slot);
        automatic symbol_budget_t record;
        if (symbol_fft[slot] < 0) begin
          unmatched++;
          $display("budget probe: final pass of symbol %0d in slot %0d has no FFT job",
                   current.desc.sym, slot);
        end else begin
          record.sym = int'(current.desc.sym);
          record.log2n = int'(current.desc.ctx.log2n);
          record.guard = int'(current.desc.ctx.guard);
          record.period = symbol_period(record.log2n, record.guard);
          record.fft_clocks = symbol_fft[slot];
          record.pass_clocks = cycle - first_pass[slot] + 1;
          record.pass_busy = busy_clocks[slot];
          record.pass_start = first_pass[slot];
          symbols.push_back(record);
        end
      end
    end

    if (pass_valid === 1'b1 && pass_ready === 1'b1) begin
      current = pass;
      busy = 1'b1;
      accepted_at = cycle;
      if (pass.pass == '0) begin
        automatic int slot = int'(pass.slot);
        first_pass[slot] = cycle;
        busy_clocks[slot] = 0;
        symbol_fft[slot] = (fft_data[slot] && fft_sym[slot] == int'(pass.desc.sym)) ?
            fft_clocks[slot] : -1;
        if (symbol_fft[slot] < 0 && pass.kind == SYM_DATA)
          $display(
              "budget probe: pass 0 of symbol %0d in slot %0d: FFT job of symbol %0d kind %0d, %0d clocks",
              pass.desc.sym,
              slot,
              fft_sym[slot],
              fft_data[slot],
              fft_clocks[slot]
          );
      end
    end
  end

endmodule
