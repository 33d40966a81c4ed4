module il_mon_prop
  import il_pkg::*;
#(
    parameter int unsigned LINKS = FULL_LINKS,
    // in a proof one link, chosen by the solver, stands for all of them
    parameter bit PROBE = 1'b0,
    localparam int unsigned SPY_ROW_W = $clog2(SPY_SLOTS * FRAME_WORDS)
) (
    input logic                                             clk,
    input logic                                             rst,
    input logic                                             request,
    input logic                                             write,
    // only SPY_CTRL byte 0 is decoded from a write
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         [  APB_ADDR_W-1:0]                  address,
    input logic         [  APB_DATA_W-1:0]                  write_data,
    input logic         [APB_DATA_W/8-1:0]                  strobe,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                             ready,
    input logic                                             error,
    input logic         [  APB_DATA_W-1:0]                  read_data,
    input logic         [       IRQ_W-1:0]                  irq_event,
    input logic                                             running,
    input logic                                             slot_start,
    input logic                                             test_pulse,
    input logic                                             tag_valid,
    input logic                                             column_valid,
    input logic         [WORD_INDEX_W-1:0]                  column_group,
    input link_status_e [       LINKS-1:0]                  column_status,
    input logic         [       LINKS-1:0][     SKEW_W-1:0] column_skew,
    input logic                                             spy_write_enable,
    input logic         [   SPY_ROW_W-1:0]                  spy_write_address,
    // unit state that the induction compares with the references
    input logic                                             link_released,
    input link_status_e [       LINKS-1:0]                  link_status,
    input logic         [       LINKS-1:0][     SKEW_W-1:0] link_skew,
    input logic         [       LINKS-1:0][MON_COUNT_W-1:0] crc_count,
    input logic         [       LINKS-1:0][MON_COUNT_W-1:0] bcid_count,
    input logic         [       LINKS-1:0][MON_COUNT_W-1:0] down_count,
    input logic                                             spy_armed,
    input logic                                             spy_done,
    input logic                                             spy_recording,
    input logic                                             spy_start_pending,
    input logic         [             1:0]                  spy_trigger,
    input logic                                             inject_enable,
    input logic                                             inject_mode,
    input logic                                             inject_enable_seen,
    input logic                                             inject_mode_seen,
    input logic         [             4:0]                  inject_hold
);

  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;
  localparam int unsigned LINK_W = $clog2(LINKS);
  localparam int unsigned SEEN = PROBE ? 1 : LINKS;
  localparam int unsigned FIELDS = 3;
  localparam logic [MON_COUNT_W-1:0] FULL = '1;
  localparam int unsigned ERROR_WINDOW = 5;
  localparam int unsigned SPY_ROWS = SPY_SLOTS * FRAME_WORDS;
  localparam logic [1:0] TRIGGER_IMMEDIATE = 2'd0;
  localparam logic [1:0] TRIGGER_TEST_PULSE = 2'd1;
  localparam logic [1:0] TRIGGER_LINK_ERROR = 2'd2;
  localparam int unsigned PATTERN_HOLD = 26;
  localparam int unsigned PATTERN_ROW_WORDS = 36;

  typedef logic [WORD_ADDR_W-1:0] word_t;

  function automatic word_t word_of(input logic [APB_ADDR_W-1:0] byte_address);
    return word_t'(byte_address >> 2);
  endfunction

  function automatic logic [MON_COUNT_W-1:0] saturated(input logic [MON_COUNT_W-1:0] count,
                                                       input logic step);
    return count == FULL ? FULL : count + MON_COUNT_W'(step);
  endfunction

  // answers on the unit bus
  word_t word;
  logic  answer_read;
  logic  answer_write;

  assign word = word_of(address);
  assign answer_read = request && ready && !write;
  assign answer_write = request && ready && write;

  // releases
  logic                                 release_now;
  logic                                 error_release;
  logic                                 released_q;
  link_status_e [LINKS-1:0]             status_q;
  logic         [LINKS-1:0][SKEW_W-1:0] skew_q;

  assign release_now = column_valid && column_group == '0;

  always_comb begin
    error_release = 1'b0;
    for (int link = 0; link < LINKS; link++) begin
      if (column_status[link] == LINK_CRC_ERR || column_status[link] == LINK_BCID_ERR) begin
        error_release = release_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      released_q <= 1'b0;
      status_q   <= {LINKS{LINK_DOWN}};
      skew_q     <= {LINKS{SKEW_NONE}};
    end else begin
      released_q <= release_now;
      if (release_now) begin
        status_q <= column_status;
        skew_q   <= column_skew;
      end
    end
  end

  // link counters, a reference per followed link
  logic [LINK_W-1:0] probe;

  always_ff @(posedge clk) begin
    probe <= probe;
  end

  if (PROBE) begin : g_probe_range
    always_comb begin
      assume (probe < LINK_W'(LINKS));
    end
  end

  for (genvar seen = 0; seen < SEEN; seen++) begin : g_link
    logic         [    LINK_W-1:0]                  link;
    word_t                                          base;
    link_status_e                                   status_seen;
    logic         [    FIELDS-1:0]                  step;
    logic         [    FIELDS-1:0]                  clear;
    logic         [    FIELDS-1:0][MON_COUNT_W-1:0] expected;
    logic                                           counter_read;
    logic         [APB_DATA_W-1:0]                  expected_read;

    assign link = PROBE ? probe : LINK_W'(seen);
    assign base = word_of(REG_LINK_CRC_COUNT_BASE) + word_t'(link) * word_t'(REG_LINK_STRIDE / 4);
    assign status_seen = status_q[link];
    assign step[0] = released_q && status_seen == LINK_CRC_ERR;
    assign step[1] = released_q && status_seen == LINK_BCID_ERR;
    assign step[2] = released_q && status_seen == LINK_DOWN;

    for (genvar field = 0; field < FIELDS; field++) begin : g_field
      assign clear[field] = answer_write && word == base + word_t'(field);

      always_ff @(posedge clk) begin
        if (rst) begin
          expected[field] <= '0;
        end else if (clear[field]) begin
          expected[field] <= MON_COUNT_W'(step[field]);
        end else begin
          expected[field] <= saturated(expected[field], step[field]);
        end
      end
    end

    assign counter_read = answer_read && word >= base && word < base + word_t'(FIELDS);

    always_comb begin
      expected_read = '0;
      if (word == base + word_t'(FIELDS)) begin
        expected_read[2:0]  = status_seen;
        expected_read[11:8] = skew_q[link];
      end else begin
        for (int field = 0; field < FIELDS; field++) begin
          if (word == base + word_t'(field)) begin
            expected_read = expected[field];
          end
        end
      end
    end

    link_counter_read :
    assert property (@(posedge clk) disable iff (rst)
        !counter_read || (!error && read_data == expected_read))
    else $error("link %0d counter word %0d reads %0d", link, word - base, read_data);

    link_counter_clear_accepted :
    assert property (@(posedge clk) disable iff (rst) clear == '0 || !error)
    else $error("clearing write to link %0d refused", link);

    link_counts_match :
    assert property (@(posedge clk) disable iff (rst)
        expected[0] == crc_count[link] && expected[1] == bcid_count[link]
        && expected[2] == down_count[link])
    else $error("link %0d counters differ from the reference", link);

    link_status_read :
    assert property (@(posedge clk) disable iff (rst)
        !(answer_read && word == base + word_t'(FIELDS)) || (!error && read_data == expected_read))
    else $error("LINK_STATUS of link %0d reads 0x%08x", link, read_data);
  end

  released_state :
  assert property (@(posedge clk) disable iff (rst)
      link_released == released_q && link_status == status_q && link_skew == skew_q)
  else $error("released statuses differ from the reference");

  // The link-error cause of a release may come in its own cycle or in any of
  // the five after it, so that IRQ_STATUS changes within t(N) + 21 to t(N) + 26.
  logic       link_cause;
  logic [2:0] window_left;
  logic       cause_seen;
  logic       in_window;

  assign link_cause = irq_event[IRQ_LINK_ERROR];
  assign in_window  = error_release || window_left != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      window_left <= '0;
      cause_seen  <= 1'b0;
    end else if (error_release) begin
      window_left <= 3'(ERROR_WINDOW);
      cause_seen  <= link_cause;
    end else begin
      if (window_left != '0) begin
        window_left <= window_left - 1'b1;
      end
      cause_seen <= cause_seen || link_cause;
    end
  end

  link_error_after_release :
  assert property (@(posedge clk) disable iff (rst) !link_cause || in_window)
  else $error("link-error cause without a release with a link in error");

  link_error_raised :
  assert property (@(posedge clk) disable iff (rst)
      !(window_left == 3'd1 && !error_release) || cause_seen || link_cause)
  else $error("release with a link in error raised no link-error cause");

  // spy capture, from the SPY_CTRL writes, the slot and the releases
  logic                 spy_write;
  logic                 arm;
  logic                 disarm;
  logic                 armed;
  logic                 done;
  logic [          1:0] trigger;
  logic                 recording;
  logic                 start_request;
  logic [          1:0] age;
  logic                 settled;
  logic                 error_release_q;
  logic                 trigger_seen;
  logic                 capture_start;
  logic                 capture_write;
  logic [SPY_ROW_W-1:0] row;
  logic                 last_row;
  logic                 done_cause;
  logic                 done_cause_q;

  assign spy_write = answer_write && word == word_of(REG_SPY_CTRL);
  assign arm = spy_write && strobe[0] && write_data[0];
  assign disarm = spy_write && strobe[0] && !write_data[0];

  // An arming write answered in cycle c completes in c + 1, and the unit sees
  // slot starts, test pulses and releases one cycle after the port cycle they
  // stand for, so events count for the new arming from c + 3.
  assign settled = age == 2'd3;
  assign trigger_seen = settled && ((trigger == TRIGGER_TEST_PULSE && slot_start && test_pulse)
      || (trigger == TRIGGER_LINK_ERROR && error_release_q));
  assign capture_start = slot_start && !recording
      && ((trigger == TRIGGER_IMMEDIATE && settled) || start_request);
  assign capture_write = armed && running && (recording || capture_start);
  assign last_row = capture_write && row == SPY_ROW_W'(SPY_ROWS - 1);

  always_ff @(posedge clk) begin
    if (rst) begin
      armed <= 1'b0;
      done <= 1'b0;
      trigger <= TRIGGER_IMMEDIATE;
      recording <= 1'b0;
      start_request <= 1'b0;
      age <= 2'd0;
      error_release_q <= 1'b0;
      row <= '0;
    end else begin
      error_release_q <= error_release;
      if (age != 2'd3) begin
        age <= age + 1'b1;
      end
      if (spy_write && strobe[0]) begin
        trigger <= write_data[2:1];
      end
      if (arm || disarm) begin
        armed <= arm;
        done <= done && !arm;
        recording <= 1'b0;
        start_request <= 1'b0;
        row <= '0;
        if (arm) begin
          age <= 2'd1;
        end
      end else if (last_row) begin
        armed <= 1'b0;
        done <= 1'b1;
        recording <= 1'b0;
        start_request <= 1'b0;
        row <= '0;
      end else if (armed) begin
        if (capture_write) begin
          recording <= 1'b1;
          start_request <= 1'b0;
          row <= row + 1'b1;
        end else if (!recording && trigger_seen) begin
          start_request <= 1'b1;
        end
      end
    end
  end

  spy_write_as_specified :
  assert property (@(posedge clk) disable iff (rst) spy_write_enable == capture_write)
  else
    $error(
        "spy write enable %0d where the capture rule gives %0d", spy_write_enable, capture_write
    );

  spy_quiet_when_frozen :
  assert property (@(posedge clk) disable iff (rst) !spy_write_enable || armed)
  else $error("spy buffer written while not armed");

  spy_rows_in_order :
  assert property (@(posedge clk) disable iff (rst)
      !(spy_write_enable && capture_write) || spy_write_address == row)
  else $error("spy row %0d written where row %0d is next", spy_write_address, row);

  // the unit registers the done cause before its port
  assign done_cause = last_row && !arm && !disarm;

  always_ff @(posedge clk) begin
    if (rst) begin
      done_cause_q <= 1'b0;
    end else begin
      done_cause_q <= done_cause;
    end
  end

  spy_done_cause :
  assert property (@(posedge clk) disable iff (rst) irq_event[IRQ_SPY_DONE] == done_cause_q)
  else
    $error(
        "spy done cause %0d where the row of the cycle before gives %0d",
        irq_event[IRQ_SPY_DONE],
        done_cause_q
    );

  spy_state :
  assert property (@(posedge clk) disable iff (rst)
      spy_armed == armed && spy_done == done && spy_recording == recording
      && spy_start_pending == start_request && spy_trigger == trigger
      && (!armed || spy_write_address == row))
  else $error("spy state differs from the reference");

  spy_reference_consistent :
  assert property (@(posedge clk) disable iff (rst)
      !(recording && start_request) && (armed || !(recording || start_request))
      && (recording || row == '0) && row < SPY_ROW_W'(SPY_ROWS))
  else $error("spy reference in an impossible state");

  spy_status_read :
  assert property (@(posedge clk) disable iff (rst) !(answer_read && word == word_of(
      REG_SPY_STATUS
  )) || (!error && read_data == APB_DATA_W'({done, armed})))
  else $error("SPY_STATUS reads 0x%08x", read_data);

  // pattern writes against the injected crossings
  logic        inject_write;
  logic        enable;
  logic        mode;
  logic        enable_crossing;
  logic        mode_crossing;
  logic        injected;
  logic  [4:0] hold_left;
  word_t       pattern_offset;
  logic        pattern_access;
  logic        pattern_refused;

  assign inject_write = answer_write && word == word_of(REG_INJECT_CTRL) && strobe[0];

  // A crossing takes the settings that hold at its port phase 0, one cycle
  // before its slot start is seen.
  always_ff @(posedge clk) begin
    if (rst) begin
      enable <= 1'b0;
      mode <= 1'b0;
      enable_crossing <= 1'b0;
      mode_crossing <= 1'b0;
      hold_left <= '0;
    end else begin
      if (inject_write) begin
        enable <= write_data[0];
        mode   <= write_data[1];
      end
      enable_crossing <= enable;
      mode_crossing   <= mode;
      if (injected) begin
        hold_left <= 5'(PATTERN_HOLD);
      end else if (hold_left != '0) begin
        hold_left <= hold_left - 1'b1;
      end
    end
  end

  assign injected = slot_start && tag_valid && enable_crossing && (mode_crossing || test_pulse);
  assign pattern_offset = word - word_of(REG_PATTERN_BASE);
  assign pattern_access = word >= word_of(
      REG_PATTERN_BASE
  ) && pattern_offset < word_t'(PAYLOAD_WORDS * PATTERN_ROW_WORDS) &&
      pattern_offset % word_t'(PATTERN_ROW_WORDS) < word_t'(LINKS);
  assign pattern_refused = enable || injected || hold_left != '0;

  pattern_write_refusal :
  assert property (@(posedge clk) disable iff (rst)
      !(answer_write && pattern_access) || error == pattern_refused)
  else $error("PATTERN write with error %0d, refusal rule gives %0d", error, pattern_refused);

  pattern_read_allowed :
  assert property (@(posedge clk) disable iff (rst) !(answer_read && pattern_access) || !error)
  else $error("PATTERN read refused");

  inject_state :
  assert property (@(posedge clk) disable iff (rst)
      inject_enable == enable && inject_mode == mode && inject_enable_seen == enable_crossing
      && inject_mode_seen == mode_crossing && inject_hold == hold_left)
  else $error("injection settings differ from the reference");

endmodule
