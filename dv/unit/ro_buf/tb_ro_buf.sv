module tb_ro_buf
  import il_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned HALO = FULL_HALO,
    parameter int unsigned PIPE_DEPTH = 512,
    parameter int unsigned DERAND_EVENTS = 16
);

  localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD;
  localparam int unsigned LINKS_PER_COLUMN = ROWS / TOWERS_PER_WORD;
  localparam int unsigned CORE = ROWS - 2 * HALO;
  localparam int unsigned TOWERS = CORE * CORE;
  localparam int unsigned GROUPS = (COLS + COLUMNS_PER_WORD - 1) / COLUMNS_PER_WORD;
  localparam int AGE_LIMIT = PIPE_DEPTH < 64 ? WINDOW_MIN_AGE : PIPE_DEPTH - WINDOW_MARGIN;
  localparam int CAPACITY = 4 * DERAND_EVENTS;
  localparam int STATUS_LANES = AXIS_W / 3;
  localparam int MAX_SLOTS = 16384;
  localparam int RING = 8;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int REPORT_LIMIT = 12;
  localparam logic [31:0] WATERMARK_RESET = {16'(2 * DERAND_EVENTS), 16'(3 * DERAND_EVENTS)};
  localparam logic [31:0] WATERMARK_BITS = 32'h00FF_00FF;
  localparam logic [LATENCY_W-1:0] LATENCY_RESET = 9'd100;
  localparam logic [WINDOW_W-1:0] WINDOW_RESET = 2'd1;

  // copy schedule of the specification in unit cycles, one after the port cycle
  localparam int PIPE_WRITE_AFTER = (ROWS == FULL_ROWS ? 27 : 22) - 1;
  localparam int COPY_AFTER = 3 - 1;

  // counter and interrupt indices of the model
  localparam int ACCEPTS = 0;
  localparam int DROPS = 1;
  localparam int WINDOW_ERRORS = 2;
  localparam int THROTTLES = 3;
  localparam int IRQ_DROP = 0;
  localparam int IRQ_WINDOW = 1;

  typedef enum int {
    SLOT_STOPPED,
    SLOT_RUNNING,
    SLOT_DRAINING,
    SLOT_WAITING
  } slot_state_e;

  typedef enum int {
    READY_ALWAYS,
    READY_LOW,
    READY_RANDOM,
    READY_PLACE
  } ready_mode_e;

  // unit under test
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [AXIS_W-1:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  logic m_axis_tlast;
  logic throttle;

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_col_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) column ();
  il_reg_if bus ();

  il_ro_buf #(
      .ROWS         (ROWS),
      .COLS         (COLS),
      .HALO         (HALO),
      .PIPE_DEPTH   (PIPE_DEPTH),
      .DERAND_EVENTS(DERAND_EVENTS)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .slot         (slot.unit),
      .cfg          (cfg.unit),
      .column       (column.sink),
      .bus          (bus.target),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .throttle     (throttle)
  );

  always #1 clk = ~clk;

  // failures
  int errors = 0;
  int failures[string];

  function automatic void fail(input string category, input string text);
    errors++;
    if (failures.exists(category)) failures[category]++;
    else failures[category] = 1;
    if (failures[category] <= REPORT_LIMIT) $display("error %s: %s", category, text);
    else if (failures[category] == REPORT_LIMIT + 1) $display("further %s errors are counted only", category);
  endfunction

  // what was written to the pipeline, per slot since reset
  bit slot_carried[MAX_SLOTS];
  logic [BCID_W-1:0] slot_bcid[MAX_SLOTS];
  bit slot_epoch[MAX_SLOTS];
  int slot_cycle[MAX_SLOTS];
  logic [2:0] slot_status[MAX_SLOTS][LINKS];
  logic [TOWER_CODE_W-1:0] slot_core[MAX_SLOTS][TOWERS];
  logic [TOWER_CODE_W-1:0] grid[RING][COLS][ROWS];

  // crossing contents
  bit fill_mode = 1'b0;
  int nonzero_percent = 30;
  int bad_link_percent = 0;

  // blocks of towers in tower-index order forced to 0, one pattern bit a block
  localparam int ZERO_BLOCK = TOWERS >= 16 ? TOWERS / 16 : 1;
  bit zero_blocks = 1'b0;
  logic [15:0] zero_patterns[4] = '{16'h0F5A, 16'hF0A5, 16'hFFFF, 16'h8421};

  // pipeline code words, 16 towers or a whole shorter row
  localparam int CODE_WORD_TOWERS = TOWERS / PIPE_ROWS < 16 ? TOWERS / PIPE_ROWS : 16;

  function automatic void make_crossing(input int k);
    int ring = k % RING;
    for (int col = 0; col < int'(COLS); col++) begin
      for (int row = 0; row < int'(ROWS); row++) begin
        if (fill_mode || int'($urandom_range(99)) < nonzero_percent) begin
          grid[ring][col][row] = TOWER_CODE_W'($urandom_range(65535, 1));
        end else begin
          grid[ring][col][row] = '0;
        end
      end
    end
    for (int link = 0; link < int'(LINKS); link++) begin
      if (int'($urandom_range(99)) < bad_link_percent) begin
        slot_status[k][link] = 3'($urandom_range(4, 1));
      end else begin
        slot_status[k][link] = LINK_GOOD;
      end
    end

    // towers of bad links arrive as 0
    for (int link = 0; link < int'(LINKS); link++) begin
      if (slot_status[k][link] != LINK_GOOD) begin
        for (int g = 0; g < int'(GROUPS); g++) begin
          int col = COLUMNS_PER_WORD * g + link / LINKS_PER_COLUMN;
          int row = TOWERS_PER_WORD * (link % LINKS_PER_COLUMN);
          if (col < int'(COLS)) begin
            grid[ring][col][row] = '0;
            grid[ring][col][row+1] = '0;
          end
        end
      end
    end

    for (int eta = HALO; eta < int'(ROWS - HALO); eta++) begin
      for (int phi = HALO; phi < int'(COLS - HALO); phi++) begin
        int t = CORE * (eta - HALO) + (phi - HALO);
        if (zero_blocks && zero_patterns[k%4][(t/ZERO_BLOCK)%16]) grid[ring][phi][eta] = '0;
        slot_core[k][t] = grid[ring][phi][eta];
      end
    end
  endfunction

  // record layout, the reduced build keeps the beat positions of the full build
  int status_beats = (FULL_LINKS + STATUS_LANES - 1) / STATUS_LANES;
  int bitmap_beats = FULL_CORE * FULL_CORE / 64;

  function automatic logic [63:0] header_beat(input bit error, input bit dropped,
                                              input logic [1:0] window, input int k,
                                              input int number);
    return {EVENT_MARKER, error, dropped, window, 4'b0, 16'(k), 8'b0, 24'(number)};
  endfunction

  function automatic void record_beats(input int x, input int offset, input bit lost,
                                       ref logic [63:0] beats[$]);
    logic [63:0] beat;
    int n = 0;
    int lane = 0;
    if (!lost) begin
      for (int t = 0; t < int'(TOWERS); t++) if (slot_core[x][t] != 0) n++;
    end
    beats.push_back({RECORD_MARKER, 2'(offset), lost, 1'b0, lost ? 12'b0 : slot_bcid[x], 16'(x), 15'b0,
                     9'(n)});
    for (int b = 0; b < status_beats; b++) begin
      beat = '0;
      for (int lane_index = 0; lane_index < STATUS_LANES; lane_index++) begin
        int link = STATUS_LANES * b + lane_index;
        if (!lost && link < int'(LINKS)) beat[3*lane_index+:3] = slot_status[x][link];
      end
      beats.push_back(beat);
    end
    for (int q = 0; q < bitmap_beats; q++) begin
      beat = '0;
      for (int b = 0; b < 64; b++) begin
        if (!lost && 64 * q + b < int'(TOWERS)) beat[b] = slot_core[x][64*q+b] != 0;
      end
      beats.push_back(beat);
    end
    if (lost) return;
    beat = '0;
    for (int t = 0; t < int'(TOWERS); t++) begin
      if (slot_core[x][t] != 0) begin
        beat[16*lane+:16] = slot_core[x][t];
        lane++;
        if (lane == TOWERS_PER_BEAT) begin
          beats.push_back(beat);
          beat = '0;
          lane = 0;
        end
      end
    end
    if (lane != 0) beats.push_back(beat);
  endfunction

  class expected_event;
    int number;
    int slot_number;
    int accept_cycle;
    bit error;
    bit dropped_before;
    logic [1:0] window_field;
    int first_slot;
    int records;
    int size;
  endclass

  // model state
  expected_event expected[$];
  int occupancy = 0;
  int occupancy_history[4];
  int added_pending = 0;
  int release_pending = 0;
  bit throttle_expected = 1'b0;
  bit throttle_open = 1'b0;
  bit throttle_path[2];
  logic [31:0] watermark = WATERMARK_RESET;
  logic [31:0] mark_value[$];
  int mark_ready[$];
  int event_number = 0;
  bit drop_pending = 1'b0;
  bit pipe_write[int];
  int copy_last_read = -1;
  int count_lo[4][$];
  int count_hi[4][$];
  bit count_sure[4][$];
  int count_clear[4];
  int irq_lo[2][$];
  int irq_hi[2][$];

  // scoreboard totals
  int events_checked = 0;
  int events_flagged = 0;
  int events_error = 0;
  int lost_records = 0;
  int window_zero_as_one = 0;
  int model_accepts = 0;
  int model_drops = 0;
  int model_window_errors = 0;
  int throttle_rises = 0;
  int beats_seen_total = 0;
  bit cut_by_reset = 1'b0;

  function automatic void count_add(input int which, input int lo, input int hi, input bit sure);
    count_lo[which].push_back(lo);
    count_hi[which].push_back(hi);
    count_sure[which].push_back(sure);
  endfunction

  // an increment visible from cycle v is counted at d when clear + 1 <= v <= d
  function automatic void count_range(input int which, input int d, output longint lo,
                                      output longint hi);
    int from = count_clear[which] + 1;
    lo = 0;
    hi = 0;
    foreach (count_lo[which][i]) begin
      int first = count_lo[which][i] > from ? count_lo[which][i] : from;
      int last = count_hi[which][i] < d ? count_hi[which][i] : d;
      if (count_sure[which][i] && count_lo[which][i] >= from && count_hi[which][i] <= d) lo++;
      if (first <= last) hi++;
    end
  endfunction

  // A write ready in cycle d completes at the port in d + 1, and its marks apply
  // to the occupancy from d + 2 (path 0) or d + 3 (path 1).
  function automatic logic [31:0] marks_at(input int x, input int path);
    logic [31:0] value = WATERMARK_RESET;
    foreach (mark_ready[i]) if (mark_ready[i] + 2 + path <= x) value = mark_value[i];
    return value;
  endfunction

  function automatic void model_reset();
    expected.delete();
    occupancy = 0;
    added_pending = 0;
    release_pending = 0;
    watermark = WATERMARK_RESET;
    mark_value.delete();
    mark_ready.delete();
    event_number = 0;
    drop_pending = 1'b0;
    pipe_write.delete();
    copy_last_read = -1;
    for (int i = 0; i < 4; i++) begin
      count_lo[i].delete();
      count_hi[i].delete();
      count_sure[i].delete();
      count_clear[i] = -10;
      occupancy_history[i] = 0;
    end
    for (int i = 0; i < 2; i++) begin
      irq_lo[i].delete();
      irq_hi[i].delete();
    end
  endfunction

  // accept seen by the unit in cycle c, slot k, decided against the occupancy of c - 1
  function automatic void model_accept(input int k, input int c);
    expected_event e = new;
    bit epoch = slot_epoch[k];
    int latency = int'(cfg.bank[epoch].readout_latency);
    logic [1:0] window_field = cfg.bank[epoch].readout_window;
    int window = window_field == 0 ? 1 : int'(window_field);
    bit error = 1'b0;
    bit fits;
    for (int i = 0; i < window; i++) begin
      int x = k - latency + i;
      int age = latency - i;
      if (age < int'(WINDOW_MIN_AGE) || age > AGE_LIMIT || x < 0 || !slot_carried[x]) error = 1'b1;
    end
    e.number = event_number;
    e.slot_number = k;
    e.accept_cycle = c;
    e.error = error;
    e.window_field = window_field;
    e.first_slot = k - latency;
    e.records = error ? 0 : window;
    e.size = error ? 1 : window;
    event_number = (event_number + 1) % (1 << EVENT_NUMBER_W);
    model_accepts++;
    count_add(ACCEPTS, c, c + 3, 1'b1);
    fits = occupancy + e.size <= CAPACITY;
    if (!fits) begin
      model_drops++;
      count_add(DROPS, c, c + 3, 1'b1);
      irq_lo[IRQ_DROP].push_back(c);
      irq_hi[IRQ_DROP].push_back(c + 3);
      drop_pending = 1'b1;
      if (error) begin
        $display("note: cycle %0d, a dropped accept has a window error, its count is not predicted", c);
        count_add(WINDOW_ERRORS, c, c + 3, 1'b0);
      end
    end else begin
      e.dropped_before = drop_pending;
      drop_pending = 1'b0;
      expected.push_back(e);
      added_pending += e.size;
      if (error) begin
        model_window_errors++;
        count_add(WINDOW_ERRORS, c, c + 3, 1'b1);
        irq_lo[IRQ_WINDOW].push_back(c);
        irq_hi[IRQ_WINDOW].push_back(c + 3);
      end
    end
  endfunction

  function automatic int event_length(input expected_event e);
    int length = 1;
    for (int r = 0; r < e.records; r++) begin
      int n = 0;
      for (int t = 0; t < int'(TOWERS); t++) if (slot_core[e.first_slot+r][t] != 0) n++;
      length += 1 + status_beats + bitmap_beats + (n + TOWERS_PER_BEAT - 1) / TOWERS_PER_BEAT;
    end
    return length;
  endfunction

  // Rows of kept windows are read in accept order, one in each cycle without a
  // pipeline write. A slot is lost when its last row is read after a later
  // slot of the same pipeline address has written its crossing.
  function automatic bit copy_lost(input int x, input int accept_cycle);
    int read_cycle = 0;
    for (int row = 0; row < PIPE_ROWS; row++) begin
      read_cycle = copy_last_read + 1;
      if (read_cycle < accept_cycle + COPY_AFTER) read_cycle = accept_cycle + COPY_AFTER;
      while (pipe_write.exists(read_cycle)) read_cycle++;
      copy_last_read = read_cycle;
    end
    for (int later = x + int'(PIPE_DEPTH); later < next_slot && later < MAX_SLOTS; later += PIPE_DEPTH) begin
      if (slot_carried[later] && slot_cycle[later] + PIPE_WRITE_AFTER + PIPE_ROWS - 1 < read_cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  // compare one finished event with its prediction
  logic [63:0] event_beats[$];

  function automatic void check_event(input expected_event e, input int cycle_now);
    logic [63:0] want[$];
    logic [63:0] header = header_beat(e.error, e.dropped_before, e.window_field, e.slot_number, e.number);
    logic [63:0] seen = event_beats[0];
    int position = 1;
    string where = $sformatf("event %0d (accept slot %0d, cycle %0d)", e.number, e.slot_number,
                             e.accept_cycle);
    bit lost[3];
    for (int r = 0; r < e.records; r++) lost[r] = copy_lost(e.first_slot + r, e.accept_cycle);
    // the header of a W = 0 window may show 0 or 1
    if (e.window_field == 0 && seen[53:52] == 2'd1) begin
      seen[53:52] = 2'd0;
      window_zero_as_one++;
    end
    if (seen !== header) begin
      fail("stream", $sformatf("%s header: expected %016h seen %016h at cycle %0d", where, header,
                               event_beats[0], cycle_now));
      return;
    end
    events_checked++;
    if (e.dropped_before) events_flagged++;
    if (e.error) events_error++;
    for (int r = 0; r < e.records; r++) begin
      int x = e.first_slot + r;
      want.delete();
      record_beats(x, r, lost[r], want);
      if (lost[r]) lost_records++;
      for (int b = 0; b < want.size(); b++) begin
        if (position >= event_beats.size()) begin
          fail("stream", $sformatf("%s ends at beat %0d, record %0d beat %0d expected %016h", where,
                                   position, r, b, want[b]));
          return;
        end
        if (event_beats[position] !== want[b]) begin
          fail("stream", $sformatf("%s beat %0d (record %0d beat %0d): expected %016h seen %016h", where,
                                   position, r, b, want[b], event_beats[position]));
          return;
        end
        position++;
      end
    end
    if (position != event_beats.size()) begin
      fail("stream", $sformatf("%s has %0d beats, expected %0d", where, event_beats.size(), position));
    end
  endfunction

  // register host
  typedef struct {
    bit write;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] data;
    logic [3:0] strobe;
    int start;
  } host_request_t;

  host_request_t host_queue[$];
  host_request_t host_current;
  bit host_busy = 1'b0;
  int host_issued = 0;
  int host_done = 0;
  int host_issue_cycle;
  int host_idle_until = 0;
  int ready_without_request = 0;
  logic [APB_DATA_W-1:0] host_data[int];
  bit host_error[int];
  int host_ready_cycle[int];
  int host_start_cycle[int];

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result = old_value;
    for (int i = 0; i < 4; i++) if (strobe[i]) result[8*i+:8] = data[8*i+:8];
    return result;
  endfunction

  function automatic int counter_of(input logic [APB_ADDR_W-1:0] address);
    case (address)
      REG_RO_ACCEPT_COUNT: return ACCEPTS;
      REG_RO_DROP_COUNT: return DROPS;
      REG_RO_WINDOW_ERROR_COUNT: return WINDOW_ERRORS;
      REG_RO_THROTTLE_COUNT: return THROTTLES;
      default: return -1;
    endcase
  endfunction

  function automatic void register_done(input host_request_t request, input logic [31:0] data,
                                        input bit error, input int d);
    int which = counter_of(request.address);
    string what = $sformatf("%s %04h at cycle %0d", request.write ? "write" : "read ", request.address, d);
    if (request.address == REG_RO_WATERMARK) begin
      if (error) fail("register", {what, ": error"});
      if (request.write) begin
        watermark = merge(watermark, request.data & WATERMARK_BITS, request.strobe);
        mark_value.push_back(watermark);
        mark_ready.push_back(d);
      end else if (data !== watermark) begin
        fail("register", $sformatf("%s: expected %08h seen %08h", what, watermark, data));
      end
    end else if (request.address == REG_RO_OCCUPANCY) begin
      // the control unit completes the access in the cycle after ready, so one more cycle is allowed
      if (request.write) begin
        if (!error) fail("register", {what, ": no error on a read-only register"});
      end else begin
        int now = occupancy_history[d%4];
        int prior = occupancy_history[(d+3)%4];
        int earlier = occupancy_history[(d+2)%4];
        if (error) fail("register", {what, ": error"});
        if (data !== 32'(now) && data !== 32'(prior) && data !== 32'(earlier)) begin
          fail("register", $sformatf("%s: expected %0d, %0d or %0d seen %0d", what, now, prior, earlier,
                                     data));
        end
      end
    end else if (which >= 0) begin
      if (error) fail("register", {what, ": error"});
      if (request.write) begin
        count_clear[which] = d;
      end else begin
        longint lo, hi, lo_next, hi_next;
        count_range(which, d, lo, hi);
        // value of the ready cycle or of the completing cycle after it
        count_range(which, d + 1, lo_next, hi_next);
        hi = hi_next;
        if (longint'(data) < lo || longint'(data) > hi) begin
          fail("register", $sformatf("%s: expected %0d to %0d seen %0d", what, lo, hi, data));
        end
      end
    end else begin
      if (!error) fail("register", {what, ": no error on an unmapped address"});
      if (!request.write && data !== '0) begin
        fail("register", $sformatf("%s: unmapped read gave %08h", what, data));
      end
    end
  endfunction

  // control-unit knobs, written by the test sequence on the falling edge
  int reset_left = 4;
  bit start_request = 1'b0;
  bit start_after_reset = 1'b0;
  bit accept_after_reset = 1'b0;
  bit restart_request = 1'b0;
  bit epoch_knob = 1'b0;
  bit accept_at[int];
  ready_mode_e ready_mode = READY_ALWAYS;
  int ready_percent = 50;
  int place_length = 0;
  int place_cycle = 0;
  logic [31:0] ready_state = 32'h1234_5678;

  // slot and column state
  slot_state_e slot_state = SLOT_STOPPED;
  int cycle = 0;
  int phase_now = 0;
  int slot_now = -1;
  int next_slot = 0;
  int drain_left = 0;
  logic [BCID_W-1:0] bcid_next = '0;

  typedef struct {
    int at;
    int slot_number;
    int group;
  } column_plan_t;
  column_plan_t column_plan[$];

  // stream monitor state
  bit rst_previous = 1'b1;
  bit valid_previous = 1'b0;
  bit ready_previous = 1'b0;
  bit last_previous = 1'b0;
  logic [AXIS_W-1:0] data_previous = '0;
  bit in_event = 1'b0;
  bit check_bubbles = 1'b0;
  int last_beat_cycle = -1;
  int bubble_cycles = 0;
  int bubble_first = 0;
  bit watchdog_hit = 1'b0;
  bit trace_irq = $test$plusargs("trace_irq");

  function automatic bit next_ready();
    ready_state ^= ready_state << 13;
    ready_state ^= ready_state >> 17;
    ready_state ^= ready_state << 5;
    case (ready_mode)
      READY_ALWAYS: return 1'b1;
      READY_LOW: return 1'b0;
      READY_PLACE: return event_beats.size() < place_length - 1 || cycle + 1 == place_cycle;
      default: return int'(ready_state % 100) < ready_percent;
    endcase
  endfunction

  // samples the finished cycle p, then drives cycle p + 1
  always @(posedge clk) begin
    int p;
    int c;
    bit rst_p;
    bit transfer;
    bit throttle_next[2];
    logic [31:0] applied;
    string expected_level;
    string message;
    int high_mark;
    int low_mark;
    int occupancy_before;
    bit new_slot;
    bit accept_now;
    bit pulse;
    int k;
    int col;
    logic [IRQ_W-1:0] others;
    logic [TOWER_CODE_W-1:0] code;
    column_plan_t plan;
    expected_event finished;
    p = cycle;
    c = cycle + 1;
    rst_p = rst;

    // outputs idle from the cycle after rst is sampled high through the first cycle after it
    if (rst_previous && p > 0) begin
      if (m_axis_tvalid !== 1'b0 || m_axis_tlast !== 1'b0 || m_axis_tdata !== '0 || throttle !== 1'b0) begin
        fail("reset", $sformatf("cycle %0d: outputs not idle (tvalid %b tlast %b throttle %b tdata %016h)", p,
                                m_axis_tvalid, m_axis_tlast, throttle, m_axis_tdata));
      end
    end

    // occupancy of cycle p
    occupancy_before = occupancy;
    if (rst_p) begin
      occupancy = 0;
      added_pending = 0;
      release_pending = 0;
    end else begin
      occupancy = occupancy + added_pending - release_pending;
      added_pending = 0;
      release_pending = 0;
    end
    occupancy_history[p%4] = occupancy;

    // throttle against the marks, for both cycles from which a write may apply
    for (int path = 0; path < 2; path++) begin
      applied   = marks_at(p - 1, path);
      high_mark = int'(applied[7:0]);
      low_mark  = int'(applied[23:16]);
      if (rst_previous) throttle_next[path] = 1'b0;
      else if (occupancy_before >= high_mark) throttle_next[path] = 1'b1;
      else if (occupancy_before <= low_mark && occupancy_before < high_mark)
        throttle_next[path] = 1'b0;
      else throttle_next[path] = throttle_path[path];
    end
    throttle_open = throttle_next[0] != throttle_next[1];
    if (!rst_previous && throttle !== throttle_next[0] && throttle !== throttle_next[1]) begin
      expected_level = throttle_open ? "0 or 1" : $sformatf("%b", throttle_next[0]);
      message = $sformatf(
          "cycle %0d: expected %s seen %b, occupancy before %0d, marks %0d/%0d",
          p,
          expected_level,
          throttle,
          occupancy_before,
          high_mark,
          low_mark
      );
      fail("throttle", message);
    end

    // Where the paths differ, the one the unit did not take is dropped, so that
    // later cycles are pinned again.
    if (throttle_open && throttle === throttle_next[1]) throttle_next[0] = throttle_next[1];
    throttle_path = '{throttle_next[0], throttle_next[0]};
    if (throttle_path[0] && !throttle_expected) throttle_rises++;
    throttle_expected = throttle_path[0];

    // stream rules
    if (!rst_p && !rst_previous) begin
      if (valid_previous && !ready_previous) begin
        if (m_axis_tvalid !== 1'b1) begin
          fail("hold", $sformatf("cycle %0d: tvalid withdrawn before the beat was taken", p));
        end else if (m_axis_tdata !== data_previous || m_axis_tlast !== last_previous) begin
          fail("hold", $sformatf("cycle %0d: tdata or tlast changed while tready was low", p));
        end
      end
      if (check_bubbles && in_event && m_axis_tready && m_axis_tvalid !== 1'b1) begin
        if (bubble_cycles == 0) bubble_first = p;
        bubble_cycles++;
      end
    end
    transfer = !rst_p && m_axis_tvalid === 1'b1 && m_axis_tready;
    if (transfer) begin
      if (bubble_cycles != 0) begin
        fail("bubble", $sformatf("cycle %0d: no beat for %0d cycles from %0d with tready high, %0d beats in",
                                 p, bubble_cycles, bubble_first, event_beats.size()));
        bubble_cycles = 0;
      end
      beats_seen_total++;
      event_beats.push_back(m_axis_tdata);
      in_event = !m_axis_tlast;
      if (m_axis_tlast) begin
        last_beat_cycle = p;
        if (expected.size() == 0) begin
          fail("stream", $sformatf("cycle %0d: event of %0d beats without an accept, first %016h", p,
                                   event_beats.size(), event_beats[0]));
        end else begin
          finished = expected.pop_front();
          check_event(finished, p);
          release_pending = finished.size;
        end
        event_beats.delete();
      end
    end
    valid_previous = !rst_p && m_axis_tvalid === 1'b1;
    ready_previous = m_axis_tready;
    data_previous = m_axis_tdata;
    last_previous = m_axis_tlast;

    // interrupt causes, the pulse of an accept in the first cycle after reset included
    if (!rst_p) begin
      others = bus.irq_event;
      others[IRQ_DERAND_OVERFLOW] = 1'b0;
      others[IRQ_WINDOW_ERROR] = 1'b0;
      if (others != '0) fail("irq", $sformatf("cycle %0d: irq_event %b", p, bus.irq_event));
      for (int i = 0; i < 2; i++) begin
        pulse = bus.irq_event[i == IRQ_DROP ? IRQ_DERAND_OVERFLOW : IRQ_WINDOW_ERROR];
        if (pulse) begin
          if (trace_irq) $display("irq %0d pulse in cycle %0d, oldest expected from %0d", i, p,
                                  irq_lo[i].size() != 0 ? irq_lo[i][0] : -1);
          if (irq_lo[i].size() != 0 && irq_lo[i][0] <= p) begin
            void'(irq_lo[i].pop_front());
            void'(irq_hi[i].pop_front());
          end else begin
            fail("irq", $sformatf("cycle %0d: unexpected %s pulse", p,
                                  i == IRQ_DROP ? "overflow" : "window error"));
          end
        end
        while (irq_hi[i].size() != 0 && irq_hi[i][0] < p) begin
          fail("irq", $sformatf("cycle %0d: %s pulse of the accept in cycle %0d missing", p,
                                i == IRQ_DROP ? "overflow" : "window error", irq_lo[i][0]));
          void'(irq_lo[i].pop_front());
          void'(irq_hi[i].pop_front());
        end
      end
    end

    // register access completing in p
    if (bus.ready === 1'b1) begin
      if (!host_busy) begin
        if (!rst_p) ready_without_request++;
      end else begin
        host_data[host_done] = bus.read_data;
        host_error[host_done] = bus.error;
        host_ready_cycle[host_done] = p;
        host_start_cycle[host_done] = host_issue_cycle;
        register_done(host_current, bus.read_data, bus.error, p);
        host_done++;
        host_busy = 1'b0;
        host_idle_until = p + 3;
      end
    end

    if (p >= WATCHDOG_CYCLES && !watchdog_hit) begin
      watchdog_hit = 1'b1;
      fail("watchdog", $sformatf("cycle %0d reached", p));
      foreach (failures[category]) $display("errors of kind %s: %0d", category, failures[category]);
      $display("TEST FAILED");
      $finish;
    end

    // drive cycle c
    rst_previous = rst_p;
    if (reset_left > 0) begin
      reset_left--;
      rst <= 1'b1;
      if (host_busy) begin
        host_busy = 1'b0;
        host_ready_cycle[host_done] = -1;
        host_done++;
      end
      slot_state = SLOT_STOPPED;
      slot_now = -1;
      next_slot = 0;
      phase_now = 0;
      bcid_next = '0;
      accept_at.delete();
      column_plan.delete();
      event_beats.delete();
      in_event = 1'b0;
      bubble_cycles = 0;
      model_reset();
      throttle_expected = 1'b0;
      throttle_open = 1'b0;
      throttle_path = '{1'b0, 1'b0};
      slot.running <= 1'b0;
      slot.phase <= '0;
      slot.slot_start <= 1'b0;
      slot.tag <= '0;
      slot.accept <= 1'b0;
      bus.request <= 1'b0;
    end else begin
      new_slot = 1'b0;
      rst <= 1'b0;
      case (slot_state)
        SLOT_STOPPED, SLOT_WAITING: begin
          if (start_request || (start_after_reset && rst_p)) begin
            start_request = 1'b0;
            start_after_reset = 1'b0;
            slot_state = SLOT_RUNNING;
            bcid_next = '0;
            new_slot = 1'b1;
            if (accept_after_reset && rst_p) begin
              accept_after_reset = 1'b0;
              accept_at[next_slot] = 1'b1;
            end
          end
        end
        default: begin
          phase_now++;
          if (phase_now == PHASES) begin
            if (slot_state == SLOT_DRAINING && drain_left == 0) slot_state = SLOT_WAITING;
            else new_slot = 1'b1;
          end
        end
      endcase

      if (new_slot) begin
        k = next_slot;
        accept_now = accept_at.exists(k);
        next_slot++;
        slot_now = k;
        phase_now = 0;
        if (k >= MAX_SLOTS) begin
          fail("bench", "slot table full");
          k = MAX_SLOTS - 1;
        end
        if (slot_state == SLOT_RUNNING && restart_request) begin
          restart_request = 1'b0;
          slot_state = SLOT_DRAINING;
          drain_left = RESTART_DRAIN_SLOTS;
        end
        if (slot_state == SLOT_DRAINING) drain_left--;
        slot_carried[k] = slot_state == SLOT_RUNNING;
        slot_bcid[k] = bcid_next;
        slot_epoch[k] = epoch_knob;
        slot_cycle[k] = c;
        bcid_next++;
        if (slot_carried[k]) begin
          make_crossing(k);
          for (int row = 0; row < int'(PIPE_ROWS); row++) pipe_write[c+PIPE_WRITE_AFTER+row] = 1'b1;
          for (int g = 0; g < int'(GROUPS); g++) column_plan.push_back('{c + 19 + g, k, g});
        end else begin
          for (int link = 0; link < int'(LINKS); link++) slot_status[k][link] = LINK_DOWN;
          for (int t = 0; t < int'(TOWERS); t++) slot_core[k][t] = '0;
        end

        // throttle at the port phase 0 of slot k, cycle c - 1
        if (throttle_expected || throttle_open)
          count_add(THROTTLES, c, c + PHASES - 1, !throttle_open);
        if (accept_now) begin
          accept_at.delete(k);
          model_accept(k, c);
        end
        slot.running <= 1'b1;
        slot.phase <= '0;
        slot.slot_start <= 1'b1;
        slot.tag <= '{valid: slot_carried[k], bcid: slot_bcid[k], slot: SLOT_INDEX_W'(k),
                      epoch: slot_epoch[k]};
        slot.accept <= accept_now;
      end else if (slot_state == SLOT_RUNNING || slot_state == SLOT_DRAINING) begin
        slot.running <= 1'b1;
        slot.phase <= PHASE_W'(phase_now);
        slot.slot_start <= 1'b0;
        slot.accept <= 1'b0;
      end else begin
        slot.running <= 1'b0;
        slot.phase <= '0;
        slot.slot_start <= 1'b0;
        slot.tag.valid <= 1'b0;
        slot.accept <= 1'b0;
      end

      // register requests
      // the control unit leaves the pready and setup cycles between accesses
      if (!host_busy && host_queue.size() != 0 && host_queue[0].start <= c && c >= host_idle_until) begin
        host_current = host_queue.pop_front();
        host_busy = 1'b1;
        host_issue_cycle = c;
      end
      bus.request <= host_busy;
      bus.write <= host_busy && host_current.write;
      bus.address <= host_busy ? host_current.address : APB_ADDR_W'($urandom);
      bus.write_data <= host_busy ? host_current.data : 32'($urandom);
      bus.strobe <= host_busy ? host_current.strobe : 4'($urandom);
    end

    slot.crossing_zero <= 1'b0;
    slot.resync <= 1'b0;
    slot.test_pulse <= 1'b0;
    slot.commit <= 1'b0;

    // column groups of the crossings released in cycle c
    while (column_plan.size() != 0 && column_plan[0].at < c) void'(column_plan.pop_front());
    if (column_plan.size() != 0 && column_plan[0].at == c) begin
      plan = column_plan.pop_front();
      k = plan.slot_number;
      column.valid <= 1'b1;
      column.group <= WORD_INDEX_W'(plan.group);
      column.tag <= '{valid: 1'b1, bcid: slot_bcid[k], slot: SLOT_INDEX_W'(k), epoch: slot_epoch[k]};
      for (int link = 0; link < int'(LINKS); link++) begin
        column.status[link] <= link_status_e'(slot_status[k][link]);
      end
      for (int position = 0; position < int'(COLUMNS_PER_WORD); position++) begin
        col = COLUMNS_PER_WORD * plan.group + position;
        for (int row = 0; row < int'(ROWS); row++) begin
          code = col < int'(COLS) ? grid[k%RING][col][row] : '0;
          column.code[position][row] <= code;
          column.nonzero[position][row] <= code != 0;
        end
      end
    end else begin
      column.valid <= 1'b0;
      column.group <= WORD_INDEX_W'($urandom);
      for (int position = 0; position < int'(COLUMNS_PER_WORD); position++) begin
        for (int row = 0; row < int'(ROWS); row++) begin
          column.code[position][row] <= TOWER_CODE_W'($urandom);
          column.nonzero[position][row] <= 1'($urandom);
        end
      end
    end

    m_axis_tready <= reset_left > 0 ? 1'b0 : next_ready();
    cycle <= c;
  end

  `include "tb_ro_buf_cases.svh"

endmodule
