module il_ram_1r1w #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter bit RESET_READ = 1'b0,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    // read by the bound checker only, unless RESET_READ is set
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  rst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  write_enable,
    input  logic [ADDR_WIDTH-1:0] write_address,
    input  logic [     WIDTH-1:0] write_data,
    input  logic                  read_enable,
    input  logic [ADDR_WIDTH-1:0] read_address,
    output logic [     WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] mem        [DEPTH];
  logic             ram_clk;
  logic             read_reset;

  // A reset read data register is for arrays kept in flip-flops only, as no
  // macro has one. It keeps the start value of the output off the logic that
  // reads it behind a valid flag.
  assign read_reset = RESET_READ && rst;

  // the array clock runs only on an access
  il_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (write_enable || read_enable || read_reset),
      .test_enable(1'b0),
      .gated_clk  (ram_clk)
  );

  // a read of the address being written returns the old word
  always_ff @(posedge ram_clk) begin
    if (write_enable) begin
      mem[write_address] <= write_data;
    end
    if (read_reset) begin
      read_data <= '0;
    end else if (read_enable) begin
      read_data <= mem[read_address];
    end
  end

endmodule
