module lgn_reestimator
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type pass_req_t = lgn_pkg::pass_req_t,
    parameter type chest_req_t = lgn_pkg::chest_req_t,
    parameter type chest_beat_t = lgn_pkg::chest_beat_t,
    parameter type symbuf_req_t = lgn_pkg::symbuf_req_t,
    parameter type symbuf_rsp_t = lgn_pkg::symbuf_rsp_t,
    parameter type llr_beat_t = lgn_pkg::llr_beat_t,
    parameter type hdr_soft_t = lgn_pkg::hdr_soft_t
) (
    input logic clk,
    // the assertions sample rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear_next,
    input logic [PASS_W-1:0] iterations,
    input logic pass_valid,
    output logic pass_ready,
    input pass_req_t pass,
    output logic pass_done,
    output logic chest_req_valid,
    input logic chest_req_ready,
    output chest_req_t chest_req,
    input logic chest_valid,
    output logic chest_ready,
    input chest_beat_t chest,
    output logic rd_valid,
    input logic rd_ready,
    output symbuf_req_t rd,
    input logic rsp_valid,
    input symbuf_rsp_t rsp,
    output logic out_valid,
    input logic out_ready,
    output llr_beat_t out,
    output logic soft_valid,
    input logic soft_ready,
    output hdr_soft_t soft_bit,
    output logic llr_saturated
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

  // the sequencer applies the iteration count through pass and final_pass
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PASS_W-1:0] iterations_unused;
  assign iterations_unused = iterations;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned N_MAX = CFG.n_max;
  localparam int unsigned ADDR_W = $clog2(N_MAX);
  localparam int unsigned SYMBUF_DEPTH = 8;
  localparam int unsigned SYMBUF_PTR_W = $clog2(SYMBUF_DEPTH);
  localparam int unsigned CHEST_DEPTH = 4;
  localparam int unsigned COUNT_W = CARRIER_W + 1;
  localparam int unsigned PILOT_SPACING = 12;
  localparam int unsigned SCRAMBLE_W = 11;

  typedef struct packed {
    chan_t [NA-1:0]   h;
    logic [EXP_W-1:0] exponent;
  } estimate_t;

  localparam int unsigned EST_W = $bits(estimate_t);

  typedef struct packed {
    logic [SYM_W-1:0]     sym;
    logic [CARRIER_W-1:0] carrier;
    const_e               constellation;
    guard_e               guard;
    logic                 signaling;
    logic                 final_pass;
    logic                 erase;
    logic                 pilot;
    logic                 frame_start;
    logic                 frame_end;
    logic                 last_data;
    logic                 last_carrier;
    logic                 write_back;
    logic                 bank;
    logic                 scramble;
  } beat_t;

  typedef struct packed {
    beat_t                     beat;
    logic                      first_pass;
    logic [NA-1:0][EXP_W-1:0]  exponent;
    logic [NA-1:0][NVAR_W-1:0] noise_var;
  } request_info_t;

  typedef struct packed {
    beat_t                    beat;
    estimate_t                estimate;
    cplx_t [NA-1:0]           y;
    logic [NA-1:0][EXP_W-1:0] y_exponent;
  } tag_t;

  typedef enum logic {
    PASS_IDLE = 1'b0,
    PASS_RUN  = 1'b1
  } pass_state_e;

  // pass control
  pass_state_e                 state;
  pass_req_t                   current;
  logic        [  COUNT_W-1:0] num_carriers;
  logic        [  COUNT_W-1:0] fft_size;
  logic        [  COUNT_W-1:0] sym_count;
  logic        [  COUNT_W-1:0] rsp_count;
  logic        [  COUNT_W-1:0] chest_count;
  logic        [CARRIER_W-1:0] bin;
  logic        [          3:0] pilot_phase_count;
  logic                        chest_req_pending;
  logic                        stream_mode;
  logic        [          2:0] writes_pending;
  logic                        pass_accept;
  logic                        pass_complete;
  logic                        last_write;

  assign fft_size = COUNT_W'(1) << current.desc.ctx.log2n;
  assign num_carriers = (fft_size >> 1) + (fft_size >> 2) + COUNT_W'(1);
  assign stream_mode = (current.pass == '0);
  assign pass_ready = (state == PASS_IDLE) && !clear;
  assign pass_accept = pass_valid && pass_ready;
  assign pass_complete = (state == PASS_RUN) && (rsp_count == num_carriers)
                         && (chest_count == num_carriers) && !chest_req_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= PASS_IDLE;
      current           <= '0;
      chest_req_pending <= '0;
      pass_done         <= 1'b0;
      writes_pending    <= '0;
    end else if (clear) begin
      state             <= PASS_IDLE;
      chest_req_pending <= 1'b0;
      pass_done         <= 1'b0;
      writes_pending    <= '0;
    end else begin
      pass_done <= 1'b0;
      if (pass_accept) begin
        state             <= PASS_RUN;
        current           <= pass;
        chest_req_pending <= (pass.pass == '0);
      end
      if (chest_req_valid && chest_req_ready) chest_req_pending <= 1'b0;
      if (pass_complete) begin
        state     <= PASS_IDLE;
        pass_done <= 1'b1;
      end
      // a non-final pass counts as written when the next pass's noise variance is taken
      writes_pending <= writes_pending + 3'(pass_complete && !current.final_pass) - 3'(last_write);
    end
  end

  // chest stream request
  assign chest_req_valid = (state == PASS_RUN) && chest_req_pending && !clear;

  always_comb begin
    chest_req      = '0;
    chest_req.sym  = current.desc.sym;
    chest_req.slot = current.slot;
    chest_req.desc = current.desc;
  end

  // symbol buffer reads, with credits for the responses
  request_info_t                    info_store   [SYMBUF_DEPTH];
  symbuf_rsp_t                      data_store   [SYMBUF_DEPTH];
  logic          [SYMBUF_PTR_W-1:0] issue_ptr;
  logic          [SYMBUF_PTR_W-1:0] arrive_ptr;
  logic          [SYMBUF_PTR_W-1:0] take_ptr;
  logic          [  SYMBUF_PTR_W:0] issued;
  logic          [  SYMBUF_PTR_W:0] arrived;
  logic                             rd_fire;
  logic                             join_fire;
  request_info_t                    request_info;
  logic                             pilot;
  logic          [  SCRAMBLE_W-1:0] scramble;

  assign rd_valid = (state == PASS_RUN) && !clear && (sym_count != num_carriers)
                    && (issued != (SYMBUF_PTR_W + 1)'(SYMBUF_DEPTH));
  assign rd_fire = rd_valid && rd_ready;
  assign rd.slot = current.slot;
  assign rd.bin = bin;

  // the first pass adds the error of one least-squares pilot, 9/16 of the noise variance
  function automatic logic [NVAR_W-1:0] first_pass_noise(logic [NVAR_W-1:0] noise);
    logic [NVAR_W+4:0] nine;
    logic [  NVAR_W:0] total;
    nine  = ((NVAR_W + 5)'(noise) << 3) + (NVAR_W + 5)'(noise);
    total = (NVAR_W + 1)'(noise) + (NVAR_W + 1)'(nine >> 4);
    return total[NVAR_W] ? '1 : total[NVAR_W-1:0];
  endfunction

  assign pilot = (sym_count == '0) || (sym_count == num_carriers - 1'b1)
                 || (pilot_phase_count == {current.desc.pilot_phase, 1'b0} + 4'(current.desc.pilot_phase));

  always_comb begin
    request_info = '0;
    request_info.beat.sym = current.desc.sym;
    request_info.beat.carrier = CARRIER_W'(sym_count);
    request_info.beat.signaling = (current.kind == SYM_SIGNALING);
    request_info.beat.constellation = request_info.beat.signaling ? CONST_BPSK
                                                                  : current.desc.ctx.constellation;
    request_info.beat.guard = current.desc.ctx.guard;
    request_info.beat.final_pass = current.final_pass;
    request_info.beat.erase = current.erase;
    request_info.beat.pilot = pilot;
    request_info.beat.frame_start = current.frame_start && (sym_count == COUNT_W'(1));
    request_info.beat.frame_end = current.frame_end;
    request_info.beat.last_data = (sym_count == num_carriers - COUNT_W'(2));
    request_info.beat.last_carrier = (sym_count == num_carriers - COUNT_W'(1));
    request_info.beat.write_back = !current.final_pass;
    request_info.beat.bank = current.pass[0];
    request_info.beat.scramble = scramble[SCRAMBLE_W-1];
    request_info.first_pass = stream_mode;
    for (int a = 0; a < NA; a++) begin
      request_info.exponent[a]  = current.desc.exponent[a];
      request_info.noise_var[a] = first_pass_noise(current.desc.noise_var[a]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_count         <= '0;
      scramble          <= '1;
      rsp_count         <= '0;
      bin               <= '0;
      pilot_phase_count <= '0;
      issue_ptr         <= '0;
      arrive_ptr        <= '0;
      take_ptr          <= '0;
      issued            <= '0;
      arrived           <= '0;
    end else if (clear) begin
      sym_count  <= '0;
      rsp_count  <= '0;
      issue_ptr  <= '0;
      arrive_ptr <= '0;
      take_ptr   <= '0;
      issued     <= '0;
      arrived    <= '0;
    end else begin
      if (pass_accept) begin
        scramble <= '1;
        sym_count <= '0;
        rsp_count <= '0;
        pilot_phase_count <= '0;
        bin <= CARRIER_W'((COUNT_W'(1) << pass.desc.ctx.log2n) - (COUNT_W'(3) << (pass.desc.ctx.log2n - 3)));
      end
      if (rd_fire) begin
        scramble <= {scramble[SCRAMBLE_W-2:0], scramble[SCRAMBLE_W-1] ^ scramble[1]};
        sym_count <= sym_count + 1'b1;
        bin <= CARRIER_W'((COUNT_W'(bin) + 1'b1) & (fft_size - 1'b1));
        pilot_phase_count <= (pilot_phase_count == 4'(PILOT_SPACING - 1)) ? '0 : pilot_phase_count + 1'b1;
        issue_ptr <= issue_ptr + 1'b1;
      end
      if (rsp_valid) begin
        arrive_ptr <= arrive_ptr + 1'b1;
        rsp_count  <= rsp_count + 1'b1;
      end
      if (join_fire) take_ptr <= take_ptr + 1'b1;
      issued  <= issued + (SYMBUF_PTR_W + 1)'(rd_fire) - (SYMBUF_PTR_W + 1)'(join_fire);
      arrived <= arrived + (SYMBUF_PTR_W + 1)'(rsp_valid) - (SYMBUF_PTR_W + 1)'(join_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) info_store[issue_ptr] <= request_info;
    if (rsp_valid) data_store[arrive_ptr] <= rsp;
  end

  // channel estimate, from the stream or from a bank
  logic                                  chest_push;
  logic                                  chest_fifo_ready;
  estimate_t                             chest_in;
  logic                                  chest_head_valid;
  estimate_t                             chest_head;
  logic      [$clog2(CHEST_DEPTH+1)-1:0] chest_fill;
  logic                                  bank_read;
  logic                                  bank_read_pending;
  logic                                  bank_read_select;
  logic                                  bank_write;
  logic                                  bank_write_select;
  logic      [               ADDR_W-1:0] bank_write_addr;
  estimate_t                             bank_write_data;
  logic      [                EST_W-1:0] bank_rdata        [2];
  logic                                  chest_remaining;

  assign chest_remaining = (state == PASS_RUN) && (chest_count != num_carriers);
  assign chest_ready = chest_remaining && stream_mode && !chest_req_pending && chest_fifo_ready
                       && !clear;
  assign bank_read   = chest_remaining && !stream_mode && (writes_pending == '0)
                       && ((COUNT_W'(chest_fill) + COUNT_W'(bank_read_pending)) < COUNT_W'(CHEST_DEPTH));
  assign bank_read_select = !current.pass[0];

  always_comb begin
    chest_in.h        = '0;
    chest_in.exponent = chest.exponent;
    for (int a = 0; a < NA; a++) chest_in.h[a] = chest.h[a];
    chest_push = chest_valid && chest_ready;
    if (bank_read_pending) begin
      chest_in   = estimate_t'(bank_rdata[bank_read_select]);
      chest_push = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_count       <= '0;
      bank_read_pending <= 1'b0;
    end else if (clear) begin
      chest_count       <= '0;
      bank_read_pending <= 1'b0;
    end else begin
      if (pass_accept) chest_count <= '0;
      else if ((chest_valid && chest_ready) || bank_read) chest_count <= chest_count + 1'b1;
      bank_read_pending <= bank_read;
    end
  end

  lgn_fifo #(
      .T    (estimate_t),
      .DEPTH(CHEST_DEPTH)
  ) u_chest_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (chest_push),
      .in_ready (chest_fifo_ready),
      .in       (chest_in),
      .out_valid(chest_head_valid),
      .out_ready(join_fire),
      .out      (chest_head),
      .count    (chest_fill)
  );

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic read_here;
    logic write_here;

    assign read_here  = bank_read && (bank_read_select == 1'(b));
    assign write_here = bank_write && (bank_write_select == 1'(b));

    lgn_ram_sp #(
        .WORDS(N_MAX),
        .WIDTH(EST_W)
    ) u_ram (
        .clk  (clk),
        .ce   (read_here || write_here),
        .we   (write_here),
        .addr (write_here ? bank_write_addr : ADDR_W'(chest_count)),
        .wmask('1),
        .wdata(bank_write_data),
        .rdata(bank_rdata[b])
    );

    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_here && write_here));
  end

  // join and combiner
  logic                               comb_in_ready;
  logic                               join_valid;
  request_info_t                      head_info;
  symbuf_rsp_t                        head_data;
  cplx_t         [NA-1:0]             join_y;
  chan_t         [NA-1:0]             join_h;
  tag_t                               join_tag;

  logic          [NA-1:0][NVAR_W-1:0] pass_noise_var;
  logic          [NA-1:0][NVAR_W-1:0] next_noise_var;
  logic          [NA-1:0][NVAR_W-1:0] join_noise_var;

  assign join_valid = (arrived != '0) && chest_head_valid;
  assign join_noise_var = head_info.first_pass ? head_info.noise_var : next_noise_var;
  assign join_fire = join_valid && comb_in_ready;
  assign head_info = info_store[take_ptr];
  assign head_data = data_store[take_ptr];

  always_comb begin
    for (int a = 0; a < NA; a++) begin
      join_y[a] = head_data.data[a];
      join_h[a] = chest_head.h[a];
    end
    join_tag.beat       = head_info.beat;
    join_tag.estimate   = chest_head;
    join_tag.y          = join_y;
    join_tag.y_exponent = head_info.exponent;
  end

  logic                    comb_valid;
  logic                    comb_ready;
  cplx_t                   comb_x;
  logic        [     15:0] comb_rho_mant;
  logic signed [      9:0] comb_rho_exp;
  logic        [CSI_W-1:0] comb_csi;
  logic                    comb_reliable;
  tag_t                    comb_tag;

  lgn_combiner #(
      .CFG  (CFG),
      .tag_t(tag_t)
  ) u_combiner (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .in_valid  (join_valid),
      .in_ready  (comb_in_ready),
      .y         (join_y),
      .y_exponent(head_info.exponent),
      .h         (join_h),
      .h_exponent(chest_head.exponent),
      .noise_var (join_noise_var),
      .in_tag    (join_tag),
      .out_valid (comb_valid),
      .out_ready (comb_ready),
      .x         (comb_x),
      .rho_mant  (comb_rho_mant),
      .rho_exp   (comb_rho_exp),
      .csi       (comb_csi),
      .reliable  (comb_reliable),
      .out_tag   (comb_tag)
  );

  // demapper
  logic                                   demap_valid;
  logic                                   demap_ready;
  logic        [LLR_LANES-1:0][LLR_W-1:0] demap_llr;
  logic signed [   SOFT_W-1:0]            demap_soft;
  logic        [    CSI_W-1:0]            demap_csi;
  logic                                   demap_saturated;
  tag_t                                   demap_tag;
  cplx_t                                  demap_expected;
  // re-estimation weighs by the soft symbol, so the reliability is left to the checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [          7:0]            demap_reliability;
  /* verilator lint_on UNUSEDSIGNAL */

  lgn_demapper #(
      .tag_t(tag_t)
  ) u_demapper (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .in_valid     (comb_valid),
      .in_ready     (comb_ready),
      .x            (comb_x),
      .rho_mant     (comb_rho_mant),
      .rho_exp      (comb_rho_exp),
      .in_csi       (comb_csi),
      .reliable     (comb_reliable),
      .constellation(comb_tag.beat.constellation),
      .erase        (comb_tag.beat.erase),
      .in_tag       (comb_tag),
      .out_valid    (demap_valid),
      .out_ready    (demap_ready),
      .llr          (demap_llr),
      .soft_value   (demap_soft),
      .csi          (demap_csi),
      .saturated    (demap_saturated),
      .expected     (demap_expected),
      .reliability  (demap_reliability),
      .out_tag      (demap_tag)
  );

  // routing: output, header soft values, estimate write-back
  logic            to_output;
  logic            to_soft;
  logic            out_fifo_ready;
  logic            soft_fifo_ready;
  llr_beat_t       llr_beat;
  hdr_soft_t       soft_beat;
  logic      [1:0] out_fill;
  logic      [1:0] soft_fill;

  assign to_output   = demap_tag.beat.final_pass && !demap_tag.beat.signaling && !demap_tag.beat.pilot;
  assign to_soft = demap_tag.beat.final_pass && demap_tag.beat.signaling && !demap_tag.beat.pilot;
  assign demap_ready = to_output ? out_fifo_ready : (to_soft ? soft_fifo_ready : 1'b1);

  // re-estimation and write-back of the next pass's estimate
  logic update_valid;

  assign update_valid = demap_valid && demap_tag.beat.write_back;

  always_comb begin
    for (int a = 0; a < NA; a++) pass_noise_var[a] = current.desc.noise_var[a];
  end

  lgn_reest_update #(
      .CFG(CFG)
  ) u_update (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .in_valid        (update_valid),
      .in_carrier      (demap_tag.beat.carrier),
      .in_last         (demap_tag.beat.last_carrier),
      .in_bank         (demap_tag.beat.bank),
      .in_pilot        (demap_tag.beat.pilot),
      .in_pilot_bit    (demap_tag.beat.scramble),
      .in_constellation(demap_tag.beat.constellation),
      .in_guard        (demap_tag.beat.guard),
      .in_llr          (demap_llr),
      .in_expected     (demap_expected),
      .in_y            (demap_tag.y),
      .in_y_exponent   (demap_tag.y_exponent),
      .in_h            (demap_tag.estimate.h),
      .in_h_exponent   (demap_tag.estimate.exponent),
      .wr_valid        (bank_write),
      .wr_bank         (bank_write_select),
      .wr_addr         (bank_write_addr),
      .wr_h            (bank_write_data.h),
      .wr_exponent     (bank_write_data.exponent),
      .pass_noise_var  (pass_noise_var),
      .next_noise_var  (next_noise_var),
      .next_valid      (last_write)
  );




  always_comb begin
    llr_beat               = '0;
    llr_beat.llr           = demap_llr;
    llr_beat.sym           = demap_tag.beat.sym;
    llr_beat.carrier       = demap_tag.beat.carrier;
    llr_beat.csi           = demap_csi;
    llr_beat.constellation = demap_tag.beat.constellation;
    llr_beat.frame_start   = demap_tag.beat.frame_start;
    llr_beat.erasure       = demap_tag.beat.erase;
    llr_beat.last          = demap_tag.beat.last_data && demap_tag.beat.frame_end;
    llr_beat.end_status    = END_NORMAL;
    soft_beat              = '0;
    // the signaling symbol is sent scrambled by the pilot sequence of its carrier
    soft_beat.value        = demap_tag.beat.scramble ? -demap_soft : demap_soft;
    soft_beat.last         = demap_tag.beat.last_data;
  end

  lgn_fifo #(
      .T    (llr_beat_t),
      .DEPTH(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (demap_valid && to_output),
      .in_ready (out_fifo_ready),
      .in       (llr_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out      (out),
      .count    (out_fill)
  );

  lgn_fifo #(
      .T    (hdr_soft_t),
      .DEPTH(2)
  ) u_soft_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (demap_valid && to_soft),
      .in_ready (soft_fifo_ready),
      .in       (soft_beat),
      .out_valid(soft_valid),
      .out_ready(soft_ready),
      .out      (soft_bit),
      .count    (soft_fill)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) llr_saturated <= 1'b0;
    else llr_saturated <= !clear && demap_valid && to_output && out_fifo_ready && demap_saturated;
  end

  // handshakes
  a_pass_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_valid && !pass_ready && !clear |=> clear || (pass_valid && $stable(
      pass
  )));
  a_chest_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_valid && !chest_ready && !clear |=> clear || (chest_valid && $stable(
      chest
  )));
  a_chest_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_req_valid && !chest_req_ready && !clear |=> clear || (chest_req_valid && $stable(
      chest_req
  )));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && !rd_ready && !clear |=> clear || (rd_valid && $stable(
      rd
  )));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !clear |=> out_valid && $stable(
      out
  ));
  a_soft_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_valid && !soft_ready && !clear |=> soft_valid && $stable(
      soft_bit
  ));

  // credits and ordering
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !clear |-> issued > arrived);
  a_chest_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_valid && chest_ready && !clear |-> (COUNT_W'(chest.carrier) == chest_count)
                                   && (chest.last == (chest_count == num_carriers - 1'b1)));
  a_chest_pilot :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_valid && chest_ready && !clear |-> chest.pilot == ((chest_count == '0) || (chest_count == num_carriers - 1'b1)
                                   || (32'(chest_count) % PILOT_SPACING == 3 * 32'(current.desc.pilot_phase))));
  a_fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) (out_fill <= 2'd2) && (soft_fill <= 2'd2));
  a_pass_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |=> !pass_done);
  a_write_counted :
  assert property (@(posedge clk) disable iff (!rst_n) last_write && !clear |-> writes_pending != '0);
  a_writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) writes_pending <= 3'd2);
  a_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid |-> pass.kind != SYM_PREAMBLE);

endmodule
