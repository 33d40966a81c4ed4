module tb_obj_sort;

  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam time HALF_PERIOD = 5ns;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  logic full_done;
  logic small_done;
  int unsigned full_errors;
  int unsigned small_errors;

  always #(HALF_PERIOD) clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  // full build, eight region columns of eight, and the reduced build with one region
  tb_obj_sort_env #(
      .REGION_ROWS(8),
      .PLANES      (6),
      .SEED        (1),
      .FOREIGN_CASE(1'b1)
  ) u_full (
      .clk   (clk),
      .done  (full_done),
      .errors(full_errors)
  );

  tb_obj_sort_env #(
      .REGION_ROWS(1),
      .PLANES     (2),
      .SEED       (2)
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .errors(small_errors)
  );

  initial begin
    wait (full_done === 1'b1 && small_done === 1'b1);
    if (full_errors == 0 && small_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", full_errors + small_errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
