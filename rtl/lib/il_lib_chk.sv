module il_lib_chk #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned ADDR_WIDTH = 4,
    parameter int unsigned WIDTH = 1
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  enable,
    input logic [ADDR_WIDTH-1:0] address,
    input logic                  read,
    input logic [     WIDTH-1:0] read_data
);

  address_known :
  assert property (@(posedge clk) disable iff (rst) enable |-> !$isunknown(address))
  else $error("address has unknown bits while enabled");

  // a power-of-two depth has no address out of range
  if (DEPTH < 2 ** ADDR_WIDTH) begin : g_range
    address_in_range :
    assert property (@(posedge clk) disable iff (rst) enable |-> address < ADDR_WIDTH'(DEPTH))
    else $error("address %0d is out of range for depth %0d", address, DEPTH);
  end

  // the array clock is gated, so read data must hold by itself between reads
  read_data_held :
  assert property (@(posedge clk) disable iff (rst) !read |=> $stable(read_data))
  else $error("read data changed without a read");

endmodule

bind il_ram_1p il_lib_chk #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .WIDTH     (WIDTH)
) u_lib_chk (
    .clk      (clk),
    .rst      (rst),
    .enable   (enable),
    .address  (address),
    .read     (enable && !write_enable),
    .read_data(read_data)
);

// the write side has no read data, so its hold check is left vacuous
bind il_ram_1r1w il_lib_chk #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_write_chk (
    .clk      (clk),
    .rst      (rst),
    .enable   (write_enable),
    .address  (write_address),
    .read     (1'b1),
    .read_data(1'b0)
);

bind il_ram_1r1w il_lib_chk #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .WIDTH     (WIDTH)
) u_read_chk (
    .clk      (clk),
    .rst      (rst),
    .enable   (read_enable),
    .address  (read_address),
    .read     (read_enable),
    .read_data(read_data)
);
