module il_mon_spy
  import il_pkg::*;
#(
    parameter  int unsigned LINKS   = FULL_LINKS,
    localparam int unsigned ROW_W   = $clog2(SPY_SLOTS * FRAME_WORDS),
    localparam int unsigned INDEX_W = 1
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic                              running,
    input  logic                              slot_start,
    input  logic                              test_pulse,
    input  logic                              link_error,
    input  logic [     LINKS-1:0][WORD_W-1:0] link_data,
    input  logic [ OUT_LINKS-1:0][WORD_W-1:0] obj_data,
    input  logic                              write,
    input  logic [   INDEX_W-1:0]             word,
    input  logic [APB_DATA_W-1:0]             write_data,
    input  logic [           1:0]             strobe,
    output logic [APB_DATA_W-1:0]             read_data,
    input  logic                              data_read,
    input  logic [     ROW_W-1:0]             data_row,
    output logic [ SPY_LINKS-1:0][WORD_W-1:0] data_word,
    output logic                              done_event,
    output logic                              write_enable,
    output logic [     ROW_W-1:0]             write_address
);

  localparam int unsigned ROWS = SPY_SLOTS * FRAME_WORDS;
  localparam int unsigned LINK_W = $clog2(LINKS);
  localparam int unsigned BASE_W = 8;
  localparam int unsigned BASES = 2 ** BASE_W;
  localparam int unsigned TRIGGER_W = 2;
  localparam int unsigned AGE_W = 2;
  localparam logic [AGE_W-1:0] SETTLED = 2'd2;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);
  localparam logic [INDEX_W-1:0] WORD_SPY_CTRL = 1'b0;
  localparam int unsigned CTRL_ARM = 0;
  localparam int unsigned CTRL_TRIGGER_LSB = 1;
  localparam int unsigned CTRL_SOURCE = 3;
  localparam int unsigned CTRL_BASE_LSB = 8;
  localparam int unsigned STATUS_ARMED = 0;
  localparam int unsigned STATUS_DONE = 1;

  typedef enum logic [TRIGGER_W-1:0] {
    TRIGGER_IMMEDIATE  = 2'd0,
    TRIGGER_TEST_PULSE = 2'd1,
    TRIGGER_LINK_ERROR = 2'd2,
    TRIGGER_NEVER      = 2'd3
  } trigger_e;

  typedef logic [SPY_LINKS-1:0][LINK_W-1:0] link_select_t;

  // The base is reduced by conditional subtraction of LINKS times a power of
  // two, so that no divider or constant table is built.
  function automatic logic [LINK_W-1:0] first_link(input logic [BASE_W-1:0] value);
    logic [BASE_W-1:0] rest;
    rest = value;
    for (int shift = BASE_W - 1; shift >= 0; shift--) begin
      if ((LINKS << shift) < BASES && rest >= BASE_W'(LINKS << shift)) begin
        rest = rest - BASE_W'(LINKS << shift);
      end
    end
    return LINK_W'(rest);
  endfunction

  trigger_e                                 trigger;
  logic                                     source_inputs;
  logic         [   BASE_W-1:0]             base;
  logic                                     armed;
  logic                                     done;
  logic                                     recording;
  logic                                     start_pending;
  logic         [    AGE_W-1:0]             age;
  logic                                     settled;
  logic                                     arm_write;
  logic                                     disarm_write;
  logic                                     record_start;
  logic                                     last_write;
  logic         [   LINK_W-1:0]             start_link;
  logic         [     LINK_W:0]             lane_link;
  link_select_t                             link_select;
  logic         [SPY_LINKS-1:0][WORD_W-1:0] capture;

  // settings
  assign arm_write = write && word == WORD_SPY_CTRL && strobe[0] && write_data[CTRL_ARM];
  assign disarm_write = write && word == WORD_SPY_CTRL && strobe[0] && !write_data[CTRL_ARM];

  always_ff @(posedge clk) begin
    if (rst) begin
      trigger <= TRIGGER_IMMEDIATE;
      source_inputs <= 1'b0;
      base <= '0;
    end else if (write && word == WORD_SPY_CTRL) begin
      if (strobe[0]) begin
        trigger <= trigger_e'(write_data[CTRL_TRIGGER_LSB+:TRIGGER_W]);
        source_inputs <= write_data[CTRL_SOURCE];
      end
      if (strobe[1]) begin
        base <= write_data[CTRL_BASE_LSB+:BASE_W];
      end
    end
  end

  // Events of the cycle that completes the arming write and of the one before
  // belong to the old arming, so triggers wait until the age reaches two.
  assign settled = age == SETTLED;

  always_ff @(posedge clk) begin
    if (rst || arm_write) begin
      age <= '0;
    end else if (!settled) begin
      age <= age + AGE_W'(1);
    end
  end

  // capture state
  assign record_start = slot_start && armed && !recording
      && ((trigger == TRIGGER_IMMEDIATE && settled) || start_pending);
  assign write_enable = running && armed && (recording || record_start);
  assign last_write = write_enable && write_address == LAST_ROW;

  always_ff @(posedge clk) begin
    if (rst) begin
      armed <= 1'b0;
      done <= 1'b0;
      recording <= 1'b0;
      start_pending <= 1'b0;
      write_address <= '0;
    end else if (arm_write || disarm_write) begin
      armed <= arm_write;
      done <= done && !arm_write;
      recording <= 1'b0;
      start_pending <= 1'b0;
      write_address <= '0;
    end else if (last_write) begin
      armed <= 1'b0;
      done <= 1'b1;
      recording <= 1'b0;
      write_address <= '0;
    end else if (armed) begin
      if (record_start) begin
        recording <= 1'b1;
        start_pending <= 1'b0;
      end else if (!recording && settled && !start_pending) begin
        start_pending <= (trigger == TRIGGER_TEST_PULSE && test_pulse)
            || (trigger == TRIGGER_LINK_ERROR && link_error);
      end
      if (write_enable) begin
        write_address <= write_address + ROW_W'(1);
      end
    end
  end

  assign done_event = last_write && !arm_write && !disarm_write;

  // port words, one cycle ahead of the phase they are written at
  assign start_link = first_link(base);

  always_comb begin
    for (int lane = 0; lane < SPY_LINKS; lane++) begin
      lane_link = (LINK_W + 1)'(start_link) + (LINK_W + 1)'(lane);
      link_select[lane] = lane_link >= (LINK_W + 1)'(LINKS) ?
          LINK_W'(lane_link - (LINK_W + 1)'(LINKS)) : LINK_W'(lane_link);
    end
  end

  always_ff @(posedge clk) begin
    if (armed) begin
      for (int lane = 0; lane < SPY_LINKS; lane++) begin
        capture[lane] <= source_inputs ? link_data[link_select[lane]] : obj_data[lane];
      end
    end
  end

  il_ram_1r1w #(
      .WIDTH(SPY_LINKS * WORD_W),
      .DEPTH(ROWS)
  ) u_buffer (
      .clk          (clk),
      .rst          (rst),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (capture),
      .read_enable  (data_read),
      .read_address (data_row),
      .read_data    (data_word)
  );

  // register read
  always_comb begin
    read_data = '0;
    if (word == WORD_SPY_CTRL) begin
      read_data[CTRL_ARM] = armed;
      read_data[CTRL_TRIGGER_LSB+:TRIGGER_W] = trigger;
      read_data[CTRL_SOURCE] = source_inputs;
      read_data[CTRL_BASE_LSB+:BASE_W] = base;
    end else begin
      read_data[STATUS_ARMED] = armed;
      read_data[STATUS_DONE]  = done;
    end
  end

endmodule
