module il_ram_check_dut (
    input  logic         clk,
    input  logic         enable,
    input  logic         write_enable,
    input  logic [ 10:0] address,
    input  logic [255:0] write_data,
    input  logic         file_write_enable,
    input  logic [  7:0] file_write_row,
    input  logic         file_read_enable,
    input  logic [  7:0] file_read_row,
    output logic [255:0] main_data,
    output logic [ 33:0] side_data,
    output logic [ 37:0] deep_data,
    output logic [127:0] file_data
);

  il_ram_1p #(
      .WIDTH(256),
      .DEPTH(512)
  ) u_main (
      .clk         (clk),
      .rst         (1'b0),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address[8:0]),
      .write_data  (write_data),
      .read_data   (main_data)
  );

  il_ram_1p #(
      .WIDTH(34),
      .DEPTH(256)
  ) u_side (
      .clk         (clk),
      .rst         (1'b0),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address[7:0]),
      .write_data  (write_data[33:0]),
      .read_data   (side_data)
  );

  // the shape of the pipeline side array
  il_ram_1p #(
      .WIDTH(38),
      .DEPTH(2048)
  ) u_deep (
      .clk         (clk),
      .rst         (1'b0),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data[71:34]),
      .read_data   (deep_data)
  );

  // the shape of the spy buffer, two register files deep
  il_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(144)
  ) u_file (
      .clk          (clk),
      .rst          (1'b0),
      .write_enable (file_write_enable),
      .write_address(file_write_row),
      .write_data   (write_data[255:128]),
      .read_enable  (file_read_enable),
      .read_address (file_read_row),
      .read_data    (file_data)
  );

endmodule
