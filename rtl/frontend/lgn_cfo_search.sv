module lgn_cfo_search
  import lgn_pkg::*;
#(
    parameter lgn_cfg_t CFG = LGN_CFG_DEFAULT,
    parameter type int_cfo_t = lgn_pkg::int_cfo_t,
    parameter type symbuf_req_t = lgn_pkg::symbuf_req_t,
    parameter type symbuf_rsp_t = lgn_pkg::symbuf_rsp_t,
    parameter type frame_ctx_t = lgn_pkg::frame_ctx_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      req_valid,
    output logic                      req_ready,
    input  logic        [ SLOT_W-1:0] req_slot,
    // only the size is used from the frame context
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_ctx_t                req_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      done_valid,
    output int_cfo_t                  done,
    output logic        [LOG2N_W-1:0] done_log2n,
    output logic                      rd_valid,
    input  logic                      rd_ready,
    output symbuf_req_t               rd,
    input  logic                      rsp_valid,
    input  symbuf_rsp_t               rsp
);

  localparam int unsigned NA = CFG.num_ant;
  localparam int unsigned BIN_W = log2_n_max(CFG) + 1;
  localparam int unsigned NUM_HYP = INT_CFO_RANGE + 1;
  localparam int unsigned HYP_W = $clog2(NUM_HYP);
  localparam int unsigned WIN_HALF = NUM_HYP / 2;
  localparam int unsigned PROD_W = 2 * DATA_W;
  localparam int unsigned DIFF_FULL_W = PROD_W + 2;
  localparam int unsigned DIFF_SHIFT = 12;
  localparam int unsigned DIFF_W = DIFF_FULL_W - DIFF_SHIFT;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned MAG_IN_W = 16;
  localparam int unsigned MAG_W = 2 * MAG_IN_W;
  localparam int unsigned IDX_W = BIN_W + 2;
  localparam int unsigned LFSR_W = 9;

  typedef enum logic [2:0] {
    S_IDLE,
    S_PRELOAD,
    S_READ,
    S_DRAIN,
    S_NORM,
    S_PICK,
    S_DONE
  } state_e;

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } acc_t;

  typedef struct packed {
    logic signed [DIFF_W-1:0] im;
    logic signed [DIFF_W-1:0] re;
  } diff_t;

  state_e state;
  logic [SLOT_W-1:0] slot;
  logic [LOG2N_W-1:0] log2n;
  logic [BIN_W-1:0] n_bins;
  logic [BIN_W-1:0] rd_count;
  logic [BIN_W-1:0] rsp_count;
  logic [BIN_W-1:0] in_flight;
  logic [HYP_W:0] step;

  // coefficient window: entry t holds s[j + WIN_HALF - t] for offset m = 2t - 16
  logic [NUM_HYP-1:0] coef_valid;
  logic [NUM_HYP-1:0] coef_neg;
  logic signed [IDX_W-1:0] next_index;
  logic [LFSR_W-1:0] lfsr;
  logic shift_coef;

  acc_t acc[NUM_HYP];

  assign n_bins = BIN_W'(1) << log2n;
  assign req_ready = (state == S_IDLE) && (in_flight == '0);

  // request and read issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= S_IDLE;
      slot     <= '0;
      log2n    <= '0;
      rd_count <= '0;
      step     <= '0;
    end else if (clear) begin
      state    <= S_IDLE;
      rd_count <= '0;
      step     <= '0;
    end else begin
      unique case (state)
        S_IDLE: begin
          if (req_valid && req_ready) begin
            slot  <= req_slot;
            log2n <= req_ctx.log2n;
            step  <= '0;
            state <= S_PRELOAD;
          end
        end
        S_PRELOAD: begin
          step <= step + 1'b1;
          if (step == (HYP_W + 1)'(NUM_HYP - 1)) begin
            rd_count <= '0;
            state    <= S_READ;
          end
        end
        S_READ: begin
          if (rd_valid && rd_ready) begin
            rd_count <= rd_count + 1'b1;
          end
          if (rsp_valid && (rsp_count == n_bins - 1'b1)) begin
            step  <= '0;
            state <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          step <= step + 1'b1;
          if (step == 2) begin
            state <= S_NORM;
          end
        end
        S_NORM: begin
          step  <= '0;
          state <= S_PICK;
        end
        S_PICK: begin
          step <= step + 1'b1;
          if (step == (HYP_W + 1)'(NUM_HYP)) begin
            state <= S_DONE;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  logic [BIN_W-2:0] rd_bin;

  assign rd_bin = (BIN_W - 1)'(rd_count ^ (n_bins >> 1));

  // bins in frequency order, from bin N/2 (-N/2) up to bin N/2 - 1
  always_comb begin
    rd_valid = (state == S_READ) && (rd_count < n_bins);
    rd       = '0;
    rd.slot  = slot;
    rd.bin   = CARRIER_W'(rd_bin);
  end

  // response count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_count <= '0;
    end else if (clear || (state != S_READ)) begin
      rsp_count <= '0;
    end else if (rsp_valid) begin
      rsp_count <= rsp_count + 1'b1;
    end
  end

  // the symbol buffer drops every read in flight at a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (clear) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + BIN_W'(rd_valid && rd_ready) - BIN_W'(rsp_valid);
    end
  end

  // differential products
  symbuf_rsp_t y_d1;
  symbuf_rsp_t y_d2;
  logic valid_a;
  logic valid_b;
  logic signed [PROD_W-1:0] prod_rr[NA];
  logic signed [PROD_W-1:0] prod_ii[NA];
  logic signed [PROD_W-1:0] prod_ir[NA];
  logic signed [PROD_W-1:0] prod_ri[NA];
  diff_t diff_b;

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      y_d1 <= rsp;
      y_d2 <= y_d1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
    end else if (clear) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
    end else begin
      valid_a <= rsp_valid && (state == S_READ) && !rsp_count[0] && (rsp_count >= 2);
      valid_b <= valid_a;
    end
  end

  for (genvar a = 0; a < NA; a++) begin : g_ant
    always_ff @(posedge clk) begin
      if (rsp_valid) begin
        prod_rr[a] <= y_d2.data[a].re * rsp.data[a].re;
        prod_ii[a] <= y_d2.data[a].im * rsp.data[a].im;
        prod_ir[a] <= y_d2.data[a].im * rsp.data[a].re;
        prod_ri[a] <= y_d2.data[a].re * rsp.data[a].im;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic signed [DIFF_FULL_W-1:0] sum_re;
    logic signed [DIFF_FULL_W-1:0] sum_im;
    if (valid_a) begin
      sum_re = '0;
      sum_im = '0;
      for (int a = 0; a < NA; a++) begin
        sum_re = sum_re + DIFF_FULL_W'(prod_rr[a]) + DIFF_FULL_W'(prod_ii[a]);
        sum_im = sum_im + DIFF_FULL_W'(prod_ir[a]) - DIFF_FULL_W'(prod_ri[a]);
      end
      diff_b.re <= DIFF_W'(sum_re >>> DIFF_SHIFT);
      diff_b.im <= DIFF_W'(sum_im >>> DIFF_SHIFT);
    end
  end

  // coefficient generator
  logic signed [IDX_W-1:0] num_pairs;
  logic index_in_range;
  assign num_pairs = IDX_W'(3) <<< (log2n - 3);
  assign index_in_range = (next_index >= 0) && (next_index < num_pairs);
  assign shift_coef = (state == S_PRELOAD) || valid_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_valid <= '0;
      coef_neg   <= '0;
      next_index <= '0;
      lfsr       <= '1;
    end else if (clear) begin
      coef_valid <= '0;
      coef_neg   <= '0;
      next_index <= '0;
      lfsr       <= '1;
    end else if (state == S_IDLE) begin
      coef_valid <= '0;
      coef_neg   <= '0;
      next_index <= -(IDX_W'(1) <<< (req_ctx.log2n - 4)) - IDX_W'(WIN_HALF);
      lfsr       <= '1;
    end else if (shift_coef) begin
      coef_valid <= {coef_valid[NUM_HYP-2:0], index_in_range};
      coef_neg   <= {coef_neg[NUM_HYP-2:0], index_in_range && (lfsr[8] ^ lfsr[7])};
      next_index <= next_index + 1'b1;
      if (index_in_range) begin
        lfsr <= {lfsr[7:0], lfsr[8] ^ lfsr[3]};
      end
    end
  end

  // one accumulator per offset
  // Each accumulator adds its low half in the clock of valid_b and its high half,
  // with the carry, one clock later. diff_b and the coefficients hold through that
  // clock because valid_b never comes in two clocks in a row, and the drain ends
  // before the sums are read.
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  logic [ACC_W-1:0] diff_re_ext;
  logic [ACC_W-1:0] diff_im_ext;

  assign diff_re_ext = ACC_W'(diff_b.re);
  assign diff_im_ext = ACC_W'(diff_b.im);

  for (genvar t = 0; t < NUM_HYP; t++) begin : g_hyp
    logic [LOW_W-1:0] addend_re;
    logic [LOW_W-1:0] addend_im;
    logic [  LOW_W:0] low_re;
    logic [  LOW_W:0] low_im;
    logic             high_pending;
    logic             high_negate;
    logic             carry_re;
    logic             carry_im;

    assign addend_re = diff_re_ext[LOW_W-1:0] ^ {LOW_W{coef_neg[t]}};
    assign addend_im = diff_im_ext[LOW_W-1:0] ^ {LOW_W{coef_neg[t]}};
    assign low_re = (LOW_W + 1)'(acc[t].re[LOW_W-1:0]) + (LOW_W + 1)'(addend_re)
                    + (LOW_W + 1)'(coef_neg[t]);
    assign low_im = (LOW_W + 1)'(acc[t].im[LOW_W-1:0]) + (LOW_W + 1)'(addend_im)
                    + (LOW_W + 1)'(coef_neg[t]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc[t]       <= '0;
        high_pending <= 1'b0;
        high_negate  <= 1'b0;
        carry_re     <= 1'b0;
        carry_im     <= 1'b0;
      end else if (clear || (state == S_IDLE)) begin
        acc[t]       <= '0;
        high_pending <= 1'b0;
        high_negate  <= 1'b0;
        carry_re     <= 1'b0;
        carry_im     <= 1'b0;
      end else begin
        high_pending <= valid_b && coef_valid[t];
        if (valid_b && coef_valid[t]) begin
          acc[t].re[LOW_W-1:0] <= low_re[LOW_W-1:0];
          acc[t].im[LOW_W-1:0] <= low_im[LOW_W-1:0];
          high_negate          <= coef_neg[t];
          carry_re             <= low_re[LOW_W];
          carry_im             <= low_im[LOW_W];
        end
        if (high_pending) begin
          acc[t].re[ACC_W-1:LOW_W] <= acc[t].re[ACC_W-1:LOW_W]
              + (diff_re_ext[ACC_W-1:LOW_W] ^ {HIGH_W{high_negate}}) + HIGH_W'(carry_re);
          acc[t].im[ACC_W-1:LOW_W] <= acc[t].im[ACC_W-1:LOW_W]
              + (diff_im_ext[ACC_W-1:LOW_W] ^ {HIGH_W{high_negate}}) + HIGH_W'(carry_im);
        end
      end
    end
  end

  // common scale for the magnitudes
  logic [ACC_W-1:0] abs_or;
  logic [$clog2(ACC_W)-1:0] norm_shift;
  logic [$clog2(ACC_W)-1:0] norm_shift_q;

  always_comb begin
    abs_or = '0;
    for (int t = 0; t < NUM_HYP; t++) begin
      abs_or = abs_or | (acc[t].re[ACC_W-1] ? ~acc[t].re : acc[t].re);
      abs_or = abs_or | (acc[t].im[ACC_W-1] ? ~acc[t].im : acc[t].im);
    end
    norm_shift = '0;
    for (int b = MAG_IN_W - 1; b < ACC_W; b++) begin
      if (abs_or[b]) norm_shift = $clog2(ACC_W)'(b - MAG_IN_W + 2);
    end
  end

  // peak and runner-up
  acc_t pick_acc;
  logic pick_valid;
  logic signed [MAG_IN_W-1:0] pick_re;
  logic signed [MAG_IN_W-1:0] pick_im;
  logic [HYP_W-1:0] pick_index;
  logic [MAG_W-1:0] pick_mag;
  logic [MAG_W-1:0] best_mag;
  logic [MAG_W-1:0] second_mag;
  logic [HYP_W-1:0] best_index;

  always_comb begin
    pick_acc = acc[0];
    for (int t = 0; t < NUM_HYP; t++) begin
      if (int'(step) == t) pick_acc = acc[t];
    end
    pick_mag = MAG_W'(pick_re * pick_re) + MAG_W'(pick_im * pick_im);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_re    <= '0;
      pick_im    <= '0;
      pick_index <= '0;
    end else begin
      pick_valid <= !clear && (state == S_PICK) && (step < (HYP_W + 1)'(NUM_HYP));
      pick_re    <= MAG_IN_W'(pick_acc.re >>> norm_shift_q);
      pick_im    <= MAG_IN_W'(pick_acc.im >>> norm_shift_q);
      pick_index <= HYP_W'(step);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_shift_q <= '0;
      best_mag     <= '0;
      second_mag   <= '0;
      best_index   <= '0;
    end else if (clear) begin
      norm_shift_q <= '0;
      best_mag     <= '0;
      second_mag   <= '0;
      best_index   <= '0;
    end else if (state == S_NORM) begin
      norm_shift_q <= norm_shift;
      best_mag     <= '0;
      second_mag   <= '0;
      best_index   <= '0;
    end else if (pick_valid) begin
      if (pick_mag > best_mag) begin
        best_mag   <= pick_mag;
        second_mag <= best_mag;
        best_index <= pick_index;
      end else if (pick_mag > second_mag) begin
        second_mag <= pick_mag;
      end
    end
  end

  // result
  always_comb begin
    done_valid = (state == S_DONE);
    done = '0;
    done.ok     = (best_mag != '0) &&
        (((MAG_W + 1)'(second_mag) + (MAG_W + 1)'(second_mag >> 1)) <= (MAG_W + 1)'(best_mag));
    done.offset = INT_CFO_W'(2 * int'(best_index) - 2 * int'(WIN_HALF));
    done_log2n = log2n;
  end

`ifndef SYNTHESIS
  a_valid_b_apart :
  assert property (@(posedge clk) disable iff (!rst_n) valid_b |=> !valid_b);
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> (in_flight != '0));
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rd_valid && !rd_ready && !clear |=> rd_valid && $stable(
      rd
  ));
`endif

endmodule
