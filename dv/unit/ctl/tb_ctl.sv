
module tb_ctl
  import il_pkg::*;
#(
    parameter int unsigned ROWS   = FULL_ROWS,
    parameter int unsigned COLS   = FULL_COLS,
    parameter int unsigned HALO   = FULL_HALO,
    parameter int unsigned PLANES = FULL_PLANES
);

  localparam time PERIOD = 10ns;
  localparam int unsigned WATCHDOG_CYCLES = 1_500_000;
  localparam int unsigned RANDOM_CYCLES = 60_000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam logic [3:0] CZ = 4'b0001;
  localparam logic [3:0] RESYNC = 4'b0010;
  localparam logic [3:0] ACCEPT = 4'b0100;
  localparam logic [3:0] TEST_PULSE = 4'b1000;

  // register addresses, typed in from the register tables
  localparam int ID = 'h0000;
  localparam int CTRL = 'h0004;
  localparam int STATUS = 'h0008;
  localparam int IRQ_STATUS = 'h000C;
  localparam int IRQ_ENABLE = 'h0010;
  localparam int BCID = 'h0014;
  localparam int SLOT_INDEX = 'h0018;
  localparam int CZ_IGNORED_COUNT = 'h001C;
  localparam int DEFER_COUNT = 'h0020;
  localparam int COMMIT_COUNT = 'h0024;
  localparam int REFUSED_COUNT = 'h0028;
  localparam int SCRATCH = 'h002C;
  localparam int QUIET_BOUND = 'h0118;
  localparam int PLANE_CTRL = 'h0160;
  localparam int JET_SEED = 'h0164;
  localparam int SUM_THRESHOLD = 'h0168;
  localparam int READOUT = 'h016C;
  localparam int PILEUP_CTRL = 'h01A0;
  localparam int PILEUP_FALLBACK = 'h01A4;

  function automatic int class_cfg(input int c);
    return 'h0100 + 4 * (c - 1);
  endfunction
  function automatic int band_edge(input int i);
    return 'h0120 + 4 * i;
  endfunction
  function automatic int ratio_cut(input int b);
    return 'h0140 + 4 * b;
  endfunction
  function automatic int link_mask(input int i);
    return 'h0170 + 4 * i;
  endfunction
  function automatic int geom_mask(input int i);
    return 'h0180 + 4 * i;
  endfunction
  function automatic int row_factor(input int row);
    return 'h0200 + 4 * row;
  endfunction
  function automatic int col_factor(input int c);
    return 'h0280 + 4 * c;
  endfunction

  // clock, cycle count, watchdog
  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned reports = 0;
  string test_name = "setup";

  always #(PERIOD / 2) clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("watchdog: no end after %0d cycles, in test %s", WATCHDOG_CYCLES, test_name);
      $display("TEST FAILED");
      $finish;
    end
  end

  // dut
  logic                    rst;
  logic [  FAST_CMD_W-1:0] fast_cmd;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic                    pready;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pslverr;
  logic [       IRQ_W-1:0] irq_event;
  logic                    irq;

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_reg_if mon_bus ();
  il_reg_if readout_bus ();

  il_ctl #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .HALO  (HALO),
      .PLANES(PLANES)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .fast_cmd   (fast_cmd),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .pready     (pready),
      .prdata     (prdata),
      .pslverr    (pslverr),
      .irq        (irq),
      .slot       (slot.ctl),
      .cfg        (cfg.ctl),
      .mon_bus    (mon_bus.host),
      .readout_bus(readout_bus.host)
  );

  // Monitoring target with a programmable number of wait states. Read data is
  // a function of the address and addresses with bit 3 set answer an error.
  int unsigned mon_wait_states = 0;
  int unsigned mon_waited = 0;
  int unsigned mon_writes = 0;
  logic [APB_ADDR_W-1:0] mon_last_address;
  logic [APB_DATA_W-1:0] mon_last_data;
  logic [APB_DATA_W/8-1:0] mon_last_strobe;

  function automatic logic [31:0] mon_data_of(input logic [15:0] address);
    return {16'hD00D, address} ^ 32'h0005_A000;
  endfunction

  assign mon_bus.ready = mon_bus.request && mon_waited >= mon_wait_states;
  assign mon_bus.read_data = mon_bus.ready && !mon_bus.write ? mon_data_of(mon_bus.address) : '0;
  assign mon_bus.error = mon_bus.ready && mon_bus.address[3];

  always @(posedge clk) begin
    if (mon_bus.request && !mon_bus.ready) begin
      mon_waited <= mon_waited + 1;
    end else begin
      mon_waited <= 0;
    end
    if (mon_bus.request && mon_bus.ready && mon_bus.write) begin
      mon_writes <= mon_writes + 1;
      mon_last_address <= mon_bus.address;
      mon_last_data <= mon_bus.write_data;
      mon_last_strobe <= mon_bus.strobe;
    end
  end

  // readout target as the top ties it while the unit is absent
  // interrupt causes arrive over the monitoring bus
  assign mon_bus.irq_event = irq_event;
  assign readout_bus.irq_event = '0;
  assign readout_bus.ready = 1'b1;
  assign readout_bus.read_data = '0;
  assign readout_bus.error = 1'b1;

  // reference model
  logic                  initialized;
  logic                  exp_running;
  logic [   PHASE_W-1:0] exp_phase;
  logic                  exp_slot_start;
  tag_t                  exp_tag;
  logic                  exp_crossing_zero;
  logic                  exp_resync;
  logic                  exp_accept;
  logic                  exp_test_pulse;
  logic                  exp_commit;
  cfg_t [           1:0] exp_bank;
  logic                  exp_pready;
  logic [APB_DATA_W-1:0] exp_prdata;
  logic                  exp_pslverr;
  logic                  exp_irq;
  logic                  exp_mon_request;
  logic                  exp_readout_request;

  tb_ctl_model u_model (
      .clk                (clk),
      .rst                (rst),
      .fast_cmd           (fast_cmd),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .irq_event          (irq_event),
      .mon_ready          (mon_bus.ready),
      .mon_read_data      (mon_bus.read_data),
      .mon_error          (mon_bus.error),
      .readout_ready      (readout_bus.ready),
      .readout_read_data  (readout_bus.read_data),
      .readout_error      (readout_bus.error),
      .initialized        (initialized),
      .exp_running        (exp_running),
      .exp_phase          (exp_phase),
      .exp_slot_start     (exp_slot_start),
      .exp_tag            (exp_tag),
      .exp_crossing_zero  (exp_crossing_zero),
      .exp_resync         (exp_resync),
      .exp_accept         (exp_accept),
      .exp_test_pulse     (exp_test_pulse),
      .exp_commit         (exp_commit),
      .exp_bank           (exp_bank),
      .exp_pready         (exp_pready),
      .exp_prdata         (exp_prdata),
      .exp_pslverr        (exp_pslverr),
      .exp_irq            (exp_irq),
      .exp_mon_request    (exp_mon_request),
      .exp_readout_request(exp_readout_request)
  );

  function automatic void fail(input string message);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("error: cycle %0d, test %s: %s", cycle, test_name, message);
    end
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
  endfunction

  // cycle-by-cycle comparison against the model
  always @(negedge clk) begin
    if (initialized === 1'b1) begin
      if (slot.running !== exp_running)
        fail($sformatf("running %b, model %b", slot.running, exp_running));
      if (slot.phase !== exp_phase) fail($sformatf("phase %0d, model %0d", slot.phase, exp_phase));
      if (slot.slot_start !== exp_slot_start)
        fail($sformatf("slot_start %b, model %b", slot.slot_start, exp_slot_start));
      if (exp_running && slot.tag !== exp_tag) begin
        fail($sformatf("tag %p, model %p", slot.tag, exp_tag));
      end
      if (slot.tag.valid !== exp_tag.valid)
        fail($sformatf("tag.valid %b, model %b", slot.tag.valid, exp_tag.valid));
      if (slot.crossing_zero !== exp_crossing_zero)
        fail("crossing_zero strobe differs from the model");
      if (slot.resync !== exp_resync) fail("resync strobe differs from the model");
      if (slot.accept !== exp_accept) fail("accept strobe differs from the model");
      if (slot.test_pulse !== exp_test_pulse) fail("test_pulse strobe differs from the model");
      if (slot.commit !== exp_commit)
        fail($sformatf("commit %b, model %b", slot.commit, exp_commit));
      if (cfg.bank[0] !== exp_bank[0]) fail("cfg.bank[0] differs from the model");
      if (cfg.bank[1] !== exp_bank[1]) fail("cfg.bank[1] differs from the model");
      if (pready !== exp_pready) fail($sformatf("pready %b, model %b", pready, exp_pready));
      // read data and error are undefined in a reset cycle
      if (!rst && prdata !== exp_prdata) fail($sformatf("prdata %h, model %h", prdata, exp_prdata));
      if (!rst && pslverr !== exp_pslverr)
        fail($sformatf("pslverr %b, model %b", pslverr, exp_pslverr));
      if (irq !== exp_irq) fail($sformatf("irq %b, model %b", irq, exp_irq));
      if (mon_bus.request !== exp_mon_request) fail("mon_bus.request differs from the model");
      if (readout_bus.request !== exp_readout_request)
        fail("readout_bus.request differs from the model");
    end
    if (rst === 1'b1 && pready !== 1'b0) fail("pready high while rst is high");
  end

  // events seen during random traffic, to show that it reached them
  int unsigned seen_commits = 0;
  int unsigned seen_drain_slots = 0;
  int unsigned seen_zero_reloads = 0;
  int unsigned seen_refusals = 0;
  int unsigned seen_errors = 0;

  always @(negedge clk) begin
    if (random_commands) begin
      if (slot.commit === 1'b1) seen_commits++;
      if (slot.slot_start === 1'b1 && slot.tag.valid === 1'b0) seen_drain_slots++;
      if (slot.crossing_zero === 1'b1) seen_zero_reloads++;
      if (dut.refuse === 1'b1) seen_refusals++;
      if (pslverr === 1'b1) seen_errors++;
    end
  end

  // stimulus timing: inputs change 1 ns after the rising edge
  task automatic step(input int unsigned count = 1);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic wait_until(input int unsigned target);
    if (cycle > target) fail($sformatf("stimulus late: now %0d, wanted %0d", cycle, target));
    while (cycle < target) step();
  endtask

  // fast commands and interrupt events scheduled by cycle
  logic [FAST_CMD_W-1:0] command_at[int unsigned];
  logic [IRQ_W-1:0] event_at[int unsigned];
  bit random_commands = 1'b0;
  bit random_events = 1'b0;
  int unsigned random_state = 32'h1234_5678;

  function automatic int unsigned random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return random32() % limit;
  endfunction

  always @(posedge clk) begin
    #1;
    fast_cmd  = command_at.exists(cycle) ? command_at[cycle] : '0;
    irq_event = event_at.exists(cycle) ? event_at[cycle] : '0;
    if (random_commands) begin
      fast_cmd[FC_CROSSING_ZERO] = random_below(400) == 0;
      fast_cmd[FC_RESYNC] = random_below(15) == 0;
      fast_cmd[FC_ACCEPT] = random_below(5) == 0;
      fast_cmd[FC_TEST_PULSE] = random_below(9) == 0;
    end
    if (random_events) begin
      irq_event = random_below(50) == 0 ? IRQ_W'(1 << random_below(IRQ_W)) : '0;
    end
  end

  function automatic void command(input int unsigned at, input logic [3:0] bits);
    command_at[at] = (command_at.exists(at) ? command_at[at] : '0) | bits;
  endfunction

  // apb4 requester
  int unsigned last_done = 0;

  task automatic apb_access(input bit write, input int address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 16'(address);
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'(random_below(8));
    step();
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      step();
    end
    read_data = prdata;
    error = pslverr;
    last_done = cycle;
    step();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'(random32());
    pwdata = random32();
    pstrb = 4'(random32());
  endtask

  task automatic write_register(input int address, input logic [31:0] data,
                                input logic [3:0] strobe = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, address, data, strobe, unused, error);
    check(error === expect_error, $sformatf(
          "write %h: pslverr %b, expected %b", address, error, expect_error));
  endtask

  task automatic read_register(input int address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, '0, 4'h0, data, error);
    check(error === 1'b0, $sformatf("read %h: unexpected pslverr", address));
  endtask

  task automatic expect_register(input int address, input logic [31:0] expected,
                                 input bit expect_error = 1'b0);
    logic [31:0] data;
    logic error;
    apb_access(1'b0, address, '0, 4'h0, data, error);
    check(error === expect_error, $sformatf(
          "read %h: pslverr %b, expected %b", address, error, expect_error));
    check(data === expected, $sformatf("read %h: %h, expected %h", address, data, expected));
  endtask

  // write whose access phase is the given cycle
  task automatic write_at(input int unsigned at, input int address, input logic [31:0] data,
                          input bit expect_error);
    wait_until(at - 1);
    write_register(address, data, 4'hF, expect_error);
    check(last_done == at, $sformatf(
          "write to %h completed in cycle %0d, wanted %0d", address, last_done, at));
  endtask

  task automatic read_at(input int unsigned at, input int address, input logic [31:0] expected);
    wait_until(at - 1);
    expect_register(address, expected);
    check(last_done == at, $sformatf(
          "read of %h completed in cycle %0d, wanted %0d", address, last_done, at));
  endtask

  task automatic reset_dut(input int unsigned cycles = 3);
    rst = 1'b1;
    step(cycles);
    rst = 1'b0;
    command_at.delete();
    event_at.delete();
  endtask

  // samples of the slot interface in a given cycle
  task automatic sample_at(input int unsigned at, output tag_t tag, output logic running,
                           output logic [PHASE_W-1:0] phase, output logic commit);
    wait_until(at);
    @(negedge clk);
    tag = slot.tag;
    running = slot.running;
    phase = slot.phase;
    commit = slot.commit;
    step();
  endtask

  // reset values, typed in from the register tables
  function automatic logic [31:0] reset_value(input int address);
    if (address == ID) return 32'h494C_4331;
    if (address == STATUS) return 32'h0000_0004;
    if (address >= 'h0100 && address <= 'h0114)
      return 32'h0001_0000 | 16 * ((address - 'h0100) / 4 + 1);
    if (address == QUIET_BOUND) return 8;
    if (address >= 'h0120 && address <= 'h0130) return 64 * ((address - 'h0120) / 4 + 1);
    if (address >= 'h0140 && address <= 'h0154) return 64;
    if (address == PLANE_CTRL) return 32'h0001_003F;
    if (address == JET_SEED) return 32;
    if (address == READOUT) return 32'h0001_0064;
    if (address == PILEUP_CTRL) return 32'h0010_0100;
    if (address >= 'h0200 && address <= 'h025C) return 32'h03FF_03FF;
    return 0;
  endfunction

  // writable bits of each shadow and read-write register
  function automatic logic [31:0] writable_bits(input int address);
    if (address == IRQ_ENABLE) return 32'hFF;
    if (address == SCRATCH) return 32'hFFFF_FFFF;
    if (address >= 'h0100 && address <= 'h0114) return 32'h0001_0FFF;
    if (address == QUIET_BOUND) return 32'h0FFF;
    if (address >= 'h0120 && address <= 'h0130) return 32'h0FFF;
    if (address >= 'h0140 && address <= 'h0154) return 32'h00FF;
    if (address == PLANE_CTRL) return 32'h0007_013F;
    if (address == JET_SEED) return 32'h7FFF;
    if (address == SUM_THRESHOLD) return 32'h1FFF;
    if (address == READOUT) return 32'h0003_01FF;
    if (address == link_mask(0)) return 32'hFFFF_FFFF;
    if (address == link_mask(1)) return 32'h0000_000F;
    if (address >= 'h0180 && address <= 'h018C) return 32'hFFFF_FFFF;
    if (address == geom_mask(4)) return 32'h0000_FFFF;
    if (address == PILEUP_CTRL) return 32'h0FFF_FF01;
    if (address == PILEUP_FALLBACK) return 32'h0000_FFFF;
    if (address >= 'h0200 && address <= 'h025C) return 32'h03FF_03FF;
    if (address >= 'h0280 && address <= 'h02BC) return 32'h0FFF_0FFF;
    return 0;
  endfunction

  int shadow_addresses [$];
  int control_addresses[$];

  initial begin
    for (int c = 1; c <= 6; c++) shadow_addresses.push_back(class_cfg(c));
    shadow_addresses.push_back(QUIET_BOUND);
    for (int i = 0; i < 5; i++) shadow_addresses.push_back(band_edge(i));
    for (int b = 0; b < 6; b++) shadow_addresses.push_back(ratio_cut(b));
    shadow_addresses.push_back(PLANE_CTRL);
    shadow_addresses.push_back(JET_SEED);
    shadow_addresses.push_back(SUM_THRESHOLD);
    shadow_addresses.push_back(READOUT);
    for (int i = 0; i < 2; i++) shadow_addresses.push_back(link_mask(i));
    for (int i = 0; i < 5; i++) shadow_addresses.push_back(geom_mask(i));
    shadow_addresses.push_back(PILEUP_CTRL);
    shadow_addresses.push_back(PILEUP_FALLBACK);
    for (int row = 0; row < 24; row++) shadow_addresses.push_back(row_factor(row));
    for (int c = 0; c < 16; c++) shadow_addresses.push_back(col_factor(c));
    control_addresses = '{
        ID,
        CTRL,
        STATUS,
        IRQ_STATUS,
        IRQ_ENABLE,
        BCID,
        SLOT_INDEX,
        CZ_IGNORED_COUNT,
        DEFER_COUNT,
        COMMIT_COUNT,
        REFUSED_COUNT,
        SCRATCH
    };
  end

  // configuration record that the shadow registers hold, by field
  function automatic cfg_t cfg_of(input logic [31:0] value[int]);
    cfg_t result;
    result = '0;
    for (int c = 1; c <= 6; c++) begin
      result.class_threshold[c-1] = value[class_cfg(c)][11:0];
      result.class_electron[c-1]  = value[class_cfg(c)][16];
    end
    result.quiet_bound = value[QUIET_BOUND][11:0];
    for (int i = 0; i < 5; i++) result.band_edge[i] = value[band_edge(i)][11:0];
    for (int b = 0; b < 6; b++) result.ratio_cut[b] = value[ratio_cut(b)][7:0];
    result.plane_enable = value[PLANE_CTRL][5:0];
    result.selfcheck = value[PLANE_CTRL][8];
    result.selfcheck_threshold = value[PLANE_CTRL][18:16];
    result.jet_seed = value[JET_SEED][14:0];
    result.sum_threshold = value[SUM_THRESHOLD][12:0];
    result.readout_latency = value[READOUT][8:0];
    result.readout_window = value[READOUT][17:16];
    for (int link = 0; link < 36; link++) begin
      result.link_mask[link] = value[link_mask(link/32)][link%32];
    end
    for (int group = 0; group < 144; group++) begin
      result.geom_mask[group] = value[geom_mask(group/32)][group%32];
    end
    result.pileup_enable = value[PILEUP_CTRL][0];
    result.pileup_min_count = value[PILEUP_CTRL][15:8];
    result.pileup_quiet = value[PILEUP_CTRL][27:16];
    result.pileup_fallback = value[PILEUP_FALLBACK][15:0];
    for (int row = 0; row < 24; row++) begin
      result.em_factor[row]  = value[row_factor(row)][9:0];
      result.had_factor[row] = value[row_factor(row)][25:16];
    end
    for (int c = 0; c < 16; c++) begin
      result.cos_factor[c] = value[col_factor(c)][11:0];
      result.sin_factor[c] = value[col_factor(c)][27:16];
    end
    return result;
  endfunction

  logic [31:0] shadow_value[int];

  function automatic void shadow_reset_values();
    foreach (shadow_addresses[i])
    shadow_value[shadow_addresses[i]] = reset_value(shadow_addresses[i]);
  endfunction

  // write every shadow register with a random value, kept in shadow_value
  task automatic write_random_shadow();
    foreach (shadow_addresses[i]) begin
      logic [31:0] value = random32();
      write_register(shadow_addresses[i], value);
      shadow_value[shadow_addresses[i]] = value & writable_bits(shadow_addresses[i]);
    end
  endtask

  // start the slot with a crossing-zero presented in the next cycle
  int unsigned t0;

  task automatic start_slot();
    t0 = cycle + 1;
    command(t0, CZ);
    step();
  endtask

  function automatic int unsigned t(input int unsigned slot_number);
    return t0 + PHASES * slot_number;
  endfunction

  `include "tb_ctl_tests.svh"

  initial begin
    static int unsigned seeds[3] = '{32'h1234_5678, 32'h0BAD_CAFE, 32'h7733_1F05};
    rst = 1'b1;
    fast_cmd = '0;
    irq_event = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    step(4);
    rst = 1'b0;

    test_reset_values();
    test_register_access();
    test_byte_strobes();
    test_unmapped_and_read_only();
    test_register_targets();
    test_reset_during_access();
    test_one_cycle_reset();
    test_slot_start();
    test_fast_command_decode();
    test_crossing_zero_off_phase();
    test_crossing_wrap();
    test_commit_at_resync();
    test_commit_spacing();
    test_write_in_commit_cycle();
    test_refused_while_pending();
    test_commit_while_stopped();
    test_restart();
    test_restart_slot_regs();
    test_clear_with_increment();
    test_irq();
    test_counter_saturation();
    test_pileup_registers();
    foreach (seeds[i]) test_random(seeds[i]);

    step(4);
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
