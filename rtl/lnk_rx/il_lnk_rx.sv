module il_lnk_rx
  import il_pkg::*;
#(
    parameter  int unsigned ROWS  = FULL_ROWS,
    parameter  int unsigned COLS  = FULL_COLS,
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD
) (
    input logic                                         clk,
    input logic                                         rst,
    input logic                 [LINKS-1:0][WORD_W-1:0] link_data,
    input logic                 [LINKS-1:0]             link_valid,
    input logic                 [LINKS-1:0]             link_sof,
          il_slot_if.unit                               slot,
          il_cfg_if.unit                                cfg,
          il_inject_if.receiver                         inject,
          il_col_if.source                              column,
          il_skew_if.source                             link_skew
);

  localparam int unsigned LINKS_PER_COLUMN = ROWS / TOWERS_PER_WORD;
  localparam int unsigned BUFFERS = 3;
  localparam int unsigned BUFFER_W = 2;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam logic [PHASE_W-1:0] RELEASE_PHASE = LAST_PHASE;
  localparam logic [WORD_INDEX_W-1:0] LAST_GROUP = WORD_INDEX_W'(PAYLOAD_WORDS - 1);
  localparam int unsigned FLAG_GROUP = 8;
  localparam int unsigned FLAG_GROUPS = (ROWS + FLAG_GROUP - 1) / FLAG_GROUP;

  typedef logic [COLUMNS_PER_WORD-1:0][PAYLOAD_WORDS-1:0] group_map_t;

  // groups whose column lies inside the grid
  function automatic group_map_t groups_in_grid();
    group_map_t map;
    for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
      for (int group = 0; group < PAYLOAD_WORDS; group++) begin
        map[position][group] = COLUMNS_PER_WORD * group + position < COLS;
      end
    end
    return map;
  endfunction

  localparam group_map_t IN_GRID = groups_in_grid();

  function automatic logic [BUFFER_W-1:0] buffer_after(input logic [BUFFER_W-1:0] buffer);
    return (buffer == BUFFER_W'(BUFFERS - 1)) ? '0 : buffer + BUFFER_W'(1);
  endfunction

  function automatic logic [BUFFER_W-1:0] buffer_before(input logic [BUFFER_W-1:0] buffer);
    return (buffer == '0) ? BUFFER_W'(BUFFERS - 1) : buffer - BUFFER_W'(1);
  endfunction

  logic [BUFFER_W-1:0] buffer_held;
  logic [BUFFER_W-1:0] buffer_now;
  logic [BUFFER_W-1:0] buffer_last;
  tag_t tag_current;
  tag_t tag_last;
  logic [LINKS-1:0] write_mask;
  logic [LINKS-1:0] write_mask_next;
  logic [LINKS-1:0] release_mask;

  logic release_load;
  logic release_start;
  tag_t release_tag;
  logic [BUFFER_W-1:0] release_buffer;
  logic read_active;
  logic [WORD_INDEX_W-1:0] read_group;

  link_status_e [LINKS-1:0] link_status;
  logic [LINKS-1:0][SKEW_W-1:0] receiver_skew;
  logic [LINKS-1:0][TOWERS_PER_WORD-1:0][TOWER_CODE_W-1:0] link_word;
  logic [LINKS-1:0][TOWERS_PER_WORD-1:0] link_nonzero;

  logic [LINKS-1:0] select_held;
  logic [LINKS-1:0] injected;
  logic [LINKS-1:0][TOWERS_PER_WORD-1:0][TOWER_CODE_W-1:0] tower_code;
  logic [LINKS-1:0][TOWERS_PER_WORD-1:0] tower_nonzero;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][TOWER_CODE_W-1:0] beat_code;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0] beat_nonzero;
  link_status_e [LINKS-1:0] beat_status;

  logic column_valid;
  logic [WORD_INDEX_W-1:0] column_group;
  tag_t column_tag;
  link_status_e [LINKS-1:0] column_status;
  logic [LINKS-1:0][SKEW_W-1:0] column_skew;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][TOWER_CODE_W-1:0] column_code;
  logic [COLUMNS_PER_WORD-1:0][ROWS-1:0] column_nonzero;
  logic [COLUMNS_PER_WORD-1:0][FLAG_GROUPS-1:0] flag_load;

  // the buffer index counts slots and ignores the crossing number, because a crossing-zero
  // or the wrap from 4095 to 0 would otherwise put two live crossings in one buffer.
  // at skew 0 the header of n + 3 reopens the buffer of n ten cycles after the verdict of n
  // is latched and two cycles after its last word is read.
  assign buffer_now  = slot.slot_start ? buffer_after(buffer_held) : buffer_held;
  assign buffer_last = buffer_before(buffer_now);

  always_ff @(posedge clk) begin
    if (rst) begin
      buffer_held <= '0;
    end else begin
      buffer_held <= buffer_now;
    end
  end

  // tags of this slot and the one before, valid from phase 1
  always_ff @(posedge clk) begin
    if (rst) begin
      tag_current <= '0;
      tag_last <= '0;
    end else if (slot.slot_start) begin
      tag_current <= slot.tag;
      tag_last <= tag_current;
    end
  end

  assign write_mask   = cfg.bank[slot.tag.epoch].link_mask[LINKS-1:0];
  assign release_mask = cfg.bank[tag_last.epoch].link_mask[LINKS-1:0];

  // links surely masked in the next cycle
  // The bank of the running epoch is never written, but the next slot may take
  // the other bank, so at the last phase a link counts only if both banks mask it.
  always_comb begin
    if (!slot.running) begin
      write_mask_next = '0;
    end else if (slot.phase == LAST_PHASE) begin
      write_mask_next = cfg.bank[0].link_mask[LINKS-1:0] & cfg.bank[1].link_mask[LINKS-1:0];
    end else begin
      write_mask_next = write_mask;
    end
  end

  // receivers
  for (genvar link = 0; link < LINKS; link++) begin : g_link
    il_lnk_rx_link #(
        .COLS  (COLS),
        .COLUMN(link / LINKS_PER_COLUMN)
    ) u_link (
        .clk           (clk),
        .rst           (rst),
        .link_data     (link_data[link]),
        .link_valid    (link_valid[link]),
        .link_sof      (link_sof[link]),
        .running       (slot.running),
        .slot_start    (slot.slot_start),
        .phase         (slot.phase),
        .crossing_zero (slot.crossing_zero),
        .bcid          (slot.tag.bcid),
        .masked        (write_mask[link]),
        .masked_next   (write_mask_next[link]),
        .write_buffer  (buffer_now),
        .release_load  (release_load),
        .release_masked(release_mask[link]),
        .release_buffer(buffer_last),
        .read_enable   (read_active),
        .read_buffer   (release_buffer),
        .read_group    (read_group),
        .status        (link_status[link]),
        .skew          (receiver_skew[link]),
        .read_word     (link_word[link]),
        .read_nonzero  (link_nonzero[link])
    );
  end

  // release of the crossing before the current slot, one cycle after its last skew-8 word
  assign release_load  = slot.running && slot.phase == RELEASE_PHASE;
  assign release_start = release_load && tag_last.valid;

  // the tag is read only into column_tag, one cycle after its own load
  always_ff @(posedge clk) begin
    if (release_load) begin
      release_tag <= tag_last;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      release_buffer <= '0;
    end else if (release_load) begin
      release_buffer <= buffer_last;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_active <= 1'b0;
      read_group  <= '0;
    end else if (release_start) begin
      read_active <= 1'b1;
      read_group  <= '0;
    end else if (read_active) begin
      read_active <= read_group != LAST_GROUP;
      read_group  <= read_group + WORD_INDEX_W'(1);
    end
  end

  // pattern rows, one cycle ahead of the beat
  assign inject.read = release_start || (read_active && read_group != LAST_GROUP);
  assign inject.row = read_active ? read_group + WORD_INDEX_W'(1) : '0;

  assign injected = (read_group == '0) ? inject.select : select_held;

  // beat assembly
  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      beat_status[link] = inject.select[link] ? LINK_GOOD : link_status[link];
      for (int half = 0; half < TOWERS_PER_WORD; half++) begin
        if (injected[link]) begin
          tower_code[link][half] = inject.pattern[link][half*TOWER_CODE_W+:TOWER_CODE_W];
          tower_nonzero[link][half] = tower_code[link][half] != '0;
        end else if (link_status[link] == LINK_GOOD) begin
          tower_code[link][half] = link_word[link][half];
          tower_nonzero[link][half] = link_nonzero[link][half];
        end else begin
          tower_code[link][half] = '0;
          tower_nonzero[link][half] = 1'b0;
        end
      end
    end


    for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
      for (int row = 0; row < ROWS; row++) begin
        beat_code[position][row] = '0;
        beat_nonzero[position][row] = 1'b0;
        if (IN_GRID[position][read_group]) begin
          beat_code[position][row] = tower_code[position*LINKS_PER_COLUMN+row/TOWERS_PER_WORD][row%TOWERS_PER_WORD];
          beat_nonzero[position][row] = tower_nonzero[position*LINKS_PER_COLUMN+row/TOWERS_PER_WORD][row%TOWERS_PER_WORD];
        end
      end
    end
  end

  // column stream
  always_ff @(posedge clk) begin
    if (rst) begin
      column_valid <= 1'b0;
      column_group <= '0;
      column_tag   <= '0;
      for (int link = 0; link < LINKS; link++) begin
        column_status[link] <= LINK_DOWN;
      end
      column_skew <= {LINKS{SKEW_NONE}};
      select_held <= '0;
    end else begin
      column_valid <= read_active;
      if (read_active) begin
        column_group <= read_group;
      end
      if (read_active && read_group == '0) begin
        column_tag <= release_tag;
        column_status <= beat_status;
        column_skew <= receiver_skew;
        select_held <= inject.select;
      end
    end
  end

  // A tower register loads only when it or its new value is nonzero, and the
  // nonzero flags likewise in groups of eight rows.
  always_comb begin
    flag_load = '0;
    for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
      for (int row = 0; row < ROWS; row++) begin
        if (read_active && (beat_nonzero[position][row] || column_nonzero[position][row])) begin
          flag_load[position][row/FLAG_GROUP] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      column_nonzero <= '0;
      column_code <= '0;
    end else if (read_active) begin
      for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
        for (int row = 0; row < ROWS; row++) begin
          if (flag_load[position][row/FLAG_GROUP]) begin
            column_nonzero[position][row] <= beat_nonzero[position][row];
          end
        end
      end
      for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
        for (int row = 0; row < ROWS; row++) begin
          if (beat_nonzero[position][row] || column_nonzero[position][row]) begin
            column_code[position][row] <= beat_code[position][row];
          end
        end
      end
    end
  end

  assign column.valid = column_valid;
  assign column.group = column_group;
  assign column.tag = column_tag;
  assign column.status = column_status;
  assign column.code = column_code;
  assign column.nonzero = column_nonzero;
  assign link_skew.skew = column_skew;

endmodule
