module tb_activity_lnk_rx_link
  import il_pkg::*;
#(
    parameter int unsigned STORED_WORDS = PAYLOAD_WORDS
) (
    input logic                       clk,
    input logic                       rst,
    input logic [TOWERS_PER_WORD-1:0] word_load,
    input logic                       header_load,
    input logic                       crc_load,
    input logic                       skew_load,
    input logic                       payload_load,
    input logic [                2:0] flags_load,
    input logic                       status_load,
    input logic                       release_load
);

  // groups below eight flip-flops are clocked in every cycle
  localparam int unsigned UNGATED = 2 + 2 + PHASE_W + 3;
  localparam int unsigned FLAGS = STORED_WORDS * TOWERS_PER_WORD;

  int unsigned clocked;

  always_comb begin
    clocked = UNGATED;
    for (int half = 0; half < TOWERS_PER_WORD; half++) begin
      clocked += word_load[half] ? TOWER_CODE_W : 0;
    end
    clocked += header_load ? BCID_W + CRC_W : 0;
    clocked += crc_load ? CRC_W : 0;
    clocked += skew_load ? 3 * SKEW_W : 0;
    clocked += payload_load ? TOWERS_PER_WORD * TOWER_CODE_W : 0;
    clocked += $countones(flags_load) * FLAGS;
    clocked += status_load ? 9 : 0;
    clocked += release_load ? 3 + SKEW_W : 0;
  end

  always @(posedge clk) begin
    if (!rst) tb_activity_pkg::lnk_rx_clocked += longint'(clocked);
  end

endmodule

`ifdef IL_ACTIVITY
bind il_lnk_rx_link tb_activity_lnk_rx_link #(
    .STORED_WORDS(STORED_WORDS)
) u_activity (
    .clk(clk),
    .rst(rst),
    .word_load(word_load),
    .header_load(header_load),
    .crc_load(crc_load),
    .skew_load(header_accept && header_skew_next != header_skew),
    .payload_load  (payload_accept && position != '0 && position <= STORED_WORDS
                    && word_nonzero != '0),
    .flags_load({
      payload_nonzero_next[2] != payload_nonzero[2],
      payload_nonzero_next[1] != payload_nonzero[1],
      payload_nonzero_next[0] != payload_nonzero[0]
    }),
    .status_load(frame_status_next != frame_status),
    .release_load(release_load)
);
`endif
