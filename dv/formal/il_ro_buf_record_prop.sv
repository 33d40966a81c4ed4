module il_ro_buf_record_prop
  import il_pkg::*;
#(
    parameter int unsigned ROWS = 6,
    parameter int unsigned COLS = 6,
    parameter int unsigned HALO = 2,
    parameter int unsigned LINKS = 9,
    parameter int unsigned PIPE_DEPTH = 4
) (
    input logic                                                            clk,
    input logic                                                            rst,
    input logic         [    SLOT_INDEX_W-1:0]                             watched_slot,
    input logic                                                            column_valid,
    input logic         [    WORD_INDEX_W-1:0]                             column_group,
    input tag_t                                                            column_tag,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0][TOWER_CODE_W-1:0] column_code,
    input link_status_e [           LINKS-1:0]                             column_status,
    input logic         [          AXIS_W-1:0]                             m_axis_tdata,
    input logic                                                            m_axis_tvalid,
    input logic                                                            m_axis_tready,
    input logic                                                            m_axis_tlast
);

  localparam int unsigned CORE = ROWS - 2 * HALO;
  localparam int unsigned TOWERS = CORE * CORE;
  localparam int unsigned LAST_GROUP = (COLS - HALO - 1) / COLUMNS_PER_WORD;
  localparam int unsigned STATUS_LINKS = 21;
  localparam int unsigned N_W = 9;
  localparam int unsigned POSITION_W = 7;
  localparam logic [POSITION_W-1:0] FIRST_CODE_BEAT = POSITION_W'(7);

  // crossing of the watched slot, as released
  logic released;
  logic overwritten;
  logic [BCID_W-1:0] crossing;
  logic [1:0][AXIS_W-1:0] status_beat;
  logic [TOWERS-1:0][TOWER_CODE_W-1:0] code;
  logic [3:0][AXIS_W-1:0] bitmap_beat;
  logic [TOWERS-1:0][TOWER_CODE_W-1:0] compact;
  logic [N_W-1:0] towers_expected;

  // framing
  logic beat;
  logic in_event;
  logic in_records;
  logic [WINDOW_W-1:0] records_window;
  logic [WINDOW_W-1:0] record;
  logic [POSITION_W-1:0] position;
  logic [N_W-1:0] towers;
  logic [N_W-1:0] beat_towers;
  logic record_start;
  logic record_last;
  logic watched;
  logic [N_W-1:0] code_first;
  logic [AXIS_W-1:0] code_beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      overwritten <= 1'b0;
    end else if (released && column_valid && column_tag.slot != watched_slot
        && column_tag.slot % PIPE_DEPTH == watched_slot % PIPE_DEPTH) begin
      overwritten <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      released <= 1'b0;
    end else if (column_valid && column_tag.slot == watched_slot) begin
      if (column_group == '0) begin
        crossing <= column_tag.bcid;
        status_beat <= '0;
        for (int link = 0; link < LINKS; link++) begin
          if (link < STATUS_LINKS) begin
            status_beat[0][3*link+:3] <= column_status[link];
          end else begin
            status_beat[1][3*(link-STATUS_LINKS)+:3] <= column_status[link];
          end
        end
      end
      for (int tower = 0; tower < TOWERS; tower++) begin
        if (column_group == WORD_INDEX_W'((tower % CORE + HALO) / COLUMNS_PER_WORD)) begin
          code[tower] <= column_code[(tower%CORE+HALO)%COLUMNS_PER_WORD][tower/CORE+HALO];
        end
      end
      if (column_group == WORD_INDEX_W'(LAST_GROUP)) begin
        released <= 1'b1;
      end
    end
  end

  // bitmap and codes in tower order
  always_comb begin
    int unsigned seen;
    bitmap_beat = '0;
    compact = '0;
    seen = 0;
    for (int tower = 0; tower < TOWERS; tower++) begin
      if (code[tower] != '0) begin
        bitmap_beat[tower/64][tower%64] = 1'b1;
        for (int rank = 0; rank < TOWERS; rank++) begin
          if (rank == seen) begin
            compact[rank] = code[tower];
          end
        end
        seen = seen + 1;
      end
    end
    towers_expected = N_W'(seen);
  end

  assign beat = m_axis_tvalid && m_axis_tready;
  assign record_start = in_records && position == '0;
  assign beat_towers = record_start ? m_axis_tdata[N_W-1:0] : towers;
  assign record_last = in_records
      && position == FIRST_CODE_BEAT - 1'b1 + POSITION_W'((beat_towers + N_W'(3)) >> 2);
  assign code_first = N_W'(position - FIRST_CODE_BEAT) << 2;

  always_comb begin
    code_beat = '0;
    for (int lane = 0; lane < 4; lane++) begin
      for (int rank = 0; rank < TOWERS; rank++) begin
        if (code_first + N_W'(lane) == N_W'(rank)) begin
          code_beat[TOWER_CODE_W*lane+:TOWER_CODE_W] = compact[rank];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      in_event <= 1'b0;
      in_records <= 1'b0;
      position <= '0;
      record <= '0;
      watched <= 1'b0;
    end else if (beat) begin
      in_event <= !m_axis_tlast;
      if (!in_event) begin
        in_records <= !m_axis_tdata[55];
        records_window <= m_axis_tdata[53:52];
        record <= '0;
        position <= '0;
      end else if (in_records) begin
        if (record_start) begin
          towers  <= m_axis_tdata[N_W-1:0];
          watched <= m_axis_tdata[39:24] == watched_slot && !m_axis_tdata[53];
        end
        if (record_last) begin
          position <= '0;
          record <= record + 1'b1;
          in_records <= record != records_window - 1'b1;
        end else begin
          position <= position + 1'b1;
        end
      end
    end
  end

  record_after_release :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && record_start && m_axis_tdata[39:24] == watched_slot && !m_axis_tdata[53])
      || (released && m_axis_tdata[51:40] == crossing && m_axis_tdata[N_W-1:0] == towers_expected))
  else $error("record of slot %0d is 0x%016x", watched_slot, m_axis_tdata);

  // a record is lost only when another crossing has reached its pipeline row
  record_lost_only_if_overwritten :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && record_start && m_axis_tdata[39:24] == watched_slot && m_axis_tdata[53])
      || overwritten)
  else $error("record of slot %0d lost with its rows intact", watched_slot);

  record_statuses :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && in_records && watched && (position == 1 || position == 2))
      || m_axis_tdata == status_beat[position[1]])
  else $error("status beat of slot %0d is 0x%016x", watched_slot, m_axis_tdata);

  record_bitmap :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && in_records && watched && position >= 3 && position <= 6)
      || m_axis_tdata == bitmap_beat[2'(position-3)])
  else $error("bitmap beat of slot %0d is 0x%016x", watched_slot, m_axis_tdata);

  record_codes :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && in_records && watched && position >= FIRST_CODE_BEAT) || m_axis_tdata == code_beat)
  else $error("code beat of slot %0d is 0x%016x", watched_slot, m_axis_tdata);

  watched_record_sent :
  cover property (@(posedge clk) disable iff (rst)
      beat && in_records && watched && m_axis_tlast && towers != '0);

endmodule
