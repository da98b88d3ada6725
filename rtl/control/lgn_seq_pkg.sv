package lgn_seq_pkg;

  typedef enum logic [4:0] {
    S_SEARCH,
    S_TAKE,
    S_PRE_WAIT,
    S_PRE_JOB,
    S_PRE_FFT,
    S_CFO_REQ,
    S_CFO_WAIT,
    S_XC_REQ,
    S_XC_WAIT,
    S_XC_HOLD,
    S_SEED_WAIT,
    S_SEED_JOB,
    S_SEED_FFT,
    S_SIG_WAIT,
    S_SIG_JOB,
    S_HDR_WAIT,
    S_DATA_WAIT,
    S_DATA_JOB,
    S_REJECT
  } acq_state_e;

endpackage
