// Netlist checker of the instance

bind sfj_top sfj_gate_chk u_sfj_gate_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_out_valid  (m_out_valid),
    .m_out_first  (m_out_first),
    .m_clu_valid  (m_clu_valid),
    .m_clu_first  (m_clu_first),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr)
);
