package lgn_demap_pkg;
  import lgn_pkg::*;

  localparam int unsigned U_W = 19;
  localparam int unsigned AXIS_W = 34;
  localparam int unsigned METRIC_W = 40;
  localparam int unsigned WIDE_W = 50;
  localparam int unsigned SCALE_SHIFT_W = 10;
  localparam int unsigned LLR_FRAC = 11;
  localparam logic signed [WIDE_W-1:0] LLR_MAX = 31;
  localparam logic signed [WIDE_W-1:0] SOFT_MAX = 127;
  localparam int unsigned MAX_LEFT = 8;
  localparam int unsigned MAX_RIGHT = 40;
  localparam int unsigned TANH_W = 9;
  localparam int unsigned MAG_W = 12;

  localparam logic [U_W-2:0] U_TWO = (U_W - 1)'(4096);
  localparam logic [U_W-2:0] U_FOUR = (U_W - 1)'(8192);
  localparam logic [U_W-2:0] U_SIX = (U_W - 1)'(12288);

  // round(256 tanh(q / 4)), limited to 255
  localparam logic [7:0] TANH_Q[32] = '{
      8'd0,
      8'd63,
      8'd118,
      8'd163,
      8'd195,
      8'd217,
      8'd232,
      8'd241,
      8'd247,
      8'd250,
      8'd253,
      8'd254,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255,
      8'd255
  };

  typedef logic signed [METRIC_W-1:0] metric_t;
  typedef logic signed [SCALE_SHIFT_W-1:0] shift_t;

  // per-constellation constants
  function automatic logic [15:0] inv_scale(const_e c);
    case (c)
      CONST_QPSK:  return 16'd5793;
      CONST_16QAM: return 16'd12953;
      CONST_64QAM: return 16'd26545;
      default:     return 16'd4096;
    endcase
  endfunction

  function automatic logic [15:0] power_scale(const_e c);
    case (c)
      CONST_16QAM: return 16'd52429;
      CONST_64QAM: return 16'd49932;
      default:     return 16'd32768;
    endcase
  endfunction

  function automatic shift_t power_exp(const_e c);
    case (c)
      CONST_QPSK:  return 10'sd1;
      CONST_16QAM: return -10'sd2;
      CONST_64QAM: return -10'sd4;
      default:     return 10'sd2;
    endcase
  endfunction

  function automatic logic [13:0] level_scale(const_e c);
    case (c)
      CONST_QPSK:  return 14'd5793;
      CONST_16QAM: return 14'd2591;
      CONST_64QAM: return 14'd1264;
      default:     return 14'd8192;
    endcase
  endfunction

  function automatic logic [LLR_LANES-1:0] lanes_used(const_e c);
    case (c)
      CONST_QPSK:  return 6'b000011;
      CONST_16QAM: return 6'b001111;
      CONST_64QAM: return 6'b111111;
      default:     return 6'b000001;
    endcase
  endfunction

  // the largest scale keeps abs(u) below 2^18, so u needs no saturation
  function automatic logic signed [U_W-1:0] normalize_axis(logic signed [DATA_W-1:0] value,
                                                           logic [15:0] scale);
    logic signed [U_W+11:0] product;
    product = (U_W + 12)'(value) * $signed((U_W + 12)'({1'b0, scale})) + (U_W + 12)'(2048);
    return U_W'(product >>> 12);
  endfunction

  function automatic logic signed [TANH_W-1:0] soft_level(logic [LLR_W-1:0] value);
    logic signed [LLR_W-1:0] q;
    logic        [LLR_W-2:0] magnitude;
    q         = $signed(value);
    magnitude = q[LLR_W-1] ? (LLR_W - 1)'(-q) : (LLR_W - 1)'(q);
    return q[LLR_W-1] ? -$signed({1'b0, TANH_Q[magnitude]}) : $signed({1'b0, TANH_Q[magnitude]});
  endfunction

endpackage
