// directed and random tests, included in tb_ctl

// reset with a crossing-zero presented in the first cycle after rst falls,
// and crossing-zeros in the reset cycles that must be ignored
task automatic reset_and_start(input int unsigned cycles = 3);
  command_at.delete();
  event_at.delete();
  rst = 1'b1;
  for (int unsigned i = 1; i < cycles; i++) command(cycle + i, CZ | RESYNC);
  t0 = cycle + cycles;
  command(t0, CZ);
  step(cycles);
  rst = 1'b0;
  check(cycle == t0, "reset_and_start lost its cycle");
endtask

function automatic int unsigned current_slot();
  return (cycle - t0) / PHASES;
endfunction

// expected read value after a masked write
function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                      input logic [3:0] strobe);
  logic [31:0] result = old_value;
  for (int i = 0; i < 4; i++) if (strobe[i]) result[8*i+:8] = data[8*i+:8];
  return result;
endfunction

task automatic test_reset_values();
  test_name = "reset values";
  reset_dut();
  foreach (control_addresses[i]) begin
    expect_register(control_addresses[i], reset_value(control_addresses[i]));
  end
  foreach (shadow_addresses[i]) begin
    expect_register(shadow_addresses[i], reset_value(shadow_addresses[i]));
  end
  shadow_reset_values();
  check(cfg.bank[0] === cfg_of(shadow_value), "bank 0 does not hold the reset values");
  check(cfg.bank[1] === cfg_of(shadow_value), "bank 1 does not hold the reset values");
  check(cfg.bank[0].class_threshold[5] == 12'd96 && cfg.bank[0].em_factor[23] == 10'd1023,
        "bank fields at reset");
  check(slot.running === 1'b0 && slot.tag.valid === 1'b0, "slot runs after reset");
  check(irq === 1'b0, "irq after reset");
endtask

task automatic test_register_access();
  int addresses[$];
  test_name = "register access";
  reset_dut();
  addresses = shadow_addresses;
  addresses.push_back(IRQ_ENABLE);
  addresses.push_back(SCRATCH);
  foreach (addresses[i]) begin
    logic [31:0] pattern = {16'(addresses[i]), ~16'(addresses[i])} ^ 32'h5A3C_96E1;
    write_register(addresses[i], 32'hFFFF_FFFF);
    expect_register(addresses[i], writable_bits(addresses[i]));
    write_register(addresses[i], 32'h0);
    expect_register(addresses[i], 32'h0);
    write_register(addresses[i], pattern);
    expect_register(addresses[i], pattern & writable_bits(addresses[i]));
  end

  // counters clear on any write without an error, control bits read as stated
  foreach (control_addresses[i]) begin
    if (control_addresses[i] >= CZ_IGNORED_COUNT && control_addresses[i] <= REFUSED_COUNT) begin
      write_register(control_addresses[i], 32'hFFFF_FFFF);
      expect_register(control_addresses[i], 32'h0);
    end
  end
  write_register(CTRL, 32'hFFFF_FFFC);
  expect_register(CTRL, 32'h0);
  expect_register(STATUS, 32'h4);
  write_register(IRQ_STATUS, 32'hFFFF_FFFF);
  expect_register(IRQ_STATUS, 32'h0);
  reset_dut();
endtask

task automatic test_byte_strobes();
  logic [31:0] expected = 32'h0;
  test_name = "byte strobes";
  reset_dut();
  for (int strobe = 0; strobe < 16; strobe++) begin
    logic [31:0] data = 32'hA5C3_96F0 ^ (32'h0101_0101 * strobe);
    write_register(SCRATCH, data, 4'(strobe));
    expected = merge(expected, data, 4'(strobe));
    expect_register(SCRATCH, expected);
  end

  write_register(row_factor(5), 32'h0, 4'b0100);
  expect_register(row_factor(5), 32'h0300_03FF);
  write_register(row_factor(5), 32'h0, 4'b1111);
  write_register(row_factor(5), 32'hFFFF_FFFF, 4'b0001);
  expect_register(row_factor(5), 32'h0000_00FF);
  write_register(class_cfg(2), 32'h0, 4'b0011);
  expect_register(class_cfg(2), 32'h0001_0000);
  write_register(class_cfg(2), 32'h0, 4'b0100);
  expect_register(class_cfg(2), 32'h0);
  write_register(link_mask(1), 32'hFFFF_FFFF, 4'b1110);
  expect_register(link_mask(1), 32'h0);
  write_register(IRQ_ENABLE, 32'hFF, 4'b0010);
  expect_register(IRQ_ENABLE, 32'h0);

  // control bits honour the strobe of their byte
  write_register(CTRL, 32'h0000_0003, 4'b1110);
  expect_register(CTRL, 32'h0);
  expect_register(COMMIT_COUNT, 32'h0);
  event_at[cycle+2] = 8'h40;
  step(4);
  write_register(IRQ_STATUS, 32'hFF, 4'b0000);
  expect_register(IRQ_STATUS, 32'h40);
  write_register(IRQ_STATUS, 32'hFF, 4'b0001);
  expect_register(IRQ_STATUS, 32'h0);
  reset_dut();
endtask

task automatic test_unmapped_and_read_only();
  int unmapped[$] = '{
      'h0030,
      'h0034,
      'h00FC,
      'h011C,
      'h0134,
      'h0138,
      'h013C,
      'h0158,
      'h015C,
      'h016C + 'h0C,
      'h0178,
      'h017C,
      'h0194,
      'h019C,
      'h01A8,
      'h01FC,
      'h0260,
      'h027C,
      'h02C0,
      'h0FFC,
      'h8100,
      'h9000,
      'hFFFC
  };
  test_name = "unmapped and read-only";
  reset_dut();
  write_register(SCRATCH, 32'h1357_9BDF);
  foreach (unmapped[i]) begin
    write_register(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    expect_register(unmapped[i], 32'h0, 1'b1);
  end
  expect_register(SCRATCH, 32'h1357_9BDF);

  write_register(ID, 32'h0, 4'hF, 1'b1);
  write_register(STATUS, 32'hFFFF_FFFF, 4'hF, 1'b1);
  write_register(BCID, 32'hFFFF_FFFF, 4'hF, 1'b1);
  write_register(SLOT_INDEX, 32'hFFFF_FFFF, 4'hF, 1'b1);
  expect_register(ID, 32'h494C_4331);
  expect_register(STATUS, 32'h4);
  expect_register(BCID, 32'h0);
  expect_register(SLOT_INDEX, 32'h0);

  // address bits 1:0 are ignored
  expect_register(ID + 1, 32'h494C_4331);
  expect_register(ID + 3, 32'h494C_4331);
  write_register(SCRATCH + 2, 32'h2468_ACE0);
  expect_register(SCRATCH, 32'h2468_ACE0);
  reset_dut();
endtask

task automatic test_register_targets();
  logic [31:0] data;
  logic error;
  int unsigned started;
  int addresses[$] = '{'h1000, 'h1234, 'h4000, 'h7FF0, 'h7FF4};
  test_name = "register targets";
  reset_dut();
  for (int unsigned wait_states = 0; wait_states < 4; wait_states++) begin
    mon_wait_states = wait_states;
    foreach (addresses[i]) begin
      started = cycle;
      apb_access(1'b0, addresses[i], '0, 4'h0, data, error);
      check(error === 1'b0 && data === mon_data_of(16'(addresses[i])), $sformatf(
            "mon read %h: %h, error %b", addresses[i], data, error));
      check(last_done == started + 2 + wait_states, $sformatf(
            "mon read took %0d cycles with %0d wait states", last_done - started, wait_states));
    end
    apb_access(1'b0, 'h1008, '0, 4'h0, data, error);
    check(error === 1'b1 && data === 32'h0, "mon error not passed on");
    apb_access(1'b1, 'h1500 + 16 * wait_states, 32'h1234_5678 + wait_states, 4'b0101, data, error);
    step();
    check(
        error === 1'b0 && mon_last_address == 16'h1500 + 16 * wait_states &&
              mon_last_data == 32'h1234_5678 + wait_states && mon_last_strobe == 4'b0101,
        "mon write not passed on");
  end
  check(mon_writes == 4, $sformatf("%0d mon writes seen, expected 4", mon_writes));
  mon_wait_states = 0;
  apb_access(1'b0, 'h8000, '0, 4'h0, data, error);
  check(error === 1'b1 && data === 32'h0, "readout range read without an error");
  apb_access(1'b1, 'h80FC, 32'hFFFF_FFFF, 4'hF, data, error);
  check(error === 1'b1, "readout range write without an error");
  write_register(SCRATCH, 32'h55);
  expect_register(SCRATCH, 32'h55);
endtask

task automatic test_reset_during_access();
  int unsigned released;
  test_name = "reset during access";
  write_register(SCRATCH, 32'hCAFE_0001);

  // reset arrives in the access phase of a read
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = 16'(SCRATCH);
  step();
  penable = 1'b1;
  rst = 1'b1;
  // read data is undefined in the first reset cycle, and idle from the next
  for (int held = 0; held < 3; held++) begin
    @(negedge clk);
    check(pready === 1'b0 && (held == 0 || (prdata === 32'h0 && pslverr === 1'b0)),
          "response during reset");
    step();
  end
  rst = 1'b0;
  released = cycle;
  @(negedge clk);
  check(pready === 1'b0, "stalled access answered in the first cycle after reset");
  step();
  @(negedge clk);
  check(pready === 1'b1 && prdata === 32'h0 && pslverr === 1'b0,
        "stalled read not answered with the reset value");
  check(cycle == released + 1, "stalled read answered late");
  step();
  psel = 1'b0;
  penable = 1'b0;

  // write whose setup phase is a reset cycle
  rst = 1'b1;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b1;
  paddr = 16'(SCRATCH);
  pwdata = 32'h600D_F00D;
  pstrb = 4'hF;
  step();
  rst = 1'b0;
  penable = 1'b1;
  released = cycle;
  forever begin
    @(negedge clk);
    if (pready === 1'b1) break;
    step();
  end
  check(cycle == released + 1 && pslverr === 1'b0, "write set up in reset answered wrongly");
  step();
  psel = 1'b0;
  penable = 1'b0;
  expect_register(SCRATCH, 32'h600D_F00D);

  // setup phase in the first cycle after reset
  reset_dut();
  released = cycle;
  expect_register(SCRATCH, 32'h0);
  check(last_done == released + 1, "read set up in the first cycle after reset was not zero wait");
  reset_dut();
  released = cycle;
  write_register(SCRATCH, 32'h0000_0042);
  check(last_done == released + 1, "write set up in the first cycle after reset was not zero wait");
  expect_register(SCRATCH, 32'h42);
endtask

// rst high for one cycle, the schedules kept
task automatic reset_pulse();
  rst = 1'b1;
  step();
  rst = 1'b0;
endtask

// access with rst high for one cycle, offset cycles after its setup phase
task automatic access_across_reset(input bit write, input int address, input logic [31:0] data,
                                   input int unsigned offset, output logic [31:0] read_data,
                                   output logic error, output int unsigned answered);
  int unsigned setup = cycle;
  fork
    begin
      wait_until(setup + offset);
      reset_pulse();
    end
  join_none
  apb_access(write, address, data, 4'hF, read_data, error);
  answered = last_done - setup;
  wait fork;
endtask

// no strobe, commit or slot left over from before a one-cycle reset
task automatic expect_idle_after_reset(input int unsigned cycles, input cfg_t reset_cfg,
                                       input string where);
  repeat (cycles) begin
    @(negedge clk);
    check(slot.running === 1'b0 && slot.tag.valid === 1'b0 && slot.commit === 1'b0 &&
              slot.crossing_zero === 1'b0 && slot.resync === 1'b0 && slot.accept === 1'b0 &&
              slot.test_pulse === 1'b0, $sformatf("%s: slot or commit active after the reset", where));
    check(cfg.bank[0] === reset_cfg && cfg.bank[1] === reset_cfg, $sformatf(
          "%s: bank not at its reset value", where));
    check(irq === 1'b0 && pready === 1'b0, $sformatf("%s: irq or pready after the reset", where));
    step();
  end
endtask

task automatic test_one_cycle_reset();
  cfg_t reset_cfg;
  logic [31:0] data;
  logic error;
  int unsigned answered;
  int unsigned writes;
  int unsigned k;
  int unsigned at;
  tag_t tag;
  logic running;
  logic [PHASE_W-1:0] phase;
  logic commit;
  test_name = "one-cycle reset";
  shadow_reset_values();
  reset_cfg = cfg_of(shadow_value);

  // local accesses with the reset in the setup or the access phase
  for (int unsigned offset = 0; offset < 2; offset++) begin
    reset_dut();
    write_register(SCRATCH, 32'h5A5A_0001 + offset);
    access_across_reset(1'b0, SCRATCH, '0, offset, data, error, answered);
    check(error === 1'b0 && data === 32'h0, $sformatf(
          "read with a reset %0d cycles after setup: %h, error %b", offset, data, error));
    check(answered == offset + 2, $sformatf(
          "read with a reset %0d cycles after setup answered after %0d cycles", offset, answered));
  end
  access_across_reset(1'b1, SCRATCH, 32'h0BAD_F00D, 1, data, error, answered);
  check(error === 1'b0 && answered == 3, "write with a reset in its access phase");
  expect_register(SCRATCH, 32'h0BAD_F00D);

  // monitoring accesses with the reset in the cycle the target answers
  reset_dut();
  mon_wait_states = 2;
  writes = mon_writes;
  access_across_reset(1'b1, 'h1230, 32'h1357_9BDF, 3, data, error, answered);
  step();
  check(error === 1'b0 && mon_writes == writes + 1 && mon_last_address == 16'h1230 &&
            mon_last_data == 32'h1357_9BDF, $sformatf(
        "mon write across a reset: %0d writes, error %b", mon_writes - writes, error));
  access_across_reset(1'b0, 'h1234, '0, 3, data, error, answered);
  check(error === 1'b0 && data === mon_data_of(16'h1234), $sformatf(
        "mon read across a reset: %h, error %b", data, error));
  mon_wait_states = 0;

  // pending commit request and shadow writes
  reset_and_start();
  write_register(QUIET_BOUND, 32'h0AA);
  write_register(IRQ_ENABLE, 32'hFF);
  write_register(CTRL, 32'h1);
  k = current_slot() + 2;
  command(t(k), RESYNC);
  reset_pulse();
  expect_idle_after_reset(t(k) + 4 - cycle, reset_cfg, "pending commit");
  expect_register(CTRL, 32'h0);
  expect_register(STATUS, 32'h4);
  expect_register(QUIET_BOUND, 32'h8);
  expect_register(IRQ_ENABLE, 32'h0);
  expect_register(COMMIT_COUNT, 0);
  write_register(QUIET_BOUND, 32'h0BB);
  expect_register(QUIET_BOUND, 32'h0BB);
  expect_register(REFUSED_COUNT, 0);

  // commit in flight, reset in the decision cycle and in the copy cycle
  for (int unsigned offset = 1; offset <= 2; offset++) begin
    random_state = 32'h0D15_EA5E + offset;
    reset_and_start();
    write_random_shadow();
    write_register(CTRL, 32'h1);
    k = current_slot() + 2;
    command(t(k), RESYNC);
    wait_until(t(k) + offset);
    reset_pulse();
    expect_idle_after_reset(12, reset_cfg, $sformatf("commit reset at t(k) + %0d", offset));
    expect_register(CTRL, 32'h0);
    expect_register(STATUS, 32'h4);
    expect_register(COMMIT_COUNT, 0);
    expect_register(DEFER_COUNT, 0);
    expect_register(IRQ_STATUS, 32'h0);
    foreach (shadow_addresses[i]) begin
      expect_register(shadow_addresses[i], reset_value(shadow_addresses[i]));
    end
  end

  // fast commands sampled in or just before the reset cycle, then a
  // crossing-zero in the first cycle after it
  for (int unsigned offset = 0; offset < 2; offset++) begin
    reset_and_start();
    k = current_slot() + 2;
    command(t(k), CZ | RESYNC | ACCEPT | TEST_PULSE);
    at = t(k) + offset;
    command(at + 1, CZ);
    wait_until(at);
    reset_pulse();
    sample_at(at + 1, tag, running, phase, commit);
    check(!running && !tag.valid, $sformatf(
          "command %0d cycles before the reset acted after it", offset));
    sample_at(at + 2, tag, running, phase, commit);
    check(running && phase == 0 && tag.valid && tag.bcid == 0 && tag.slot == 0 && tag.epoch == 0,
          $sformatf("crossing-zero after a one-cycle reset: running %b phase %0d crossing %0d slot %0d",
                    running, phase, tag.bcid, tag.slot));
    expect_register(CZ_IGNORED_COUNT, 0);
  end

  // restart in flight
  reset_and_start();
  write_register(CTRL, 32'h2);
  k = current_slot() + 2;
  wait_until(t(k) + 4);
  reset_pulse();
  expect_register(STATUS, 32'h4);
  t0 = cycle + 1;
  command(t0, CZ);
  sample_at(t0 + 1, tag, running, phase, commit);
  check(running && tag.valid && tag.bcid == 0 && tag.slot == 0, "slot after a reset while draining");
  expect_register(STATUS, 32'h1);

  // interrupt raised before the reset
  reset_dut();
  write_register(IRQ_ENABLE, 32'hFF);
  at = cycle + 2;
  event_at[at] = 8'h10;
  wait_until(at + 2);
  @(negedge clk);
  check(irq === 1'b1, "no irq before the reset");
  step();
  reset_pulse();
  @(negedge clk);
  check(irq === 1'b0, "irq in the first cycle after a one-cycle reset");
  step();
  expect_register(IRQ_STATUS, 32'h0);
  expect_register(IRQ_ENABLE, 32'h0);
endtask

task automatic test_slot_start();
  tag_t tag;
  logic running;
  logic [PHASE_W-1:0] phase;
  logic commit;
  logic [31:0] data;
  test_name = "slot start";
  reset_and_start();
  @(negedge clk);
  check(slot.running === 1'b0, "slot runs in the cycle of the crossing-zero sample");
  step();
  @(negedge clk);
  check(
      slot.running === 1'b1 && slot.phase == 0 && slot.slot_start === 1'b1 &&
            slot.crossing_zero === 1'b1 && slot.resync === 1'b0,
      "first internal cycle is not phase 0 of a started slot");
  check(
      slot.tag.valid === 1'b1 && slot.tag.bcid == 0 && slot.tag.slot == 0 &&
            slot.tag.epoch === 1'b0,
      "tag of crossing 0");
  step();
  for (int p = 1; p < PHASES; p++) begin
    sample_at(t0 + 1 + p, tag, running, phase, commit);
    check(running === 1'b1 && phase == p && tag.bcid == 0 && tag.slot == 0, $sformatf(
          "phase %0d of slot 0", p));
  end
  for (int k = 1; k < 4; k++) begin
    sample_at(t(k) + 1, tag, running, phase, commit);
    check(phase == 0 && tag.valid === 1'b1 && tag.bcid == k && tag.slot == k, $sformatf(
          "slot %0d: bcid %0d, index %0d", k, tag.bcid, tag.slot));
  end
  read_at(t(5) + 1, BCID, 5);
  read_at(t(5) + 3, SLOT_INDEX, 5);
  read_at(t(6) + 1, STATUS, 32'h1);
endtask

task automatic test_fast_command_decode();
  int unsigned bcid = 0;
  test_name = "fast-command decode";
  reset_and_start();
  for (int combo = 0; combo < 16; combo++) begin
    int unsigned k = 2 + 2 * combo;
    command(t(k), 4'(combo));
    for (int p = 1; p < PHASES; p++) command(t(k + 1) + p, RESYNC | ACCEPT | TEST_PULSE);
  end
  for (int k = 1; k < 34; k++) begin
    wait_until(t(k) + 1);
    @(negedge clk);
    if (k >= 2 && k % 2 == 0) begin
      int combo = (k - 2) / 2;
      check(
          slot.crossing_zero === combo[0] && slot.resync === combo[1] &&
                slot.accept === combo[2] && slot.test_pulse === combo[3],
          $sformatf(
          "command %b decoded as %b%b%b%b",
          4'(combo),
          slot.test_pulse,
          slot.accept,
          slot.resync,
          slot.crossing_zero
          ));
      bcid = combo[0] ? 0 : bcid + 1;
    end else begin
      check(!slot.crossing_zero && !slot.resync && !slot.accept && !slot.test_pulse,
            "strobe without a command");
      bcid++;
    end
    check(slot.tag.bcid == bcid, $sformatf(
          "slot %0d has crossing %0d, expected %0d", k, slot.tag.bcid, bcid));
    for (int p = 1; p < PHASES; p++) begin
      step();
      @(negedge clk);
      check(!slot.crossing_zero && !slot.resync && !slot.accept && !slot.test_pulse,
            "strobe away from phase 0");
    end
    step();
  end
  expect_register(CZ_IGNORED_COUNT, 0);
endtask

task automatic test_crossing_zero_off_phase();
  tag_t tag;
  logic running;
  logic [PHASE_W-1:0] phase;
  logic commit;
  test_name = "crossing-zero off phase";
  reset_and_start();
  for (int p = 1; p < PHASES; p++) command(t(2) + p, CZ);
  command(t(5), CZ);
  sample_at(t(3) + 1, tag, running, phase, commit);
  check(tag.bcid == 3, "off-phase crossing-zero reloaded the crossing number");
  expect_register(CZ_IGNORED_COUNT, 8);
  expect_register(IRQ_STATUS, 32'h2);
  sample_at(t(5) + 1, tag, running, phase, commit);
  check(tag.bcid == 0 && tag.slot == 5, "crossing-zero at phase 0 did not reload");
  sample_at(t(6) + 1, tag, running, phase, commit);
  check(tag.bcid == 1 && tag.slot == 6, "crossing after the reload");
  expect_register(CZ_IGNORED_COUNT, 8);
endtask

task automatic test_crossing_wrap();
  tag_t tag;
  logic running;
  logic [PHASE_W-1:0] phase;
  logic commit;
  test_name = "crossing wrap";
  reset_and_start();
  sample_at(t(4095) + 1, tag, running, phase, commit);
  check(tag.bcid == 4095 && tag.slot == 4095, "crossing 4095");
  sample_at(t(4096) + 1, tag, running, phase, commit);
  check(tag.bcid == 0 && tag.slot == 4096 && tag.valid, "crossing after 4095");
  read_at(t(4097) + 1, BCID, 1);
  sample_at(t(65535) + 1, tag, running, phase, commit);
  check(tag.slot == 65535 && tag.bcid == 65535 % 4096, "slot index 65535");
  sample_at(t(65536) + 1, tag, running, phase, commit);
  check(tag.slot == 0 && tag.bcid == 0, "slot index after 65535");
endtask

task automatic test_commit_at_resync();
  cfg_t expected;
  cfg_t reset_cfg;
  tag_t tag;
  logic running;
  logic [PHASE_W-1:0] phase;
  logic commit;
  int unsigned k;
  test_name = "commit at resync";
  random_state = 32'h00C0_FFEE;
  reset_and_start();
  shadow_reset_values();
  reset_cfg = cfg_of(shadow_value);
  write_random_shadow();
  expected = cfg_of(shadow_value);
  check(cfg.bank[0] === reset_cfg && cfg.bank[1] === reset_cfg, "bank changed before a commit");
  write_register(CTRL, 32'h1);
  expect_register(CTRL, 32'h1);
  expect_register(STATUS, 32'h9);
  k = current_slot() + 2;
  command(t(k), RESYNC);
  sample_at(t(k) + 1, tag, running, phase, commit);
  check(!commit && tag.epoch === 1'b0, "commit before the copy cycle");
  sample_at(t(k) + 2, tag, running, phase, commit);
  check(commit === 1'b1 && phase == 1 && tag.epoch === 1'b0, "no commit at t(k) + 2");
  sample_at(t(k) + 3, tag, running, phase, commit);
  check(!commit, "commit longer than one cycle");
  check(cfg.bank[1] === expected, "bank 1 does not hold the written shadow");
  check(cfg.bank[0] === reset_cfg, "bank 0 changed by the commit");
  sample_at(t(k) + 9, tag, running, phase, commit);
  check(phase == 8 && tag.epoch === 1'b0, "crossing k changed epoch");
  sample_at(t(k + 1) + 1, tag, running, phase, commit);
  check(tag.epoch === 1'b1 && tag.valid, "crossing k + 1 not on the new epoch");
  expect_register(CTRL, 32'h0);
  expect_register(STATUS, 32'h21);
  expect_register(COMMIT_COUNT, 1);
  expect_register(IRQ_STATUS, 32'h1);
  foreach (shadow_addresses[i]) begin
    expect_register(shadow_addresses[i], shadow_value[shadow_addresses[i]]);
  end
endtask

task automatic test_commit_spacing();
  test_name = "commit spacing";
  for (int unsigned gap = 1; gap <= 8; gap++) begin
    int unsigned j;
    int unsigned m;
    cfg_t first;
    cfg_t second;
    reset_and_start();
    shadow_reset_values();
    first = cfg_of(shadow_value);
    write_register(CTRL, 32'h1);
    j = current_slot() + 2;
    m = gap < 6 ? j + 6 : j + gap;
    command(t(j), RESYNC);
    command(t(j + gap), RESYNC);
    if (gap < 5) command(t(j + gap + 1), RESYNC);
    fork
      begin
        // slot.commit and the epoch of every crossing from slot j - 1 on
        for (int unsigned c = t(j - 1) + 1; c <= t(m + 3) + 1; c++) begin
          int unsigned k = (c - t0 - 1) / PHASES;
          bit expected_epoch = k > j && k <= m;
          wait_until(c);
          @(negedge clk);
          check(slot.commit === (c == t(j) + 2 || c == t(m) + 2), $sformatf(
                "gap %0d: slot.commit %b in cycle %0d", gap, slot.commit, c));
          check(slot.tag.epoch === expected_epoch, $sformatf(
                "gap %0d: crossing of slot %0d on epoch %b", gap, k, slot.tag.epoch));
          if (c == t(m) + 3) begin
            check(cfg.bank[0] === second, $sformatf("gap %0d: bank 0 after the second commit", gap
                  ));
            check(cfg.bank[1] === first, $sformatf("gap %0d: bank 1 after the second commit", gap));
          end
        end
      end
      begin
        write_at(t(j) + 3, QUIET_BOUND, 100 + gap, 1'b0);
        shadow_value[QUIET_BOUND] = 100 + gap;
        second = cfg_of(shadow_value);
        write_at(t(j) + 5, CTRL, 32'h1, 1'b0);
        if (gap < 6) begin
          read_at(t(j + gap) + 3, STATUS, 32'h39);
          read_at(t(j + 6), CTRL, 32'h1);
        end
      end
    join
    expect_register(DEFER_COUNT, gap < 6 ? 1 : 0);
    expect_register(COMMIT_COUNT, 2);
    expect_register(STATUS, 32'h1);
  end
endtask

task automatic test_write_in_commit_cycle();
  int unsigned k;
  cfg_t expected;
  test_name = "write in commit cycle";
  reset_and_start();
  shadow_reset_values();
  expected = cfg_of(shadow_value);
  write_register(CTRL, 32'h1);
  k = current_slot() + 2;
  command(t(k), RESYNC);
  write_at(t(k) + 1, QUIET_BOUND, 32'h123, 1'b1);
  check(cfg.bank[1] === expected, "bank holds a write refused in the commit cycle");
  expect_register(QUIET_BOUND, 8);
  expect_register(REFUSED_COUNT, 1);

  // a write completing in the cycle after the commit cycle is taken by the
  // shadow and not by the bank
  write_register(CTRL, 32'h1);
  k = k + 6;
  command(t(k), RESYNC);
  write_at(t(k) + 2, JET_SEED, 32'h456, 1'b0);
  step();
  check(cfg.bank[0] === expected, "bank holds a write made after the commit cycle");
  expect_register(JET_SEED, 32'h456);
  expect_register(REFUSED_COUNT, 1);

  // request bit around the commit cycle
  write_register(CTRL, 32'h1);
  k = k + 6;
  command(t(k), RESYNC);
  read_at(t(k) + 1, CTRL, 32'h1);
  write_register(CTRL, 32'h1);
  k = k + 6;
  command(t(k), RESYNC);
  read_at(t(k) + 2, CTRL, 32'h0);

  // request written in the cycle of the resync sample waits for the next resync
  k = k + 6;
  command(t(k), RESYNC);
  command(t(k + 1), RESYNC);
  write_at(t(k) + 1, CTRL, 32'h1, 1'b0);
  read_at(t(k) + 3, CTRL, 32'h1);
  read_at(t(k + 1) + 2, CTRL, 32'h0);
  expect_register(COMMIT_COUNT, 5);
  expect_register(DEFER_COUNT, 0);

  // a second request completing in the commit cycle is taken by that commit
  k = k + 8;
  write_register(CTRL, 32'h1);
  command(t(k), RESYNC);
  command(t(k + 6), RESYNC);
  write_at(t(k) + 1, CTRL, 32'h1, 1'b0);
  read_at(t(k) + 3, CTRL, 32'h0);
  wait_until(t(k + 6) + 4);
  expect_register(COMMIT_COUNT, 6);
endtask

task automatic test_refused_while_pending();
  int unsigned k;
  test_name = "refused while pending";
  reset_and_start();
  write_register(QUIET_BOUND, 32'h0AA);
  write_register(CTRL, 32'h1);
  write_register(QUIET_BOUND, 32'h0BB, 4'hF, 1'b1);
  write_register(row_factor(3), 32'h0, 4'hF, 1'b1);
  write_register(geom_mask(4), 32'hFFFF, 4'b0001, 1'b1);
  write_register(SCRATCH, 32'h77);
  expect_register(QUIET_BOUND, 32'h0AA);
  expect_register(row_factor(3), 32'h03FF_03FF);
  expect_register(geom_mask(4), 32'h0);
  expect_register(SCRATCH, 32'h77);
  expect_register(REFUSED_COUNT, 3);
  expect_register(STATUS, 32'h9);
  k = current_slot() + 2;
  command(t(k), RESYNC);
  wait_until(t(k) + 3);
  write_register(QUIET_BOUND, 32'h0CC);
  expect_register(QUIET_BOUND, 32'h0CC);
  check(cfg.bank[1].quiet_bound == 12'h0AA && cfg.bank[0].quiet_bound == 12'd8,
        "banks after a commit with refused writes");
  expect_register(REFUSED_COUNT, 3);
endtask

task automatic test_commit_while_stopped();
  cfg_t expected;
  int unsigned done;
  test_name = "commit while stopped";
  random_state = 32'h5EED_0003;
  reset_dut();
  write_random_shadow();
  expected = cfg_of(shadow_value);
  done = cycle + 1;
  fork
    begin
      for (int unsigned c = done; c <= done + 3; c++) begin
        wait_until(c);
        @(negedge clk);
        check(slot.commit === (c == done + 1), $sformatf(
              "slot.commit %b in cycle %0d", slot.commit, c));
        if (c == done + 2) begin
          check(cfg.bank[0] === expected && cfg.bank[1] === expected,
                "both banks must hold the shadow after a commit while stopped");
        end
      end
    end
    begin
      write_at(done, CTRL, 32'h1, 1'b0);
      write_at(done + 2, QUIET_BOUND, 32'h1, 1'b0);
    end
  join
  expect_register(STATUS, 32'h4);
  expect_register(CTRL, 32'h0);
  expect_register(COMMIT_COUNT, 1);
  expect_register(REFUSED_COUNT, 0);
  check(cfg.bank[0] === expected && cfg.bank[1] === expected,
        "a write after the commit while stopped reached a bank");
  expect_register(IRQ_STATUS, 32'h1);

  // the first crossing runs on epoch 0 with the committed settings
  t0 = cycle + 2;
  command(t0, CZ);
  wait_until(t0 + 1);
  @(negedge clk);
  check(slot.tag.valid && slot.tag.epoch === 1'b0 && cfg.bank[0] === expected,
        "first crossing after a commit while stopped");
  step();
endtask

task automatic test_restart();
  tag_t tag;
  logic running;
  logic [PHASE_W-1:0] phase;
  logic commit;
  int unsigned k;
  int unsigned stop_cycle;
  test_name = "restart";
  reset_and_start();
  k = 3;
  command(t(k + 1), CZ);
  command(t(k + 2), ACCEPT);
  command(t(k + 3), CZ);
  command(t(k + 3) + 4, CZ);
  fork
    begin
      for (int unsigned s = k; s <= k + 7; s++) begin
        wait_until(t(s) + 1);
        @(negedge clk);
        if (s <= k + 6) begin
          check(slot.running === 1'b1 && slot.slot_start === 1'b1 && slot.tag.slot == s, $sformatf(
                "slot %0d not running while draining", s));
          check(slot.tag.valid === (s == k), $sformatf("slot %0d: tag.valid %b", s, slot.tag.valid
                ));
          check(slot.crossing_zero === 1'b0, "crossing-zero accepted while draining");
          check(slot.accept === (s == k + 2), "accept while draining");
        end else begin
          check(slot.running === 1'b0 && slot.tag.valid === 1'b0, "slot did not stop at k + 7");
        end
      end
    end
    begin
      write_at(t(k) + 5, CTRL, 32'h2, 1'b0);
      read_at(t(k + 1) + 3, STATUS, 32'h3);
      write_at(t(k + 4) + 3, CTRL, 32'h2, 1'b0);
      write_at(t(k + 5) + 2, CTRL, 32'h1, 1'b0);
      read_at(t(k + 6) + 1, STATUS, 32'hB);
    end
  join
  stop_cycle = t(k + 7) + 1;
  check(cycle >= stop_cycle, "restart test out of step");
  expect_register(STATUS, 32'h4);
  // both hold the values of the last drained slot while the slot waits
  expect_register(SLOT_INDEX, k + 6);
  expect_register(BCID, k + 6);
  expect_register(CZ_IGNORED_COUNT, 3);
  expect_register(COMMIT_COUNT, 1);
  write_register(CTRL, 32'h2);
  step(20);
  expect_register(STATUS, 32'h4);

  // the next crossing-zero starts crossing 0, the slot index continues
  t0 = cycle + 3;
  command(t0, CZ);
  sample_at(t0 + 1, tag, running, phase, commit);
  check(running && phase == 0 && tag.valid && tag.bcid == 0 && tag.slot == k + 7, $sformatf(
        "restart: crossing %0d, slot %0d", tag.bcid, tag.slot));
  sample_at(t0 + 10, tag, running, phase, commit);
  check(tag.valid && tag.bcid == 1 && tag.slot == k + 8, "slot after the restart");

  // a crossing-zero at the would-be phase 0 of slot k + 7 is ignored, and the next one starts
  t0 = t0 - PHASES * (k + 7);
  k  = k + 10;
  command(t(k + 7), CZ);
  command(t(k + 7) + 1, CZ);
  write_at(t(k) + 2, CTRL, 32'h2, 1'b0);
  for (int unsigned s = k + 1; s <= k + 6; s++) begin
    sample_at(t(s) + 1, tag, running, phase, commit);
    check(running && phase == 0 && !tag.valid, $sformatf("slot %0d after restart", s));
  end
  sample_at(t(k + 7) + 1, tag, running, phase, commit);
  check(!running, "crossing-zero in the stop cycle starts the slot");
  sample_at(t(k + 7) + 2, tag, running, phase, commit);
  check(running && phase == 0 && tag.valid && tag.bcid == 0 && tag.slot == k + 7,
        $sformatf("crossing after a back-to-back restart: running %0b phase %0d valid %0b crossing %0d slot %0d",
                  running, phase, tag.valid, tag.bcid, tag.slot));
  expect_register(CZ_IGNORED_COUNT, 4);
endtask

// BCID and SLOT_INDEX from phase 0 of the last drained slot of a restart to the
// second slot after the next start. They hold the values of the last drained
// slot from the stop cycle to the crossing-zero that starts the slot again, a
// crossing-zero in the stop cycle starts nothing, and the slot that starts
// follows the last drained slot with crossing 0. Reads complete every other
// cycle, so a pass reads one register in every cycle of one parity, and the
// eight passes read both registers in every cycle, with the start in the cycle
// right after the stop cycle or twelve cycles later.
task automatic test_restart_slot_regs();
  int unsigned k;
  int unsigned zero_slot;
  int unsigned stop_cycle;
  int unsigned start_cycle;
  int unsigned slot_number;
  int unsigned bcid;
  int address;
  test_name = "restart slot registers";
  reset_and_start();
  // a crossing-zero while running, so that the two registers differ
  command(t(2), CZ);
  zero_slot = 2;
  k = 4;
  for (int pass = 0; pass < 8; pass++) begin
    address = pass[0] ? SLOT_INDEX : BCID;
    stop_cycle = t(k + 7) + 1;
    start_cycle = stop_cycle + (pass[2] ? 1 : 13);
    command(t(k + 7), CZ);
    command(start_cycle - 1, CZ);
    write_at(t(k) + 5, CTRL, 32'h2, 1'b0);
    for (int unsigned done = t(k + 6) + 1 + pass[1]; done < start_cycle + 2 * PHASES;
         done += 2) begin
      if (done < stop_cycle) begin
        slot_number = (done - t0 - 1) / PHASES;
        bcid = slot_number - zero_slot;
      end else if (done < start_cycle) begin
        slot_number = k + 6;
        bcid = slot_number - zero_slot;
      end else begin
        slot_number = k + 7 + (done - start_cycle) / PHASES;
        bcid = slot_number - (k + 7);
      end
      read_at(done, address, address == SLOT_INDEX ? slot_number : bcid);
    end
    // slot numbers go on from the new start
    t0 = start_cycle - 1 - PHASES * (k + 7);
    zero_slot = k + 7;
    k = k + 10;
  end
  expect_register(CZ_IGNORED_COUNT, 8);
endtask

task automatic test_clear_with_increment();
  int unsigned k;
  int unsigned at;
  test_name = "clear with increment";
  reset_and_start();

  // crossing-zero ignored in the cycle of the clearing write
  for (int p = 1; p <= 5; p++) command(t(2) + p, CZ);
  at = t(4) + 1 + 3;
  command(at - 1, CZ);
  wait_until(t(3));
  expect_register(CZ_IGNORED_COUNT, 5);
  write_at(at, CZ_IGNORED_COUNT, 0, 1'b0);
  expect_register(CZ_IGNORED_COUNT, 1);

  // commit in the cycle of the clearing write
  write_register(CTRL, 32'h1);
  k = current_slot() + 2;
  command(t(k), RESYNC);
  write_at(t(k) + 1, COMMIT_COUNT, 0, 1'b0);
  expect_register(COMMIT_COUNT, 1);

  // deferral in the cycle of the clearing write
  write_register(CTRL, 32'h1);
  command(t(k + 2), RESYNC);
  wait_until(t(k + 6) + 3);
  expect_register(DEFER_COUNT, 1);
  expect_register(COMMIT_COUNT, 2);
  write_register(CTRL, 32'h1);
  command(t(k + 8), RESYNC);
  write_at(t(k + 8) + 1, DEFER_COUNT, 0, 1'b0);
  expect_register(DEFER_COUNT, 1);

  // interrupt cause set in the cycle of its clearing write
  at = cycle + 6;
  event_at[at] = 8'h20;
  write_at(at, IRQ_STATUS, 32'h20, 1'b0);
  expect_register(IRQ_STATUS, 32'h23);
  write_register(IRQ_STATUS, 32'hFF);
  expect_register(IRQ_STATUS, 32'h0);
endtask

task automatic test_irq();
  int unsigned at;
  test_name = "irq";
  reset_dut();
  for (int b = 0; b < IRQ_W; b++) begin
    at = cycle + 3;
    event_at[at] = 8'(1 << b);
    wait_until(at + 1);
    @(negedge clk);
    check(irq === 1'b0, "irq while its cause is disabled");
    step();
    expect_register(IRQ_STATUS, 1 << b);
    write_register(IRQ_ENABLE, 1 << b);
    @(negedge clk);
    check(irq === 1'b1, $sformatf("irq not raised for cause %0d", b));
    step();
    write_register(IRQ_ENABLE, ~(1 << b) & 8'hFF);
    @(negedge clk);
    check(irq === 1'b0, "irq with the cause disabled");
    step();
    write_register(IRQ_ENABLE, 8'hFF);
    write_register(IRQ_STATUS, 1 << b);
    @(negedge clk);
    check(irq === 1'b0, "irq after the cause was cleared");
    step();
    write_register(IRQ_ENABLE, 0);
  end

  // causes raised by ctl itself
  write_register(IRQ_ENABLE, 32'h3);
  write_register(CTRL, 32'h1);
  step();
  @(negedge clk);
  check(irq === 1'b1, "no irq for COMMIT_DONE");
  step();
  expect_register(IRQ_STATUS, 32'h1);
  write_register(IRQ_STATUS, 32'h1);
  t0 = cycle + 1;
  command(t0, CZ);
  command(t0 + 4, CZ);
  wait_until(t0 + 6);
  @(negedge clk);
  check(irq === 1'b1, "no irq for CZ_IGNORED");
  step();
  expect_register(IRQ_STATUS, 32'h2);
endtask

task automatic test_counter_saturation();
  test_name = "counter saturation";
  reset_dut();
  @(negedge clk);
  force dut.u_regs.commit_count_q = 32'hFFFF_FFFE;
  u_model.commit_count = 64'hFFFF_FFFE;
  step();
  release dut.u_regs.commit_count_q;
  expect_register(COMMIT_COUNT, 32'hFFFF_FFFE);
  write_register(CTRL, 32'h1);
  step(2);
  expect_register(COMMIT_COUNT, 32'hFFFF_FFFF);
  write_register(CTRL, 32'h1);
  step(2);
  expect_register(COMMIT_COUNT, 32'hFFFF_FFFF);
  write_register(COMMIT_COUNT, 0);
  expect_register(COMMIT_COUNT, 0);
endtask

task automatic test_pileup_registers();
  logic [31:0] control_value;
  logic [31:0] fallback_value;
  cfg_t first;
  cfg_t second;
  int unsigned k;
  test_name = "pile-up registers";
  reset_dut();
  shadow_reset_values();

  // reset values, fields of both banks
  expect_register(PILEUP_CTRL, 32'h0010_0100);
  expect_register(PILEUP_FALLBACK, 32'h0);
  for (int b = 0; b < 2; b++) begin
    check(cfg.bank[b].pileup_enable === 1'b0 && cfg.bank[b].pileup_min_count === 8'd1 &&
              cfg.bank[b].pileup_quiet === 12'd16 && cfg.bank[b].pileup_fallback === 16'd0,
          $sformatf("bank %0d pile-up fields at reset", b));
  end

  // byte strobes
  control_value = 32'h0010_0100;
  fallback_value = 32'h0;
  for (int strobe = 0; strobe < 16; strobe++) begin
    logic [31:0] data = 32'h9E5A_C3F1 ^ (32'h1111_1111 * strobe);
    write_register(PILEUP_CTRL, data, 4'(strobe));
    control_value = merge(control_value, data, 4'(strobe)) & writable_bits(PILEUP_CTRL);
    expect_register(PILEUP_CTRL, control_value);
    write_register(PILEUP_FALLBACK, ~data, 4'(strobe));
    fallback_value = merge(fallback_value, ~data, 4'(strobe)) & writable_bits(PILEUP_FALLBACK);
    expect_register(PILEUP_FALLBACK, fallback_value);
  end

  // commit while stopped fills both banks
  write_register(PILEUP_CTRL, 32'hFFFF_FFFF);
  write_register(PILEUP_FALLBACK, 32'hFFFF_FFFF);
  shadow_value[PILEUP_CTRL] = 32'h0FFF_FF01;
  shadow_value[PILEUP_FALLBACK] = 32'h0000_FFFF;
  first = cfg_of(shadow_value);
  write_register(CTRL, 32'h1);
  step(2);
  check(cfg.bank[0] === first && cfg.bank[1] === first,
        "commit while stopped did not copy the pile-up fields into both banks");
  check(cfg.bank[0].pileup_enable === 1'b1 && cfg.bank[0].pileup_min_count === 8'hFF &&
            cfg.bank[0].pileup_quiet === 12'hFFF && cfg.bank[0].pileup_fallback === 16'hFFFF,
        "pile-up fields of bank 0 after a commit while stopped");
  expect_register(PILEUP_CTRL, 32'h0FFF_FF01);
  expect_register(PILEUP_FALLBACK, 32'h0000_FFFF);

  // reads while the slot runs
  t0 = cycle + 1;
  command(t0, CZ);
  step(3);
  write_register(PILEUP_CTRL, 32'h0123_4501);
  write_register(PILEUP_FALLBACK, 32'h0000_1234);
  expect_register(PILEUP_CTRL, 32'h0123_4501);
  expect_register(PILEUP_FALLBACK, 32'h0000_1234);
  shadow_value[PILEUP_CTRL] = 32'h0123_4501;
  shadow_value[PILEUP_FALLBACK] = 32'h0000_1234;
  second = cfg_of(shadow_value);
  check(cfg.bank[0] === first && cfg.bank[1] === first, "a shadow write reached a bank");

  // refused while the commit is requested
  write_register(CTRL, 32'h1);
  write_register(PILEUP_CTRL, 32'h0000_0000, 4'hF, 1'b1);
  write_register(PILEUP_CTRL, 32'h0000_0000, 4'b0001, 1'b1);
  write_register(PILEUP_FALLBACK, 32'h0000_0000, 4'b0010, 1'b1);
  write_register(PILEUP_FALLBACK, 32'hFFFF_FFFF, 4'b0000, 1'b1);
  expect_register(PILEUP_CTRL, 32'h0123_4501);
  expect_register(PILEUP_FALLBACK, 32'h0000_1234);
  expect_register(REFUSED_COUNT, 4);
  expect_register(STATUS, 32'h9);

  // commit at a resync into the idle bank
  k = current_slot() + 2;
  command(t(k), RESYNC);
  wait_until(t(k) + 3);
  check(cfg.bank[1] === second, "bank 1 does not hold the pile-up settings of the commit");
  check(cfg.bank[0] === first, "bank 0 changed by the commit");
  expect_register(STATUS, 32'h21);
  expect_register(COMMIT_COUNT, 2);
  expect_register(REFUSED_COUNT, 4);
  write_register(PILEUP_CTRL, 32'h0000_0000);
  write_register(PILEUP_FALLBACK, 32'h0000_0000);
  expect_register(PILEUP_CTRL, 32'h0);
  expect_register(PILEUP_FALLBACK, 32'h0);
  check(cfg.bank[1] === second && cfg.bank[0] === first, "a write after the commit reached a bank");
endtask

// random traffic on the bus and the fast-command port, checked by the model
task automatic test_random(input int unsigned seed);
  logic [31:0] data;
  logic error;
  int unsigned accesses = 0;
  int unsigned resets = 0;
  int unsigned end_cycle;
  test_name = $sformatf("random %h", seed);
  random_state = seed;
  reset_dut();
  random_commands = 1'b1;
  random_events = 1'b1;
  end_cycle = cycle + RANDOM_CYCLES;
  while (cycle < end_cycle) begin
    int unsigned choice = random_below(100);
    int address;
    logic [31:0] value = random32();
    logic [3:0] strobe = random_below(4) == 0 ? 4'(random32()) : 4'hF;
    bit write = random_below(2) == 0;
    if (choice < 35) begin
      address = shadow_addresses[random_below(shadow_addresses.size())];
    end else if (choice < 70) begin
      address = control_addresses[random_below(control_addresses.size())];
      if (address == CTRL) begin
        int unsigned kind = random_below(10);
        value = kind < 7 ? 32'h1 : kind < 8 ? 32'h2 : kind < 9 ? 32'h3 : 32'h0;
      end
    end else if (choice < 80) begin
      address = 'h1000 + 4 * random_below('h1C00);
      mon_wait_states = random_below(4);
    end else if (choice < 85) begin
      address = 'h8000 + 4 * random_below(64);
    end else if (choice < 92) begin
      address = 4 * random_below('h4000);
    end else begin
      address = -1;
      step(random_below(12));
    end
    if (random_below(700) == 0) begin
      int unsigned delay = random_below(3);
      int unsigned length = 1 + random_below(3);
      resets++;
      fork
        begin
          step(delay);
          rst = 1'b1;
          step(length);
          rst = 1'b0;
        end
      join_none
    end
    if (address >= 0) begin
      apb_access(write, address, value, strobe, data, error);
      accesses++;
    end
  end
  random_commands = 1'b0;
  random_events   = 1'b0;
  wait fork;
  step(4);
  $display("random %h: %0d accesses, %0d resets, %0d errors so far", seed, accesses, resets,
           errors);
  $display("random %h: so far %0d commits, %0d drain slots, %0d crossing-zero reloads,", seed,
           seen_commits, seen_drain_slots, seen_zero_reloads);
  $display("random %h: %0d refused writes, %0d error responses", seed, seen_refusals, seen_errors);
  check(seen_commits > 0 && seen_drain_slots > 0 && seen_zero_reloads > 0 && seen_refusals > 0,
        "random traffic did not reach commits, drains, reloads and refusals");
endtask
