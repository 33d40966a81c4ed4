bind il_ro_buf il_ro_buf_prop #(
    .DERAND_EVENTS(DERAND_EVENTS)
) u_ro_buf_prop (
    .clk          (clk),
    .rst          (rst),
    .accepted     (accepted),
    .dropped      (dropped),
    .accept_slot  (slot.tag.slot),
    .accept_epoch (slot.tag.epoch),
    .bank_latency ({cfg.bank[1].readout_latency, cfg.bank[0].readout_latency}),
    .bank_window  ({cfg.bank[1].readout_window, cfg.bank[0].readout_window}),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast)
);
