// Simulation models of the platform cells that have none usable here. The
// fakeram models write like the platform models and drive X after a clock
// without ce_in, so a mapping that passes on stale macro data fails in
// simulation. The platform model of the register file has the pins of a
// one-port macro, so its model here follows the Liberty pins. It writes the
// bits whose wmask_in bit is set, returns the old word when the address being
// written is read, and drives X after a read clock without ren_in. The Liberty
// file gives the clock gate as a state table, which Yosys cannot turn into a
// model. With GATE_RANDOM_START set to the scope of the gate-level testbench,
// every macro word and output register starts from a value drawn there.
module fakeram7_256x256 (
    output reg [255:0] rd_out,
    input      [  7:0] addr_in,
    input              we_in,
    input      [255:0] wd_in,
    input              clk,
    input              ce_in
);

  reg [255:0] mem[256];

`ifdef GATE_RANDOM_START
  initial begin
    for (int word = 0; word < 256; word++) mem[word] = `GATE_RANDOM_START.start_value();
    @(`GATE_RANDOM_START.random_start) rd_out = `GATE_RANDOM_START.start_value();
  end
`endif

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_256x34 (
    output reg [33:0] rd_out,
    input      [ 7:0] addr_in,
    input             we_in,
    input      [33:0] wd_in,
    input             clk,
    input             ce_in
);

  reg [33:0] mem[256];

`ifdef GATE_RANDOM_START
  initial begin
    for (int word = 0; word < 256; word++) mem[word] = `GATE_RANDOM_START.start_value();
    @(`GATE_RANDOM_START.random_start) rd_out = `GATE_RANDOM_START.start_value();
  end
`endif

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_2048x39 (
    output reg [38:0] rd_out,
    input      [10:0] addr_in,
    input             we_in,
    input      [38:0] wd_in,
    input             clk,
    input             ce_in
);

  reg [38:0] mem[2048];

`ifdef GATE_RANDOM_START
  initial begin
    for (int word = 0; word < 2048; word++) mem[word] = `GATE_RANDOM_START.start_value();
    @(`GATE_RANDOM_START.random_start) rd_out = `GATE_RANDOM_START.start_value();
  end
`endif

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeregfile_128x64 (
    output reg [63:0] rdata_out,
    input      [ 6:0] raddr_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             wen_in,
    input             ren_in,
    input             wclk,
    input             rclk
);

  reg [63:0] mem[128];

`ifdef GATE_RANDOM_START
  initial begin
    for (int word = 0; word < 128; word++) mem[word] = `GATE_RANDOM_START.start_value();
    @(`GATE_RANDOM_START.random_start) rdata_out = `GATE_RANDOM_START.start_value();
  end
`endif

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end

endmodule

module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);

  reg enable_latched;

  always @(CLK or ENA or SE) begin
    if (!CLK) enable_latched = ENA || SE;
  end

  assign GCLK = CLK && enable_latched;

endmodule
