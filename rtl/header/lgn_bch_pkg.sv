package lgn_bch_pkg;

  import lgn_pkg::*;
  import lgn_bch_tables_pkg::*;

  // field and code
  localparam int unsigned GF_W = 10;
  localparam logic [GF_W:0] GF_POLY = 11'h409;
  localparam int unsigned BCH_T = 8;
  localparam int unsigned NUM_SYND = 2 * BCH_T;
  localparam int unsigned NUM_MINPOLY = BCH_T;
  localparam int unsigned DEGREE_W = $clog2(BCH_T + 1);

  // codeword lengths and byte stepping
  localparam int unsigned CODE_SHORT = HDR_SHORT_BITS + BCH_PARITY;
  localparam int unsigned CODE_LONG = HDR_LONG_BITS + BCH_PARITY;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BYTES_SHORT = CODE_SHORT / BYTE_W;
  localparam int unsigned BYTES_LONG = CODE_LONG / BYTE_W;
  localparam int unsigned BYTE_INDEX_W = $clog2(BYTES_LONG);
  localparam int unsigned POSITION_W = $clog2(CODE_LONG);

  // reformulated locator array, 3t + 1 cells
  localparam int unsigned SIBM_CELLS = 3 * BCH_T + 1;

  typedef logic [GF_W-1:0] gf_t;

  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [2*GF_W-2:0] product;
    product = '0;
    for (int i = 0; i < GF_W; i++) begin
      if (b[i]) product ^= (2 * GF_W - 1)'(a) << i;
    end
    for (int i = 2 * GF_W - 2; i >= GF_W; i--) begin
      if (product[i]) product ^= (2 * GF_W - 1)'(GF_POLY) << (i - GF_W);
    end
    return product[GF_W-1:0];
  endfunction

  // remainder by minimal polynomial, one byte, first bit in bit 7
  function automatic gf_t remainder_step(gf_t remainder, logic [BYTE_W-1:0] data,
                                         logic [GF_W:0] poly);
    logic [GF_W:0] shifted;
    gf_t result;
    result = remainder;
    for (int p = BYTE_W - 1; p >= 0; p--) begin
      shifted = {result, data[p]};
      if (shifted[GF_W]) shifted ^= poly;
      result = shifted[GF_W-1:0];
    end
    return result;
  endfunction

  // syndrome S(index + 1) from the remainders
  function automatic gf_t syndrome_eval(gf_t remainder, logic [$clog2(NUM_SYND)-1:0] index);
    gf_t result;
    result = '0;
    for (int k = 0; k < GF_W; k++) begin
      if (remainder[k]) result ^= BCH_SYND_EVAL[index][k];
    end
    return result;
  endfunction

endpackage
