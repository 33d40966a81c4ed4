module tb_mon
  import il_pkg::*;
  import tb_mon_pkg::*;
#(
    parameter int unsigned ROWS   = FULL_ROWS,
    parameter int unsigned COLS   = FULL_COLS,
    parameter int unsigned HALO   = FULL_HALO,
    parameter int unsigned PLANES = FULL_PLANES
);

  localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD;
  localparam int unsigned CORE = ROWS - 2 * HALO;
  localparam int unsigned REGION_ROWS = CORE / 2;
  localparam int unsigned TOWERS = CORE * CORE;
  localparam int unsigned SPY_ROWS = SPY_SLOTS * FRAME_WORDS;
  localparam int unsigned LAST_CORE_GROUP = (COLS - HALO - 1) / COLUMNS_PER_WORD;
  localparam int HISTORY = 4096;
  localparam int REPORT_LIMIT = 30;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam time HALF_PERIOD = 5ns;

  // unit under test
  logic clk;
  logic rst;
  logic [LINKS-1:0][WORD_W-1:0] link_data;
  logic [OUT_LINKS-1:0][WORD_W-1:0] obj_data;

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_col_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) column ();
  il_skew_if #(.LINKS(LINKS)) link_skew ();
  il_eg_if #(
      .REGION_ROWS(REGION_ROWS),
      .PLANES     (PLANES)
  ) region ();
  il_jet_if #(.JET_ROWS(REGION_ROWS)) jet ();
  il_inject_if #(.LINKS(LINKS)) inject ();
  il_reg_if bus ();

  il_mon #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .HALO  (HALO),
      .PLANES(PLANES)
  ) u_mon (
      .clk      (clk),
      .rst      (rst),
      .link_data(link_data),
      .obj_data (obj_data),
      .slot     (slot.unit),
      .cfg      (cfg.unit),
      .column   (column.sink),
      .link_skew(link_skew.sink),
      .region   (region.sink),
      .jet      (jet.sink),
      .inject   (inject.pattern_source),
      .bus      (bus.target)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // cycle count: at a rising edge it names the cycle that just ended
  int cycle = 0;
  int errors = 0;

  function automatic void report(string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("error at cycle %0d: %s", cycle, text);
    end
  endfunction

  // traffic knobs
  bit run;
  bit stop_request;
  int error_rate;
  int activity;
  bit [FULL_CORE*FULL_CORE-1:0] always_active;
  int flag_rate;
  int jet_rate;
  int mismatch_rate;
  bit selfcheck_mode;
  bit test_pulse_next;
  bit crc_next;
  bit quiet_links;
  bit crc_always;
  int pulse_slots[$];
  int reset_from;

  // slot state as the control unit presents it
  bit running;
  int phase;
  int slots_started;
  int slot_index;
  int bcid;
  int crossing_count;
  crossing_record flight[$];
  int slot_starts[$];

  // port history for the spy
  bit [WORD_W-1:0] link_history[HISTORY][FULL_LINKS];
  bit [WORD_W-1:0] obj_history[HISTORY][OUT_LINKS];

  // reference state
  bit [MON_COUNT_W-1:0] expected_crc[FULL_LINKS];
  bit [MON_COUNT_W-1:0] expected_bcid[FULL_LINKS];
  bit [MON_COUNT_W-1:0] expected_down[FULL_LINKS];
  link_status_e last_status[FULL_LINKS];
  bit [SKEW_W-1:0] last_skew[FULL_LINKS];
  longint expected_eg[FULL_PLANES];
  longint expected_jet;
  bit [FULL_PLANES-1:0] expected_selfcheck;
  int expected_selfcheck_count;
  int hot_window;
  int hot_threshold;
  int hot_count[FULL_CORE*FULL_CORE];
  int window_count;
  bit [FULL_CORE*FULL_CORE-1:0] hot_map;
  int expected_occupancy;
  bit occupancy_known[int];
  bit [WORD_W-1:0] pattern_model[PAYLOAD_WORDS][FULL_LINKS];
  register_history inject_ctrl_history;
  register_history inject_select_history[2];
  int injected_starts[$];
  int link_error_releases[$];
  int test_pulse_starts[$];
  int spy_ready;
  int map_updates;
  int pattern_writes;
  int pattern_refusals;

  // interrupt causes expected and seen
  int link_irq_expected;
  int link_irq_seen;
  int selfcheck_irq_expected;
  int selfcheck_irq_seen;
  int hot_irq_expected;
  int hot_irq_seen;
  int spy_irq_seen;

  // coverage of the checks
  int selects_checked;
  int injected_checked;
  int patterns_checked;

  function automatic void reset_model();
    for (int link = 0; link < FULL_LINKS; link++) begin
      expected_crc[link] = 0;
      expected_bcid[link] = 0;
      expected_down[link] = 0;
      last_status[link] = LINK_DOWN;
      last_skew[link] = SKEW_NONE;
    end
    for (int plane = 0; plane < FULL_PLANES; plane++) begin
      expected_eg[plane] = 0;
    end
    expected_jet = 0;
    expected_selfcheck = '0;
    expected_selfcheck_count = 0;
    hot_window = 32'h1000;
    hot_threshold = 32'h0800;
    for (int tower = 0; tower < FULL_CORE * FULL_CORE; tower++) begin
      hot_count[tower] = 0;
    end
    window_count = 0;
    hot_map = '0;
    expected_occupancy = 0;
    for (int row = 0; row < PAYLOAD_WORDS; row++) begin
      for (int link = 0; link < FULL_LINKS; link++) begin
        pattern_model[row][link] = '0;
      end
    end
    inject_ctrl_history.clear();
    inject_select_history[0].clear();
    inject_select_history[1].clear();
    injected_starts.delete();
    link_error_releases.delete();
    test_pulse_starts.delete();
    spy_ready = -1;
  endfunction

  function automatic bit [FULL_LINKS-1:0] select_at(int at_cycle);
    return FULL_LINKS'({
      inject_select_history[1].at(at_cycle), inject_select_history[0].at(at_cycle)
    });
  endfunction

  // tower index of a core position
  function automatic int tower_of(int row, int col);
    return CORE * (row - HALO) + (col - HALO);
  endfunction

  function automatic bit in_core(int row, int col);
    return row >= HALO && row < ROWS - HALO && col >= HALO && col < COLS - HALO;
  endfunction

  // a new crossing at slot start
  function automatic crossing_record new_crossing(int start);
    crossing_record record = new();
    bit [APB_DATA_W-1:0] control;
    record.number = crossing_count;
    record.start = start;
    record.slot = slot_index;
    record.bcid = BCID_W'(bcid);
    record.test_pulse = test_pulse_next;
    record.selfcheck = selfcheck_mode;
    record.epoch = selfcheck_mode;
    for (int link = 0; link < LINKS; link++) begin
      int draw = $urandom_range(0, 99);
      if ((crc_next || crc_always) && link == 0) begin
        record.status[link] = LINK_CRC_ERR;
      end else if (quiet_links || draw >= error_rate) begin
        record.status[link] = LINK_GOOD;
      end else begin
        record.status[link] = link_status_e'($urandom_range(1, 4));
      end
      if (record.status[link] == LINK_DOWN || record.status[link] == LINK_MASKED) begin
        record.skew[link] = SKEW_NONE;
      end else begin
        record.skew[link] = SKEW_W'($urandom_range(0, MAX_SKEW_CODE));
      end
    end
    for (int col = 0; col < COLS; col++) begin
      for (int row = 0; row < ROWS; row++) begin
        record.nonzero[col][row] = $urandom_range(0, 99) < activity;
        if (in_core(row, col) && always_active[tower_of(row, col)]) begin
          record.nonzero[col][row] = 1'b1;
        end
      end
    end
    for (int col = 0; col < REGION_ROWS; col++) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        for (int row = 0; row < REGION_ROWS; row++) begin
          record.flag[col][plane][row] = $urandom_range(0, 99) < flag_rate;
        end
      end
      if (selfcheck_mode) begin
        for (int plane = 1; plane < PLANES; plane++) begin
          record.flag[col][plane] = record.flag[col][0];
          if ($urandom_range(0, 99) < mismatch_rate) begin
            int row = $urandom_range(0, REGION_ROWS - 1);
            record.flag[col][plane][row] = !record.flag[col][plane][row];
          end
        end
      end
      for (int row = 0; row < REGION_ROWS; row++) begin
        record.is_jet[col][row] = $urandom_range(0, 99) < jet_rate;
      end
    end

    // injection as the settings stood in cycle t(N), one cycle before the slot start
    control = inject_ctrl_history.at(start - 1);
    record.injected = control[0] && (control[1] || record.test_pulse);
    record.select = record.injected ? select_at(start - 1) : '0;
    if (record.injected) begin
      injected_starts.push_back(start);
    end
    if (record.test_pulse) begin
      test_pulse_starts.push_back(start);
    end
    return record;
  endfunction

  // link counters and status, changed in the cycle after the release at S + 19
  function automatic void link_release(crossing_record record);
    bit link_error = 1'b0;
    for (int link = 0; link < LINKS; link++) begin
      last_status[link] = record.status[link];
      last_skew[link]   = record.skew[link];
      case (record.status[link])
        LINK_CRC_ERR: begin
          if (expected_crc[link] != '1) expected_crc[link]++;
          link_error = 1'b1;
        end
        LINK_BCID_ERR: begin
          if (expected_bcid[link] != '1) expected_bcid[link]++;
          link_error = 1'b1;
        end
        LINK_DOWN: if (expected_down[link] != '1) expected_down[link]++;
        default:   ;
      endcase
    end
    if (link_error) begin
      link_irq_expected++;
      link_error_releases.push_back(record.start + COLUMN_AT);
    end
  endfunction

  // hot towers at the end of the crossing's last core column, where a HOT_CTRL
  // write in the same cycle wins over the map update
  function automatic void hot_release(crossing_record record, bit control_write);
    bit window_ends;
    bit [FULL_CORE*FULL_CORE-1:0] next_map;
    int occupancy = 0;
    for (int row = HALO; row < ROWS - HALO; row++) begin
      for (int col = HALO; col < COLS - HALO; col++) begin
        if (record.nonzero[col][row] && !hot_map[tower_of(row, col)]) begin
          occupancy++;
        end
      end
    end
    expected_occupancy = occupancy;
    occupancy_known[occupancy] = 1'b1;
    if (hot_window == 0) begin
      return;
    end
    for (int row = HALO; row < ROWS - HALO; row++) begin
      for (int col = HALO; col < COLS - HALO; col++) begin
        if (record.nonzero[col][row]) begin
          hot_count[tower_of(row, col)]++;
        end
      end
    end
    window_count++;
    window_ends = window_count == hot_window;
    if (window_ends && !control_write) begin
      next_map = '0;
      for (int tower = 0; tower < TOWERS; tower++) begin
        next_map[tower] = hot_threshold != 0 && hot_count[tower] >= hot_threshold;
      end
      if ((next_map & ~hot_map) != '0) begin
        hot_irq_expected++;
      end
      hot_map = next_map;
      map_updates++;
    end
    if (window_ends) begin
      window_count = 0;
      for (int tower = 0; tower < TOWERS; tower++) begin
        hot_count[tower] = 0;
      end
    end
  endfunction

  function automatic void region_release(crossing_record record);
    bit [FULL_PLANES-1:0] differ = '0;
    for (int col = 0; col < REGION_ROWS; col++) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        expected_eg[plane] += longint'(count_bits(64'(record.flag[col][plane])));
        if (plane > 0 && record.flag[col][plane] != record.flag[col][0]) begin
          differ[plane] = 1'b1;
        end
      end
    end
    if (record.selfcheck && differ != '0) begin
      expected_selfcheck |= differ;
      expected_selfcheck_count++;
      selfcheck_irq_expected++;
    end
  endfunction

  function automatic void jet_release(crossing_record record);
    for (int col = 0; col < REGION_ROWS; col++) begin
      expected_jet += longint'(count_bits(64'(record.is_jet[col])));
    end
  endfunction

  function automatic bit [APB_DATA_W-1:0] merge(
      bit [APB_DATA_W-1:0] old_value, bit [APB_DATA_W-1:0] data, bit [APB_DATA_W/8-1:0] strobe);
    bit [APB_DATA_W-1:0] result = old_value;
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      if (strobe[lane]) begin
        result[8*lane+:8] = data[8*lane+:8];
      end
    end
    return result;
  endfunction

  function automatic bit pattern_refused(int ready_cycle);
    bit [APB_DATA_W-1:0] control = inject_ctrl_history.at(ready_cycle);
    if (control[0]) begin
      return 1'b1;
    end
    foreach (injected_starts[index]) begin
      // completion up to t(N) + 28, with the slot start S = t(N) + 1
      if (ready_cycle + 1 >= injected_starts[index] && ready_cycle + 1 <= injected_starts[index] + 27) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a write the unit performs in the cycle it answers, holding from the next cycle
  function automatic void apply_write(int address, bit [APB_DATA_W-1:0] data,
                                      bit [APB_DATA_W/8-1:0] strobe, bit error);
    int completion = cycle + 1;
    if (address >= REG_PATTERN_BASE && address < REG_PATTERN_BASE + 4 * 36 * 8) begin
      int offset = (address - REG_PATTERN_BASE) / 4;
      if (offset % 36 < LINKS) begin
        pattern_writes++;
        if (error != pattern_refused(cycle)) begin
          report($sformatf("pattern write at %h error %0d, expected %0d", address, error, !error));
        end
        if (error) begin
          pattern_refusals++;
        end
      end
    end
    if (error) begin
      return;
    end
    for (int link = 0; link < LINKS; link++) begin
      if (address == REG_LINK_CRC_COUNT_BASE + 16 * link) expected_crc[link] = 0;
      if (address == REG_LINK_BCID_COUNT_BASE + 16 * link) expected_bcid[link] = 0;
      if (address == REG_LINK_DOWN_COUNT_BASE + 16 * link) expected_down[link] = 0;
    end
    for (int plane = 0; plane < FULL_PLANES; plane++) begin
      if (address == REG_EG_RATE_BASE + 4 * plane) expected_eg[plane] = 0;
    end
    if (address == REG_JET_RATE) expected_jet = 0;
    if (address == REG_SELFCHECK_COUNT) expected_selfcheck_count = 0;
    if (address == REG_SELFCHECK_STATUS && strobe[0]) begin
      expected_selfcheck &= ~data[FULL_PLANES-1:0];
    end
    if (address == REG_HOT_CTRL) begin
      bit [APB_DATA_W-1:0] value = merge({16'(hot_threshold), 16'(hot_window)}, data, strobe);
      hot_window = int'(value[15:0]);
      hot_threshold = int'(value[31:16]);
      window_count = 0;
      for (int tower = 0; tower < FULL_CORE * FULL_CORE; tower++) begin
        hot_count[tower] = 0;
      end
    end
    if (address == REG_SPY_CTRL && strobe[0]) begin
      spy_ready = cycle;
    end
    if (address == REG_INJECT_CTRL) begin
      inject_ctrl_history.add(completion, merge(inject_ctrl_history.at(cycle), data, strobe
                              ) & 32'h3);
    end
    for (int word = 0; word < 2; word++) begin
      if (address == REG_INJECT_SELECT_BASE + 4 * word) begin
        bit [APB_DATA_W-1:0] mask = '0;
        for (int link = 32 * word; link < 32 * word + 32 && link < LINKS; link++) begin
          mask[link%32] = 1'b1;
        end
        inject_select_history[word].add(
            completion, merge(inject_select_history[word].at(cycle), data, strobe) & mask);
      end
    end
    if (address >= REG_PATTERN_BASE && address < REG_PATTERN_BASE + 4 * 36 * 8) begin
      int offset = (address - REG_PATTERN_BASE) / 4;
      if (offset % 36 < LINKS) begin
        pattern_model[offset/36][offset%36] =
            merge(pattern_model[offset/36][offset%36], data, strobe);
      end
    end
  endfunction

  // output checks on the cycle that just ended
  function automatic void check_outputs();
    bit control_write;
    if (rst) begin
      return;
    end
    control_write = bus.request && bus.ready && bus.write && !bus.error
        && bus.address == REG_HOT_CTRL;

    // hot towers first, so that a HOT_CTRL write of this cycle wins over the update
    foreach (flight[index]) begin
      if (cycle == flight[index].start + COLUMN_AT + int'(LAST_CORE_GROUP) + 1) begin
        hot_release(flight[index], control_write);
      end
    end

    // writes, then the counter steps of this cycle
    if (bus.request && bus.ready && bus.write) begin
      apply_write(int'(bus.address), bus.write_data, bus.strobe, bus.error);
    end
    foreach (flight[index]) begin
      if (cycle == flight[index].start + COLUMN_AT + 1) begin
        link_release(flight[index]);
      end
      if (cycle == flight[index].start + COMMIT_AT) begin
        region_release(flight[index]);
        jet_release(flight[index]);
      end
    end
    if (bus.irq_event[IRQ_LINK_ERROR]) link_irq_seen++;
    if (bus.irq_event[IRQ_SELFCHECK]) selfcheck_irq_seen++;
    if (bus.irq_event[IRQ_HOT_TOWER]) hot_irq_seen++;
    if (bus.irq_event[IRQ_SPY_DONE]) spy_irq_seen++;
    if ((bus.irq_event & ~IRQ_W'(
        (1 << IRQ_LINK_ERROR) | (1 << IRQ_SELFCHECK) | (1 << IRQ_HOT_TOWER) | (1 << IRQ_SPY_DONE)
        )) != '0) begin
      report($sformatf("interrupt cause %b outside monitoring", bus.irq_event));
    end

    foreach (flight[index]) begin
      crossing_record record = flight[index];
      int offset = cycle - record.start;
      if (offset >= SELECT_FIRST && offset <= SELECT_LAST) begin
        if (offset == SELECT_AT) begin
          selects_checked++;
        end
        if (inject.select != LINKS'(record.select)) begin
          report($sformatf(
                 "crossing %0d selection %h at S + %0d, expected %h",
                 record.number,
                 inject.select,
                 offset,
                 LINKS'(record.select)
                 ));
        end
        if (offset == SELECT_AT && record.injected) begin
          injected_checked++;
        end
      end
      if (record.injected && offset >= SELECT_AT && offset < SELECT_AT + PAYLOAD_WORDS) begin
        for (int link = 0; link < LINKS; link++) begin
          if (record.select[link]) begin
            patterns_checked++;
            if (inject.pattern[link] != pattern_model[offset-SELECT_AT][link]) begin
              report($sformatf(
                     "crossing %0d row %0d link %0d pattern %h, expected %h",
                     record.number,
                     offset - SELECT_AT,
                     link,
                     inject.pattern[link],
                     pattern_model[offset-SELECT_AT][link]
                     ));
            end
          end
        end
      end
    end
  endfunction

  // inputs of the next cycle
  function automatic void drive(int next);
    bit slot_start;
    crossing_record started = null;

    rst <= next >= reset_from && next < reset_from + 3;
    if (next >= reset_from && next < reset_from + 3) begin
      running = 1'b0;
      run = 1'b0;
      stop_request = 1'b0;
      phase = 0;
      flight.delete();
      slot_starts.delete();
      reset_model();
    end else if (!running) begin
      if (run) begin
        running = 1'b1;
        phase = 0;
        bcid = 0;
      end
    end else if (phase == SLOT_CYCLES - 1) begin
      phase = 0;
      bcid  = (bcid + 1) % 4096;
      slot_index++;
      if (stop_request) begin
        running = 1'b0;
        stop_request = 1'b0;
        run = 1'b0;
      end
    end else begin
      phase++;
    end

    slot_start = running && phase == 0;
    if (slot_start) begin
      foreach (pulse_slots[index]) begin
        if (pulse_slots[index] == slots_started) begin
          test_pulse_next = 1'b1;
        end
      end
      slots_started++;
      slot_starts.push_back(next);
      started = new_crossing(next);
      crossing_count++;
      test_pulse_next = 1'b0;
      crc_next = 1'b0;
      flight.push_back(started);
    end

    slot.running <= running;
    slot.phase <= PHASE_W'(phase);
    slot.slot_start <= slot_start;
    slot.tag.valid <= running;
    slot.tag.bcid <= BCID_W'(bcid);
    slot.tag.slot <= SLOT_INDEX_W'(slot_index);
    slot.tag.epoch <= started != null ? started.epoch : slot.tag.epoch;
    slot.test_pulse <= started != null && started.test_pulse;
    slot.crossing_zero <= 1'b0;
    slot.resync <= 1'b0;
    slot.accept <= 1'b0;
    slot.commit <= 1'b0;

    // port words, recorded for the spy
    for (int link = 0; link < LINKS; link++) begin
      bit [WORD_W-1:0] word = $urandom;
      link_data[link] <= word;
      link_history[next%HISTORY][link] = word;
    end
    for (int link = 0; link < OUT_LINKS; link++) begin
      bit [WORD_W-1:0] word = $urandom;
      obj_data[link] <= word;
      obj_history[next%HISTORY][link] = word;
    end

    column.valid <= 1'b0;
    inject.read <= 1'b0;
    inject.row <= '0;
    region.valid <= 1'b0;
    jet.valid <= 1'b0;
    foreach (flight[index]) begin
      crossing_record record = flight[index];
      int offset = next - record.start;
      if (offset >= READ_AT && offset < READ_AT + PAYLOAD_WORDS) begin
        inject.read <= 1'b1;
        inject.row  <= WORD_INDEX_W'(offset - READ_AT);
      end
      if (offset >= COLUMN_AT && offset < COLUMN_AT + PAYLOAD_WORDS) begin
        int group = offset - COLUMN_AT;
        column.valid <= 1'b1;
        column.group <= WORD_INDEX_W'(group);
        column.tag <= '0;
        column.tag.slot <= SLOT_INDEX_W'(record.slot);
        column.code <= '0;
        for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
          for (int row = 0; row < ROWS; row++) begin
            int col = COLUMNS_PER_WORD * group + position;
            column.nonzero[position][row] <= col < COLS && record.nonzero[col][row];
          end
        end
        for (int link = 0; link < LINKS; link++) begin
          column.status[link]  <= record.status[link];
          link_skew.skew[link] <= record.skew[link];
        end
      end
      if (offset >= JET_AT && offset < JET_AT + int'(REGION_ROWS)) begin
        int col = offset - JET_AT;
        jet.valid <= 1'b1;
        jet.jet_col <= JET_INDEX_W'(col);
        jet.is_jet <= REGION_ROWS'(record.is_jet[col]);
        jet.tag <= '0;
        jet.tag.slot <= SLOT_INDEX_W'(record.slot);
        jet.et <= '0;
        jet.saturated <= '0;
      end
      if (offset >= REGION_AT && offset < REGION_AT + int'(REGION_ROWS)) begin
        int col = offset - REGION_AT;
        region.valid <= 1'b1;
        region.region_col <= REGION_INDEX_W'(col);
        region.tag <= '0;
        region.tag.slot <= SLOT_INDEX_W'(record.slot);
        region.tag.epoch <= record.epoch;
        region.code <= '0;
        region.cluster_et <= '0;
        region.saturated <= '0;
        region.quiet <= '0;
        for (int plane = 0; plane < PLANES; plane++) begin
          region.plane_flag[plane] <= REGION_ROWS'(record.flag[col][plane]);
        end
      end
    end
    while (flight.size() > 0 && next - flight[0].start > LAST_AT) begin
      void'(flight.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    check_outputs();
    drive(cycle + 1);
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  // register access as the control unit's bridge makes it
  task automatic access (input bit write, input int address, input bit [APB_DATA_W-1:0] data,
                         input bit [APB_DATA_W/8-1:0] strobe, output bit [APB_DATA_W-1:0] read_data,
                         output bit error, output int ready_cycle);
    int first;
    @(posedge clk);
    bus.request <= 1'b1;
    bus.write <= write;
    bus.address <= APB_ADDR_W'(address);
    bus.write_data <= data;
    bus.strobe <= strobe;
    first = cycle + 1;
    do begin
      @(posedge clk);
    end while (bus.ready !== 1'b1 && cycle < first + 20);
    ready_cycle = cycle;
    read_data = bus.read_data;
    error = bus.error;
    bus.request <= 1'b0;
    bus.write   <= 1'b0;
    if (ready_cycle != first + 1) begin
      report($sformatf(
             "access to %h ready after %0d cycles, expected 2", address, ready_cycle - first + 1));
    end
    @(posedge clk);
  endtask

  task automatic write_register(int address, bit [APB_DATA_W-1:0] data, int error_expected = 0,
                                int ready_at = -1, bit [APB_DATA_W/8-1:0] strobe = 4'hF);
    bit [APB_DATA_W-1:0] ignored;
    bit error;
    int ready_cycle;
    if (ready_at >= 0) begin
      while (cycle < ready_at - 3) @(posedge clk);
    end
    access (1'b1, address, data, strobe, ignored, error, ready_cycle);
    if (ready_at >= 0 && ready_cycle != ready_at) begin
      report($sformatf("write to %h ready at %0d, planned %0d", address, ready_cycle, ready_at));
    end
    if (error_expected >= 0 && int'(error) != error_expected) begin
      report($sformatf("write to %h error %0d, expected %0d", address, error, error_expected));
    end
  endtask

  task automatic read_register(int address, bit [APB_DATA_W-1:0] expected,
                               bit error_expected = 1'b0, string name = "");
    bit [APB_DATA_W-1:0] data;
    bit error;
    int ready_cycle;
    access (1'b0, address, '0, 4'hF, data, error, ready_cycle);
    if (error != error_expected || data != expected) begin
      report($sformatf(
             "read %s %h: %h error %0d, expected %h error %0d",
             name,
             address,
             data,
             error,
             expected,
             error_expected
             ));
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // runs a number of slots and lets the last crossing pass every unit
  task automatic run_slots(int count);
    int target = slots_started + count;
    run = 1'b1;
    while (slots_started < target) @(posedge clk);
    stop_request = 1'b1;
    while (running) @(posedge clk);
    wait_cycles(LAST_AT + 4);
  endtask

  task automatic start_slots();
    run = 1'b1;
    while (!running) @(posedge clk);
  endtask

  task automatic stop_slots();
    stop_request = 1'b1;
    while (running) @(posedge clk);
    wait_cycles(LAST_AT + 4);
  endtask

  function automatic bit [APB_DATA_W-1:0] link_status_word(int link);
    return {20'b0, last_skew[link], 5'b0, 3'(last_status[link])};
  endfunction

  task automatic check_link_registers();
    for (int link = 0; link < LINKS; link++) begin
      read_register(REG_LINK_CRC_COUNT_BASE + 16 * link, expected_crc[link], 0, "LINK_CRC_COUNT");
      read_register(REG_LINK_BCID_COUNT_BASE + 16 * link, expected_bcid[link], 0,
                    "LINK_BCID_COUNT");
      read_register(REG_LINK_DOWN_COUNT_BASE + 16 * link, expected_down[link], 0,
                    "LINK_DOWN_COUNT");
      read_register(REG_LINK_STATUS_BASE + 16 * link, link_status_word(link), 0, "LINK_STATUS");
    end
  endtask

  task automatic check_rate_registers();
    for (int plane = 0; plane < FULL_PLANES; plane++) begin
      read_register(REG_EG_RATE_BASE + 4 * plane, APB_DATA_W'(expected_eg[plane]), 0, "EG_RATE");
    end
    read_register(REG_JET_RATE, APB_DATA_W'(expected_jet), 0, "JET_RATE");
    read_register(REG_SELFCHECK_STATUS, APB_DATA_W'(expected_selfcheck), 0, "SELFCHECK_STATUS");
    read_register(REG_SELFCHECK_COUNT, expected_selfcheck_count, 0, "SELFCHECK_COUNT");
  endtask

  task automatic check_hot_registers();
    read_register(REG_HOT_CTRL, {16'(hot_threshold), 16'(hot_window)}, 0, "HOT_CTRL");
    for (int word = 0; word < 8; word++) begin
      read_register(REG_HOT_MAP_BASE + 4 * word, hot_map[32*word+:32], 0, "HOT_MAP");
    end
    read_register(REG_OCCUPANCY, expected_occupancy, 0, "OCCUPANCY");
  endtask

  task automatic check_interrupts(string step);
    if (link_irq_seen != link_irq_expected || selfcheck_irq_seen != selfcheck_irq_expected
        || hot_irq_seen != hot_irq_expected) begin
      report($sformatf(
             "%s: interrupts link %0d/%0d, self-check %0d/%0d, hot %0d/%0d",
             step,
             link_irq_seen,
             link_irq_expected,
             selfcheck_irq_seen,
             selfcheck_irq_expected,
             hot_irq_seen,
             hot_irq_expected
             ));
    end
  endtask

  // reset values, access codes and the address map
  task automatic test_registers();
    int unmapped[$];
    $display("registers");
    check_link_registers();
    check_rate_registers();
    check_hot_registers();
    read_register(REG_SPY_CTRL, 0, 0, "SPY_CTRL");
    read_register(REG_SPY_STATUS, 0, 0, "SPY_STATUS");
    read_register(REG_INJECT_CTRL, 0, 0, "INJECT_CTRL");
    read_register(REG_INJECT_SELECT_BASE, 0, 0, "INJECT_SELECT");
    read_register(REG_INJECT_SELECT_BASE + 4, 0, 0, "INJECT_SELECT");
    read_register(REG_PATTERN_BASE, 0, 0, "PATTERN");
    read_register(REG_PATTERN_BASE + 4 * (36 * 7 + LINKS - 1), 0, 0, "PATTERN");

    // unmapped addresses
    unmapped = '{
        16'h13FC,
        16'h1418,
        16'h1424,
        16'h1524,
        16'h1534,
        16'h1608,
        16'h1708,
        16'h180C,
        16'h1900,
        16'h2000 + 16'(4 * SPY_ROWS * SPY_LINKS),
        16'h3000,
        16'h4000 + 16'(4 * 36 * 8),
        16'h7FFC
    };
    if (LINKS < 64) begin
      unmapped.push_back(16'h1000 + 16 * LINKS);
    end
    if (LINKS < 36) begin
      unmapped.push_back(16'h4000 + 4 * LINKS);
      unmapped.push_back(16'h4000 + 4 * (36 * 7 + 35));
    end
    foreach (unmapped[index]) begin
      read_register(unmapped[index], 0, 1, "unmapped");
      write_register(unmapped[index], 32'hFFFF_FFFF, 1);
    end

    // read-only registers refuse writes
    write_register(REG_LINK_STATUS_BASE, 0, 1);
    write_register(REG_HOT_MAP_BASE, 32'hFFFF_FFFF, 1);
    write_register(REG_OCCUPANCY, 0, 1);
    write_register(REG_SPY_STATUS, 0, 1);
    write_register(REG_SPY_DATA_BASE, 0, 1);
    read_register(REG_LINK_STATUS_BASE, link_status_word(0), 0, "LINK_STATUS");

    // counters accept any write
    write_register(REG_LINK_CRC_COUNT_BASE, 32'h1234);
    write_register(REG_EG_RATE_BASE + 4 * (FULL_PLANES - 1), 32'h1);
    write_register(REG_JET_RATE, 32'h1);
    write_register(REG_SELFCHECK_COUNT, 32'h1);
    write_register(REG_SELFCHECK_STATUS, 32'hFF);
  endtask

  task automatic test_link_counters();
    int start;
    $display("link counters");
    error_rate = 30;
    run_slots(30);
    check_link_registers();
    check_interrupts("link counters");

    // a clearing write around the step of one CRC error reads 1 up to the step cycle
    quiet_links = 1'b1;
    for (int shift = -2; shift <= 2; shift++) begin
      crc_next = 1'b1;
      start_slots();
      start = slot_starts[$];
      write_register(REG_LINK_CRC_COUNT_BASE, 32'h0, 0, start + COLUMN_AT + 1 + shift);
      stop_slots();
      read_register(REG_LINK_CRC_COUNT_BASE, shift <= 0 ? 1 : 0, 0, "LINK_CRC_COUNT after a clear");
      read_register(REG_LINK_CRC_COUNT_BASE, expected_crc[0], 0, "LINK_CRC_COUNT");
    end

    // the counter stops at its maximum
    force u_mon.u_link.g_link[0].u_crc_count.count = 32'hFFFF_FFFD;
    @(posedge clk);
    release u_mon.u_link.g_link[0].u_crc_count.count;
    expected_crc[0] = 32'hFFFF_FFFD;
    crc_always = 1'b1;
    run_slots(5);
    crc_always = 1'b0;
    read_register(REG_LINK_CRC_COUNT_BASE, 32'hFFFF_FFFF, 0, "LINK_CRC_COUNT at its maximum");
    write_register(REG_LINK_CRC_COUNT_BASE, 32'h0);
    quiet_links = 1'b0;
    run_slots(10);
    check_link_registers();
    check_interrupts("link counters");
  endtask

  task automatic test_rates();
    int start;
    $display("rates and self-check");
    quiet_links = 1'b1;
    flag_rate = 25;
    jet_rate = 20;
    selfcheck_mode = 1'b0;
    run_slots(12);
    check_rate_registers();
    selfcheck_mode = 1'b1;
    mismatch_rate  = 20;
    run_slots(12);
    check_rate_registers();
    check_interrupts("self-check");

    // the status bit stays set when a clearing write meets the mismatch
    write_register(REG_SELFCHECK_STATUS, 32'hFF);
    mismatch_rate = 100;
    start_slots();
    mismatch_rate = 0;
    start = slot_starts[$];
    write_register(REG_SELFCHECK_STATUS, 32'hFF, 0, start + COMMIT_AT);
    stop_slots();
    read_register(REG_SELFCHECK_STATUS, 32'((1 << PLANES) - 2), 0,
                  "SELFCHECK_STATUS after a clear");

    // a write without the low strobe clears nothing
    write_register(REG_SELFCHECK_STATUS, 32'hFF, 0, -1, 4'b1110);
    check_rate_registers();
    write_register(REG_SELFCHECK_STATUS, 32'h2);
    write_register(REG_JET_RATE, 32'h5);
    write_register(REG_EG_RATE_BASE, 32'h5);
    selfcheck_mode = 1'b0;
    run_slots(3);
    check_rate_registers();
    check_interrupts("self-check");
    quiet_links = 1'b0;
  endtask

  task automatic test_hot();
    int start;
    $display("hot towers");
    quiet_links = 1'b1;
    activity = 30;
    for (int index = 0; index < 4; index++) begin
      always_active[$urandom_range(0, TOWERS-1)] = 1'b1;
    end
    write_register(REG_HOT_CTRL, {16'd3, 16'd4});
    repeat (5) begin
      run_slots(3);
      check_hot_registers();
    end

    // window bytes alone
    write_register(REG_HOT_CTRL, 32'hFFFF_0002, 0, -1, 4'b0011);
    run_slots(5);
    check_hot_registers();

    // a threshold of 0 marks no tower, and a window of 0 never ends
    write_register(REG_HOT_CTRL, {16'd0, 16'd2});
    run_slots(4);
    check_hot_registers();
    write_register(REG_HOT_CTRL, {16'd1, 16'd1});
    run_slots(2);
    check_hot_registers();
    write_register(REG_HOT_CTRL, {16'd1, 16'd0});
    run_slots(6);
    check_hot_registers();

    // a HOT_CTRL write in the cycle of a map update wins
    write_register(REG_HOT_CTRL, {16'd0, 16'd3});
    run_slots(3);
    write_register(REG_HOT_CTRL, {16'd1, 16'd3});
    start_slots();
    start = slot_starts[$] + 2 * SLOT_CYCLES;
    write_register(REG_HOT_CTRL, {16'd1, 16'd8}, 0, start + COLUMN_AT + int'(LAST_CORE_GROUP) + 1);
    for (int word = 0; word < 8; word++) begin
      read_register(REG_HOT_MAP_BASE + 4 * word, 0, 0, "HOT_MAP after the meeting write");
    end
    stop_slots();
    check_hot_registers();

    // counts past the low byte
    write_register(REG_HOT_CTRL, {16'd300, 16'd310});
    run_slots(312);
    check_hot_registers();
    check_interrupts("hot towers");
    if (map_updates < 8) begin
      report($sformatf("only %0d map updates", map_updates));
    end
    // occupancy changes once per crossing, so a read never shows part of one
    write_register(REG_HOT_CTRL, {16'd0, 16'd0});
    activity = 50;
    occupancy_known.delete();
    occupancy_known[expected_occupancy] = 1'b1;
    begin
      bit [APB_DATA_W-1:0] values[$];
      bit [APB_DATA_W-1:0] data;
      bit error;
      int ready_cycle;
      start_slots();
      repeat (80) begin
        access(1'b0, REG_OCCUPANCY, '0, 4'hF, data, error, ready_cycle);
        values.push_back(data);
      end
      stop_slots();
      foreach (values[index]) begin
        if (!occupancy_known.exists(int'(values[index]))) begin
          report($sformatf("OCCUPANCY read %0d, which no whole crossing gave", values[index]));
        end
      end
    end
    check_hot_registers();

    always_active = '0;
    activity = 20;
    quiet_links = 1'b0;
  endtask

  // first recorded slot under the rules of the trigger, as an index into the slot starts
  function automatic int first_recorded(int trigger);
    int completion = spy_ready + 1;
    case (trigger)
      0: begin
        foreach (slot_starts[index]) begin
          if (slot_starts[index] - 1 > completion) return index;
        end
      end
      1: begin
        foreach (slot_starts[index]) begin
          if (slot_starts[index] - 1 > completion) begin
            foreach (test_pulse_starts[pulse]) begin
              if (test_pulse_starts[pulse] == slot_starts[index]) return index + 1;
            end
          end
        end
      end
      2: begin
        foreach (link_error_releases[release_index]) begin
          if (link_error_releases[release_index] > completion) begin
            foreach (slot_starts[index]) begin
              if (slot_starts[index] - 1 > link_error_releases[release_index]) return index;
            end
          end
        end
      end
      default: ;
    endcase
    return -1;
  endfunction

  task automatic check_spy(int trigger, bit source, int base);
    int first = first_recorded(trigger);
    bit [WORD_W-1:0] expected[SPY_SLOTS][FRAME_WORDS][SPY_LINKS];
    if (first < 0 || first + SPY_SLOTS > slot_starts.size()) begin
      report($sformatf("spy trigger %0d: no complete capture in the stimulus", trigger));
      return;
    end
    for (int slot_offset = 0; slot_offset < SPY_SLOTS; slot_offset++) begin
      int port_cycle = slot_starts[first+slot_offset] - 1;
      for (int word = 0; word < FRAME_WORDS; word++) begin
        for (int lane = 0; lane < SPY_LINKS; lane++) begin
          expected[slot_offset][word][lane] = source ?
              link_history[(port_cycle+word)%HISTORY][(base+lane)%LINKS] :
              obj_history[(port_cycle+word)%HISTORY][lane];
        end
      end
    end
    read_register(REG_SPY_STATUS, 32'h2, 0, "SPY_STATUS after a capture");
    for (int slot_offset = 0; slot_offset < SPY_SLOTS; slot_offset++) begin
      for (int word = 0; word < FRAME_WORDS; word++) begin
        for (int lane = 0; lane < SPY_LINKS; lane++) begin
          read_register(REG_SPY_DATA_BASE + 4 * (36 * slot_offset + 4 * word + lane),
                        expected[slot_offset][word][lane], 0, "SPY_DATA");
        end
      end
    end
  endtask

  task automatic test_spy();
    int spy_done_expected = spy_irq_seen;
    int start;
    $display("spy buffer");
    error_rate = 0;

    // immediate, object links
    write_register(REG_SPY_CTRL, 32'h1);
    read_register(REG_SPY_STATUS, 32'h1, 0, "SPY_STATUS armed");
    read_register(REG_SPY_CTRL, 32'h1, 0, "SPY_CTRL armed");
    run_slots(18);
    read_register(REG_SPY_CTRL, 32'h0, 0, "SPY_CTRL after a capture");
    check_spy(0, 1'b0, 0);
    spy_done_expected++;

    // test pulse, input links from base 0
    pulse_slots = '{slots_started + 4, slots_started + 9};
    write_register(REG_SPY_CTRL, 32'h0000_000B);
    run_slots(24);
    check_spy(1, 1'b1, 0);
    spy_done_expected++;

    // an arming write completing in the cycle of the test-pulse sample misses that pulse
    pulse_slots = '{slots_started + 2, slots_started + 5};
    start_slots();
    start = slot_starts[$] + 2 * SLOT_CYCLES;
    write_register(REG_SPY_CTRL, 32'h0000_0103, 0, start - 2);
    stop_slots();
    run_slots(22);
    check_spy(1, 1'b0, 1);
    spy_done_expected++;

    // first link error, input links past the last one wrap
    write_register(REG_SPY_CTRL, 32'h0 | ((LINKS - 2) << 8) | 32'h000D);
    run_slots(3);
    crc_next = 1'b1;
    run_slots(22);
    check_spy(2, 1'b1, LINKS - 2);
    spy_done_expected++;

    // a capture that meets a stop goes on with the next start
    write_register(REG_SPY_CTRL, 32'h0000_0009);
    run_slots(7);
    wait_cycles(30);
    run_slots(14);
    check_spy(0, 1'b1, 0);
    spy_done_expected++;

    // never, then disarmed
    write_register(REG_SPY_CTRL, 32'h0000_0007);
    run_slots(20);
    read_register(REG_SPY_STATUS, 32'h1, 0, "SPY_STATUS never triggered");
    write_register(REG_SPY_CTRL, 32'h0000_0006);
    read_register(REG_SPY_STATUS, 32'h0, 0, "SPY_STATUS disarmed");

    // disarmed in mid-capture, then armed again in mid-capture
    write_register(REG_SPY_CTRL, 32'h0000_0001);
    run_slots(6);
    write_register(REG_SPY_CTRL, 32'h0000_0000);
    run_slots(16);
    read_register(REG_SPY_STATUS, 32'h0, 0, "SPY_STATUS after a disarm");
    write_register(REG_SPY_CTRL, 32'h0000_0001);
    start_slots();
    wait_cycles(50);
    write_register(REG_SPY_CTRL, 32'h0000_0509);
    stop_slots();
    run_slots(18);
    check_spy(0, 1'b1, 5);
    spy_done_expected++;

    if (spy_irq_seen != spy_done_expected) begin
      report($sformatf("spy done interrupts %0d, expected %0d", spy_irq_seen, spy_done_expected));
    end
    pulse_slots.delete();
    error_rate = 20;
  endtask

  task automatic test_inject();
    int start;
    $display("pattern injection");
    for (int row = 0; row < PAYLOAD_WORDS; row++) begin
      for (int link = 0; link < LINKS; link++) begin
        write_register(REG_PATTERN_BASE + 4 * (36 * row + link), $urandom);
      end
    end
    write_register(REG_PATTERN_BASE + 4 * (36 * 3 + 1), 32'hA5A5_A5A5, 0, -1, 4'b0101);
    for (int index = 0; index < 24; index++) begin
      int row = $urandom_range(0, PAYLOAD_WORDS - 1);
      int link = $urandom_range(0, LINKS - 1);
      read_register(REG_PATTERN_BASE + 4 * (36 * row + link), pattern_model[row][link], 0,
                    "PATTERN");
    end

    // every link, every crossing
    write_register(REG_INJECT_SELECT_BASE, 32'hFFFF_FFFF);
    write_register(REG_INJECT_SELECT_BASE + 4, 32'hFFFF_FFFF);
    read_register(REG_INJECT_SELECT_BASE + 4, LINKS > 32 ? 32'((1 << (LINKS - 32)) - 1) : 0, 0,
                  "INJECT_SELECT");
    write_register(REG_INJECT_CTRL, 32'h3);
    run_slots(8);
    write_register(REG_PATTERN_BASE, 32'h1234_5678, 1);
    read_register(REG_PATTERN_BASE, pattern_model[0][0], 0, "PATTERN after a refused write");

    // the enable written around t(N): completion at t(N) - 1, t(N) and t(N) + 1
    for (int shift = -1; shift <= 1; shift++) begin
      for (int value = 0; value < 2; value++) begin
        write_register(REG_INJECT_CTRL, value ? 32'h0 : 32'h3, -1);
        start_slots();
        start = slot_starts[$] + 2 * SLOT_CYCLES;
        write_register(REG_INJECT_CTRL, value ? 32'h3 : 32'h0, 0, start - 2 + shift);
        stop_slots();
      end
    end

    // selection changed in mid-crossing, test-pulse mode
    write_register(REG_INJECT_CTRL, 32'h1);
    pulse_slots = '{slots_started + 2, slots_started + 3, slots_started + 7};
    start_slots();
    start = slot_starts[$] + 2 * SLOT_CYCLES;
    write_register(REG_INJECT_SELECT_BASE, $urandom, 0, start + 4);
    write_register(REG_INJECT_SELECT_BASE, $urandom, 0, start + 9 + 3);
    wait_cycles(60);
    stop_slots();
    pulse_slots.delete();

    // pattern writes stay refused up to t(N) + 28 of the last injected crossing
    for (int completion = 27; completion <= 30; completion++) begin
      write_register(REG_INJECT_CTRL, 32'h3);
      start_slots();
      start = slot_starts[$] + SLOT_CYCLES;
      write_register(REG_INJECT_CTRL, 32'h0, 0, start - 1);
      write_register(REG_PATTERN_BASE + 4 * (36 * 2 + 1), $urandom, completion <= 28 ? 1 : 0,
                     start - 1 + completion - 1);
      stop_slots();
    end
    read_register(REG_PATTERN_BASE + 4 * (36 * 2 + 1), pattern_model[2][1], 0, "PATTERN");
    write_register(REG_INJECT_SELECT_BASE, 32'h0);
    write_register(REG_INJECT_SELECT_BASE + 4, 32'h0);
    if (injected_checked < 10 || patterns_checked < 1000 || pattern_refusals < 3) begin
      report($sformatf(
             "injection barely exercised: %0d crossings, %0d words, %0d refusals",
             injected_checked,
             patterns_checked,
             pattern_refusals
             ));
    end
  endtask

  task automatic test_reset();
    bit [APB_DATA_W-1:0] data;
    bit error;
    int ready_cycle;
    $display("reset in mid-traffic");
    write_register(REG_HOT_CTRL, {16'd1, 16'd2});
    write_register(REG_INJECT_SELECT_BASE, 32'h5);
    write_register(REG_INJECT_CTRL, 32'h3);
    write_register(REG_SPY_CTRL, 32'h1);
    error_rate = 40;
    start_slots();
    wait_cycles(57);
    reset_from = cycle + 4;
    while (cycle < reset_from + 3 - 2) @(posedge clk);
    access (1'b0, REG_LINK_STATUS_BASE, '0, 4'hF, data, error, ready_cycle);
    if (data != 32'h0F03 || error) begin
      report($sformatf("first access after reset: %h error %0d", data, error));
    end
    reset_from = -100;
    check_link_registers();
    check_rate_registers();
    check_hot_registers();
    read_register(REG_SPY_CTRL, 0, 0, "SPY_CTRL after reset");
    read_register(REG_SPY_STATUS, 0, 0, "SPY_STATUS after reset");
    read_register(REG_INJECT_CTRL, 0, 0, "INJECT_CTRL after reset");
    read_register(REG_INJECT_SELECT_BASE, 0, 0, "INJECT_SELECT after reset");
    read_register(REG_PATTERN_BASE + 4 * 37, 0, 0, "PATTERN after reset");
    run_slots(10);
    check_link_registers();
    check_interrupts("after reset");
  endtask

  initial begin
    bit [APB_DATA_W-1:0] data;
    inject_ctrl_history = new(0);
    inject_select_history[0] = new(0);
    inject_select_history[1] = new(0);
    rst = 1'b1;
    slot.running = 1'b0;
    slot.slot_start = 1'b0;
    slot.phase = '0;
    slot.tag = '0;
    slot.test_pulse = 1'b0;
    column.valid = 1'b0;
    region.valid = 1'b0;
    jet.valid = 1'b0;
    inject.read = 1'b0;
    inject.row = '0;
    cfg.bank[0] = '0;
    cfg.bank[1] = '0;
    cfg.bank[1].selfcheck = 1'b1;
    bus.request = 1'b0;
    bus.write = 1'b0;
    bus.address = '0;
    bus.write_data = '0;
    bus.strobe = '0;
    error_rate = 20;
    activity = 20;
    flag_rate = 10;
    jet_rate = 10;
    mismatch_rate = 0;
    reset_from = 0;
    reset_model();
    wait_cycles(6);
    reset_from = -100;

    test_registers();
    test_link_counters();
    test_rates();
    test_hot();
    test_spy();
    test_inject();
    test_reset();
    check_interrupts("end");
    $display(
        "crossings %0d, selections checked %0d (%0d injected), pattern words %0d, refusals %0d",
        crossing_count, selects_checked, injected_checked, patterns_checked, pattern_refusals);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
