module il_ro_buf_regs
  import il_pkg::*;
#(
    parameter  int unsigned DERAND_EVENTS = 16,
    localparam int unsigned OCCUPANCY_W   = 8
) (
    input  logic                              clk,
    input  logic                              rst,
           il_reg_if.target                   bus,
    input  logic            [OCCUPANCY_W-1:0] occupancy,
    input  logic                              accepted,
    input  logic                              dropped,
    input  logic                              window_error,
    input  logic                              throttle_slot,
    output logic            [            7:0] high_mark_q,
    output logic            [            7:0] low_mark_q
);

  localparam int unsigned ADDRESS_WORD_W = APB_ADDR_W - 2;
  localparam int unsigned HIGH_MARK = 3 * DERAND_EVENTS;
  localparam int unsigned LOW_MARK = 2 * DERAND_EVENTS;
  localparam logic [7:0] HIGH_MARK_RESET = 8'(HIGH_MARK);
  localparam logic [7:0] LOW_MARK_RESET = 8'(LOW_MARK);
  localparam int unsigned HIGH_BYTE = 0;
  localparam int unsigned LOW_BYTE = 2;

  typedef logic [ADDRESS_WORD_W-1:0] word_t;
  typedef logic [RO_COUNT_W-1:0] counter_t;

  localparam word_t ADDRESS_WORD_WATERMARK = REG_RO_WATERMARK[APB_ADDR_W-1:2];
  localparam word_t WORD_OCCUPANCY = REG_RO_OCCUPANCY[APB_ADDR_W-1:2];
  localparam word_t WORD_ACCEPT_COUNT = REG_RO_ACCEPT_COUNT[APB_ADDR_W-1:2];
  localparam word_t WORD_DROP_COUNT = REG_RO_DROP_COUNT[APB_ADDR_W-1:2];
  localparam word_t ADDRESS_WORD_WINDOW_ERROR_COUNT = REG_RO_WINDOW_ERROR_COUNT[APB_ADDR_W-1:2];
  localparam word_t WORD_THROTTLE_COUNT = REG_RO_THROTTLE_COUNT[APB_ADDR_W-1:2];

  word_t word;
  logic write;
  logic known;
  logic [7:0] high_mark;
  logic [7:0] low_mark;
  logic marks_written;
  counter_t accept_count;
  counter_t drop_count;
  counter_t window_error_count;
  counter_t throttle_count;

  // an increment meeting a clearing write is kept, so the counter reads 1
  function automatic counter_t count_next(input counter_t value, input logic clear,
                                          input logic increment);
    if (clear) begin
      return counter_t'(increment);
    end
    if (increment && value != '1) begin
      return value + 1'b1;
    end
    return value;
  endfunction

  // the reset marks fit the 8-bit fields
  if (HIGH_MARK > 255 || LOW_MARK > 255) begin : g_marks_checked
    $error("reset marks %0d and %0d do not fit 8 bits", HIGH_MARK, LOW_MARK);
  end

  assign word = bus.address[APB_ADDR_W-1:2];
  assign write = bus.request && bus.write;
  assign bus.ready = 1'b1;

  // decode
  always_comb begin
    known = 1'b1;
    bus.read_data = '0;
    case (word)
      ADDRESS_WORD_WATERMARK: begin
        bus.read_data[8*HIGH_BYTE+:8] = high_mark;
        bus.read_data[8*LOW_BYTE+:8]  = low_mark;
      end
      WORD_OCCUPANCY: bus.read_data[OCCUPANCY_W-1:0] = occupancy;
      WORD_ACCEPT_COUNT: bus.read_data = accept_count;
      WORD_DROP_COUNT: bus.read_data = drop_count;
      ADDRESS_WORD_WINDOW_ERROR_COUNT: bus.read_data = window_error_count;
      WORD_THROTTLE_COUNT: bus.read_data = throttle_count;
      default: known = 1'b0;
    endcase
  end

  assign bus.error = !known || (bus.write && word == WORD_OCCUPANCY);

  // registers
  always_ff @(posedge clk) begin
    if (rst) begin
      high_mark <= HIGH_MARK_RESET;
      low_mark <= LOW_MARK_RESET;
      accept_count <= '0;
      drop_count <= '0;
      window_error_count <= '0;
      throttle_count <= '0;
    end else begin
      if (write && word == ADDRESS_WORD_WATERMARK) begin
        if (bus.strobe[HIGH_BYTE]) begin
          high_mark <= bus.write_data[8*HIGH_BYTE+:8];
        end
        if (bus.strobe[LOW_BYTE]) begin
          low_mark <= bus.write_data[8*LOW_BYTE+:8];
        end
      end
      accept_count <= count_next(accept_count, write && word == WORD_ACCEPT_COUNT, accepted);
      drop_count <= count_next(drop_count, write && word == WORD_DROP_COUNT, dropped);
      window_error_count <= count_next(
          window_error_count, write && word == ADDRESS_WORD_WINDOW_ERROR_COUNT, window_error
      );
      throttle_count <= count_next(
          throttle_count, write && word == WORD_THROTTLE_COUNT, throttle_slot
      );
    end
  end

  // Pass the marks to the throttle compare one cycle after the write. The
  // write is taken in the request cycle, one before the access completes,
  // and the marks must not reach the occupancy of the completing cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      marks_written <= 1'b0;
    end else begin
      marks_written <= write && word == ADDRESS_WORD_WATERMARK;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      high_mark_q <= HIGH_MARK_RESET;
      low_mark_q  <= LOW_MARK_RESET;
    end else if (marks_written) begin
      high_mark_q <= high_mark;
      low_mark_q  <= low_mark;
    end
  end

  // interrupt causes
  always_comb begin
    bus.irq_event = '0;
    bus.irq_event[IRQ_DERAND_OVERFLOW] = dropped;
    bus.irq_event[IRQ_WINDOW_ERROR] = window_error;
  end

endmodule
