module il_lnk_rx_link
  import il_pkg::*;
#(
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned COLUMN = 0,
    localparam int unsigned BUFFERS = 3,
    localparam int unsigned BUFFER_W = 2,
    localparam int unsigned POSITION_W = PHASE_W,
    // payload words whose column lies inside the grid, always the leading ones
    localparam int unsigned STORED_WORDS =
        (COLS <= COLUMN) ? 0 :
        ((COLS - COLUMN + COLUMNS_PER_WORD - 1) / COLUMNS_PER_WORD > PAYLOAD_WORDS) ? PAYLOAD_WORDS :
        (COLS - COLUMN + COLUMNS_PER_WORD - 1) / COLUMNS_PER_WORD
) (
    input  logic                                                 clk,
    input  logic                                                 rst,
    input  logic         [         WORD_W-1:0]                   link_data,
    input  logic                                                 link_valid,
    input  logic                                                 link_sof,
    input  logic                                                 running,
    input  logic                                                 slot_start,
    input  logic         [        PHASE_W-1:0]                   phase,
    input  logic                                                 crossing_zero,
    input  logic         [         BCID_W-1:0]                   bcid,
    input  logic                                                 masked,
    input  logic                                                 masked_next,
    input  logic         [       BUFFER_W-1:0]                   write_buffer,
    input  logic                                                 release_load,
    input  logic                                                 release_masked,
    input  logic         [       BUFFER_W-1:0]                   release_buffer,
    input  logic                                                 read_enable,
    input  logic         [       BUFFER_W-1:0]                   read_buffer,
    input  logic         [   WORD_INDEX_W-1:0]                   read_group,
    output link_status_e                                         status,
    output logic         [         SKEW_W-1:0]                   skew,
    output logic         [TOWERS_PER_WORD-1:0][TOWER_CODE_W-1:0] read_word,
    output logic         [TOWERS_PER_WORD-1:0]                   read_nonzero
);

  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(PAYLOAD_WORDS);

  function automatic logic [CRC_W-1:0] zero_payload_crc();
    logic [CRC_W-1:0] crc;
    crc = CRC_INIT;
    for (int index = 0; index < PAYLOAD_WORDS; index++) begin
      crc = crc16_word(crc, '0);
    end
    return crc;
  endfunction

  localparam logic [CRC_W-1:0] ZERO_PAYLOAD_CRC = zero_payload_crc();

  typedef enum logic [1:0] {
    STATE_DOWN,
    STATE_ACQUIRE,
    STATE_ALIGNED
  } link_state_e;

  logic [WORD_W-1:0] word;
  logic valid;
  logic sof;
  logic quiet;
  logic [TOWERS_PER_WORD-1:0] word_load;
  logic [TOWERS_PER_WORD-1:0] word_nonzero;

  link_state_e state;
  logic [POSITION_W-1:0] position;
  logic [BUFFER_W-1:0] window_buffer;
  logic header_load;
  logic [BCID_W-1:0] header_bcid;
  logic [CRC_W-1:0] header_crc;
  logic header_mismatch;
  logic crc_load;
  logic [CRC_W-1:0] crc;
  logic [CRC_W-1:0] crc_final;
  logic crc_match;
  logic acquire_pass;

  logic header_seen;
  logic payload_seen;
  logic at_header;
  logic in_payload;
  logic acquire_window;
  logic acquire_open;
  logic acquire_start;
  logic header_accept;
  logic payload_accept;
  logic last_word;
  logic frame_break;

  link_status_e frame_result;
  link_status_e [BUFFERS-1:0] frame_status;
  link_status_e [BUFFERS-1:0] frame_status_next;
  link_status_e verdict;
  logic [BUFFERS-1:0][SKEW_W-1:0] header_skew;
  logic [BUFFERS-1:0][SKEW_W-1:0] header_skew_next;

  logic [BUFFERS-1:0][STORED_WORDS-1:0][TOWERS_PER_WORD-1:0][TOWER_CODE_W-1:0] payload;
  logic [BUFFERS-1:0][STORED_WORDS-1:0][TOWERS_PER_WORD-1:0] payload_nonzero;
  logic [BUFFERS-1:0][STORED_WORDS-1:0][TOWERS_PER_WORD-1:0] payload_nonzero_next;

  // input register
  // A masked link that stays down cannot use the next word, so its word is not
  // loaded. masked_next comes from il_lnk_rx and covers both banks at the last phase.
  assign quiet = masked_next && state == STATE_DOWN && !acquire_start;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid <= 1'b0;
      sof   <= 1'b0;
    end else begin
      valid <= link_valid;
      sof   <= link_sof;
    end
  end

  // A header goes to its own register, so the word keeps the last payload word
  // and holds still between zero payloads. A half loads only when it or its new
  // value is nonzero.
  assign header_load = link_valid && link_sof && !quiet;

  always_ff @(posedge clk) begin
    if (rst) begin
      header_bcid <= '0;
      header_crc  <= '0;
    end else if (header_load) begin
      header_bcid <= link_data[HDR_BCID_LSB+:BCID_W];
      header_crc  <= link_data[HDR_CRC_LSB+:CRC_W];
    end
  end

  always_comb begin
    for (int half = 0; half < TOWERS_PER_WORD; half++) begin
      word_load[half] = link_valid && !link_sof && !quiet
          && (link_data[half*TOWER_CODE_W+:TOWER_CODE_W] != '0 || word[half*TOWER_CODE_W+:TOWER_CODE_W] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      word <= '0;
    end else begin
      for (int half = 0; half < TOWERS_PER_WORD; half++) begin
        if (word_load[half]) begin
          word[half*TOWER_CODE_W+:TOWER_CODE_W] <= link_data[half*TOWER_CODE_W+:TOWER_CODE_W];
        end
      end
    end
  end

  // frame position
  assign header_seen = valid && sof;
  assign payload_seen = valid && !sof;
  assign at_header = running && state == STATE_ALIGNED && position == '0;
  assign in_payload = running && state != STATE_DOWN && position != '0;
  assign acquire_start = running && acquire_window && header_seen && !masked && !at_header;
  assign header_accept = acquire_start || (at_header && header_seen && !masked);
  assign payload_accept = in_payload && payload_seen;
  assign last_word = payload_accept && position == LAST_POSITION;

  // a masked crossing takes the link down at its header position like a broken frame
  assign frame_break = (at_header && !(header_seen && !masked)) || (in_payload && !payload_seen);

  // acquisition window of a crossing-zero slot
  // A header that breaks the frame of the slot before is the first header of the
  // slot as well, so it can start an acquisition.
  assign acquire_window = slot_start ? crossing_zero : acquire_open;

  always_ff @(posedge clk) begin
    if (rst || !running) begin
      acquire_open <= 1'b0;
    end else begin
      acquire_open <= acquire_window && !at_header && !acquire_start;
    end
  end

  // crc check
  // The register holds the payload part of the crc only, which stays zero over
  // zero words. The part of CRC_INIT is a constant for a frame of eight words.
  assign crc_final = crc16_word(crc, word);
  assign crc_match = (crc_final ^ ZERO_PAYLOAD_CRC) == header_crc;
  assign acquire_pass = crc_match && !header_mismatch;

  // alignment state
  always_ff @(posedge clk) begin
    if (rst || !running) begin
      state <= STATE_DOWN;
    end else if (acquire_start) begin
      state <= STATE_ACQUIRE;
    end else begin
      unique case (state)
        STATE_DOWN: ;
        STATE_ACQUIRE: begin
          if (frame_break) begin
            state <= STATE_DOWN;
          end else if (last_word) begin
            state <= acquire_pass ? STATE_ALIGNED : STATE_DOWN;
          end
        end
        STATE_ALIGNED: begin
          if (frame_break) begin
            state <= STATE_DOWN;
          end
        end
        default: state <= STATE_DOWN;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      position <= '0;
    end else if (header_accept) begin
      position <= POSITION_W'(1);
    end else if (payload_accept) begin
      position <= last_word ? '0 : position + POSITION_W'(1);
    end
  end

  // header check and running crc
  always_ff @(posedge clk) begin
    if (rst) begin
      header_mismatch <= 1'b0;
      window_buffer   <= '0;
    end else if (header_accept) begin
      header_mismatch <= header_bcid != bcid;
      window_buffer   <= write_buffer;
    end
  end

  assign crc_load = (header_accept || payload_accept)
      && (crc != '0 || (payload_accept && word_nonzero != '0));

  always_ff @(posedge clk) begin
    if (rst) begin
      crc <= '0;
    end else if (crc_load) begin
      crc <= header_accept ? '0 : crc_final;
    end
  end

  // header phase per buffer, which is the skew of an aligned frame
  // An aligned link repeats its phase, so the register loads only on a change.
  always_comb begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      header_skew_next[buffer] = (write_buffer == BUFFER_W'(buffer)) ? SKEW_W'(phase) : header_skew[buffer];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      header_skew <= {BUFFERS{SKEW_NONE}};
    end else if (header_accept && header_skew_next != header_skew) begin
      header_skew <= header_skew_next;
    end
  end

  // payload buffers
  // A word loads only when one of its towers is nonzero, both halves under one
  // clock gate, and a tower is read behind its own flag. The flags of a buffer
  // load together, and only when one of them changes.
  always_comb begin
    for (int half = 0; half < TOWERS_PER_WORD; half++) begin
      word_nonzero[half] = word[half*TOWER_CODE_W+:TOWER_CODE_W] != '0;
    end
  end

  always_comb begin
    payload_nonzero_next = payload_nonzero;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int index = 0; index < STORED_WORDS; index++) begin
        if (payload_accept && window_buffer == BUFFER_W'(buffer)
            && position == POSITION_W'(index + 1)) begin
          payload_nonzero_next[buffer][index] = word_nonzero;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      payload_nonzero <= '0;
    end else begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        if (payload_nonzero_next[buffer] != payload_nonzero[buffer]) begin
          payload_nonzero[buffer] <= payload_nonzero_next[buffer];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int index = 0; index < STORED_WORDS; index++) begin
        if (payload_accept && window_buffer == BUFFER_W'(buffer)
            && position == POSITION_W'(index + 1) && word_nonzero != '0) begin
          for (int half = 0; half < TOWERS_PER_WORD; half++) begin
            payload[buffer][index][half] <= word[half*TOWER_CODE_W+:TOWER_CODE_W];
          end
        end
      end
    end
  end

  // frame verdict per buffer, down from the start of its slot until its last word
  always_comb begin
    if (state == STATE_ALIGNED) begin
      if (!crc_match) begin
        frame_result = LINK_CRC_ERR;
      end else if (header_mismatch) begin
        frame_result = LINK_BCID_ERR;
      end else begin
        frame_result = LINK_GOOD;
      end
    end else begin
      frame_result = acquire_pass ? LINK_GOOD : LINK_DOWN;
    end

    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (last_word && window_buffer == BUFFER_W'(buffer)) begin
        frame_status_next[buffer] = frame_result;
      end else if (slot_start && write_buffer == BUFFER_W'(buffer)) begin
        frame_status_next[buffer] = LINK_DOWN;
      end else begin
        frame_status_next[buffer] = frame_status[buffer];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_status <= {BUFFERS{LINK_DOWN}};
    end else if (frame_status_next != frame_status) begin
      frame_status <= frame_status_next;
    end
  end

  // release register
  assign verdict = release_masked ? LINK_MASKED : frame_status[release_buffer];

  always_ff @(posedge clk) begin
    if (rst) begin
      status <= LINK_DOWN;
      skew   <= SKEW_NONE;
    end else if (release_load) begin
      status <= verdict;
      skew   <= (verdict == LINK_DOWN || verdict == LINK_MASKED) ?
          SKEW_NONE : header_skew[release_buffer];
    end
  end

  // read port
  always_comb begin
    read_word = '0;
    read_nonzero = '0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int index = 0; index < STORED_WORDS; index++) begin
        for (int half = 0; half < TOWERS_PER_WORD; half++) begin
          if (read_enable && read_buffer == BUFFER_W'(buffer)
              && read_group == WORD_INDEX_W'(index)
              && payload_nonzero[buffer][index][half]) begin
            read_word[half] = read_word[half] | payload[buffer][index][half];
            read_nonzero[half] = 1'b1;
          end
        end
      end
    end
  end

endmodule
