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
  localparam int unsigned CODE_WORD_TOWERS = (ROW_TOWERS > PIPE_WORD_TOWERS) ? PIPE_WORD_TOWERS : ROW_TOWERS;
  localparam int unsigned CODE_WORDS = ROW_TOWERS / CODE_WORD_TOWERS;
  localparam int unsigned CODE_WORD_W = CODE_WORD_TOWERS * TOWER_CODE_W;
  localparam int unsigned FLAGGED_SIDE_W = SIDE_ROW_W + CODE_WORDS;
  localparam int unsigned FIRST_GROUP = HALO / COLUMNS_PER_WORD;
  localparam int unsigned LAST_GROUP = (COLS - HALO - 1) / COLUMNS_PER_WORD;
  localparam logic [ROW_INDEX_W-1:0] LAST_ROW = ROW_INDEX_W'(PIPE_ROWS - 1);

  logic [TOWERS-1:0][TOWER_CODE_W-1:0] stage_code;
  logic [TOWERS-1:0] stage_nonzero;
  logic [SIDE_W-1:0] stage_side;
  logic [PIPE_ROWS-1:0][CODE_WORDS-1:0] row_zero;
  logic write_active;
  logic [ROW_INDEX_W-1:0] write_row;
  logic [ADDR_W-1:0] write_address;
  logic [ADDR_W-1:0] address;
  logic [BANK_W-1:0] bank;
  logic [ROW_W-1:0] write_codes;
  logic [CODE_WORDS-1:0] write_zero;
  logic [FLAGGED_SIDE_W-1:0] write_side;
  logic [BANKS-1:0][CODE_WORDS-1:0][CODE_WORD_W-1:0] bank_codes;
  logic [CODE_WORDS-1:0][CODE_WORD_W-1:0] stored_codes;
  logic [FLAGGED_SIDE_W-1:0] stored_side;
  logic [CODE_WORDS-1:0] read_zero;

  if (ROW_TOWERS % CODE_WORD_TOWERS != 0) begin : g_words_checked
    $error("rows of %0d towers do not split into words of %0d", ROW_TOWERS, CODE_WORD_TOWERS);
  end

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

    // A tower loads only when its new or its held code is nonzero. The
    // register is reset, because a tower that stays zero would otherwise keep
    // its start value.
    for (genvar core_row = 0; core_row < CORE; core_row++) begin : g_row
      localparam int unsigned TOWER = CORE * core_row + core_col;

      always_ff @(posedge clk) begin
        if (rst) begin
          stage_code[TOWER] <= '0;
        end else if (column.valid && column.group == WORD_INDEX_W'(GROUP)
            && (column.code[POSITION][core_row+HALO] != '0 || stage_nonzero[TOWER])) begin
          stage_code[TOWER] <= column.code[POSITION][core_row+HALO];
        end
      end
    end
  end

  for (genvar tower = 0; tower < TOWERS; tower++) begin : g_nonzero
    assign stage_nonzero[tower] = stage_code[tower] != '0;
  end

  // Statuses, crossing number and slot index, taken with the first core
  // column. The register is reset, because its slot index sits beside the read
  // address on the array address and bank select before the first crossing.
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_side <= '0;
    end else if (column.valid && column.group == WORD_INDEX_W'(FIRST_GROUP)) begin
      stage_side <= '0;
      for (int link = 0; link < LINKS; link++) begin
        stage_side[STATUS_W*link+:STATUS_W] <= column.status[link];
      end
      stage_side[SIDE_BCID_LSB+:BCID_W] <= column.tag.bcid;
      stage_side[SIDE_SLOT_LSB+:SLOT_INDEX_W] <= column.tag.slot;
    end
  end

  // zero flags of every staged row, one per code word
  for (genvar row = 0; row < PIPE_ROWS; row++) begin : g_row_flags
    for (genvar word = 0; word < CODE_WORDS; word++) begin : g_word
      assign row_zero[row][word] = stage_nonzero[ROW_TOWERS*row+CODE_WORD_TOWERS*word+:CODE_WORD_TOWERS] == '0;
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
  assign write_zero = row_zero[write_row];
  assign write_side = {write_zero, stage_side[SIDE_ROW_W*write_row+:SIDE_ROW_W]};

  // reads take the cycles that writes leave free
  assign read_grant = read_request && !write_active;
  assign address = write_active ? write_address : read_address;

  if (BANKS > 1) begin : g_bank_select
    assign bank = address[ADDR_W-1:BANK_ADDR_W];
  end else begin : g_one_bank
    assign bank = '0;
  end

  // code words of 256 bits by 256 rows, one array each
  for (genvar index = 0; index < BANKS; index++) begin : g_bank
    logic selected;

    assign selected = bank == BANK_W'(index);

    for (genvar word = 0; word < CODE_WORDS; word++) begin : g_word
      logic enable;

      // a write skips a word of zero towers, whose flag stands for it
      assign enable = selected && (write_active ? !write_zero[word] : read_grant);

      il_ram_1p #(
          .WIDTH(CODE_WORD_W),
          .DEPTH(BANK_DEPTH)
      ) u_codes (
          .clk         (clk),
          .rst         (rst),
          .enable      (enable),
          .write_enable(write_active),
          .address     (address[BANK_ADDR_W-1:0]),
          .write_data  (write_codes[CODE_WORD_W*word+:CODE_WORD_W]),
          .read_data   (bank_codes[index][word])
      );
    end
  end

  // side words and zero flags of every row, in one array
  il_ram_1p #(
      .WIDTH(FLAGGED_SIDE_W),
      .DEPTH(PIPE_DEPTH * PIPE_ROWS)
  ) u_side (
      .clk         (clk),
      .rst         (rst),
      .enable      (write_active || read_grant),
      .write_enable(write_active),
      .address     (address),
      .write_data  (write_side),
      .read_data   (stored_side)
  );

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

    assign stored_codes = bank_codes[read_bank];
  end else begin : g_one_bank_read
    assign stored_codes = bank_codes[0];
  end

  // A flagged word was not written with its row and still holds an older
  // crossing, so it reads as zero.
  assign read_zero = stored_side[SIDE_ROW_W+:CODE_WORDS];
  assign read_side = stored_side[SIDE_ROW_W-1:0];

  for (genvar word = 0; word < CODE_WORDS; word++) begin : g_read_word
    assign read_codes[CODE_WORD_W*word+:CODE_WORD_W] = read_zero[word] ? '0 : stored_codes[word];
  end

endmodule
