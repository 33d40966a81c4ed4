module il_ro_buf_chk
  import il_pkg::*;
#(
    parameter int unsigned DERAND_EVENTS = 16,
    localparam int unsigned COUNT_W = $clog2(4 * DERAND_EVENTS + 2),
    localparam int unsigned AVAILABLE_W = $clog2(4 * DERAND_EVENTS + 1),
    localparam int unsigned OCCUPANCY_W = 8
) (
    input logic                   clk,
    input logic                   rst,
    input logic [     AXIS_W-1:0] m_axis_tdata,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic                   m_axis_tlast,
    input logic                   accepted,
    input logic                   dropped,
    input logic [OCCUPANCY_W-1:0] occupancy,
    input logic                   event_push,
    input logic                   event_pop,
    input logic                   event_valid,
    input logic                   event_full,
    input logic [    COUNT_W-1:0] event_count,
    input logic                   job_push,
    input logic                   job_pop,
    input logic                   job_valid,
    input logic                   job_full,
    input logic [    COUNT_W-1:0] job_count,
    input logic [AVAILABLE_W-1:0] available
);

  localparam int unsigned CAPACITY = 4 * DERAND_EVENTS;
  localparam int unsigned INDEX_W = $clog2(CAPACITY + 1);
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

  // stream rules
  property hold_while_stalled;
    @(posedge clk) disable iff (rst) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tlast
    );
  endproperty
  assert property (hold_while_stalled)
  else $error("stream beat changed while stalled");

  // starts at zero, so that the cycle before the first reset is never checked
  /* verilator lint_off PROCASSINIT */
  logic rst_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    rst_q <= rst;
  end

  property idle_after_reset;
    @(posedge clk) rst_q |-> !m_axis_tvalid && !m_axis_tlast && m_axis_tdata == '0;
  endproperty
  assert property (idle_after_reset)
  else $error("stream not idle in or just after reset");

  // queues and derandomizer
  property event_queue_no_overflow;
    @(posedge clk) disable iff (rst) event_push && event_full |-> event_valid && event_pop;
  endproperty
  assert property (event_queue_no_overflow)
  else $error("event queue overflow");

  property event_queue_no_underflow;
    @(posedge clk) disable iff (rst) event_pop |-> event_valid;
  endproperty
  assert property (event_queue_no_underflow)
  else $error("event queue underflow");

  property event_queue_bound;
    @(posedge clk) disable iff (rst) event_count <= COUNT_W'(CAPACITY);
  endproperty
  assert property (event_queue_bound)
  else $error("event queue holds %0d events", event_count);

  property copy_queue_no_overflow;
    @(posedge clk) disable iff (rst) job_push && job_full |-> job_valid && job_pop;
  endproperty
  assert property (copy_queue_no_overflow)
  else $error("copy queue overflow");

  property copy_queue_no_underflow;
    @(posedge clk) disable iff (rst) job_pop |-> job_valid;
  endproperty
  assert property (copy_queue_no_underflow)
  else $error("copy queue underflow");

  property copy_queue_bound;
    @(posedge clk) disable iff (rst) job_count <= COUNT_W'(CAPACITY);
  endproperty
  assert property (copy_queue_bound)
  else $error("copy queue holds %0d windows", job_count);

  property occupancy_in_range;
    @(posedge clk) disable iff (rst) occupancy <= OCCUPANCY_W'(CAPACITY);
  endproperty
  assert property (occupancy_in_range)
  else $error("occupancy %0d above %0d", occupancy, CAPACITY);

  property copied_within_capacity;
    @(posedge clk) disable iff (rst) available <= AVAILABLE_W'(CAPACITY);
  endproperty
  assert property (copied_within_capacity)
  else $error("%0d crossings waiting in the derandomizer", available);

  // event numbers expected on the stream, in accept order
  assign kept = accepted && !dropped;
  assign expected_head = expected[head];
  assign header = m_axis_tvalid && m_axis_tready && !in_event;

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
        last_sent <= m_axis_tdata[EVENT_NUMBER_W-1:0];
      end
      waiting <= waiting + (INDEX_W + 1)'(kept) - (INDEX_W + 1)'(header);
      if (m_axis_tvalid && m_axis_tready) begin
        in_event <= !m_axis_tlast;
      end
    end
  end

  property header_has_event;
    @(posedge clk) disable iff (rst) header |-> waiting != '0 && m_axis_tdata[63:56] == EVENT_MARKER;
  endproperty
  assert property (header_has_event)
  else $error("event header 0x%016x with no accepted event waiting", m_axis_tdata);

  property header_in_accept_order;
    @(posedge clk) disable iff (rst)
    header && waiting != '0 |-> m_axis_tdata[EVENT_NUMBER_W-1:0] == expected_head;
  endproperty
  assert property (header_in_accept_order)
  else $error("event %0d sent where %0d is next", m_axis_tdata[EVENT_NUMBER_W-1:0], expected_head);

  property drop_flag_marks_gap;
    @(posedge clk) disable iff (rst)
    header && waiting != '0 |->
        m_axis_tdata[54] == (expected_head != (sent_any ? last_sent + 1'b1 : '0));
  endproperty
  assert property (drop_flag_marks_gap)
  else $error("event %0d has dropped flag %0d", expected_head, m_axis_tdata[54]);

endmodule

bind il_ro_buf il_ro_buf_chk #(
    .DERAND_EVENTS(DERAND_EVENTS)
) u_il_ro_buf_chk (
    .clk          (clk),
    .rst          (rst),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .accepted     (accepted),
    .dropped      (dropped),
    .occupancy    (occupancy),
    .event_push   (event_push),
    .event_pop    (event_pop),
    .event_valid  (event_valid),
    .event_full   (event_full),
    .event_count  (event_count),
    .job_push     (copy_push),
    .job_pop      (job_pop),
    .job_valid    (job_valid),
    .job_full     (job_full),
    .job_count    (job_count),
    .available    (u_load.available)
);
