module tb_activity_lnk_rx
  import il_pkg::*;
#(
    parameter int unsigned LINKS = 36,
    parameter int unsigned TOWERS = 72,
    parameter int unsigned FLAG_GROUPS = 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   slot_start,
    input logic                   release_load,
    input logic                   read_active,
    input logic                   first_beat,
    input logic [     TOWERS-1:0] code_load,
    input logic [FLAG_GROUPS-1:0] nonzero_load
);

  // crossing-zero, buffer, read sequence and column valid are below eight
  localparam int unsigned UNGATED = 1 + 2 + 1 + WORD_INDEX_W + 1;
  localparam int unsigned TAG_W = $bits(tag_t);

  longint unsigned cycles = 0;
  int unsigned clocked;

  always_comb begin
    clocked = UNGATED;
    clocked += slot_start ? 2 * TAG_W : 0;
    clocked += release_load ? TAG_W + 2 : 0;
    clocked += first_beat ? TAG_W + LINKS * (3 + SKEW_W + 1) : 0;
    clocked += WORD_INDEX_W;
    clocked += $countones(nonzero_load) * TOWERS / FLAG_GROUPS;
    clocked += $countones(code_load) * TOWER_CODE_W;
  end

  always @(posedge clk) begin
    if (!rst) begin
      cycles++;
      tb_activity_pkg::lnk_rx_clocked += longint'(clocked);
    end
  end

  final begin
    if (cycles != 0) begin
      $display("activity il_lnk_rx: %0d cycles, %0.1f flip-flops clocked per cycle", cycles,
               real'(tb_activity_pkg::lnk_rx_clocked) / real'(cycles));
    end
  end

endmodule

`ifdef IL_ACTIVITY
bind il_lnk_rx tb_activity_lnk_rx #(
    .LINKS (LINKS),
    .TOWERS(COLUMNS_PER_WORD * ROWS),
    .FLAG_GROUPS(COLUMNS_PER_WORD * FLAG_GROUPS)
) u_activity (
    .clk         (clk),
    .rst         (rst),
    .slot_start  (slot.slot_start),
    .release_load(release_load),
    .read_active (read_active),
    .first_beat  (read_active && read_group == '0),
    .code_load   (read_active ? (beat_nonzero | column_nonzero) : '0),
    .nonzero_load(flag_load)
);
`endif
