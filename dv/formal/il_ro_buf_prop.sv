module il_ro_buf_prop
  import il_pkg::*;
#(
    parameter int unsigned DERAND_EVENTS = 16
) (
    input logic              clk,
    input logic              rst,
    input logic              accepted,
    input logic              dropped,
    input logic [AXIS_W-1:0] m_axis_tdata,
    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic              m_axis_tlast
);

  // every kept event is held in the derandomizer until its last beat, and a
  // power of two keeps the proof's array reads in range
  localparam int unsigned INDEX_W = $clog2(4 * DERAND_EVENTS + 1);
  localparam int unsigned EXPECTED = 2 ** INDEX_W;

  logic [EVENT_NUMBER_W-1:0] number;
  logic [EVENT_NUMBER_W-1:0] expected[EXPECTED];
  logic [INDEX_W-1:0] head;
  logic [INDEX_W-1:0] tail;
  logic [INDEX_W:0] waiting;
  logic in_event;
  logic sent_any;
  logic [EVENT_NUMBER_W-1:0] last_sent;
  logic header;
  logic kept;
  logic [EVENT_NUMBER_W-1:0] expected_head;
  logic [EVENT_NUMBER_W-1:0] sent_number;
  logic [EVENT_NUMBER_W-1:0] gapless;

  // numbers of the kept accepts, in accept order
  assign kept = accepted && !dropped;
  assign expected_head = expected[head];
  assign header = m_axis_tvalid && m_axis_tready && !in_event;
  assign sent_number = m_axis_tdata[EVENT_NUMBER_W-1:0];
  assign gapless = sent_any ? last_sent + 1'b1 : '0;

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

endmodule
