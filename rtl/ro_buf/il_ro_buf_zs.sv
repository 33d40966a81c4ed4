module il_ro_buf_zs
  import il_pkg::*;
  import il_ro_buf_pkg::*;
#(
    parameter int unsigned TOWERS = 256,
    parameter int unsigned DERAND_EVENTS = 16,
    localparam int unsigned STORED_W = $clog2(4 * DERAND_EVENTS + 2),
    localparam int unsigned GROUP = (TOWERS > 16) ? 16 : TOWERS,
    localparam int unsigned GROUPS = TOWERS / GROUP,
    localparam int unsigned LOCAL_W = $clog2(GROUP)
) (
    input  logic                                    clk,
    input  logic                                    rst,
    input  logic                                    event_valid,
    input  event_t                                  event_entry,
    output logic                                    event_pop,
    input  logic                                    load_ready,
    input  logic   [STORED_W-1:0]                   load_stored,
    input  logic   [  TOWERS-1:0][TOWER_CODE_W-1:0] load_code,
    input  logic   [  TOWERS-1:0][     LOCAL_W-1:0] load_local_rank,
    input  logic   [  GROUPS-1:0][      RANK_W-1:0] load_group_base,
    input  logic   [ COUNT_W-1:0]                   load_total,
    input  logic   [  SIDE_W-1:0]                   load_side,
    output logic                                    take,
    output logic   [  AXIS_W-1:0]                   m_axis_tdata,
    output logic                                    m_axis_tvalid,
    input  logic                                    m_axis_tready,
    output logic                                    m_axis_tlast,
    output logic                                    release_event,
    output logic   [WINDOW_W-1:0]                   release_size
);

  localparam int unsigned QUEUE = 16;
  localparam int unsigned QUEUE_W = 4;
  localparam int unsigned QUEUE_COUNT_W = 5;
  localparam int unsigned CREDITS = QUEUE + 1;
  localparam int unsigned START_BEATS = 12;
  localparam int unsigned BEAT_W = 3;
  localparam logic [BEAT_W-1:0] BEAT_HEADER = 3'd0;
  localparam logic [BEAT_W-1:0] BEAT_STATUS_LOW = 3'd1;
  localparam logic [BEAT_W-1:0] BEAT_STATUS_HIGH = 3'd2;
  localparam logic [BEAT_W-1:0] BEAT_BITMAP_FIRST = 3'd3;
  localparam logic [BEAT_W-1:0] BEAT_BITMAP_LAST = 3'd6;
  localparam logic [BEAT_W-1:0] BEAT_CODES = 3'd7;
  localparam int unsigned STATUS_LOW_W = STATUS_BEAT_LINKS * STATUS_W;
  localparam int unsigned STATUS_HIGH_W = STATUS_FIELD_W - STATUS_LOW_W;

  typedef enum logic {
    IDLE,
    RECORD
  } state_e;

  typedef struct packed {
    logic                codes;
    logic [AXIS_W-1:0]   data;
    logic                last;
    logic [WINDOW_W-1:0] size;
  } beat_t;

  typedef struct packed {
    logic [AXIS_W-1:0]   data;
    logic                last;
    logic [WINDOW_W-1:0] size;
  } word_t;

  // crossing being sent
  logic                                                             held;
  logic   [         TOWERS-1:0][TOWER_CODE_W-1:0]                   held_code;
  logic   [         TOWERS-1:0][      RANK_W-1:0]                   held_rank;
  logic   [        COUNT_W-1:0]                                     held_total;
  logic   [         SIDE_W-1:0]                                     held_side;
  logic   [   BITMAP_BEATS-1:0][    BITMAP_W-1:0]                   bitmap;
  logic   [                1:0]                                     bitmap_beat;

  // sequencer
  state_e                                                           state;
  logic   [   SLOT_INDEX_W-1:0]                                     first_slot;
  logic   [       WINDOW_W-1:0]                                     window;
  logic   [       OFFSET_W-1:0]                                     offset;
  logic   [         BEAT_W-1:0]                                     beat;
  logic   [    CODE_BEAT_W-1:0]                                     code_beat;
  logic   [   SLOT_INDEX_W-1:0]                                     window_slot;
  logic                                                             lost;
  logic   [        COUNT_W-1:0]                                     count;
  logic   [        COUNT_W-1:0]                                     code_beats;
  logic                                                             record_end;
  logic                                                             event_end;
  logic                                                             credit;
  logic                                                             issue;
  logic                                                             header_issue;
  logic                                                             record_issue;
  beat_t                                                            next_beat;

  // lane selection
  logic                                                             stage_valid;
  beat_t                                                            stage_beat;
  logic   [TOWERS_PER_BEAT-1:0][      GROUPS-1:0][TOWER_CODE_W-1:0] stage_part;
  logic   [TOWERS_PER_BEAT-1:0][      GROUPS-1:0][TOWER_CODE_W-1:0] part_next;
  word_t                                                            stage_word;

  // output queue
  word_t                                                            queue        [QUEUE];
  logic   [        QUEUE_W-1:0]                                     queue_head;
  logic   [        QUEUE_W-1:0]                                     queue_tail;
  logic   [  QUEUE_COUNT_W-1:0]                                     queue_count;
  logic   [  QUEUE_COUNT_W-1:0]                                     queue_lasts;
  logic                                                             out_in_event;
  logic                                                             may_start;
  logic                                                             complete;
  logic                                                             out_free;
  logic                                                             from_queue;
  logic                                                             to_queue;
  logic   [       WINDOW_W-1:0]                                     out_size;

  // A crossing moves from the load buffer in the cycle its predecessor issues
  // its last beat, and its ranks are completed on the way.
  assign take = load_ready && (!held || (record_issue && record_end));

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= 1'b0;
    end else if (take) begin
      held <= 1'b1;
    end else if (record_issue && record_end) begin
      held <= 1'b0;
    end
  end

  // The codes, count and side words are reset, because the record end compare
  // and the beat multiplexer read them behind held, also for the header beats
  // sent before the first crossing is taken.
  always_ff @(posedge clk) begin
    if (rst) begin
      held_code  <= '0;
      held_total <= '0;
      held_side  <= '0;
    end else if (take) begin
      held_code  <= load_code;
      held_total <= load_total;
      held_side  <= load_side;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int tower = 0; tower < TOWERS; tower++) begin
        held_rank[tower] <= load_group_base[tower/GROUP] + RANK_W'(load_local_rank[tower]);
      end
    end
  end

  always_comb begin
    bitmap = '0;
    for (int tower = 0; tower < TOWERS; tower++) begin
      bitmap[tower/BITMAP_W][tower%BITMAP_W] = held_code[tower] != '0;
    end
  end

  // beat sequence of one event
  assign bitmap_beat = 2'(beat - BEAT_BITMAP_FIRST);
  assign window_slot = first_slot + SLOT_INDEX_W'(offset);
  assign lost = held_side[SIDE_SLOT_LSB+:SLOT_INDEX_W] != window_slot;
  assign count = lost ? '0 : held_total;
  assign code_beats = (count + COUNT_W'(TOWERS_PER_BEAT - 1)) >> 2;
  assign record_end = (beat == BEAT_BITMAP_LAST && code_beats == '0)
      || (beat == BEAT_CODES && COUNT_W'(code_beat) == code_beats - 1'b1);
  assign event_end = record_end && offset == window - 1'b1;

  assign credit = COUNT_W'(m_axis_tvalid) + COUNT_W'(queue_count) + COUNT_W'(stage_valid)
      < COUNT_W'(CREDITS);

  // an event starts once every crossing of its window is in the derandomizer
  assign complete = event_entry.error
      || STORED_W'(load_stored) + STORED_W'(held) >= STORED_W'(event_entry.window);
  assign header_issue = state == IDLE && event_valid && complete && credit;
  assign record_issue = state == RECORD && held && credit;
  assign issue = header_issue || record_issue;
  assign event_pop = header_issue;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= IDLE;
      offset <= '0;
      beat <= BEAT_HEADER;
      code_beat <= '0;
    end else if (header_issue) begin
      state <= event_entry.error ? IDLE : RECORD;
      offset <= '0;
      beat <= BEAT_HEADER;
      code_beat <= '0;
    end else if (record_issue) begin
      if (record_end) begin
        beat <= BEAT_HEADER;
        code_beat <= '0;
        offset <= offset + 1'b1;
        if (event_end) begin
          state <= IDLE;
        end
      end else if (beat == BEAT_CODES) begin
        code_beat <= code_beat + 1'b1;
      end else begin
        beat <= beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      first_slot <= '0;
      window <= '0;
    end else if (header_issue) begin
      first_slot <= event_entry.first_slot;
      window <= event_entry.window;
    end
  end

  // beat contents
  always_comb begin
    next_beat = '0;
    if (header_issue) begin
      next_beat.data = event_header(
        event_entry.error,
        event_entry.after_drop,
        event_entry.window,
        event_entry.accept_slot,
        event_entry.number
      );
      next_beat.last = event_entry.error;
      next_beat.size = event_entry.error ? WINDOW_W'(1) : event_entry.window;
    end else begin
      next_beat.last = event_end;
      next_beat.size = window;
      case (beat)
        BEAT_HEADER: begin
          next_beat.data = record_header(offset, lost, lost ? '0 : held_side[SIDE_BCID_LSB+:BCID_W],
                                         window_slot, count);
        end
        BEAT_STATUS_LOW: begin
          if (!lost) begin
            next_beat.data[STATUS_LOW_W-1:0] = held_side[0+:STATUS_LOW_W];
          end
        end
        BEAT_STATUS_HIGH: begin
          if (!lost) begin
            next_beat.data[STATUS_HIGH_W-1:0] = held_side[STATUS_LOW_W+:STATUS_HIGH_W];
          end
        end
        BEAT_CODES: next_beat.codes = 1'b1;
        default: begin
          if (!lost) begin
            next_beat.data = bitmap[bitmap_beat];
          end
        end
      endcase
    end
  end

  // First half of the lane select: every tower of the beat is steered to its
  // lane, and each group of 16 towers is reduced to one code per lane.
  always_comb begin
    for (int lane = 0; lane < TOWERS_PER_BEAT; lane++) begin
      for (int group = 0; group < GROUPS; group++) begin
        part_next[lane][group] = '0;
        for (int member = 0; member < GROUP; member++) begin
          if (held_code[GROUP*group+member] != '0
              && held_rank[GROUP*group+member] == {code_beat, 2'(lane)}) begin
            part_next[lane][group] = part_next[lane][group] | held_code[GROUP*group+member];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= issue;
    end
  end

  // the staged beat is reset, because its last flag is counted beside stage_valid
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_beat <= '0;
    end else if (issue) begin
      stage_beat <= next_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && next_beat.codes) begin
      stage_part <= part_next;
    end
  end

  // second half, the groups are merged
  always_comb begin
    stage_word.data = stage_beat.data;
    stage_word.last = stage_beat.last;
    stage_word.size = stage_beat.size;
    if (stage_beat.codes) begin
      stage_word.data = '0;
      for (int lane = 0; lane < TOWERS_PER_BEAT; lane++) begin
        for (int group = 0; group < GROUPS; group++) begin
          stage_word.data[TOWER_CODE_W*lane+:TOWER_CODE_W] =
              stage_word.data[TOWER_CODE_W*lane+:TOWER_CODE_W] | stage_part[lane][group];
        end
      end
    end
  end

  // Output register with a 16-word queue behind it. A beat is issued only
  // with a free place for it, so the lane select never has to stall. The
  // first beat of an event waits until 12 beats or the whole event are queued,
  // which covers the gaps while the next crossing of the window is loaded.
  assign may_start  = queue_count >= QUEUE_COUNT_W'(START_BEATS) || queue_lasts != '0;
  assign out_free   = !m_axis_tvalid || m_axis_tready;
  assign from_queue = out_free && queue_count != '0 && (out_in_event || may_start);
  assign to_queue   = stage_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata <= '0;
      m_axis_tlast <= 1'b0;
      out_size <= '0;
      out_in_event <= 1'b0;
    end else if (from_queue) begin
      m_axis_tvalid <= 1'b1;
      m_axis_tdata <= queue[queue_head].data;
      m_axis_tlast <= queue[queue_head].last;
      out_size <= queue[queue_head].size;
      out_in_event <= !queue[queue_head].last;
    end else if (out_free) begin
      m_axis_tvalid <= 1'b0;
    end
  end

  // one enable for the queue state, which holds without a mux back from the register
  always_ff @(posedge clk) begin
    if (rst) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      queue_lasts <= '0;
    end else if (to_queue || from_queue) begin
      queue_tail <= queue_tail + QUEUE_W'(to_queue);
      queue_head <= queue_head + QUEUE_W'(from_queue);
      queue_count <= queue_count + QUEUE_COUNT_W'(to_queue) - QUEUE_COUNT_W'(from_queue);
      queue_lasts <= queue_lasts + QUEUE_COUNT_W'(to_queue && stage_word.last)
          - QUEUE_COUNT_W'(from_queue && queue[queue_head].last);
    end
  end

  // The last flags are reset, because the head word is counted while the
  // queue is empty.
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int index = 0; index < QUEUE; index++) begin
        queue[index].last <= 1'b0;
      end
    end else if (to_queue) begin
      queue[queue_tail] <= stage_word;
    end
  end

  // the event leaves the derandomizer with its last beat
  assign release_event = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  assign release_size  = out_size;

endmodule
