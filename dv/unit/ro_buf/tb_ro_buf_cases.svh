// test sequence, included in tb_ro_buf

localparam bit SMALL = AGE_LIMIT < 8;
localparam int NEAR_LATENCY = SMALL ? 4 : 8;
localparam int WIDE_WINDOW = SMALL ? 1 : 3;
localparam int WAIT_LIMIT = 100000;

int last_flip_slot = -100;
string case_name = "setup";
int case_errors = 0;
int case_events = 0;

task automatic step(input int cycles = 1);
  repeat (cycles) @(negedge clk);
endtask

task automatic wait_slot(input int k);
  int start = cycle;
  while (slot_now < k) begin
    step();
    if (cycle - start > WAIT_LIMIT) begin
      fail("bench", $sformatf("%s: slot %0d never came", case_name, k));
      return;
    end
  end
endtask

task automatic wait_idle();
  int start = cycle;
  while (expected.size() != 0 || occupancy != 0 || added_pending != 0 || in_event) begin
    step();
    if (cycle - start > WAIT_LIMIT) begin
      fail("stream", $sformatf("%s: %0d events still expected after %0d cycles", case_name, expected.size(),
                               WAIT_LIMIT));
      return;
    end
  end
  step(4);
endtask

task automatic begin_case(input string name);
  case_name = name;
  case_errors = errors;
  case_events = events_checked;
  $display("case %s: start at cycle %0d, slot %0d", name, cycle, slot_now);
endtask

task automatic end_case();
  $display("case %s: %0d events checked, %0d errors", case_name, events_checked - case_events,
           errors - case_errors);
endtask

task automatic check(input bit condition, input string text);
  if (!condition) fail("bench", {case_name, ": ", text});
endtask

// register access, returns the id of its result
task automatic access(input bit write, input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                      input logic [3:0] strobe, input int start, output int id);
  int begun = cycle;
  id = host_issued++;
  host_queue.push_back('{write, address, data, strobe, start});
  while (host_done <= id) begin
    step();
    if (cycle - begun > 1000) begin
      fail("register", $sformatf("%s: access to %04h got no ready", case_name, address));
      return;
    end
  end
endtask

task automatic reg_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
  int id;
  access(1'b0, address, '0, 4'hF, cycle, id);
  data = host_data[id];
endtask

task automatic reg_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data,
                         input logic [3:0] strobe = 4'hF);
  int id;
  access(1'b1, address, data, strobe, cycle, id);
endtask

task automatic read_all();
  logic [31:0] data;
  for (int i = 0; i < 6; i++) reg_read(REG_RO_BASE + APB_ADDR_W'(4 * i), data);
endtask

function automatic void cfg_reset();
  for (int b = 0; b < 2; b++) begin
    cfg.bank[b] = '0;
    cfg.bank[b].readout_latency = LATENCY_RESET;
    cfg.bank[b].readout_window = WINDOW_RESET;
  end
endfunction

// write the bank not in use and flip the epoch from the next slot, as a commit does
task automatic set_readout(input int latency, input int window);
  bit target;
  if (slot_state == SLOT_STOPPED || slot_state == SLOT_WAITING) begin
    for (int b = 0; b < 2; b++) begin
      cfg.bank[b].readout_latency = LATENCY_W'(latency);
      cfg.bank[b].readout_window = WINDOW_W'(window);
    end
    return;
  end
  wait_slot(last_flip_slot + COMMIT_DRAIN_SLOTS);
  target = !epoch_knob;
  cfg.bank[target].readout_latency = LATENCY_W'(latency);
  cfg.bank[target].readout_window = WINDOW_W'(window);
  epoch_knob = target;
  last_flip_slot = next_slot;
  wait_slot(last_flip_slot);
endtask

// count accepts, gap slots apart, starting with the next slot
task automatic accepts(input int count, input int gap);
  int first = next_slot;
  for (int i = 0; i < count; i++) accept_at[first+gap*i] = 1'b1;
  wait_slot(first + gap * (count - 1));
endtask

task automatic accept_once();
  int k = next_slot;
  accept_at[k] = 1'b1;
  wait_slot(k);
endtask

task automatic case_registers_at_reset();
  logic [31:0] data;
  logic [APB_ADDR_W-1:0] unmapped[4] = '{16'h8018, 16'h801C, 16'h8080, 16'h80FC};
  begin_case("registers at reset");
  read_all();
  reg_read(REG_RO_WATERMARK, data);
  check(data == WATERMARK_RESET, "watermark reset value");
  foreach (unmapped[i]) begin
    reg_read(unmapped[i], data);
    reg_write(unmapped[i], 32'hFFFF_FFFF);
  end
  reg_write(REG_RO_OCCUPANCY, 32'h0000_0011);
  reg_read(REG_RO_OCCUPANCY, data);
  reg_write(REG_RO_WATERMARK, 32'hFFFF_FFFF, 4'b0001);
  reg_read(REG_RO_WATERMARK, data);
  reg_write(REG_RO_WATERMARK, 32'h0011_2233, 4'b1110);
  reg_read(REG_RO_WATERMARK, data);
  reg_write(REG_RO_WATERMARK, WATERMARK_RESET);
  for (int i = 2; i < 6; i++) reg_write(REG_RO_BASE + APB_ADDR_W'(4 * i), 32'h0);
  read_all();
  end_case();
endtask

task automatic case_before_start();
  begin_case("window before the start");
  start_request = 1'b1;
  wait_slot(0);
  accepts(3, 3);
  step(PHASES);
  check(model_window_errors == 3, "three windows before the start expected in error");
  read_all();
  end_case();
endtask

task automatic case_full_occupancy();
  int drops_before;
  begin_case("full occupancy, accepts three slots apart");
  fill_mode = 1'b1;
  bad_link_percent = 0;
  set_readout(NEAR_LATENCY, WIDE_WINDOW);
  wait_slot(slot_now + NEAR_LATENCY + 1);
  drops_before = model_drops;
  ready_mode = READY_ALWAYS;
  check_bubbles = 1'b1;
  accepts(24, 3);
  wait_idle();
  ready_mode = READY_RANDOM;
  ready_percent = 50;
  accepts(24, 3);
  wait_idle();
  check_bubbles = 1'b0;
  $display("case %s: %0d drops predicted", case_name, model_drops - drops_before);
  fill_mode = 1'b0;
  read_all();
  end_case();
endtask

task automatic case_backpressure();
  logic [31:0] data;
  int latency[4];
  int window[4];
  int percent[4] = '{50, 20, 50, 5};
  begin_case("random backpressure");
  nonzero_percent = 30;
  bad_link_percent = 10;
  latency = SMALL ? '{4, 4, 4, 4} : '{NEAR_LATENCY, 20, 9, 30};
  window = SMALL ? '{1, 0, 1, 1} : '{3, 2, 1, 3};
  for (int round = 0; round < 4; round++) begin
    set_readout(latency[round], window[round]);
    ready_mode = READY_RANDOM;
    ready_percent = percent[round];
    for (int i = 0; i < (round == 3 ? 30 : 20); i++) begin
      int gap = $urandom_range(6, 3);
      accepts(1, 1);
      wait_slot(slot_now + gap - 1);
      if (i % 4 == 3) reg_read(REG_RO_OCCUPANCY, data);
    end
  end
  wait_idle();
  bad_link_percent = 0;
  read_all();
  end_case();
endtask

task automatic case_full_derandomizer();
  logic [31:0] data;
  int drops_before = model_drops;
  int flagged_before = events_flagged;
  int valid_events = (CAPACITY - 1) / WIDE_WINDOW;
  begin_case("full derandomizer");
  nonzero_percent = 20;
  set_readout(NEAR_LATENCY, WIDE_WINDOW);
  ready_mode = READY_LOW;
  accepts(valid_events, 3);

  // an error event counts one and fills the last place
  set_readout(3, WIDE_WINDOW);
  accept_once();
  set_readout(NEAR_LATENCY, WIDE_WINDOW);
  step(PHASES);
  check(occupancy == CAPACITY, $sformatf("occupancy %0d, expected it full", occupancy));
  reg_read(REG_RO_OCCUPANCY, data);
  accepts(2, 3);
  step(PHASES);
  check(model_drops - drops_before == 2, "two drops expected");
  reg_read(REG_RO_DROP_COUNT, data);

  // the next event sent after the drops carries the flag
  ready_mode = READY_RANDOM;
  ready_percent = 50;
  while (occupancy > CAPACITY - 2 * WIDE_WINDOW) step();
  accept_once();
  check(expected.size() != 0 && expected[$].dropped_before, "the event after the drops is not flagged");
  wait_idle();
  check(events_flagged > flagged_before, "no flagged event was sent");
  reg_read(REG_RO_DROP_COUNT, data);
  read_all();
  end_case();
endtask

// the last beat of the oldest event is held back and taken one or two cycles before the accept's cycle
task automatic case_drop_boundary();
  int valid_events = (CAPACITY - 1) / WIDE_WINDOW;
  begin_case("accept beside a last beat");
  nonzero_percent = 10;
  set_readout(NEAR_LATENCY, WIDE_WINDOW);
  ready_mode = READY_LOW;
  accepts(valid_events, 3);
  set_readout(3, WIDE_WINDOW);
  accept_once();
  set_readout(NEAR_LATENCY, WIDE_WINDOW);
  for (int trial = 0; trial < 2; trial++) begin
    int k;
    int last;
    int drops_before = model_drops;
    step(2 * PHASES);
    check(occupancy == CAPACITY, $sformatf("occupancy %0d before trial %0d, not full", occupancy, trial));
    k = next_slot + 12;
    last = slot_cycle[slot_now] + PHASES * (k - slot_now) - 1 - trial;
    place_length = event_length(expected[0]);
    place_cycle = last;
    ready_mode = READY_PLACE;
    accept_at[k] = 1'b1;
    wait_slot(k);
    step(2);
    ready_mode = READY_LOW;
    check(last_beat_cycle == last, $sformatf("last beat in cycle %0d, not in %0d", last_beat_cycle, last));
    check(model_drops - drops_before == (trial == 0 ? 1 : 0), $sformatf("trial %0d drop outcome", trial));

    // refill the place the sent event left
    if (trial == 0) accept_once();
  end
  step(PHASES);
  ready_mode = READY_RANDOM;
  ready_percent = 50;
  wait_idle();
  read_all();
  end_case();
endtask

task automatic case_throttle();
  logic [31:0] data;
  int high_mark = SMALL ? 6 : 20;
  int low_mark = SMALL ? 3 : 10;
  int rises_before = throttle_rises;
  begin_case("throttle");
  reg_write(REG_RO_WATERMARK, {8'h0, 8'(low_mark), 8'h0, 8'(high_mark)});
  reg_read(REG_RO_WATERMARK, data);
  reg_write(REG_RO_THROTTLE_COUNT, 32'h0);
  ready_mode = READY_LOW;
  accepts(high_mark / WIDE_WINDOW + 2, 3);
  step(2 * PHASES);
  check(throttle === 1'b1, "throttle not high above the high mark");
  reg_read(REG_RO_THROTTLE_COUNT, data);
  check(data != 0, "no slot counted with throttle high");
  ready_mode = READY_RANDOM;
  ready_percent = 15;
  wait_idle();
  step(2 * PHASES);
  reg_read(REG_RO_THROTTLE_COUNT, data);
  read_all();
  check(throttle_rises > rises_before, "throttle never rose");
  end_case();
endtask

function automatic logic [31:0] marks(input int high, input int low);
  return {8'h0, 8'(low), 8'h0, 8'(high)};
endfunction

// watermark write placed to complete at the port in cycle t(k) + offset, returns its ready cycle
task automatic place_marks(input logic [31:0] value, input int offset, output int ready);
  int id;
  int k;
  int target;
  int latency;
  // A readout access may take one to seven wait states, and a write that
  // misses its cycle has already moved the marks, so the first attempt is
  // placed by the request-to-ready latency of the last access.
  latency = host_ready_cycle[host_done-1] - host_start_cycle[host_done-1];
  for (int attempt = 0; attempt < 4; attempt++) begin
    k = next_slot + 1;
    target = slot_cycle[slot_now] + PHASES * (k - slot_now) - 2 + offset;
    access (1'b1, REG_RO_WATERMARK, value, 4'hF, target - latency, id);
    if (host_ready_cycle[id] == target) break;
    latency = host_ready_cycle[id] - host_start_cycle[id];
    wait_slot(k + 1);
  end
  ready = host_ready_cycle[id];
  if (ready != target)
    fail("register", $sformatf("%s: write could not be placed at t(k) %0d", case_name, offset));
endtask

// first cycle, up to 6 after the port completion in ready + 1, with throttle at a level
task automatic throttle_reaches(input bit level, input int ready, output int after);
  after = -1;
  while (cycle <= ready + 7) begin
    if (throttle === level) begin
      after = cycle - (ready + 1);
      return;
    end
    step();
  end
endtask

// a write completing in cycle c moves throttle in c + 2 or c + 3, swept around a slot start
task automatic case_watermark_apply();
  logic [31:0] data;
  int held = SMALL ? 3 : 6;
  int ready;
  int rise;
  int fall;
  string pattern = "";
  begin_case("watermark write around a slot start");
  ready_mode = READY_LOW;
  set_readout(NEAR_LATENCY, 1);
  reg_write(REG_RO_WATERMARK, marks(held + 1, held));
  accepts(held, 3);
  step(2 * PHASES);
  check(occupancy == held && throttle === 1'b0, "occupancy not held below the high mark");
  reg_write(REG_RO_THROTTLE_COUNT, 32'h0);
  for (int offset = -4; offset <= 1; offset++) begin
    place_marks(marks(held, held - 1), offset, ready);
    throttle_reaches(1'b1, ready, rise);
    wait_slot(slot_now + 2);
    place_marks(marks(held + 1, held), offset, ready);
    throttle_reaches(1'b0, ready, fall);
    wait_slot(slot_now + 2);
    reg_read(REG_RO_THROTTLE_COUNT, data);
    reg_write(REG_RO_THROTTLE_COUNT, 32'h0);
    pattern = {pattern, $sformatf(" %0d:%0d/%0d/%0d", offset, rise, fall, data)};
    if (rise != 2 && rise != 3) fail("throttle", $sformatf("%s: rise at c + %0d", case_name, rise));
    if (fall != 2 && fall != 3) fail("throttle", $sformatf("%s: fall at c + %0d", case_name, fall));
  end
  $display("case %s: offset from t(k):rise/fall after c/count%s", case_name, pattern);
  reg_write(REG_RO_WATERMARK, WATERMARK_RESET);
  ready_mode = READY_RANDOM;
  ready_percent = 50;
  wait_idle();
  read_all();
  end_case();
endtask

task automatic case_bank_change();
  int latency[4];
  int window[4];
  begin_case("latency and window change while accepts are pending");
  latency = SMALL ? '{4, 3, 4, 5} : '{8, 12, 20, 6};
  window = SMALL ? '{1, 1, 0, 1} : '{2, 3, 1, 0};
  nonzero_percent = 25;
  ready_mode = READY_LOW;
  set_readout(latency[0], window[0]);
  accepts(2, 3);
  for (int round = 1; round < 4; round++) begin
    int k = next_slot;

    // an accept in the slot in which the other bank is written
    accept_at[k] = 1'b1;
    wait_slot(k);
    set_readout(latency[round], window[round]);
    accepts(2, 3);
  end
  step(4 * PHASES);
  ready_mode = READY_RANDOM;
  ready_percent = 40;
  wait_idle();
  read_all();
  end_case();
endtask

task automatic case_window_limits();
  int latency[7];
  int window[7];
  bit in_error[7];
  int errors_before;
  begin_case("window rule limits");
  latency = '{3, 4, AGE_LIMIT, AGE_LIMIT + 1, AGE_LIMIT + 1, 5, 4};
  window = '{1, 1, 1, 1, 2, 2, 2};
  in_error = '{1, 0, 0, 1, 1, SMALL, 1};
  nonzero_percent = 20;
  ready_mode = READY_ALWAYS;
  wait_slot(AGE_LIMIT + 4);
  for (int i = 0; i < 7; i++) begin
    errors_before = model_window_errors;
    set_readout(latency[i], window[i]);
    accept_once();
    check(model_window_errors - errors_before == int'(in_error[i]),
          $sformatf("model and rule differ for L %0d W %0d", latency[i], window[i]));
    step(2 * PHASES);
  end
  wait_idle();
  read_all();
  end_case();
endtask

task automatic case_restart_drain();
  int k;
  int restart_slot;
  int errors_before;
  int accepts_before;
  begin_case("windows across a restart drain");
  nonzero_percent = 30;
  ready_mode = READY_ALWAYS;
  set_readout(SMALL ? 4 : 12, WIDE_WINDOW);
  k = next_slot;
  wait_slot(k);
  restart_request = 1'b1;
  restart_slot = k + RESTART_DRAIN_SLOTS + 1;
  errors_before = model_window_errors;
  accepts_before = model_accepts;
  accept_at[k+3] = 1'b1;
  accept_at[k+5] = 1'b1;
  accept_at[k+6] = 1'b1;
  accept_at[restart_slot+3] = 1'b1;
  accept_at[restart_slot+4] = 1'b1;
  accept_at[restart_slot+5] = 1'b1;
  accept_at[restart_slot+12] = 1'b1;
  wait_slot(k + RESTART_DRAIN_SLOTS);
  while (slot_state != SLOT_WAITING) step();
  step(40);
  check(slot_now == k + RESTART_DRAIN_SLOTS, "drain length");
  start_request = 1'b1;
  wait_slot(restart_slot + 13);
  check(model_accepts - accepts_before == 7, "seven accepts expected");
  if (SMALL) check(model_window_errors - errors_before == 3, "three windows in error expected");
  else check(model_window_errors - errors_before == 2, "two windows in error expected");
  wait_idle();
  read_all();
  end_case();
endtask

task automatic case_fast_accepts();
  int lost_before = lost_records;
  int gaps[8] = '{1, 1, 2, 1, 2, 2, 1, 3};
  begin_case("accepts closer than three slots");
  nonzero_percent = 30;
  ready_mode = READY_ALWAYS;
  set_readout(SMALL ? 4 : AGE_LIMIT - 2, WIDE_WINDOW);
  for (int round = 0; round < 3; round++) begin
    foreach (gaps[i]) begin
      accepts(1, 1);
      wait_slot(slot_now + gaps[i] - 1);
    end
    step(6 * PHASES);
  end
  wait_idle();
  $display("case %s: %0d lost records", case_name, lost_records - lost_before);
  read_all();
  end_case();
endtask

// Accepts every slot outgrow the free cycles, so windows at the oldest latency
// lose rows. Empty crossings keep the stream ahead of the copy, so the
// derandomizer does not fill first. The reduced build, with W = 1, loses none.
task automatic case_lost_rows();
  int lost_before = lost_records;
  begin_case("copy overtaken by pipeline writes");
  nonzero_percent = 0;
  ready_mode = READY_ALWAYS;
  set_readout(AGE_LIMIT, WIDE_WINDOW);
  wait_slot(slot_now + AGE_LIMIT);
  accepts(48, 1);
  step(10 * PHASES);
  set_readout(SMALL ? 4 : AGE_LIMIT - 4, WIDE_WINDOW);
  for (int round = 0; round < 12; round++) begin
    accepts(3, 1);
    wait_slot(slot_now + 1);
  end
  wait_idle();
  $display("case %s: %0d lost records", case_name, lost_records - lost_before);
  if (!SMALL) check(lost_records > lost_before, "no record was lost");
  read_all();
  end_case();
endtask

// One pipeline depth of full crossings, then crossings with zero blocks at the
// same addresses. A word left out of a write still holds the full crossing,
// so a record of a later crossing shows it unless the word reads as zero.
task automatic case_zero_words();
  int first_zero_slot;
  int first_window;
  int last_window;
  bit word_zero[TOWERS/CODE_WORD_TOWERS];
  begin_case("zero words over full rows");
  ready_mode = READY_ALWAYS;
  bad_link_percent = 0;
  set_readout(NEAR_LATENCY, WIDE_WINDOW);
  fill_mode = 1'b1;
  wait_slot(slot_now + int'(PIPE_DEPTH) + 1);
  zero_blocks = 1'b1;
  first_zero_slot = next_slot;
  wait_slot(first_zero_slot + NEAR_LATENCY);
  first_window = next_slot - NEAR_LATENCY;
  accepts(16, 3);
  last_window = slot_now - NEAR_LATENCY + WIDE_WINDOW - 1;
  wait_idle();
  zero_blocks = 1'b0;
  fill_mode = 1'b0;
  check(slot_carried[first_zero_slot] && slot_carried[first_zero_slot-int'(PIPE_DEPTH)],
        "no full crossing under the first zero-block crossing");

  // every code word position is zero in some window crossing
  for (int x = first_window; x <= last_window; x++) begin
    foreach (word_zero[word]) begin
      bit zero = 1'b1;
      for (int i = 0; i < CODE_WORD_TOWERS; i++) if (slot_core[x][CODE_WORD_TOWERS*word+i] != 0) zero = 1'b0;
      if (zero) word_zero[word] = 1'b1;
    end
  end
  foreach (word_zero[word]) begin
    check(word_zero[word], $sformatf("code word %0d is never zero in a window", word));
  end
  read_all();
  end_case();
endtask

// a clearing write that meets an increment reads 1
task automatic meet_counter(input logic [APB_ADDR_W-1:0] address);
  logic [31:0] data;
  logic [31:0] prior;
  int id;
  int read_latency;
  int write_latency;
  int visible = -100;
  bit seen_new[6];
  bit placed = 1'b0;
  int offsets[4];
  string pattern = "";

  reg_read(address, data);
  read_latency = host_ready_cycle[host_done-1] - host_start_cycle[host_done-1];
  step(PHASES);

  // cycle, relative to the accept, from which a read shows the increment
  for (int offset = -1; offset <= 4; offset++) begin
    int k;
    int target;
    for (int attempt = 0; attempt < 4; attempt++) begin
      reg_read(address, prior);
      k = next_slot + 1;
      target = slot_cycle[slot_now] + PHASES * (k - slot_now) + offset;
      accept_at[k] = 1'b1;
      access(1'b0, address, '0, 4'hF, target - read_latency, id);
      if (host_ready_cycle[id] == target) break;
      read_latency = host_ready_cycle[id] - host_start_cycle[id];
      wait_slot(k + 1);
    end
    wait_slot(k + 1);
    if (host_ready_cycle[id] != target) begin
      fail("register", $sformatf("%04h: read could not be placed at accept + %0d", address, offset));
      return;
    end
    if (host_data[id] != prior && host_data[id] != prior + 1) begin
      fail("register", $sformatf("%04h: read %0d around an accept, %0d before it", address, host_data[id],
                                 prior));
    end
    seen_new[offset+1] = host_data[id] == prior + 1;
  end
  for (int offset = -1; offset <= 4; offset++) begin
    if (seen_new[offset+1] && visible == -100) visible = offset;
    if (!seen_new[offset+1] && visible != -100) begin
      fail("register", $sformatf("%04h: the increment came and went", address));
    end
  end
  $display("case %s: counter %04h shows an accept from its cycle + %0d", case_name, address, visible);
  if (visible < -1 || visible > 3) begin
    fail("register", $sformatf("%04h: the increment of an accept seen in cycle a shows from a + %0d", address,
                               visible));
    return;
  end

  // clearing writes around the increment edge
  reg_write(address, 32'h0);
  write_latency = host_ready_cycle[host_done-1] - host_start_cycle[host_done-1];
  offsets = '{visible - 2, visible - 1, visible, visible + 1};
  foreach (offsets[i]) begin
    int k;
    int target;
    for (int attempt = 0; attempt < 4; attempt++) begin
      accepts(1, 1);
      step(PHASES);
      k = next_slot + 1;
      target = slot_cycle[slot_now] + PHASES * (k - slot_now) + offsets[i];
      accept_at[k] = 1'b1;
      access(1'b1, address, 32'h0, 4'hF, target - write_latency, id);
      wait_slot(k + 1);
      if (host_ready_cycle[id] == target) break;
      write_latency = host_ready_cycle[id] - host_start_cycle[id];
    end
    reg_read(address, data);
    pattern = {pattern, $sformatf(" %0d:%0d", host_ready_cycle[id] - (target - offsets[i]), data)};
    if (host_ready_cycle[id] == target && offsets[i] == visible - 1) placed = 1'b1;
    if (data != (host_ready_cycle[id] < target - offsets[i] + visible ? 32'd1 : 32'd0)) begin
      fail("register", $sformatf("%04h: clear at accept + %0d, increment shows from + %0d: read %0d", address,
                                 host_ready_cycle[id] - (target - offsets[i]), visible, data));
    end
  end
  $display("case %s: counter %04h after clears at accept + offset (offset:value)%s", case_name, address,
           pattern);
  if (!placed) fail("register", $sformatf("%04h: no clearing write landed on the increment", address));
endtask

task automatic case_register_meet();
  begin_case("clearing write meeting an increment");
  ready_mode = READY_ALWAYS;
  set_readout(3, 1);
  meet_counter(REG_RO_ACCEPT_COUNT);
  meet_counter(REG_RO_WINDOW_ERROR_COUNT);
  wait_idle();
  read_all();
  for (int i = 2; i < 6; i++) reg_write(REG_RO_BASE + APB_ADDR_W'(4 * i), 32'h0);
  read_all();
  end_case();
endtask

task automatic case_reset();
  int end_cycle;
  int id;
  int start;
  begin_case("reset in mid-event");
  nonzero_percent = 40;
  set_readout(NEAR_LATENCY, WIDE_WINDOW);
  ready_mode = READY_RANDOM;
  ready_percent = 30;
  accepts(4, 3);
  start = cycle;
  while (!(in_event && expected.size() >= 2 && event_length(expected[0]) - event_beats.size() >= 3) &&
         cycle - start < WAIT_LIMIT) begin
    step();
  end
  check(in_event, "no event in progress before the reset");
  ready_mode = READY_LOW;
  step(3);
  cut_by_reset = in_event;

  // reset for three cycles, then an accept and an access in the first cycle after it
  reset_left = 3;
  end_cycle = cycle + 1 + 3;
  cfg_reset();
  epoch_knob = 1'b0;
  last_flip_slot = -100;
  start_after_reset = 1'b1;
  accept_after_reset = 1'b1;
  host_queue.push_back('{1'b0, REG_RO_WATERMARK, 32'h0, 4'hF, end_cycle});
  id = host_issued++;
  while (host_done <= id) step();
  check(host_start_cycle[id] == end_cycle, "access not presented in the first cycle after reset");
  check(slot_cycle[0] == end_cycle, "accept not presented in the first cycle after reset");
  ready_mode = READY_RANDOM;
  ready_percent = 50;
  set_readout(NEAR_LATENCY, WIDE_WINDOW);
  wait_slot(NEAR_LATENCY + 1);
  accepts(3, 3);
  wait_idle();
  read_all();
  end_case();
endtask

// A one-cycle reset leaves the pipeline rows and the window check of the last
// slots before it, so the accept in the first cycle after it must still read
// as a window before the start.
task automatic case_short_reset();
  int end_cycle;
  int start;
  int lost_before = lost_records;
  begin_case("accept in the first cycle after a one-cycle reset");
  nonzero_percent = 30;
  set_readout(NEAR_LATENCY, WIDE_WINDOW);
  ready_mode = READY_RANDOM;
  ready_percent = 40;
  wait_slot(slot_now + AGE_LIMIT + 4);
  accepts(4, 2);
  start = cycle;
  while (!(in_event && expected.size() >= 2) && cycle - start < WAIT_LIMIT) step();
  check(in_event, "no event in progress before the reset");

  // Both banks hold the window through the reset cycle, and the settings
  // return to their reset values one cycle later, as from the control unit.
  for (int b = 0; b < 2; b++) begin
    cfg.bank[b].readout_latency = LATENCY_W'(NEAR_LATENCY);
    cfg.bank[b].readout_window = WINDOW_W'(WIDE_WINDOW);
  end
  epoch_knob = 1'b0;
  last_flip_slot = -100;
  reset_left = 1;
  end_cycle = cycle + 1 + 1;
  start_after_reset = 1'b1;
  accept_after_reset = 1'b1;
  while (cycle < end_cycle) step();
  cfg_reset();
  check(slot_cycle[0] == end_cycle, "accept not presented in the first cycle after reset");
  check(expected.size() == 1 && expected[0].error, "the accept after reset is not a window error");
  set_readout(NEAR_LATENCY, WIDE_WINDOW);
  wait_slot(NEAR_LATENCY + 1);
  accepts(6, 2);
  wait_idle();
  check(lost_records == lost_before, "records lost after the reset");
  read_all();
  end_case();
endtask

initial begin
  string layout;
  if ($value$plusargs("layout=%s", layout) && layout == "derived") begin
    status_beats = (LINKS + STATUS_LANES - 1) / STATUS_LANES;
    bitmap_beats = (TOWERS + 63) / 64;
  end
  cfg_reset();
  model_reset();
  while (rst !== 1'b0) step();
  step(2);
  case_registers_at_reset();
  case_before_start();
  case_full_occupancy();
  case_backpressure();
  case_full_derandomizer();
  case_drop_boundary();
  case_throttle();
  case_watermark_apply();
  case_bank_change();
  case_window_limits();
  case_restart_drain();
  case_fast_accepts();
  case_lost_rows();
  case_zero_words();
  case_register_meet();
  case_reset();
  case_short_reset();

  $display("accepts %0d, drops %0d, window errors %0d, events checked %0d (%0d flagged, %0d in error)",
           model_accepts, model_drops, model_window_errors, events_checked, events_flagged, events_error);
  $display("beats %0d, lost records %0d, throttle rises %0d, cycles %0d", beats_seen_total, lost_records,
           throttle_rises, cycle);
  $display("ready without a request in %0d cycles, W = 0 shown as 1 in %0d headers", ready_without_request,
           window_zero_as_one);
  foreach (failures[category]) $display("errors of kind %s: %0d", category, failures[category]);
  if (events_checked < 100) fail("bench", "fewer than 100 events checked");
  if (!cut_by_reset) fail("bench", "the reset did not cut an event");
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
end

final begin
  if (watchdog_hit) $display("watchdog at cycle %0d", cycle);
end
