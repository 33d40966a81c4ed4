module il_lnk_rx_link_cov (
    input logic clk,
    input logic rst,
    input logic running,
    input logic acquiring,
    input logic aligned,
    input logic frame_break,
    input logic last_word,
    input logic acquire_pass,
    input logic crc_match,
    input logic header_mismatch
);

  logic was_aligned;

  always_ff @(posedge clk) begin
    if (rst) begin
      was_aligned <= 1'b0;
    end else if (aligned) begin
      was_aligned <= 1'b1;
    end
  end

  link_acquire_failed: cover property (@(posedge clk) disable iff (rst)
      acquiring && last_word && !acquire_pass);
  link_dropped: cover property (@(posedge clk) disable iff (rst) running && aligned && frame_break);
  link_realigned: cover property (@(posedge clk) disable iff (rst)
      was_aligned && acquiring && last_word && acquire_pass);
  link_crc_error: cover property (@(posedge clk) disable iff (rst) aligned && last_word && !crc_match);
  link_crossing_mismatch: cover property (@(posedge clk) disable iff (rst)
      aligned && last_word && header_mismatch);

endmodule

bind il_lnk_rx_link il_lnk_rx_link_cov u_link_cov (
    .clk            (clk),
    .rst            (rst),
    .running        (running),
    .acquiring      (state == STATE_ACQUIRE),
    .aligned        (state == STATE_ALIGNED),
    .frame_break    (frame_break),
    .last_word      (last_word),
    .acquire_pass   (acquire_pass),
    .crc_match      (crc_match),
    .header_mismatch(header_mismatch)
);
