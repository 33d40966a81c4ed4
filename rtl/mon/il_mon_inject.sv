module il_mon_inject
  import il_pkg::*;
#(
    parameter  int unsigned LINKS   = FULL_LINKS,
    localparam int unsigned LINK_W  = $clog2(FULL_LINKS),
    localparam int unsigned INDEX_W = 2
) (
    input  logic                                clk,
    input  logic                                rst,
    input  logic                                running,
    input  logic [     PHASE_W-1:0]             phase,
    input  logic                                slot_start,
    input  logic                                tag_valid,
    input  logic                                test_pulse,
    input  logic                                pattern_read,
    input  logic [WORD_INDEX_W-1:0]             pattern_row,
    output logic [       LINKS-1:0][WORD_W-1:0] pattern,
    output logic [       LINKS-1:0]             select,
    input  logic                                control_write,
    input  logic [     INDEX_W-1:0]             control_word,
    input  logic                                pattern_write,
    input  logic [WORD_INDEX_W-1:0]             word_row,
    input  logic [      LINK_W-1:0]             word_link,
    input  logic [  APB_DATA_W-1:0]             write_data,
    input  logic [APB_DATA_W/8-1:0]             strobe,
    output logic [  APB_DATA_W-1:0]             control_read_data,
    output logic [  APB_DATA_W-1:0]             pattern_read_data,
    output logic                                refuse
);

  localparam int unsigned SELECT_WORDS = (FULL_LINKS + APB_DATA_W - 1) / APB_DATA_W;
  localparam int unsigned BYTES = APB_DATA_W / 8;
  // pattern writes stay refused up to t(N) + 28 after the slot start of an
  // injected crossing N, which is seen at t(N) + 1
  localparam int unsigned HOLD_CYCLES = 26;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);
  localparam logic [INDEX_W-1:0] WORD_INJECT_CTRL = '0;
  localparam logic [INDEX_W-1:0] WORD_INJECT_SELECT = INDEX_W'(1);
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_MODE = 1;
  localparam logic [PHASE_W-1:0] RELEASE_PHASE = PHASE_W'(PHASES - 2);

  logic                                                       enable;
  logic                                                       mode;
  logic [                  LINKS-1:0]                         link_select;
  logic [SELECT_WORDS*APB_DATA_W-1:0]                         select_word;
  logic                                                       settings_written;
  logic                                                       enable_seen;
  logic                                                       mode_seen;
  logic [                  LINKS-1:0]                         select_seen;
  logic                                                       injected_now;
  logic [                  LINKS-1:0]                         select_current;
  logic [                  LINKS-1:0]                         select_pending;
  logic [                  LINKS-1:0]                         select_released;
  logic [                 HOLD_W-1:0]                         hold;
  logic [          PAYLOAD_WORDS-1:0][ LINKS-1:0][WORD_W-1:0] pattern_word;
  logic [                  LINKS-1:0][WORD_W-1:0]             pattern_out;

  // settings
  always_ff @(posedge clk) begin
    if (rst) begin
      enable <= 1'b0;
      mode   <= 1'b0;
    end else if (control_write && control_word == WORD_INJECT_CTRL && strobe[0]) begin
      enable <= write_data[CTRL_ENABLE];
      mode   <= write_data[CTRL_MODE];
    end
  end

  for (genvar link = 0; link < LINKS; link++) begin : g_select
    localparam int unsigned WORD = link / APB_DATA_W;
    localparam int unsigned BIT = link % APB_DATA_W;

    always_ff @(posedge clk) begin
      if (rst) begin
        link_select[link] <= 1'b0;
      end else if (control_write && control_word == WORD_INJECT_SELECT + INDEX_W'(WORD)
                   && strobe[BIT/8]) begin
        link_select[link] <= write_data[BIT];
      end
    end
  end

  assign select_word = (SELECT_WORDS * APB_DATA_W)'(link_select);

  // A crossing takes the settings of the cycle before its slot start, which is
  // its phase 0 at the port, so a write completing in that cycle still applies.
  always_ff @(posedge clk) begin
    if (rst) begin
      settings_written <= 1'b0;
      enable_seen <= 1'b0;
      mode_seen <= 1'b0;
      select_seen <= '0;
    end else begin
      settings_written <= control_write;
      if (settings_written) begin
        enable_seen <= enable;
        mode_seen   <= mode;
        select_seen <= link_select;
      end
    end
  end

  // crossing latch, handed on at the next slot start
  assign injected_now = slot_start && tag_valid && enable_seen && (mode_seen || test_pulse);

  always_ff @(posedge clk) begin
    if (rst) begin
      select_current <= '0;
      select_pending <= '0;
    end else if (slot_start) begin
      select_current <= injected_now ? select_seen : '0;
      select_pending <= select_current;
    end
  end

  // The selection of crossing N is presented from t(N) + 18 to t(N) + 26, from
  // its row 0 request to its last released beat, so it changes at phase 7.
  always_ff @(posedge clk) begin
    if (rst) begin
      select_released <= '0;
    end else if (running && phase == RELEASE_PHASE) begin
      select_released <= select_pending;
    end
  end

  assign select = select_released;

  // pattern writes are refused while a crossing may still read the rows
  always_ff @(posedge clk) begin
    if (rst) begin
      hold <= '0;
    end else if (injected_now) begin
      hold <= HOLD_W'(HOLD_CYCLES);
    end else if (hold != '0) begin
      hold <= hold - HOLD_W'(1);
    end
  end

  // Refuse on enable_seen in place of injected_now, which follows the slot
  // ports. An injected crossing needs enable_seen, and enable_seen differs from
  // enable only in the cycle after an INJECT_CTRL write, in which no access
  // can take a write, so the bus sees the same refusals.
  assign refuse = enable || enable_seen || hold != '0;

  // pattern rows, loaded only by register writes
  // The rows take their clock from a gate of their own, open only for a reset
  // or a pattern write, so that the byte gates synthesis inserts below it see
  // no clock between writes.
  logic pattern_clock_enable;
  logic pattern_clk;

  assign pattern_clock_enable = rst || pattern_write;

  il_clock_gate u_pattern_gate (
      .clk        (clk),
      .enable     (pattern_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (pattern_clk)
  );

  for (genvar row = 0; row < PAYLOAD_WORDS; row++) begin : g_row
    for (genvar link = 0; link < LINKS; link++) begin : g_link
      for (genvar lane = 0; lane < BYTES; lane++) begin : g_lane
        always_ff @(posedge pattern_clk) begin
          if (rst) begin
            pattern_word[row][link][8*lane+:8] <= '0;
          end else if (pattern_write && word_row == WORD_INDEX_W'(row)
                       && word_link == LINK_W'(link) && strobe[lane]) begin
            pattern_word[row][link][8*lane+:8] <= write_data[8*lane+:8];
          end
        end
      end
    end
  end

  // One row per payload beat of an injected crossing. The row is reset,
  // because the link receivers test it for nonzero towers behind the selection.
  always_ff @(posedge clk) begin
    if (rst) begin
      pattern_out <= '0;
    end else if (pattern_read && select_released != '0) begin
      pattern_out <= pattern_word[pattern_row];
    end
  end

  assign pattern = pattern_out;

  // register read
  always_comb begin
    control_read_data = '0;
    if (control_word == WORD_INJECT_CTRL) begin
      control_read_data[CTRL_ENABLE] = enable;
      control_read_data[CTRL_MODE]   = mode;
    end else begin
      for (int word = 0; word < SELECT_WORDS; word++) begin
        if (control_word == WORD_INJECT_SELECT + INDEX_W'(word)) begin
          control_read_data = select_word[APB_DATA_W*word+:APB_DATA_W];
        end
      end
    end
  end

  always_comb begin
    pattern_read_data = '0;
    for (int row = 0; row < PAYLOAD_WORDS; row++) begin
      for (int link = 0; link < LINKS; link++) begin
        if (word_row == WORD_INDEX_W'(row) && word_link == LINK_W'(link)) begin
          pattern_read_data = pattern_word[row][link];
        end
      end
    end
  end

endmodule
