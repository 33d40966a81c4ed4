module il_lib_chk #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned ADDR_WIDTH = 4
) (
    input logic                  clk,
    input logic                  enable,
    input logic [ADDR_WIDTH-1:0] address
);

  address_known :
  assert property (@(posedge clk) enable |-> !$isunknown(address))
  else $error("address has unknown bits while enabled");

  // a power-of-two depth has no address out of range
  if (DEPTH < 2 ** ADDR_WIDTH) begin : g_range
    address_in_range :
    assert property (@(posedge clk) enable |-> address < ADDR_WIDTH'(DEPTH))
    else $error("address %0d is out of range for depth %0d", address, DEPTH);
  end

endmodule

bind il_ram_1p il_lib_chk #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_lib_chk (
    .clk    (clk),
    .enable (enable),
    .address(address)
);

bind il_ram_1r1w il_lib_chk #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_write_chk (
    .clk    (clk),
    .enable (write_enable),
    .address(write_address)
);

bind il_ram_1r1w il_lib_chk #(
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_read_chk (
    .clk    (clk),
    .enable (read_enable),
    .address(read_address)
);
