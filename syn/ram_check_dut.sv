module il_ram_check_dut (
    input  logic         clk,
    input  logic         enable,
    input  logic         write_enable,
    input  logic [  8:0] address,
    input  logic [255:0] write_data,
    output logic [255:0] main_data,
    output logic [ 33:0] side_data
);

  il_ram_1p #(
      .WIDTH(256),
      .DEPTH(512)
  ) u_main (
      .clk         (clk),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data),
      .read_data   (main_data)
  );

  il_ram_1p #(
      .WIDTH(34),
      .DEPTH(256)
  ) u_side (
      .clk         (clk),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address[7:0]),
      .write_data  (write_data[33:0]),
      .read_data   (side_data)
  );

endmodule
