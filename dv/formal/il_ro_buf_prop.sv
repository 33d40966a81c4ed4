module il_ro_buf_prop
  import il_pkg::*;
#(
    parameter int unsigned DERAND_EVENTS = 16
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   accepted,
    input logic                                   dropped,
    input logic [SLOT_INDEX_W-1:0]                accept_slot,
    input logic                                   accept_epoch,
    input logic [             1:0][LATENCY_W-1:0] bank_latency,
    input logic [             1:0][ WINDOW_W-1:0] bank_window,
    input logic [      AXIS_W-1:0]                m_axis_tdata,
    input logic                                   m_axis_tvalid,
    input logic                                   m_axis_tready,
    input logic                                   m_axis_tlast
);

  // every kept event is held in the derandomizer until its last beat, and a
  // power of two keeps the proof's array reads in range
  localparam int unsigned INDEX_W = $clog2(4 * DERAND_EVENTS + 1);
  localparam int unsigned EXPECTED = 2 ** INDEX_W;
  localparam int unsigned N_W = 9;
  localparam int unsigned POSITION_W = 7;
  localparam logic [POSITION_W-1:0] FIRST_CODE_BEAT = POSITION_W'(7);

  logic [EVENT_NUMBER_W-1:0] number;
  logic [EVENT_NUMBER_W-1:0] expected[EXPECTED];
  logic [SLOT_INDEX_W-1:0] expected_slot[EXPECTED];
  logic [SLOT_INDEX_W-1:0] expected_first[EXPECTED];
  logic [WINDOW_W-1:0] expected_window[EXPECTED];
  logic [INDEX_W-1:0] head;
  logic [INDEX_W-1:0] tail;
  logic [INDEX_W:0] waiting;
  logic in_event;
  logic sent_any;
  logic [EVENT_NUMBER_W-1:0] last_sent;
  logic header;
  logic kept;
  logic [EVENT_NUMBER_W-1:0] expected_head;
  logic [SLOT_INDEX_W-1:0] slot_head;
  logic [SLOT_INDEX_W-1:0] first_head;
  logic [WINDOW_W-1:0] window_head;
  logic [EVENT_NUMBER_W-1:0] sent_number;
  logic [EVENT_NUMBER_W-1:0] gapless;

  // settings of the accept's sample cycle, one cycle before the unit sees it
  logic [1:0][LATENCY_W-1:0] sample_latency;
  logic [1:0][WINDOW_W-1:0] sample_window;
  logic [WINDOW_W-1:0] window_read;

  // records of the event being sent
  logic beat;
  logic in_records;
  logic [WINDOW_W-1:0] records_window;
  logic [SLOT_INDEX_W-1:0] first_slot;
  logic [WINDOW_W-1:0] record;
  logic [POSITION_W-1:0] position;
  logic [N_W-1:0] towers;
  logic record_lost;
  logic [N_W-1:0] bitmap_ones;
  logic [N_W-1:0] beat_towers;
  logic [N_W-1:0] beat_ones;
  logic record_start;
  logic [POSITION_W-1:0] last_position;
  logic record_last;
  logic [N_W-1:0] code_first;

  // numbers of the kept accepts, in accept order
  assign kept = accepted && !dropped;
  assign expected_head = expected[head];
  assign slot_head = expected_slot[head];
  assign first_head = expected_first[head];
  assign window_head = expected_window[head];
  assign header = m_axis_tvalid && m_axis_tready && !in_event;
  assign sent_number = m_axis_tdata[EVENT_NUMBER_W-1:0];
  assign gapless = sent_any ? last_sent + 1'b1 : '0;

  always_ff @(posedge clk) begin
    sample_latency <= bank_latency;
    sample_window  <= bank_window;
  end

  assign window_read = sample_window[accept_epoch] == '0 ? WINDOW_W'(1)
      : sample_window[accept_epoch];

  always_ff @(posedge clk) begin
    if (rst) begin
      number <= '0;
      head <= '0;
      tail <= '0;
      waiting <= '0;
      in_event <= 1'b0;
      sent_any <= 1'b0;
      last_sent <= '0;
    end else begin
      if (accepted) begin
        number <= number + 1'b1;
      end
      if (kept) begin
        expected[tail] <= number;
        expected_slot[tail] <= accept_slot;
        expected_first[tail] <= accept_slot - SLOT_INDEX_W'(sample_latency[accept_epoch]);
        expected_window[tail] <= window_read;
        tail <= tail + 1'b1;
      end
      if (header) begin
        head <= head + 1'b1;
        sent_any <= 1'b1;
        last_sent <= sent_number;
      end
      waiting <= waiting + (INDEX_W + 1)'(kept) - (INDEX_W + 1)'(header);
      if (m_axis_tvalid && m_axis_tready) begin
        in_event <= !m_axis_tlast;
      end
    end
  end

  // record framing, from the header's W and each record's n
  assign beat = m_axis_tvalid && m_axis_tready;
  assign record_start = in_records && position == '0;
  assign beat_towers = record_start ? m_axis_tdata[N_W-1:0] : towers;
  assign last_position = FIRST_CODE_BEAT - 1'b1 + POSITION_W'((beat_towers + N_W'(3)) >> 2);
  assign record_last = in_records && position == last_position;
  assign beat_ones = bitmap_ones + N_W'($countones(m_axis_tdata));
  assign code_first = N_W'(position - FIRST_CODE_BEAT) << 2;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_records <= 1'b0;
      record <= '0;
      position <= '0;
    end else if (beat) begin
      if (header) begin
        in_records <= !m_axis_tdata[55];
        records_window <= m_axis_tdata[53:52];
        first_slot <= first_head;
        record <= '0;
        position <= '0;
      end else if (in_records) begin
        if (record_start) begin
          towers <= m_axis_tdata[N_W-1:0];
          record_lost <= m_axis_tdata[53];
          bitmap_ones <= '0;
        end
        if (position >= POSITION_W'(3) && position <= POSITION_W'(6)) begin
          bitmap_ones <= beat_ones;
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

  no_event_invented :
  assert property (@(posedge clk) disable iff (rst) !header || waiting != '0)
  else $error("event %0d sent with no kept accept waiting", sent_number);

  header_marked :
  assert property (@(posedge clk) disable iff (rst) !header || m_axis_tdata[63:56] == EVENT_MARKER)
  else $error("first beat of an event is 0x%016x", m_axis_tdata);

  sent_in_accept_order :
  assert property (@(posedge clk) disable iff (rst)
      !header || waiting == '0 || sent_number == expected_head)
  else $error("event %0d sent where %0d is next", sent_number, expected_head);

  dropped_flag_at_gap :
  assert property (@(posedge clk) disable iff (rst)
      !header || waiting == '0 || m_axis_tdata[54] == (expected_head != gapless))
  else $error("event %0d has dropped flag %0d", sent_number, m_axis_tdata[54]);

  held_within_capacity :
  assert property (@(posedge clk) disable iff (rst) waiting <= (INDEX_W + 1)'(4 * DERAND_EVENTS))
  else $error("%0d kept events waiting", waiting);

  header_slot_and_window :
  assert property (@(posedge clk) disable iff (rst)
      !header || waiting == '0
      || (m_axis_tdata[47:32] == slot_head && m_axis_tdata[53:52] == window_head))
  else $error("event %0d has slot %0d and W %0d", sent_number, slot_head, window_head);

  header_last_only_if_error :
  assert property (@(posedge clk) disable iff (rst) !header || m_axis_tlast == m_axis_tdata[55])
  else $error("event %0d header has last %0d", sent_number, m_axis_tlast);

  record_marked :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && record_start) || (m_axis_tdata[63:56] == RECORD_MARKER
      && m_axis_tdata[55:54] == record && !m_axis_tdata[52] && m_axis_tdata[23:9] == '0))
  else $error("record %0d header is 0x%016x", record, m_axis_tdata);

  record_of_window_slot :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && record_start) || m_axis_tdata[39:24] == first_slot + SLOT_INDEX_W'(record))
  else $error("record %0d of a window from slot %0d is 0x%016x", record, first_slot, m_axis_tdata);

  lost_record_empty :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && record_start && m_axis_tdata[53]) || (m_axis_tdata[51:40] == '0 && m_axis_tdata[8:0] == '0))
  else $error("lost record %0d is 0x%016x", record, m_axis_tdata);

  lost_record_zero_beats :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && in_records && record_lost && position != '0) || m_axis_tdata == '0)
  else $error("beat %0d of lost record %0d is 0x%016x", position, record, m_axis_tdata);

  bitmap_counts_towers :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && in_records && position == POSITION_W'(6)) || beat_ones == towers)
  else $error("record %0d bitmap has %0d towers, n is %0d", record, beat_ones, towers);

  code_lanes_filled :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && in_records && position >= FIRST_CODE_BEAT) || (
      (m_axis_tdata[15:0] != '0) == (code_first < towers)
      && (m_axis_tdata[31:16] != '0) == (code_first + N_W'(1) < towers)
      && (m_axis_tdata[47:32] != '0) == (code_first + N_W'(2) < towers)
      && (m_axis_tdata[63:48] != '0) == (code_first + N_W'(3) < towers)))
  else $error("code beat %0d of a record of %0d towers is 0x%016x", position, towers, m_axis_tdata);

  last_on_event_end :
  assert property (@(posedge clk) disable iff (rst)
      !(beat && in_records) || m_axis_tlast == (record_last && record == records_window - 1'b1))
  else $error("beat %0d of record %0d has last %0d", position, record, m_axis_tlast);

  event_with_records :
  cover property (@(posedge clk) disable iff (rst)
      beat && in_records && m_axis_tlast && !record_lost && towers != '0);

endmodule
