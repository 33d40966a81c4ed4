module il_ro_buf_derand
  import il_pkg::*;
  import il_ro_buf_pkg::*;
#(
    parameter int unsigned ROW_W = 1024,
    parameter int unsigned DERAND_EVENTS = 16,
    localparam int unsigned DEPTH = 4 * DERAND_EVENTS * PIPE_ROWS,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  write_enable,
    input  logic [    ADDR_W-1:0] write_address,
    input  logic [     ROW_W-1:0] write_codes,
    input  logic [SIDE_ROW_W-1:0] write_side,
    input  logic                  read_request,
    input  logic [    ADDR_W-1:0] read_address,
    output logic                  read_grant,
    output logic                  read_valid,
    output logic [     ROW_W-1:0] read_codes,
    output logic [SIDE_ROW_W-1:0] read_side
);

  logic              enable;
  logic [ADDR_W-1:0] address;

  // copy writes come first, because the pipeline row behind them can be overwritten
  assign read_grant = read_request && !write_enable;
  assign enable = write_enable || read_grant;
  assign address = write_enable ? write_address : read_address;

  il_ram_1p #(
      .WIDTH(ROW_W),
      .DEPTH(DEPTH)
  ) u_codes (
      .clk         (clk),
      .rst         (rst),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_codes),
      .read_data   (read_codes)
  );

  il_ram_1p #(
      .WIDTH(SIDE_ROW_W),
      .DEPTH(DEPTH)
  ) u_side (
      .clk         (clk),
      .rst         (rst),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_side),
      .read_data   (read_side)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= read_grant;
    end
  end

endmodule
