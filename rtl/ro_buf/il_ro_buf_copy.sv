module il_ro_buf_copy
  import il_pkg::*;
  import il_ro_buf_pkg::*;
#(
    parameter int unsigned ROW_W = 1024,
    parameter int unsigned PIPE_DEPTH = 512,
    parameter int unsigned DERAND_EVENTS = 16,
    localparam int unsigned PIPE_ADDR_W = $clog2(PIPE_DEPTH * PIPE_ROWS),
    localparam int unsigned DERAND_ADDR_W = $clog2(4 * DERAND_EVENTS * PIPE_ROWS)
) (
    input  logic                          clk,
    input  logic                          rst,
    input  logic                          job_valid,
    // only the slot index modulo the depth addresses a row
    /* verilator lint_off UNUSEDSIGNAL */
    input  copy_job_t                     job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          job_pop,
    output logic                          read_request,
    output logic      [  PIPE_ADDR_W-1:0] read_address,
    input  logic                          read_grant,
    input  logic                          read_valid,
    input  logic      [        ROW_W-1:0] read_codes,
    input  logic      [   SIDE_ROW_W-1:0] read_side,
    output logic                          write_enable,
    output logic      [DERAND_ADDR_W-1:0] write_address,
    output logic      [        ROW_W-1:0] write_codes,
    output logic      [   SIDE_ROW_W-1:0] write_side,
    output logic                          copied
);

  localparam int unsigned SLOT_W = $clog2(PIPE_DEPTH);
  localparam int unsigned ROW_INDEX_W = $clog2(PIPE_ROWS);
  localparam int unsigned CROSSING_W = DERAND_ADDR_W - ROW_INDEX_W;
  localparam logic [ROW_INDEX_W-1:0] LAST_ROW = ROW_INDEX_W'(PIPE_ROWS - 1);

  logic [WINDOW_W-1:0] offset;
  logic [ROW_INDEX_W-1:0] row;
  logic [SLOT_W-1:0] window_slot;
  logic last_read;
  logic [ROW_INDEX_W-1:0] read_row;
  logic [ROW_INDEX_W-1:0] data_row;
  logic data_valid;
  logic [CROSSING_W-1:0] crossing;

  // read side, one row per free pipeline cycle
  assign window_slot = job.first_slot[SLOT_W-1:0] + SLOT_W'(offset);
  assign read_request = job_valid;
  assign read_address = {window_slot, row};
  assign last_read = row == LAST_ROW && offset == job.window - 1'b1;
  assign job_pop = read_grant && last_read;

  always_ff @(posedge clk) begin
    if (rst) begin
      offset <= '0;
      row <= '0;
    end else if (read_grant) begin
      row <= row + 1'b1;
      if (last_read) begin
        offset <= '0;
      end else if (row == LAST_ROW) begin
        offset <= offset + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_grant) begin
      read_row <= row;
    end
  end

  // one register stage between the two arrays
  always_ff @(posedge clk) begin
    if (rst) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= read_valid;
    end
  end

  // the row is reset, because the copied compare feeds both crossing counters
  always_ff @(posedge clk) begin
    if (rst) begin
      data_row <= '0;
    end else if (read_valid) begin
      data_row <= read_row;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      write_codes <= read_codes;
      write_side  <= read_side;
    end
  end

  // write side, never held off
  assign write_enable = data_valid;
  assign write_address = {crossing, data_row};
  assign copied = data_valid && data_row == LAST_ROW;

  always_ff @(posedge clk) begin
    if (rst) begin
      crossing <= '0;
    end else if (copied) begin
      crossing <= crossing + 1'b1;
    end
  end

endmodule
