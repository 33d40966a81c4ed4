module il_ro_buf_accept_cov (
    input logic clk,
    input logic rst,
    input logic accepted,
    input logic dropped,
    input logic window_error,
    input logic throttle
);

  readout_accept: cover property (@(posedge clk) disable iff (rst) accepted);
  derandomizer_drop: cover property (@(posedge clk) disable iff (rst) dropped);
  window_error_event: cover property (@(posedge clk) disable iff (rst) window_error);
  throttle_raised: cover property (@(posedge clk) disable iff (rst) throttle);

endmodule

module il_ro_buf_zs_cov (
    input logic clk,
    input logic rst,
    input logic record_header,
    input logic lost,
    input logic tvalid,
    input logic tready,
    input logic tlast,
    input logic from_queue
);

  record_lost: cover property (@(posedge clk) disable iff (rst) record_header && lost);
  stream_stall: cover property (@(posedge clk) disable iff (rst) tvalid && !tready);
  stream_event_end: cover property (@(posedge clk) disable iff (rst) tvalid && tready && tlast);
  stream_beat_from_queue: cover property (@(posedge clk) disable iff (rst) from_queue);

endmodule

bind il_ro_buf_accept il_ro_buf_accept_cov u_accept_cov (
    .clk         (clk),
    .rst         (rst),
    .accepted    (accepted),
    .dropped     (dropped),
    .window_error(window_error),
    .throttle    (throttle)
);

bind il_ro_buf_zs il_ro_buf_zs_cov u_zs_cov (
    .clk          (clk),
    .rst          (rst),
    .record_header(record_issue && beat == BEAT_HEADER),
    .lost         (lost),
    .tvalid       (m_axis_tvalid),
    .tready       (m_axis_tready),
    .tlast        (m_axis_tlast),
    .from_queue   (from_queue)
);
