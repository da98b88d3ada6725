// the shared beat, job, done and report structs carry fields for other units
/* verilator lint_off UNUSEDSIGNAL */
module lgn_symbol_buffer
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type fft_beat_t = lgn_pkg::fft_beat_t,
    parameter type fft_job_t = lgn_pkg::fft_job_t,
    parameter type fft_done_t = lgn_pkg::fft_done_t,
    parameter type slot_desc_t = lgn_pkg::slot_desc_t,
    parameter type pilot_report_t = lgn_pkg::pilot_report_t,
    parameter type symbuf_req_t = lgn_pkg::symbuf_req_t,
    parameter type symbuf_rsp_t = lgn_pkg::symbuf_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear_next,
    input  logic                          wr_valid,
    input  fft_beat_t                     wr,
    input  fft_job_t                      wr_job,
    input  logic                          done_valid,
    input  fft_done_t                     done,
    input  logic                          report_valid,
    input  pilot_report_t                 report,
    input  logic                          desc_wr_valid,
    input  logic          [   SLOT_W-1:0] desc_wr_slot,
    input  slot_desc_t                    desc_wr,
    output slot_desc_t    [NUM_SLOTS-1:0] desc,
    input  logic          [NUM_SLOTS-1:0] slot_busy,
    input  logic                          rd_a_valid,
    output logic                          rd_a_ready,
    input  symbuf_req_t                   rd_a,
    output logic                          rsp_a_valid,
    output symbuf_rsp_t                   rsp_a,
    input  logic                          rd_b_valid,
    output logic                          rd_b_ready,
    input  symbuf_req_t                   rd_b,
    output logic                          rsp_b_valid,
    output symbuf_rsp_t                   rsp_b
);
  /* verilator lint_on UNUSEDSIGNAL */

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
  localparam int unsigned Words = NUM_SLOTS * CFG.n_max;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned HalfW = 2 * DATA_W;
  localparam int unsigned WordW = NumAnt * HalfW;

  logic ram_ce;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [WordW-1:0] ram_wmask;
  logic [WordW-1:0] ram_wdata;
  logic [WordW-1:0] ram_rdata;

  logic take_a;
  logic take_b;
  logic serve_a;
  logic serve_b;
  logic [1:0] read_a;
  logic [1:0] read_b;
  logic [WordW-1:0] rdata_held;
  symbuf_rsp_t rsp_word;

  // registered accesses, one write beat and one waiting read per port
  logic write_pending;
  logic [AddrW-1:0] write_addr;
  logic [HalfW-1:0] write_data;
  logic wait_a;
  logic wait_b;
  logic [AddrW-1:0] wait_a_addr;
  logic [AddrW-1:0] wait_b_addr;

  function automatic logic [AddrW-1:0] address(logic [SLOT_W-1:0] slot, logic [LOG2_N_MAX-1:0] bin);
    return {slot, bin};
  endfunction

  // FFT write first, then port a, then port b
  assign serve_a = wait_a && !write_pending && !clear;
  assign serve_b = wait_b && !write_pending && !wait_a && !clear;
  assign rd_a_ready = !clear && (!wait_a || !write_pending);
  assign rd_b_ready = !clear && (!wait_b || (!write_pending && !wait_a));
  assign take_a = rd_a_valid && rd_a_ready;
  assign take_b = rd_b_valid && rd_b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
      wait_a        <= 1'b0;
      wait_b        <= 1'b0;
    end else begin
      write_pending <= wr_valid && !clear;
      if (clear) begin
        wait_a <= 1'b0;
        wait_b <= 1'b0;
      end else begin
        wait_a <= take_a || (wait_a && !serve_a);
        wait_b <= take_b || (wait_b && !serve_b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      write_addr <= address(wr_job.slot, wr.bin[LOG2_N_MAX-1:0]);
      write_data <= wr.data;
    end
    if (take_a) wait_a_addr <= address(rd_a.slot, rd_a.bin[LOG2_N_MAX-1:0]);
    if (take_b) wait_b_addr <= address(rd_b.slot, rd_b.bin[LOG2_N_MAX-1:0]);
  end

  // the macro pins are driven from the registers above only, which leaves the hold repair room
  assign ram_ce = write_pending || serve_a || serve_b;
  assign ram_we = write_pending;

  always_comb begin
    if (write_pending) begin
      ram_addr = write_addr;
    end else if (wait_a) begin
      ram_addr = wait_a_addr;
    end else begin
      ram_addr = wait_b_addr;
    end
  end

  // both halves carry the beat, the mask picks the antenna
  assign ram_wdata = {NumAnt{write_data}};

  if (NumAnt == 1) begin : g_mask_one
    assign ram_wmask = '1;
  end else begin : g_mask_two
    logic write_ant;

    always_ff @(posedge clk) begin
      if (wr_valid) write_ant <= wr.ant;
    end

    assign ram_wmask = write_ant ? {{HalfW{1'b1}}, {HalfW{1'b0}}} : {{HalfW{1'b0}}, {HalfW{1'b1}}};
  end

  lgn_ram_sp #(
      .WORDS(Words),
      .WIDTH(WordW)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wmask(ram_wmask),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // responses two clocks after the read is served
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_a <= '0;
      read_b <= '0;
    end else if (clear) begin
      read_a <= '0;
      read_b <= '0;
    end else begin
      read_a <= {read_a[0], serve_a};
      read_b <= {read_b[0], serve_b};
    end
  end

  always_ff @(posedge clk) begin
    if (read_a[0] || read_b[0]) begin
      rdata_held <= ram_rdata;
    end
  end

  always_comb begin
    rsp_word = '0;
    for (int a = 0; a < NumAnt; a++) begin
      rsp_word.data[a] = rdata_held[a*HalfW+:HalfW];
    end
  end

  assign rsp_a_valid = read_a[1] && !clear;
  assign rsp_b_valid = read_b[1] && !clear;
  assign rsp_a = rsp_word;
  assign rsp_b = rsp_word;

  // slot descriptors, later updates win for their own fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc <= '0;
    end else if (clear) begin
      desc <= '0;
    end else begin
      if (desc_wr_valid) begin
        desc[desc_wr_slot] <= desc_wr;
      end
      if (done_valid) begin
        desc[done.slot].exponent <= done.exponent;
      end
      if (report_valid) begin
        desc[report.slot].noise_var <= report.noise_var;
        desc[report.slot].bad <= report.bad;
      end
    end
  end

`ifndef SYNTHESIS
  // the reset only disables the assertions here, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  write_into_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wr_valid |-> slot_busy[wr_job.slot])
  else $error("FFT write into slot %0d, which is not allocated", wr_job.slot);

  write_bin_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wr_valid |-> 32'(wr.bin) < CFG.n_max)
  else $error("FFT write bin beyond N_MAX");

  read_a_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rd_a_valid && !rd_a_ready |=> rd_a_valid && $stable(
      rd_a
  ))
  else $error("port a request changed while waiting");

  read_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rd_b_valid && !rd_b_ready |=> rd_b_valid && $stable(
      rd_b
  ))
  else $error("port b request changed while waiting");

  one_response :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(rsp_a_valid && rsp_b_valid))
  else $error("two responses in one clock");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
