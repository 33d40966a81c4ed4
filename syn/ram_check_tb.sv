// Compares il_ram_1p and il_ram_1r1w with their macro mapping under random
// traffic, with the macro models of syn/sim_models.v.
module il_ram_check_tb;

  localparam int CYCLES = 40000;
  localparam int FILE_ROWS = 144;

  logic         clk = 1'b0;
  logic         enable;
  logic         write_enable;
  logic [ 10:0] address;
  logic [255:0] write_data;
  logic [255:0] main_expected;
  logic [255:0] main_mapped;
  logic [ 33:0] side_expected;
  logic [ 33:0] side_mapped;
  logic [ 37:0] deep_expected;
  logic [ 37:0] deep_mapped;
  logic         file_write_enable;
  logic [  7:0] file_write_row;
  logic         file_read_enable;
  logic [  7:0] file_read_row;
  logic [127:0] file_expected;
  logic [127:0] file_mapped;
  int           mismatches = 0;

  il_ram_check_dut u_expected (
      .clk              (clk),
      .enable           (enable),
      .write_enable     (write_enable),
      .address          (address),
      .write_data       (write_data),
      .file_write_enable(file_write_enable),
      .file_write_row   (file_write_row),
      .file_read_enable (file_read_enable),
      .file_read_row    (file_read_row),
      .main_data        (main_expected),
      .side_data        (side_expected),
      .deep_data        (deep_expected),
      .file_data        (file_expected)
  );

  il_ram_check_mapped u_mapped (
      .clk              (clk),
      .enable           (enable),
      .write_enable     (write_enable),
      .address          (address),
      .write_data       (write_data),
      .file_write_enable(file_write_enable),
      .file_write_row   (file_write_row),
      .file_read_enable (file_read_enable),
      .file_read_row    (file_read_row),
      .main_data        (main_mapped),
      .side_data        (side_mapped),
      .deep_data        (deep_mapped),
      .file_data        (file_mapped)
  );

  always #5 clk = ~clk;

  initial begin
    // every word written once, so that both sides hold defined data
    enable = 1'b1;
    write_enable = 1'b1;
    file_read_enable = 1'b0;
    file_read_row = '0;
    for (int word = 0; word < 2048; word++) begin
      address = 11'(word);
      file_write_enable = word < FILE_ROWS;
      file_write_row = 8'(word % FILE_ROWS);
      write_data = {8{$urandom}};
      @(negedge clk);
    end

    // random reads, writes and idle cycles
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      enable = ($urandom % 4) != 0;
      write_enable = ($urandom % 3) == 0;
      address = 11'($urandom);
      write_data = {8{$urandom}};
      // reads of the row being written in one cycle of eight
      file_write_enable = ($urandom % 2) != 0;
      file_read_enable = ($urandom % 3) != 0;
      file_write_row = 8'($urandom % FILE_ROWS);
      file_read_row = ($urandom % 8) == 0 ? file_write_row : 8'($urandom % FILE_ROWS);
      @(negedge clk);
      if (main_mapped !== main_expected || side_mapped !== side_expected
          || deep_mapped !== deep_expected || file_mapped !== file_expected) begin
        mismatches++;
        if (mismatches <= 5) begin
          $display(
              "cycle %0d: main %h expected %h, side %h expected %h, deep %h expected %h, file %h expected %h",
              cycle, main_mapped[31:0], main_expected[31:0], side_mapped, side_expected,
              deep_mapped, deep_expected, file_mapped[31:0], file_expected[31:0]);
        end
      end
    end

    if (mismatches == 0) $display("TEST PASSED: %0d cycles", CYCLES);
    else $display("TEST FAILED: %0d mismatches in %0d cycles", mismatches, CYCLES);
    $finish;
  end

endmodule
