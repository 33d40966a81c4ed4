module il_ro_buf_counter_prop
  import il_pkg::*;
#(
    parameter int unsigned PIPE_DEPTH = 512,
    parameter int unsigned DERAND_EVENTS = 16,
    localparam int unsigned OCCUPANCY_W = 8,
    localparam int unsigned OLDEST        = (PIPE_DEPTH < 64) ? WINDOW_MIN_AGE : PIPE_DEPTH - WINDOW_MARGIN,
    localparam int unsigned QUEUE_WORD_W = AXIS_W + 1 + WINDOW_W,
    localparam int unsigned QUEUE = 16,
    localparam int unsigned QUEUE_W = 4,
    localparam int unsigned CAPACITY = 4 * DERAND_EVENTS,
    localparam int unsigned EVENT_W = EVENT_NUMBER_W + 2 * SLOT_INDEX_W + WINDOW_W + 2,
    localparam int unsigned EVENT_INDEX_W = $clog2(CAPACITY),
    localparam int unsigned EVENT_COUNT_W = $clog2(CAPACITY + 2)
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic                                    slot_start,
    input logic                                    tag_valid,
    input logic                                    tag_epoch,
    input logic                                    accept,
    input logic [              1:0][LATENCY_W-1:0] bank_latency,
    input logic [              1:0][ WINDOW_W-1:0] bank_window,
    input logic                                    request,
    input logic                                    write,
    input logic [   APB_ADDR_W-1:0]                address,
    input logic [   APB_DATA_W-1:0]                read_data,
    input logic                                    error,
    input logic [       AXIS_W-1:0]                m_axis_tdata,
    input logic                                    m_axis_tvalid,
    input logic                                    m_axis_tready,
    input logic                                    m_axis_tlast,
    input logic                                    throttle,
    input logic [   APB_DATA_W-1:0]                accept_count,
    input logic [   APB_DATA_W-1:0]                drop_count,
    input logic [   APB_DATA_W-1:0]                window_error_count,
    input logic [   APB_DATA_W-1:0]                throttle_count,
    // unit state, compared by the induction helpers only
    input logic [       OLDEST-1:0]                unit_carried,
    input logic [              1:0]                unit_error,
    input logic [              1:0][LATENCY_W-1:0] unit_latency,
    input logic [              1:0][ WINDOW_W-1:0] unit_window,
    input logic [  OCCUPANCY_W-1:0]                unit_occupancy,
    input logic [     WINDOW_W-1:0]                unit_release,
    input logic                                    unit_throttle_last,
    input logic                                    unit_out_in_event,
    input logic [     WINDOW_W-1:0]                unit_out_size,
    input logic [ QUEUE_WORD_W-1:0]                unit_queue        [   QUEUE],
    input logic [      QUEUE_W-1:0]                unit_queue_head,
    input logic [      QUEUE_W-1:0]                unit_queue_tail,
    input logic [        QUEUE_W:0]                unit_queue_count,
    input logic                                    unit_stage_valid,
    input logic [ QUEUE_WORD_W-1:0]                unit_stage_word,
    input logic                                    unit_recording,
    input logic [     WINDOW_W-1:0]                unit_record_window,
    // only the error flag and W of an event are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      EVENT_W-1:0]                unit_events       [CAPACITY],
    input logic                                    unit_event_valid,
    input logic [      EVENT_W-1:0]                unit_event_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [EVENT_COUNT_W-1:0]                unit_event_stored,
    input logic [EVENT_INDEX_W-1:0]                unit_event_read,
    input logic [EVENT_INDEX_W-1:0]                unit_event_write
);

  localparam int unsigned MAX_WINDOW = 2 ** WINDOW_W - 1;

  // slots that carried a crossing, bit a for the slot a + 1 starts back
  logic [OLDEST-1:0] carried;

  // window check of the sample cycle, one cycle before the unit sees the accept
  logic [1:0] sample_error;
  logic [1:0][LATENCY_W-1:0] sample_latency;
  logic [1:0][WINDOW_W-1:0] sample_window;
  logic [1:0] check_error;
  logic [1:0][WINDOW_W-1:0] check_window;

  // occupancy of the cycle before, from the kept accepts and the events sent
  logic [OCCUPANCY_W-1:0] occupancy;
  logic [WINDOW_W-1:0] release_q;
  logic in_event;
  logic [WINDOW_W-1:0] event_size;
  logic [WINDOW_W-1:0] header_size;
  logic [WINDOW_W-1:0] release_size;
  logic ended;
  logic [WINDOW_W-1:0] size;
  logic fits;
  logic kept;
  logic throttle_q;

  // causes
  logic dropped;
  logic window_error;
  logic throttle_slot;

  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      logic [WINDOW_W-1:0] width;
      logic bad;
      width = bank_window[epoch] == '0 ? WINDOW_W'(1) : bank_window[epoch];
      bad   = 1'b0;
      // slots before the first start after a reset carried no crossing
      for (int offset = 0; offset < MAX_WINDOW; offset++) begin
        if (offset < int'(width)) begin
          // the slot s - L + offset is L - offset slots back
          if (int'(bank_latency[epoch]) - offset < WINDOW_MIN_AGE
              || int'(bank_latency[epoch]) - offset > OLDEST) begin
            bad = 1'b1;
          end else if (rst || !carried[int'(bank_latency[epoch])-offset-1]) begin
            bad = 1'b1;
          end
        end
      end
      check_error[epoch]  = bad;
      check_window[epoch] = width;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      carried <= '0;
    end else if (slot_start) begin
      carried <= {carried[OLDEST-2:0], tag_valid};
    end
    sample_error   <= check_error;
    sample_latency <= bank_latency;
    sample_window  <= check_window;
  end

  // accept
  assign size = sample_error[tag_epoch] ? WINDOW_W'(1) : sample_window[tag_epoch];
  assign fits = int'(occupancy) + int'(size) <= CAPACITY;
  assign kept = accept && fits;
  assign dropped = accept && !fits;
  assign window_error = kept && sample_error[tag_epoch];
  assign throttle_slot = slot_start && throttle_q;

  // an event leaves with its last beat, its size taken from its header
  assign header_size = m_axis_tdata[55] ? WINDOW_W'(1) : m_axis_tdata[53:52];
  assign release_size = in_event ? event_size : header_size;
  assign ended = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always_ff @(posedge clk) begin
    if (rst) begin
      occupancy  <= '0;
      release_q  <= '0;
      in_event   <= 1'b0;
      event_size <= '0;
      throttle_q <= 1'b0;
    end else begin
      occupancy <= occupancy + (kept ? OCCUPANCY_W'(size) : '0) - OCCUPANCY_W'(release_q);
      release_q <= ended ? release_size : '0;
      if (m_axis_tvalid && m_axis_tready) begin
        in_event <= !m_axis_tlast;
        if (!in_event) begin
          event_size <= header_size;
        end
      end
      throttle_q <= throttle;
    end
  end

  // each counter follows its cause
  localparam logic [3:0][APB_ADDR_W-1:0] ADDRESSES = {
    REG_RO_THROTTLE_COUNT, REG_RO_WINDOW_ERROR_COUNT, REG_RO_DROP_COUNT, REG_RO_ACCEPT_COUNT
  };

  logic [3:0] steps;
  logic [3:0][APB_DATA_W-1:0] counts;

  assign steps  = {throttle_slot, window_error, dropped, accept};
  assign counts = {throttle_count, window_error_count, drop_count, accept_count};

  for (genvar counter = 0; counter < 4; counter++) begin : g_counter
    il_reg_counter_prop #(
        .ADDRESS(ADDRESSES[counter])
    ) u_counter_prop (
        .clk      (clk),
        .rst      (rst),
        .request  (request),
        .write    (write),
        .address  (address),
        .read_data(read_data),
        .error    (error),
        .step     (steps[counter]),
        .count    (counts[counter])
    );
  end

  // induction helpers, the reference against the unit's registers
  localparam int unsigned SIZE_LSB = 0;
  localparam int unsigned LAST_BIT = WINDOW_W;
  localparam int unsigned DATA_LSB = WINDOW_W + 1;

  typedef logic [QUEUE_WORD_W-1:0] word_t;

  // size that a header word gives its event, never 0
  function automatic logic [WINDOW_W-1:0] header_size_of(input word_t word);
    return word[DATA_LSB+55] ? WINDOW_W'(1) : word[DATA_LSB+53-:WINDOW_W];
  endfunction

  function automatic logic [WINDOW_W-1:0] event_size_of(input logic in_error,
                                                        input logic [WINDOW_W-1:0] window);
    return in_error ? WINDOW_W'(1) : window;
  endfunction

  // a word after a last starts an event, any other word has the size of the one before
  function automatic logic word_fits(input word_t word, input logic after_last,
                                     input logic [WINDOW_W-1:0] size_before);
    if (after_last) begin
      return word[SIZE_LSB+:WINDOW_W] == header_size_of(word) &&
          word[LAST_BIT] == word[DATA_LSB+55] && header_size_of(word) != '0;
    end
    return word[SIZE_LSB+:WINDOW_W] == size_before;
  endfunction

  word_t out_word;
  logic head_after_last;
  logic [WINDOW_W-1:0] head_size_before;
  logic [QUEUE-1:0] live;
  logic [QUEUE-1:0] after_last;
  logic [QUEUE-1:0][WINDOW_W-1:0] size_before;
  word_t tail_word;
  logic stage_after_last;
  logic [WINDOW_W-1:0] stage_size_before;
  logic newest_after_last;
  logic [WINDOW_W-1:0] newest_size;
  logic words_consistent;
  logic [OCCUPANCY_W-1:0] sent_held;
  logic [CAPACITY-1:0] event_live;
  logic events_consistent;
  logic [OCCUPANCY_W-1:0] queued_held;

  // output register, then the queue in physical order, then the stage
  assign out_word = {m_axis_tdata, m_axis_tlast, unit_out_size};
  assign head_after_last = m_axis_tvalid ? m_axis_tlast : !in_event;
  assign head_size_before = m_axis_tvalid ? unit_out_size : event_size;

  for (genvar index = 0; index < QUEUE; index++) begin : g_queue
    localparam int unsigned BEFORE = (index + QUEUE - 1) % QUEUE;

    assign live[index] = {1'b0, QUEUE_W'(index) - unit_queue_head} < unit_queue_count;
    assign after_last[index] = QUEUE_W'(index) == unit_queue_head ? head_after_last
        : unit_queue[BEFORE][LAST_BIT];
    assign size_before[index] = QUEUE_W'(index) == unit_queue_head ? head_size_before
        : unit_queue[BEFORE][SIZE_LSB+:WINDOW_W];
  end

  assign tail_word = unit_queue[unit_queue_tail-1'b1];
  assign stage_after_last = unit_queue_count == '0 ? head_after_last : tail_word[LAST_BIT];
  assign stage_size_before = unit_queue_count == '0 ? head_size_before
      : tail_word[SIZE_LSB+:WINDOW_W];
  assign newest_after_last = unit_stage_valid ? unit_stage_word[LAST_BIT] : stage_after_last;
  assign newest_size = unit_stage_valid ? unit_stage_word[SIZE_LSB+:WINDOW_W] : stage_size_before;

  // Every word between the sequencer and the port belongs to an event whose
  // header carries its size, and an event still being issued has the size of
  // the sequencer's window.
  always_comb begin
    words_consistent = (!in_event || event_size != '0) &&
        (!m_axis_tvalid || word_fits(out_word, !in_event, event_size)) &&
        (!unit_stage_valid || word_fits(unit_stage_word, stage_after_last, stage_size_before)) &&
        (unit_recording ? !newest_after_last && newest_size == unit_record_window :
         newest_after_last);
    sent_held = in_event ? OCCUPANCY_W'(event_size) : '0;
    if (m_axis_tvalid && !in_event) begin
      sent_held = sent_held + OCCUPANCY_W'(header_size);
    end
    for (int index = 0; index < QUEUE; index++) begin
      if (live[index]) begin
        if (!word_fits(unit_queue[index], after_last[index], size_before[index])) begin
          words_consistent = 1'b0;
        end
        if (after_last[index]) begin
          sent_held = sent_held + OCCUPANCY_W'(unit_queue[index][SIZE_LSB+:WINDOW_W]);
        end
      end
    end
    if (unit_stage_valid && stage_after_last) begin
      sent_held = sent_held + OCCUPANCY_W'(unit_stage_word[SIZE_LSB+:WINDOW_W]);
    end
  end

  // events waiting for their header, in the event queue
  for (genvar index = 0; index < CAPACITY; index++) begin : g_event
    assign event_live[index] = {1'b0, EVENT_INDEX_W'(index) - unit_event_read} < unit_event_stored
        || unit_event_stored == EVENT_COUNT_W'(CAPACITY);
  end

  always_comb begin
    events_consistent = unit_event_write == unit_event_read + EVENT_INDEX_W'(unit_event_stored)
        && int'(unit_event_stored) + int'(unit_event_valid) <= CAPACITY;
    queued_held = '0;
    if (unit_event_valid) begin
      events_consistent = events_consistent &&
          event_size_of(unit_event_out[1], unit_event_out[3:2]) != '0;
      queued_held = queued_held +
          OCCUPANCY_W'(event_size_of(unit_event_out[1], unit_event_out[3:2]));
    end
    for (int index = 0; index < CAPACITY; index++) begin
      if (event_live[index]) begin
        events_consistent = events_consistent &&
            event_size_of(unit_events[index][1], unit_events[index][3:2]) != '0;
        queued_held = queued_held +
            OCCUPANCY_W'(event_size_of(unit_events[index][1], unit_events[index][3:2]));
      end
    end
  end

  occupancy_held :
  assert property (@(posedge clk) disable iff (rst)
      events_consistent && int'(occupancy) <= CAPACITY
      && occupancy == OCCUPANCY_W'(release_q) + sent_held + queued_held)
  else $error("occupancy %0d, %0d and %0d crossings held", occupancy, sent_held, queued_held);

  // causes within reach of the bounded task
  drop_caused :
  cover property (@(posedge clk) disable iff (rst) dropped);

  window_error_caused :
  cover property (@(posedge clk) disable iff (rst) window_error);

  throttle_caused :
  cover property (@(posedge clk) disable iff (rst) throttle_slot);

  event_released :
  cover property (@(posedge clk) disable iff (rst) ended);

  window_state_matches :
  assert property (@(posedge clk) disable iff (rst)
      unit_carried == carried && unit_error == sample_error
      && unit_latency == sample_latency
      && unit_window == sample_window && sample_window[0] != '0 && sample_window[1] != '0)
  else $error("window check differs from the reference");

  occupancy_matches :
  assert property (@(posedge clk) disable iff (rst)
      unit_occupancy == occupancy && unit_release == release_q
      && unit_throttle_last == throttle_q)
  else $error("occupancy %0d differs from the reference %0d", unit_occupancy, occupancy);

  words_match :
  assert property (@(posedge clk) disable iff (rst)
      words_consistent && int'(unit_queue_count) <= QUEUE
      && int'(m_axis_tvalid) + int'(unit_queue_count) + int'(unit_stage_valid) <= QUEUE + 1
      && unit_queue_tail == unit_queue_head + QUEUE_W'(unit_queue_count)
      && (m_axis_tvalid ? unit_out_in_event == !m_axis_tlast : unit_out_in_event == in_event))
  else $error("words on their way out differ from their event sizes");

endmodule
