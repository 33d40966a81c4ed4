module tb_lib;

  localparam int unsigned SINGLE_WIDTH = 12;
  localparam int unsigned SINGLE_DEPTH = 24;
  localparam int unsigned SINGLE_ADDR_WIDTH = $clog2(SINGLE_DEPTH);
  localparam int unsigned DUAL_WIDTH = 16;
  localparam int unsigned DUAL_DEPTH = 32;
  localparam int unsigned DUAL_ADDR_WIDTH = $clog2(DUAL_DEPTH);
  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned RACE_CHECKS = 64;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam time HALF_PERIOD = 5ns;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  bit stimulus_done = 1'b0;

  always #(HALF_PERIOD) clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  // single-port ram
  logic                         single_enable;
  logic                         single_write_enable;
  logic [SINGLE_ADDR_WIDTH-1:0] single_address;
  logic [     SINGLE_WIDTH-1:0] single_write_data;
  logic [     SINGLE_WIDTH-1:0] single_read_data;

  il_ram_1p #(
      .WIDTH(SINGLE_WIDTH),
      .DEPTH(SINGLE_DEPTH)
  ) u_ram_1p (
      .clk         (clk),
      .rst         (1'b0),
      .enable      (single_enable),
      .write_enable(single_write_enable),
      .address     (single_address),
      .write_data  (single_write_data),
      .read_data   (single_read_data)
  );

  // two-port ram
  logic                       dual_write_enable;
  logic [DUAL_ADDR_WIDTH-1:0] dual_write_address;
  logic [     DUAL_WIDTH-1:0] dual_write_data;
  logic                       dual_read_enable;
  logic [DUAL_ADDR_WIDTH-1:0] dual_read_address;
  logic [     DUAL_WIDTH-1:0] dual_read_data;

  il_ram_1r1w #(
      .WIDTH(DUAL_WIDTH),
      .DEPTH(DUAL_DEPTH)
  ) u_ram_1r1w (
      .clk          (clk),
      .rst          (1'b0),
      .write_enable (dual_write_enable),
      .write_address(dual_write_address),
      .write_data   (dual_write_data),
      .read_enable  (dual_read_enable),
      .read_address (dual_read_address),
      .read_data    (dual_read_data)
  );

  // clock gate
  logic gate_enable;
  logic gate_test_enable;
  logic gated_clk;

  il_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(gate_test_enable),
      .gated_clk  (gated_clk)
  );

  // ram against flops on clk
  // The write data comes from a counter on clk and the read data goes into a
  // register on clk, at the edges where the gated array clock samples and
  // updates. A race between the two clocks shows as a value off by one cycle.
  logic [15:0] stamp = '0;
  logic        race_enable = 1'b0;
  logic        race_write = 1'b0;
  logic [15:0] race_read_data;
  logic [15:0] race_captured;
  bit          race_done = 1'b0;

  always_ff @(posedge clk) begin
    stamp <= stamp + 1;
    race_captured <= race_read_data;
  end

  il_ram_1p #(
      .WIDTH(16),
      .DEPTH(2)
  ) u_race_ram (
      .clk         (clk),
      .rst         (1'b0),
      .enable      (race_enable),
      .write_enable(race_write),
      .address     (1'b0),
      .write_data  (stamp),
      .read_data   (race_read_data)
  );

  initial begin
    logic [15:0] written;
    logic [15:0] previous;

    repeat (2) @(negedge clk);
    for (int unsigned check = 0; check < RACE_CHECKS; check++) begin
      race_enable = 1'b1;
      race_write  = 1'b1;
      written     = stamp;
      @(negedge clk);
      race_write = 1'b0;
      previous   = race_read_data;
      @(negedge clk);
      race_enable = 1'b0;
      if (race_read_data !== written || race_captured !== previous) begin
        errors++;
        $display("error: race check wrote %h, read %h, register took %h before the read (%h)",
                 written, race_read_data, race_captured, previous);
      end
      repeat (check % 3) @(negedge clk);
      @(negedge clk);
      if (race_captured !== written) begin
        errors++;
        $display("error: race check register took %h after the read, expected %h", race_captured,
                 written);
      end
    end
    race_done = 1'b1;
  end

  // array clock edges, which must come exactly on the accesses
  int unsigned single_ram_edges = 0;
  int unsigned single_accesses = 0;
  int unsigned dual_ram_edges = 0;
  int unsigned dual_accesses = 0;

  always @(posedge u_ram_1p.ram_clk) single_ram_edges++;
  always @(posedge u_ram_1r1w.ram_clk) dual_ram_edges++;

  always @(posedge clk) begin
    if (single_enable) single_accesses++;
    if (dual_write_enable || dual_read_enable) dual_accesses++;
  end

  // reference memories
  logic        [SINGLE_WIDTH-1:0] single_model                 [SINGLE_DEPTH];
  logic        [  DUAL_WIDTH-1:0] dual_model                   [  DUAL_DEPTH];
  logic        [SINGLE_WIDTH-1:0] single_expected;
  logic        [  DUAL_WIDTH-1:0] dual_expected;
  bit                             single_expected_valid = 1'b0;
  bit                             dual_expected_valid = 1'b0;
  int unsigned                    single_reads = 0;
  int unsigned                    dual_reads = 0;
  int unsigned                    dual_collisions = 0;

  always @(posedge clk) begin
    if (single_enable) begin
      if (single_write_enable) begin
        single_model[single_address] <= single_write_data;
      end else begin
        single_expected <= single_model[single_address];
        single_expected_valid <= 1'b1;
        single_reads <= single_reads + 1;
      end
    end
    if (dual_write_enable) begin
      dual_model[dual_write_address] <= dual_write_data;
    end
    if (dual_read_enable) begin
      dual_expected <= dual_model[dual_read_address];
      dual_expected_valid <= 1'b1;
      dual_reads <= dual_reads + 1;
      if (dual_write_enable && dual_write_address == dual_read_address) begin
        dual_collisions <= dual_collisions + 1;
      end
    end
  end

  // read data compare, held data included
  always @(negedge clk) begin
    if (single_expected_valid && single_read_data !== single_expected) begin
      errors++;
      $display("error: ram_1p read %h, expected %h at cycle %0d", single_read_data,
               single_expected, cycle);
    end
    if (dual_expected_valid && dual_read_data !== dual_expected) begin
      errors++;
      $display("error: ram_1r1w read %h, expected %h at cycle %0d", dual_read_data, dual_expected,
               cycle);
    end
  end

  // gated edge count
  int unsigned gated_edges = 0;
  int unsigned expected_edges = 0;

  always @(posedge gated_clk) begin
    gated_edges <= gated_edges + 1;
  end

  always @(posedge clk) begin
    if (gate_enable || gate_test_enable) begin
      expected_edges <= expected_edges + 1;
    end
  end

  always @(negedge clk) begin
    #1;
    if (gated_clk !== 1'b0) begin
      errors++;
      $display("error: gated clock not low with clock low at cycle %0d", cycle);
    end
    if (gated_edges != expected_edges) begin
      errors++;
      $display("error: %0d gated edges, expected %0d at cycle %0d", gated_edges, expected_edges,
               cycle);
    end
  end

  // gate enables change in both clock phases, the high-phase change must not reach the output
  initial begin
    gate_enable = 1'b0;
    gate_test_enable = 1'b0;
    @(posedge clk);
    while (!stimulus_done) begin
      #(HALF_PERIOD / 2);
      gate_enable = 1'($urandom_range(1));
      gate_test_enable = 1'($urandom_range(7) == 0);
      @(negedge clk);
      #(HALF_PERIOD / 2);
      gate_enable = 1'($urandom_range(1));
      gate_test_enable = 1'($urandom_range(7) == 0);
      @(posedge clk);
    end
  end

  task automatic drive_idle();
    single_enable <= 1'b0;
    single_write_enable <= 1'b0;
    single_address <= '0;
    single_write_data <= '0;
    dual_write_enable <= 1'b0;
    dual_write_address <= '0;
    dual_write_data <= '0;
    dual_read_enable <= 1'b0;
    dual_read_address <= '0;
  endtask

  initial begin
    logic [DUAL_ADDR_WIDTH-1:0] read_address;
    logic [DUAL_ADDR_WIDTH-1:0] write_address;

    drive_idle();
    repeat (2) @(posedge clk);

    // fill both memories
    for (int unsigned index = 0; index < DUAL_DEPTH; index++) begin
      single_enable <= index < SINGLE_DEPTH;
      single_write_enable <= 1'b1;
      single_address <= SINGLE_ADDR_WIDTH'(index % SINGLE_DEPTH);
      single_write_data <= SINGLE_WIDTH'($urandom);
      dual_write_enable <= 1'b1;
      dual_write_address <= DUAL_ADDR_WIDTH'(index);
      dual_write_data <= DUAL_WIDTH'($urandom);
      @(posedge clk);
    end

    // random traffic, with idle cycles to check that read data holds
    for (int unsigned step = 0; step < RANDOM_CYCLES; step++) begin
      read_address  = DUAL_ADDR_WIDTH'($urandom_range(DUAL_DEPTH - 1));
      write_address = DUAL_ADDR_WIDTH'($urandom_range(DUAL_DEPTH - 1));
      if ($urandom_range(7) == 0) begin
        write_address = read_address;
      end
      single_enable <= $urandom_range(3) != 0;
      single_write_enable <= 1'($urandom_range(1));
      single_address <= SINGLE_ADDR_WIDTH'($urandom_range(SINGLE_DEPTH - 1));
      single_write_data <= SINGLE_WIDTH'($urandom);
      dual_write_enable <= 1'($urandom_range(1));
      dual_write_address <= write_address;
      dual_write_data <= DUAL_WIDTH'($urandom);
      dual_read_enable <= $urandom_range(3) != 0;
      dual_read_address <= read_address;
      @(posedge clk);
    end

    // same-address read and write on purpose
    for (int unsigned index = 0; index < DUAL_DEPTH; index++) begin
      dual_write_enable <= 1'b1;
      dual_write_address <= DUAL_ADDR_WIDTH'(index);
      dual_write_data <= DUAL_WIDTH'($urandom);
      dual_read_enable <= 1'b1;
      dual_read_address <= DUAL_ADDR_WIDTH'(index);
      single_enable <= 1'b0;
      @(posedge clk);
    end

    drive_idle();
    stimulus_done = 1'b1;
    wait (race_done);
    repeat (4) @(posedge clk);
    @(negedge clk);
    #1;

    if (single_ram_edges != single_accesses || dual_ram_edges != dual_accesses) begin
      errors++;
      $display("error: array clock edges %0d and %0d, accesses %0d and %0d", single_ram_edges,
               dual_ram_edges, single_accesses, dual_accesses);
    end

    $display("ram_1p reads %0d, ram_1r1w reads %0d with %0d same-address, gated edges %0d",
             single_reads, dual_reads, dual_collisions, gated_edges);
    $display("array clock edges %0d and %0d, race checks %0d", single_ram_edges, dual_ram_edges,
             RACE_CHECKS);
    if (single_reads == 0 || dual_reads == 0 || dual_collisions == 0 || gated_edges == 0) begin
      errors++;
      $display("error: stimulus did not reach every case");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
