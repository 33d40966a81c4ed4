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

  typedef struct packed {
    logic watermark;
    logic occupancy;
    logic accept_count;
    logic drop_count;
    logic window_error_count;
    logic throttle_count;
  } select_t;

  word_t word;
  logic access_start;
  logic pending;
  select_t select_next;
  select_t select;
  logic known;
  logic access_error;
  logic access_write;
  logic write_done;
  logic [7:0] high_mark;
  logic [7:0] low_mark;
  logic marks_written;
  counter_t accept_count;
  counter_t drop_count;
  counter_t window_error_count;
  counter_t throttle_count;
  logic dropped_q;
  logic window_error_q;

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

  // Take every access in two request cycles, so that no path runs from an
  // input port to the answer. The first registers the decode, and the second
  // answers and takes a write, one cycle before the access completes.
  assign word = bus.address[APB_ADDR_W-1:2];
  assign access_start = bus.request && !pending;

  // decode
  always_comb begin
    select_next = '0;
    known = 1'b1;
    case (word)
      ADDRESS_WORD_WATERMARK: select_next.watermark = 1'b1;
      WORD_OCCUPANCY: select_next.occupancy = 1'b1;
      WORD_ACCEPT_COUNT: select_next.accept_count = 1'b1;
      WORD_DROP_COUNT: select_next.drop_count = 1'b1;
      ADDRESS_WORD_WINDOW_ERROR_COUNT: select_next.window_error_count = 1'b1;
      WORD_THROTTLE_COUNT: select_next.throttle_count = 1'b1;
      default: known = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= 1'b0;
      select <= '0;
      access_error <= 1'b0;
      access_write <= 1'b0;
    end else begin
      pending <= access_start;
      select <= access_start ? select_next : '0;
      access_error <= access_start && (!known || (bus.write && word == WORD_OCCUPANCY));
      access_write <= access_start && bus.write;
    end
  end

  assign write_done = pending && access_write;

  // answer
  assign bus.ready  = pending;
  assign bus.error  = access_error;

  always_comb begin
    bus.read_data = '0;
    if (select.watermark) begin
      bus.read_data[8*HIGH_BYTE+:8] = high_mark;
      bus.read_data[8*LOW_BYTE+:8]  = low_mark;
    end
    if (select.occupancy) begin
      bus.read_data[OCCUPANCY_W-1:0] = occupancy;
    end
    if (select.accept_count) begin
      bus.read_data = accept_count;
    end
    if (select.drop_count) begin
      bus.read_data = drop_count;
    end
    if (select.window_error_count) begin
      bus.read_data = window_error_count;
    end
    if (select.throttle_count) begin
      bus.read_data = throttle_count;
    end
  end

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
      if (write_done && select.watermark) begin
        if (bus.strobe[HIGH_BYTE]) begin
          high_mark <= bus.write_data[8*HIGH_BYTE+:8];
        end
        if (bus.strobe[LOW_BYTE]) begin
          low_mark <= bus.write_data[8*LOW_BYTE+:8];
        end
      end
      accept_count <= count_next(accept_count, write_done && select.accept_count, accepted);
      drop_count <= count_next(drop_count, write_done && select.drop_count, dropped);
      window_error_count <= count_next(
          window_error_count, write_done && select.window_error_count, window_error
      );
      throttle_count <= count_next(
          throttle_count, write_done && select.throttle_count, throttle_slot
      );
    end
  end

  // Pass the marks to the throttle compare one cycle after the write. The
  // write is taken in the cycle before the access completes, and the marks
  // must not reach the occupancy of the completing cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      marks_written <= 1'b0;
    end else begin
      marks_written <= write_done && select.watermark;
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

  // Register the interrupt causes, as a drop and a window error follow the
  // accept and the tag of the same cycle and must not reach the port. The
  // causes then set IRQ_STATUS at t(s) + 3, inside their window.
  always_ff @(posedge clk) begin
    if (rst) begin
      dropped_q <= 1'b0;
      window_error_q <= 1'b0;
    end else begin
      dropped_q <= dropped;
      window_error_q <= window_error;
    end
  end

  always_comb begin
    bus.irq_event = '0;
    bus.irq_event[IRQ_DERAND_OVERFLOW] = dropped_q;
    bus.irq_event[IRQ_WINDOW_ERROR] = window_error_q;
  end

endmodule
