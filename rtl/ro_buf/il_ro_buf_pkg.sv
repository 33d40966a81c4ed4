package il_ro_buf_pkg;
  import il_pkg::*;

  // side rows beside every pipeline and derandomizer row
  localparam int unsigned SIDE_ROW_W = 34;
  localparam int unsigned SIDE_W = PIPE_ROWS * SIDE_ROW_W;
  localparam int unsigned STATUS_W = 3;
  localparam int unsigned STATUS_FIELD_W = FULL_LINKS * STATUS_W;
  localparam int unsigned STATUS_BEAT_LINKS = 21;
  localparam int unsigned SIDE_BCID_LSB = STATUS_FIELD_W;
  localparam int unsigned SIDE_SLOT_LSB = SIDE_BCID_LSB + BCID_W;

  // towers in one pipeline code word, the width of a 256-bit macro
  localparam int unsigned PIPE_WORD_TOWERS = 16;

  // record layout
  localparam int unsigned RECORD_TOWERS = 256;
  localparam int unsigned BITMAP_BEATS = 4;
  localparam int unsigned BITMAP_W = RECORD_TOWERS / BITMAP_BEATS;
  localparam int unsigned COUNT_W = 9;
  localparam int unsigned RANK_W = 8;
  localparam int unsigned CODE_BEAT_W = 6;
  localparam int unsigned OFFSET_W = 2;

  // one accepted event
  typedef struct packed {
    logic [EVENT_NUMBER_W-1:0] number;
    logic [SLOT_INDEX_W-1:0]   accept_slot;
    logic [SLOT_INDEX_W-1:0]   first_slot;
    logic [WINDOW_W-1:0]       window;
    logic                      error;
    logic                      after_drop;
  } event_t;

  // one window to copy
  typedef struct packed {
    logic [SLOT_INDEX_W-1:0] first_slot;
    logic [WINDOW_W-1:0]     window;
  } copy_job_t;

  function automatic logic [AXIS_W-1:0] event_header(
      input logic error, input logic after_drop, input logic [WINDOW_W-1:0] window,
      input logic [SLOT_INDEX_W-1:0] accept_slot, input logic [EVENT_NUMBER_W-1:0] number);
    logic [AXIS_W-1:0] beat;
    beat = '0;
    beat[63:56] = EVENT_MARKER;
    beat[55] = error;
    beat[54] = after_drop;
    beat[53:52] = window;
    beat[47:32] = accept_slot;
    beat[23:0] = number;
    return beat;
  endfunction

  function automatic logic [AXIS_W-1:0] record_header(
      input logic [OFFSET_W-1:0] offset, input logic lost, input logic [BCID_W-1:0] bcid,
      input logic [SLOT_INDEX_W-1:0] slot_index, input logic [COUNT_W-1:0] count);
    logic [AXIS_W-1:0] beat;
    beat = '0;
    beat[63:56] = RECORD_MARKER;
    beat[55:54] = offset;
    beat[53] = lost;
    beat[51:40] = bcid;
    beat[39:24] = slot_index;
    beat[8:0] = count;
    return beat;
  endfunction

endpackage
