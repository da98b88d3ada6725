package lgn_pkg;

  // build configuration
  typedef struct packed {
    int unsigned num_ant;
    int unsigned n_max;
    int unsigned in_w;
  } lgn_cfg_t;

  localparam lgn_cfg_t LGN_CFG_DEFAULT = '{num_ant: 2, n_max: 1024, in_w: 12};

  localparam int unsigned MAX_ANT = 2;

  // the build struct is passed whole, and these read one field of it
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned log2_n_max(lgn_cfg_t cfg);
    return $clog2(cfg.n_max);
  endfunction

  // sample buffer depth in sample pairs: 4 x N_MAX, at least 2,048
  function automatic int unsigned sample_depth(lgn_cfg_t cfg);
    return (4 * cfg.n_max > 2048) ? 4 * cfg.n_max : 2048;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // fixed datapath widths
  localparam int unsigned GAIN_W = 6;
  localparam int unsigned AGC_LEVEL_W = 8;
  localparam int unsigned SIDX_W = 32;
  localparam int unsigned DATA_W = 16;
  localparam int unsigned EXP_W = 6;
  localparam int unsigned CH_W = 16;
  localparam int unsigned LOG2N_W = 4;
  localparam int unsigned CARRIER_W = 10;
  localparam int unsigned SYM_W = 8;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned LLR_LANES = 6;
  localparam int unsigned LANE_W = 8;
  localparam int unsigned CSI_W = 8;
  localparam int unsigned SOFT_W = 8;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned NVAR_W = 16;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned XCORR_OFFSET_W = 10;
  // halves of the preamble, -log2 of the normalized autocorrelation in 1/16
  localparam int unsigned HALVES_W = 8;
  localparam int unsigned PASS_W = 2;
  // FRAME.TIME_INTERP: 0 frequency only, 1 linear, 2 and 3 chosen by the pilot estimator
  localparam int unsigned TIME_INTERP_W = 2;
  localparam logic [TIME_INTERP_W-1:0] TIME_INTERP_NONE = 2'd0;
  localparam int unsigned FRAME_CNT_W = 16;

  // external widths
  localparam int unsigned IN_LANE_W = 16;
  localparam int unsigned IN_TDATA_W = 2 * IN_LANE_W;
  localparam int unsigned OUT_TDATA_W = LLR_LANES * LANE_W;
  localparam int unsigned OUT_TUSER_W = 32;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // codes
  typedef enum logic [1:0] {
    GUARD_1_4  = 2'd0,
    GUARD_1_8  = 2'd1,
    GUARD_1_16 = 2'd2,
    GUARD_RSVD = 2'd3
  } guard_e;

  typedef enum logic [1:0] {
    CONST_QPSK  = 2'd0,
    CONST_16QAM = 2'd1,
    CONST_64QAM = 2'd2,
    CONST_BPSK  = 2'd3
  } const_e;

  typedef enum logic [1:0] {
    END_NORMAL = 2'd0,
    END_CUT_OVERRUN = 2'd1,
    END_CUT_FLUSH = 2'd2,
    END_LOST_LOCK = 2'd3
  } end_status_e;

  typedef enum logic [1:0] {
    SYM_PREAMBLE  = 2'd0,
    SYM_SIGNALING = 2'd1,
    SYM_DATA      = 2'd2
  } sym_kind_e;

  typedef enum logic [1:0] {
    LOCK_SEARCHING = 2'd0,
    LOCK_HEADER    = 2'd1,
    LOCK_LOCKED    = 2'd2,
    LOCK_HOLDOVER  = 2'd3
  } lock_state_e;

  typedef enum logic [2:0] {
    HDR_OK         = 3'd0,
    HDR_FAIL_BCH   = 3'd1,
    HDR_FAIL_ROOTS = 3'd2,
    HDR_FAIL_SYND  = 3'd3,
    HDR_FAIL_CRC   = 3'd4,
    HDR_FAIL_ECHO  = 3'd5,
    HDR_FAIL_FIELD = 3'd6
  } hdr_status_e;

  // common complex types
  typedef struct packed {
    logic signed [DATA_W-1:0] im;
    logic signed [DATA_W-1:0] re;
  } cplx_t;

  typedef struct packed {
    logic signed [CH_W-1:0] im;
    logic signed [CH_W-1:0] re;
  } chan_t;

  // frame context, captured at detection and carried with every job
  typedef struct packed {
    logic [LOG2N_W-1:0] log2n;
    guard_e guard;
    const_e constellation;
    logic [SYM_W-1:0] num_data;
    logic [MAX_ANT-1:0] ant_off;
    logic parity;
  } frame_ctx_t;

  // sample buffer write (one sample pair with gain tags)
  typedef struct packed {
    cplx_t [MAX_ANT-1:0] sample;
    logic [MAX_ANT-1:0][GAIN_W-1:0] tag;
  } pair_t;

  // burst read of one antenna from the sample buffer
  typedef enum logic {
    DEST_FFT   = 1'b0,
    DEST_XCORR = 1'b1
  } burst_dest_e;

  typedef struct packed {
    logic [SIDX_W-1:0] start;
    logic [LOG2N_W-1:0] log2len;
    logic ant;
    burst_dest_e dest;
  } burst_req_t;

  typedef struct packed {
    cplx_t sample;
    logic [GAIN_W-1:0] tag;
    logic [SIDX_W-1:0] sidx;
    logic ant;
    burst_dest_e dest;
    logic first;
    logic last;
  } burst_beat_t;

  // FFT job from the sequencer
  typedef struct packed {
    sym_kind_e kind;
    logic [SIDX_W-1:0] start;
    logic [SLOT_W-1:0] slot;
    logic [SYM_W-1:0] sym;
    logic signed [SHIFT_W-1:0] shift;
    logic half;
    frame_ctx_t ctx;
  } fft_job_t;

  // FFT output, bit-reversed order, one antenna block after the other
  typedef struct packed {
    cplx_t data;
    logic [CARRIER_W-1:0] bin;
    logic ant;
    logic signed [EXP_W-1:0] exponent;
    logic first;
    logic last;
  } fft_beat_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic signed [MAX_ANT-1:0][EXP_W-1:0] exponent;
    logic saturated;
    logic [MAX_ANT-1:0] overrange;
    logic [MAX_ANT-1:0] gap;
  } fft_done_t;

  // slot descriptor
  typedef struct packed {
    sym_kind_e kind;
    logic [SYM_W-1:0] sym;
    logic [1:0] pilot_phase;
    logic signed [MAX_ANT-1:0][EXP_W-1:0] exponent;
    logic signed [SHIFT_W-1:0] shift;
    logic [MAX_ANT-1:0][NVAR_W-1:0] noise_var;
    logic bad;
    frame_ctx_t ctx;
  } slot_desc_t;

  // symbol buffer read by the pass pipeline
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CARRIER_W-1:0] bin;
  } symbuf_req_t;

  typedef struct packed {cplx_t [MAX_ANT-1:0] data;} symbuf_rsp_t;

  // pass request from the sequencer
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [PASS_W-1:0] pass;
    logic final_pass;
    logic erase;
    sym_kind_e kind;
    logic frame_start;
    logic frame_end;
    slot_desc_t desc;
  } pass_req_t;

  // channel estimate stream, carrier order
  typedef struct packed {
    chan_t [MAX_ANT-1:0] h;
    logic signed [EXP_W-1:0] exponent;
    logic [CARRIER_W-1:0] carrier;
    logic pilot;
    logic last;
  } chest_beat_t;

  typedef struct packed {
    logic [SYM_W-1:0] sym;
    logic [SLOT_W-1:0] slot;
    slot_desc_t desc;
  } chest_req_t;

  // per-symbol pilot report
  typedef struct packed {
    logic [SYM_W-1:0] sym;
    logic [SLOT_W-1:0] slot;
    logic bad;
    logic jump;
    logic signed [ANGLE_W-1:0] cpe;
    logic signed [ANGLE_W-1:0] slope;
    logic [NVAR_W-1:0] snr;
    logic [MAX_ANT-1:0][NVAR_W-1:0] noise_var;
  } pilot_report_t;

  // soft-bit beat to the output
  typedef struct packed {
    logic [LLR_LANES-1:0][LLR_W-1:0] llr;
    logic [SYM_W-1:0] sym;
    logic [CARRIER_W-1:0] carrier;
    logic [CSI_W-1:0] csi;
    const_e constellation;
    logic frame_start;
    logic erasure;
    logic last;
    end_status_e end_status;
  } llr_beat_t;

  // signaling symbol soft value to the header decoder
  typedef struct packed {
    logic signed [SOFT_W-1:0] value;
    logic last;
  } hdr_soft_t;

  // decoded header
  localparam int unsigned HDR_LONG_BITS = 168;
  localparam int unsigned HDR_SHORT_BITS = 96;
  localparam int unsigned HDR_INFO_LONG = HDR_LONG_BITS - 16;
  localparam int unsigned HDR_INFO_SHORT = HDR_SHORT_BITS - 16;
  localparam int unsigned BCH_PARITY = 80;

  typedef struct packed {
    hdr_status_e status;
    const_e constellation;
    logic [SYM_W-1:0] num_data;
    logic [1:0] fft_code;
    guard_e guard;
    logic [FRAME_CNT_W-1:0] frame_count;
    logic [HDR_INFO_LONG-1:0] info;
    logic [3:0] corrected;
  } hdr_result_t;

  // acquisition
  localparam int unsigned INT_CFO_W = 6;
  localparam int signed INT_CFO_RANGE = 16;

  typedef struct packed {
    logic ok;
    logic signed [INT_CFO_W-1:0] offset;
  } int_cfo_t;

  typedef struct packed {
    logic [SIDX_W-1:0] position;
    frame_ctx_t ctx;
    logic [HALVES_W-1:0] halves_best;
    logic first_live;
    logic [SIDX_W-1:0] first_sidx;
  } xcorr_req_t;

  typedef struct packed {
    logic ok;
    logic signed [XCORR_OFFSET_W-1:0] offset;
    logic [SIDX_W-1:0] position;
    logic halves_known;
    logic halves_whole;
    logic [HALVES_W-1:0] halves_level;
  } xcorr_rsp_t;

  // detection from the preamble detector
  typedef struct packed {
    logic [SIDX_W-1:0] position;
    logic signed [ANGLE_W-1:0] frac_cfo;
    logic [HALVES_W-1:0] halves_best;
  } detect_t;

  // register configuration, as software sees it
  typedef struct packed {
    logic [7:0] target;
    logic [7:0] clip_level;
    logic [3:0] attack_step;
    logic [3:0] decay_step;
    logic [7:0] window_log2;
    logic [11:0] settle;
    logic [3:0] delay;
    logic [GAIN_W-1:0] init_gain;
  } agc_cfg_t;

  typedef struct packed {
    logic [7:0] threshold;
    logic [9:0] plateau_min;
    logic [7:0] xcorr_threshold;
    logic [7:0] xcorr_window;
  } det_cfg_t;

  typedef struct packed {
    logic [NVAR_W-1:0] snr_low;
    logic [ANGLE_W-1:0] phase_jump;
    logic [3:0] recover_run;
    logic [3:0] bad_run;
    logic [7:0] power_floor;
    logic [11:0] power_run;
  } lock_cfg_t;

  typedef struct packed {
    logic enable;
    logic [LOG2N_W-1:0] log2n;
    guard_e guard;
    logic [PASS_W-1:0] iterations;
    logic [TIME_INTERP_W-1:0] time_interp;
    logic signed [PHASE_W-1:0] cfo_init;
    logic [15:0] track_gain;
    agc_cfg_t agc;
    det_cfg_t det;
    lock_cfg_t lock;
  } rx_cfg_t;

  // counters, one increment pulse each
  typedef enum int unsigned {
    CNT_DETECT = 0,
    CNT_FALSE_ALARM = 1,
    CNT_HDR_OK = 2,
    CNT_HDR_FAIL = 3,
    CNT_LOCK_LOSS = 4,
    CNT_OVERRUN = 5,
    CNT_SKEW = 6,
    CNT_FFT_SAT = 7,
    CNT_LLR_SAT = 8,
    CNT_FRAME_OUT = 9,
    CNT_FRAME_CUT = 10,
    CNT_ERASED = 11,
    NUM_COUNTERS = 12
  } counter_e;

  // event log entries
  typedef enum logic [3:0] {
    EV_DETECT = 4'd0,
    EV_FALSE_ALARM = 4'd1,
    EV_HDR_OK = 4'd2,
    EV_HDR_FAIL = 4'd3,
    EV_LOCK_LOSS = 4'd4,
    EV_RELOCK = 4'd5,
    EV_FRAME_END = 4'd6,
    EV_FRAME_CUT = 4'd7,
    EV_SKEW = 4'd8,
    EV_CFG_ERROR = 4'd9
  } event_e;

  typedef struct packed {
    event_e code;
    logic [11:0] detail;
  } event_t;

  // status, as software sees it
  typedef struct packed {
    lock_state_e lock_state;
    logic cfg_error;
    logic signed [PHASE_W-1:0] cfo;
    logic [NVAR_W-1:0] snr;
    logic [MAX_ANT-1:0][GAIN_W-1:0] gain;
  } rx_status_t;

  // output tuser layout
  localparam int unsigned TUSER_SYM_LSB = 0;
  localparam int unsigned TUSER_CARRIER_LSB = 8;
  localparam int unsigned TUSER_CSI_LSB = 18;
  localparam int unsigned TUSER_CONST_LSB = 26;
  localparam int unsigned TUSER_FSTART_BIT = 28;
  localparam int unsigned TUSER_ERASE_BIT = 29;
  localparam int unsigned TUSER_END_LSB = 30;

  // fraction of log2 from a 5-bit mantissa, round(256 log2(1 + i/32))
  localparam int unsigned LOG_MANT_W = 5;
  localparam int unsigned LOG_FRAC_W = 8;

  function automatic logic [LOG_FRAC_W-1:0] log2_frac(logic [LOG_MANT_W-1:0] mantissa);
    case (mantissa)
      5'd0: return 8'd0;
      5'd1: return 8'd11;
      5'd2: return 8'd22;
      5'd3: return 8'd33;
      5'd4: return 8'd44;
      5'd5: return 8'd54;
      5'd6: return 8'd63;
      5'd7: return 8'd73;
      5'd8: return 8'd82;
      5'd9: return 8'd92;
      5'd10: return 8'd100;
      5'd11: return 8'd109;
      5'd12: return 8'd118;
      5'd13: return 8'd126;
      5'd14: return 8'd134;
      5'd15: return 8'd142;
      5'd16: return 8'd150;
      5'd17: return 8'd157;
      5'd18: return 8'd165;
      5'd19: return 8'd172;
      5'd20: return 8'd179;
      5'd21: return 8'd186;
      5'd22: return 8'd193;
      5'd23: return 8'd200;
      5'd24: return 8'd207;
      5'd25: return 8'd213;
      5'd26: return 8'd220;
      5'd27: return 8'd226;
      5'd28: return 8'd232;
      5'd29: return 8'd238;
      5'd30: return 8'd244;
      default: return 8'd250;
    endcase
  endfunction

  // waveform helpers
  function automatic int unsigned num_active(int unsigned n);
    return 3 * n / 4 + 1;
  endfunction

  function automatic int unsigned guard_len(int unsigned n, guard_e guard);
    return n >> (2 + guard);
  endfunction

  // sample indices wrap, so order is the sign of their difference
  function automatic logic after_or_at(logic [SIDX_W-1:0] a, logic [SIDX_W-1:0] b);
    logic [SIDX_W-1:0] diff;
    diff = a - b;
    return !diff[SIDX_W-1];
  endfunction

endpackage
