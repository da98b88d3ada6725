module lgn_bch_chien
  import lgn_bch_tables_pkg::*;
  import lgn_bch_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    load,
    input  logic                    long_code,
    input  gf_t                     locator   [BCH_T + 1],
    output logic                    root_valid,
    output logic [      BYTE_W-1:0] root,
    output logic [BYTE_INDEX_W-1:0] root_index,
    output logic                    root_last
);

  logic running;
  logic [BYTE_INDEX_W-1:0] index;
  logic [BYTE_INDEX_W-1:0] last_index;
  gf_t term[BCH_T + 1];
  gf_t premultiplied[BCH_T + 1];
  gf_t advanced[BCH_T + 1];
  logic [BYTE_W-1:0] found;

  assign last_index = long_code ? BYTE_INDEX_W'(BYTES_LONG - 1) : BYTE_INDEX_W'(BYTES_SHORT - 1);

  // shift the shortened code to the top of the full length
  always_comb begin
    for (int i = 0; i <= BCH_T; i++) begin
      premultiplied[i] = long_code ? gf_mul(locator[i], CHIEN_PREMUL_LONG[i]) :
          gf_mul(locator[i], CHIEN_PREMUL_SHORT[i]);
    end
  end

  // eight positions per clock, first position in bit 7
  always_comb begin
    gf_t sum;
    for (int p = 0; p < BYTE_W; p++) begin
      sum = term[0];
      for (int i = 1; i <= BCH_T; i++) sum ^= gf_mul(term[i], CHIEN_STEP[p][i]);
      found[BYTE_W-1-p] = (sum == '0);
    end
    for (int i = 0; i <= BCH_T; i++) advanced[i] = gf_mul(term[i], CHIEN_STEP[BYTE_W-1][i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      index      <= '0;
      root_valid <= 1'b0;
      root_last  <= 1'b0;
    end else if (clear) begin
      running    <= 1'b0;
      index      <= '0;
      root_valid <= 1'b0;
      root_last  <= 1'b0;
    end else if (load) begin
      running    <= 1'b1;
      index      <= '0;
      root_valid <= 1'b0;
      root_last  <= 1'b0;
    end else begin
      root_valid <= running;
      root_last  <= running && (index == last_index);
      if (running) begin
        index <= index + 1'b1;
        if (index == last_index) running <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) term <= premultiplied;
    else if (running) term <= advanced;
    if (running) begin
      root       <= found;
      root_index <= index;
    end
  end

`ifndef SYNTHESIS
  // assertions
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) load |-> !running);

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> index <= last_index);
`endif

endmodule
