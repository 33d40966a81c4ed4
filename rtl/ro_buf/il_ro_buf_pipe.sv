module il_ro_buf_pipe
  import il_pkg::*;
  import il_ro_buf_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned HALO = FULL_HALO,
    parameter int unsigned PIPE_DEPTH = 512,
    localparam int unsigned CORE = ROWS - 2 * HALO,
    localparam int unsigned TOWERS = CORE * CORE,
    localparam int unsigned ROW_TOWERS = TOWERS / PIPE_ROWS,
    localparam int unsigned ROW_W = ROW_TOWERS * TOWER_CODE_W,
    localparam int unsigned ADDR_W = $clog2(PIPE_DEPTH * PIPE_ROWS)
) (
    input  logic                           clk,
    input  logic                           rst,
           il_col_if.sink                  column,
    input  logic                           read_request,
    input  logic          [    ADDR_W-1:0] read_address,
    output logic                           read_grant,
    output logic                           read_valid,
    output logic          [     ROW_W-1:0] read_codes,
    output logic          [SIDE_ROW_W-1:0] read_side
);

  localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD;
  localparam int unsigned ROW_INDEX_W = $clog2(PIPE_ROWS);
  localparam int unsigned SLOT_W = $clog2(PIPE_DEPTH);
  localparam int unsigned BANK_DEPTH = (PIPE_DEPTH * PIPE_ROWS > 256) ? 256 : PIPE_DEPTH * PIPE_ROWS;
  localparam int unsigned BANKS = PIPE_DEPTH * PIPE_ROWS / BANK_DEPTH;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned FIRST_GROUP = HALO / COLUMNS_PER_WORD;
  localparam int unsigned LAST_GROUP = (COLS - HALO - 1) / COLUMNS_PER_WORD;
  localparam logic [ROW_INDEX_W-1:0] LAST_ROW = ROW_INDEX_W'(PIPE_ROWS - 1);

  logic [TOWERS-1:0][TOWER_CODE_W-1:0] stage_code;
  logic [SIDE_W-1:0] stage_side;
  logic write_active;
  logic [ROW_INDEX_W-1:0] write_row;
  logic [ADDR_W-1:0] write_address;
  logic [ADDR_W-1:0] address;
  logic [BANK_W-1:0] bank;
  logic [ROW_W-1:0] write_codes;
  logic [SIDE_ROW_W-1:0] write_side;
  logic [BANKS-1:0][ROW_W-1:0] bank_codes;
  logic [BANKS-1:0][SIDE_ROW_W-1:0] bank_side;

  // Rows hold 64 towers in tower-index order, so a row needs every core
  // column and the four rows are written after the last core column. Column
  // rows could be written earlier, but the record sends its bitmap and codes
  // in tower-index order, which would need a transpose of the whole crossing
  // in the suppressor.

  // staging, one column at a time
  for (genvar core_col = 0; core_col < CORE; core_col++) begin : g_col
    localparam int unsigned GRID_COL = core_col + HALO;
    localparam int unsigned GROUP = GRID_COL / COLUMNS_PER_WORD;
    localparam int unsigned POSITION = GRID_COL % COLUMNS_PER_WORD;

    always_ff @(posedge clk) begin
      if (column.valid && column.group == WORD_INDEX_W'(GROUP)) begin
        for (int core_row = 0; core_row < CORE; core_row++) begin
          stage_code[CORE*core_row+core_col] <= column.code[POSITION][core_row+HALO];
        end
      end
    end
  end

  // statuses, crossing number and slot index, taken with the first core column
  always_ff @(posedge clk) begin
    if (column.valid && column.group == WORD_INDEX_W'(FIRST_GROUP)) begin
      stage_side <= '0;
      for (int link = 0; link < LINKS; link++) begin
        stage_side[STATUS_W*link+:STATUS_W] <= column.status[link];
      end
      stage_side[SIDE_BCID_LSB+:BCID_W] <= column.tag.bcid;
      stage_side[SIDE_SLOT_LSB+:SLOT_INDEX_W] <= column.tag.slot;
    end
  end

  // The four writes follow the last core column back to back. They end before
  // the first core column of the next crossing reloads the staging register,
  // and a crossing is complete before an accept four slots later can read it.
  always_ff @(posedge clk) begin
    if (rst) begin
      write_active <= 1'b0;
      write_row <= '0;
    end else if (column.valid && column.group == WORD_INDEX_W'(LAST_GROUP)) begin
      write_active <= 1'b1;
      write_row <= '0;
    end else if (write_active) begin
      write_active <= write_row != LAST_ROW;
      write_row <= write_row + 1'b1;
    end
  end

  assign write_address = {stage_side[SIDE_SLOT_LSB+:SLOT_W], write_row};
  assign write_codes = stage_code[ROW_TOWERS*write_row+:ROW_TOWERS];
  assign write_side = stage_side[SIDE_ROW_W*write_row+:SIDE_ROW_W];

  // reads take the cycles that writes leave free
  assign read_grant = read_request && !write_active;
  assign address = write_active ? write_address : read_address;

  if (BANKS > 1) begin : g_bank_select
    assign bank = address[ADDR_W-1:BANK_ADDR_W];
  end else begin : g_one_bank
    assign bank = '0;
  end

  // banks of 1024 + 34 bits by 256 rows
  for (genvar index = 0; index < BANKS; index++) begin : g_bank
    logic enable;

    assign enable = (write_active || read_grant) && bank == BANK_W'(index);

    il_ram_1p #(
        .WIDTH(ROW_W),
        .DEPTH(BANK_DEPTH)
    ) u_codes (
        .clk         (clk),
        .rst         (rst),
        .enable      (enable),
        .write_enable(write_active),
        .address     (address[BANK_ADDR_W-1:0]),
        .write_data  (write_codes),
        .read_data   (bank_codes[index])
    );

    il_ram_1p #(
        .WIDTH(SIDE_ROW_W),
        .DEPTH(BANK_DEPTH)
    ) u_side (
        .clk         (clk),
        .rst         (rst),
        .enable      (enable),
        .write_enable(write_active),
        .address     (address[BANK_ADDR_W-1:0]),
        .write_data  (write_side),
        .read_data   (bank_side[index])
    );
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= read_grant;
    end
  end

  if (BANKS > 1) begin : g_bank_read
    logic [BANK_W-1:0] read_bank;

    always_ff @(posedge clk) begin
      if (read_grant) begin
        read_bank <= bank;
      end
    end

    assign read_codes = bank_codes[read_bank];
    assign read_side  = bank_side[read_bank];
  end else begin : g_one_bank_read
    assign read_codes = bank_codes[0];
    assign read_side  = bank_side[0];
  end

endmodule
