module il_lnk_rx_chk
  import il_pkg::*;
#(
    parameter  int unsigned ROWS  = FULL_ROWS,
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD
) (
    input logic                                                            clk,
    input logic                                                            rst,
    input logic                                                            running,
    input logic                                                            slot_start,
    input tag_t                                                            tag,
    input logic                                                            inject_read,
    input logic         [    WORD_INDEX_W-1:0]                             inject_row,
    input logic                                                            column_valid,
    input logic         [    WORD_INDEX_W-1:0]                             column_group,
    input tag_t                                                            column_tag,
    input link_status_e [           LINKS-1:0]                             column_status,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0][TOWER_CODE_W-1:0] column_code,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0]                   column_nonzero
);

  // cycles from the internal slot start of crossing n to its first pattern read and first beat
  localparam int unsigned READ_DELAY = 17;
  localparam int unsigned BEAT_DELAY = 19;
  localparam int unsigned DEPTH = BEAT_DELAY + PAYLOAD_WORDS;

  logic [DEPTH:1] start_history;
  tag_t tag_history[DEPTH:1];
  logic beat_expected;
  logic [WORD_INDEX_W-1:0] beat_group;
  tag_t beat_tag;
  logic read_expected;
  logic [WORD_INDEX_W-1:0] read_row;
  logic status_legal;
  logic nonzero_consistent;
  logic status_held;
  link_status_e [LINKS-1:0] status_last;

  // starts of valid crossings, k cycles ago in bit k
  always_ff @(posedge clk) begin
    if (rst) begin
      start_history <= '0;
    end else begin
      start_history <= {start_history[DEPTH-1:1], slot_start && running && tag.valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_history[1] <= tag;
    for (int delay = 2; delay <= DEPTH; delay++) begin
      tag_history[delay] <= tag_history[delay-1];
    end
  end

  always_comb begin
    beat_expected = 1'b0;
    beat_group = '0;
    beat_tag = '0;
    read_expected = 1'b0;
    read_row = '0;
    for (int group = 0; group < PAYLOAD_WORDS; group++) begin
      if (start_history[BEAT_DELAY+group]) begin
        beat_expected = 1'b1;
        beat_group = WORD_INDEX_W'(group);
        beat_tag = tag_history[BEAT_DELAY+group];
      end
      if (start_history[READ_DELAY+group]) begin
        read_expected = 1'b1;
        read_row = WORD_INDEX_W'(group);
      end
    end
  end

  always_comb begin
    status_legal = 1'b1;
    for (int link = 0; link < LINKS; link++) begin
      if (column_status[link] > LINK_MASKED) begin
        status_legal = 1'b0;
      end
    end
    nonzero_consistent = 1'b1;
    for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
      for (int row = 0; row < ROWS; row++) begin
        if (column_nonzero[position][row] != (column_code[position][row] != '0)) begin
          nonzero_consistent = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    status_last <= column_status;
  end

  assign status_held = column_status == status_last;

  // fixed release schedule
  beat_on_schedule :
  assert property (@(posedge clk) disable iff (rst) column_valid == beat_expected)
  else $error("column beat off schedule");

  beat_group_on_schedule :
  assert property (@(posedge clk) disable iff (rst) !column_valid || column_group == beat_group)
  else $error("column group %0d, expected %0d", column_group, beat_group);

  beat_tag_of_crossing :
  assert property (@(posedge clk) disable iff (rst) !column_valid || column_tag == beat_tag)
  else $error("column tag is not the tag of the released crossing");

  pattern_read_on_schedule :
  assert property (@(posedge clk) disable iff (rst) inject_read == read_expected)
  else $error("pattern read off schedule");

  pattern_row_on_schedule :
  assert property (@(posedge clk) disable iff (rst) !inject_read || inject_row == read_row)
  else $error("pattern row %0d, expected %0d", inject_row, read_row);

  // beat contents
  status_code_legal :
  assert property (@(posedge clk) disable iff (rst) !column_valid || status_legal)
  else $error("illegal link status code");

  status_constant_in_crossing :
  assert property (@(posedge clk) disable iff (rst)
      !column_valid || column_group == '0 || status_held)
  else $error("link status changed inside a crossing");

  nonzero_matches_code :
  assert property (@(posedge clk) disable iff (rst) !column_valid || nonzero_consistent)
  else $error("nonzero flag does not match the tower code");

endmodule

bind il_lnk_rx il_lnk_rx_chk #(
    .ROWS(ROWS)
) u_lnk_rx_chk (
    .clk           (clk),
    .rst           (rst),
    .running       (slot.running),
    .slot_start    (slot.slot_start),
    .tag           (slot.tag),
    .inject_read   (inject.read),
    .inject_row    (inject.row),
    .column_valid  (column.valid),
    .column_group  (column.group),
    .column_tag    (column.tag),
    .column_status (column.status),
    .column_code   (column.code),
    .column_nonzero(column.nonzero)
);
