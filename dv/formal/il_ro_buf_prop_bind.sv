bind il_ro_buf il_ro_buf_prop #(
    .DERAND_EVENTS(DERAND_EVENTS)
) u_ro_buf_prop (
    .clk          (clk),
    .rst          (rst),
    .accepted     (accepted),
    .dropped      (dropped),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast)
);
