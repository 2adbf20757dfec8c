// Checker bindings
bind sbd_dpd sbd_apb_checker u_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .prdata (s_apb_prdata),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr),
    .irq    (irq)
);

bind sbd_dpd sbd_axis_checker u_axis_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .tx_tvalid (s_axis_tx_tvalid),
    .tx_tready (s_axis_tx_tready),
    .obs_tready(s_axis_obs_tready),
    .dac_data  (m_dac_data),
    .dac_valid (m_dac_valid),
    .obs_sel   (m_obs_sel)
);
