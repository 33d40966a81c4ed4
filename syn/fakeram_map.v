// The macro drives rd_out from every enabled cycle, while a mapped port must
// hold its read data through writes and idle cycles. Each macro therefore
// gets a register that keeps the last read word, and ce_in is raised only for
// an access.
module il_fakeram_port #(
    parameter WIDTH = 256
) (
    input              clk,
    input              read_enable,
    input  [WIDTH-1:0] macro_data,
    output [WIDTH-1:0] read_data
);

  wire             read_last;
  wire [WIDTH-1:0] held;

  \$dff #(
      .WIDTH(1),
      .CLK_POLARITY(1'b1)
  ) read_register (
      .CLK(clk),
      .D  (read_enable),
      .Q  (read_last)
  );

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(1'b1)
  ) hold_register (
      .CLK(clk),
      .D  (read_data),
      .Q  (held)
  );

  assign read_data = read_last ? macro_data : held;

endmodule

module \$__IL_FAKERAM7_256X256_ (
    input          PORT_A_CLK,
    input          PORT_A_RD_EN,
    input          PORT_A_WR_EN,
    input  [  7:0] PORT_A_ADDR,
    input  [255:0] PORT_A_WR_DATA,
    output [255:0] PORT_A_RD_DATA
);

  wire [255:0] macro_data;

  fakeram7_256x256 _TECHMAP_REPLACE_ (
      .clk    (PORT_A_CLK),
      .ce_in  (PORT_A_RD_EN | PORT_A_WR_EN),
      .we_in  (PORT_A_WR_EN),
      .addr_in(PORT_A_ADDR),
      .wd_in  (PORT_A_WR_DATA),
      .rd_out (macro_data)
  );

  il_fakeram_port #(
      .WIDTH(256)
  ) port (
      .clk        (PORT_A_CLK),
      .read_enable(PORT_A_RD_EN),
      .macro_data (macro_data),
      .read_data  (PORT_A_RD_DATA)
  );

endmodule

module \$__IL_FAKERAM7_256X34_ (
    input         PORT_A_CLK,
    input         PORT_A_RD_EN,
    input         PORT_A_WR_EN,
    input  [ 7:0] PORT_A_ADDR,
    input  [33:0] PORT_A_WR_DATA,
    output [33:0] PORT_A_RD_DATA
);

  wire [33:0] macro_data;

  fakeram7_256x34 _TECHMAP_REPLACE_ (
      .clk    (PORT_A_CLK),
      .ce_in  (PORT_A_RD_EN | PORT_A_WR_EN),
      .we_in  (PORT_A_WR_EN),
      .addr_in(PORT_A_ADDR),
      .wd_in  (PORT_A_WR_DATA),
      .rd_out (macro_data)
  );

  il_fakeram_port #(
      .WIDTH(34)
  ) port (
      .clk        (PORT_A_CLK),
      .read_enable(PORT_A_RD_EN),
      .macro_data (macro_data),
      .read_data  (PORT_A_RD_DATA)
  );

endmodule

module \$__IL_FAKERAM7_2048X39_ (
    input         PORT_A_CLK,
    input         PORT_A_RD_EN,
    input         PORT_A_WR_EN,
    input  [10:0] PORT_A_ADDR,
    input  [38:0] PORT_A_WR_DATA,
    output [38:0] PORT_A_RD_DATA
);

  wire [38:0] macro_data;

  fakeram7_2048x39 _TECHMAP_REPLACE_ (
      .clk    (PORT_A_CLK),
      .ce_in  (PORT_A_RD_EN | PORT_A_WR_EN),
      .we_in  (PORT_A_WR_EN),
      .addr_in(PORT_A_ADDR),
      .wd_in  (PORT_A_WR_DATA),
      .rd_out (macro_data)
  );

  il_fakeram_port #(
      .WIDTH(39)
  ) port (
      .clk        (PORT_A_CLK),
      .read_enable(PORT_A_RD_EN),
      .macro_data (macro_data),
      .read_data  (PORT_A_RD_DATA)
  );

endmodule

// The register file is read on a clock gated by the read enable, so that its
// read data holds between reads as the port requires. Its behaviour on a read
// clock without ren_in is not given by the platform.
module \$__IL_FAKEREGFILE_128X64_ (
    input         PORT_W_CLK,
    input         PORT_W_WR_EN,
    input  [ 6:0] PORT_W_ADDR,
    input  [63:0] PORT_W_WR_DATA,
    input         PORT_R_CLK,
    input         PORT_R_RD_EN,
    input  [ 6:0] PORT_R_ADDR,
    output [63:0] PORT_R_RD_DATA
);

  wire read_clk;

  ICGx1_ASAP7_75t_R read_gate (
      .CLK (PORT_R_CLK),
      .ENA (PORT_R_RD_EN),
      .SE  (1'b0),
      .GCLK(read_clk)
  );

  fakeregfile_128x64 _TECHMAP_REPLACE_ (
      .wclk     (PORT_W_CLK),
      .wen_in   (PORT_W_WR_EN),
      .waddr_in (PORT_W_ADDR),
      .wdata_in (PORT_W_WR_DATA),
      .wmask_in ({64{1'b1}}),
      .rclk     (read_clk),
      .ren_in   (PORT_R_RD_EN),
      .raddr_in (PORT_R_ADDR),
      .rdata_out(PORT_R_RD_DATA)
  );

endmodule
