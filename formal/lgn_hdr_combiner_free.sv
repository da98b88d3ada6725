module lgn_hdr_combiner
  import lgn_pkg::*;
  import lgn_bch_pkg::*;
#(
    parameter type hdr_soft_t = lgn_pkg::hdr_soft_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      start,
    input  logic                      long_code,
    input  logic                      soft_valid,
    output logic                      soft_ready,
    input  hdr_soft_t                 soft_bit,
    output logic                      word_valid,
    output logic      [CODE_LONG-1:0] word
);

  // any hard word, delivered once after start at any time
  (* anyseq *) logic [CODE_LONG-1:0] received;
  (* anyseq *) logic deliver;
  logic waiting;

  assign soft_ready = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting    <= 1'b0;
      word_valid <= 1'b0;
    end else if (clear) begin
      waiting    <= 1'b0;
      word_valid <= 1'b0;
    end else if (start) begin
      waiting    <= 1'b1;
      word_valid <= 1'b0;
    end else begin
      word_valid <= waiting && deliver;
      if (deliver) waiting <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) word <= received;
  end

endmodule
