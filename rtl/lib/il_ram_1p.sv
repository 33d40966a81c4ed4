module il_ram_1p #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    // read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  rst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  enable,
    input  logic                  write_enable,
    input  logic [ADDR_WIDTH-1:0] address,
    input  logic [     WIDTH-1:0] write_data,
    output logic [     WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] mem     [DEPTH];
  logic             ram_clk;

  // the array clock runs only on an access
  il_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(1'b0),
      .gated_clk  (ram_clk)
  );

  // a write leaves read data unchanged
  always_ff @(posedge ram_clk) begin
    if (enable) begin
      if (write_enable) begin
        mem[address] <= write_data;
      end else begin
        read_data <= mem[address];
      end
    end
  end

endmodule
