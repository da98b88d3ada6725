bind lgn_agc lgn_agc_freeze_check u_freeze_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .freeze   (freeze),
    .gain_code(gain_code)
);

bind lgn_output lgn_output_order_check u_order_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_log2n  (frame_log2n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast)
);
