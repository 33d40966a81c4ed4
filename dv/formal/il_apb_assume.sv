module il_apb_assume
  import il_pkg::*;
(
    input logic                    clk,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic                    pready
);

  // a setup phase or an access phase still waiting for pready
  logic                    hold_q = 1'b0;
  logic                    write_q;
  logic [  APB_ADDR_W-1:0] address_q;
  logic [  APB_DATA_W-1:0] data_q;
  logic [APB_DATA_W/8-1:0] strobe_q;

  always_ff @(posedge clk) begin
    hold_q <= psel && !(penable && pready);
    write_q <= pwrite;
    address_q <= paddr;
    data_q <= pwdata;
    strobe_q <= pstrb;
  end

  always_comb begin
    if (hold_q) begin
      assume (psel && penable && pwrite == write_q && paddr == address_q && pwdata == data_q &&
              pstrb == strobe_q);
    end else begin
      assume (!penable);
    end
  end

endmodule
