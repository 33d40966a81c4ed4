module tb_lnk_rx
  import il_pkg::*;
  import tb_lnk_rx_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS
);

  localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD;
  localparam int unsigned LINKS_PER_COLUMN = ROWS / TOWERS_PER_WORD;
  localparam int unsigned SCHEDULE = 64;
  localparam int unsigned STATUS_CODES = 5;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned SEED = 1;
  localparam int unsigned COMMIT_SPACING = 6;
  localparam int unsigned RESTART_SLOTS = 6;
  localparam int unsigned WRAP_SLOTS = 4100;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam time HALF_PERIOD = 5ns;

  typedef enum int {
    FRAME_NORMAL,
    FRAME_CRC,
    FRAME_HEADER_CRC,
    FRAME_BCID,
    FRAME_BCID_CRC,
    FRAME_EARLY,
    FRAME_LATE,
    FRAME_HOLE,
    FRAME_NO_SOF,
    FRAME_EXTRA_SOF,
    FRAME_CUT,
    FRAME_SKIP
  } frame_kind_e;

  localparam int unsigned FRAME_KINDS = FRAME_SKIP + 1;

  // unit under test
  logic clk;
  logic rst;
  logic [LINKS-1:0][WORD_W-1:0] link_data;
  logic [LINKS-1:0] link_valid;
  logic [LINKS-1:0] link_sof;

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_inject_if #(.LINKS(LINKS)) inject ();
  il_col_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) column ();
  il_skew_if #(.LINKS(LINKS)) released_skew ();

  il_lnk_rx #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_lnk_rx (
      .clk       (clk),
      .rst       (rst),
      .link_data (link_data),
      .link_valid(link_valid),
      .link_sof  (link_sof),
      .slot      (slot.unit),
      .cfg       (cfg.unit),
      .inject    (inject.receiver),
      .column    (column.source),
      .link_skew (released_skew.source)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // scenario knobs, written on the falling edge
  int link_skew[LINKS];
  bit link_on[LINKS];
  bit idle_junk;
  bit start_request;
  bit restart_request;
  int reset_left;
  int orbit_length;
  int error_rate;
  int inject_rate;
  int crossing_zero_rate;
  int commit_rate;
  bit [FULL_LINKS-1:0] stopped_mask;
  bit stopped_mask_request;
  frame_kind_e frame_plan[int];
  int frame_argument[int];
  bit crossing_zero_plan[int];
  bit [FULL_LINKS-1:0] commit_plan[int];
  bit [FULL_LINKS-1:0] inject_plan[int];

  // control unit model at the ports
  int cycle;
  int slot_number;
  bit reset_now;
  bit reset_last;
  bit running;
  int phase;
  bit started_since_reset;
  bit draining;
  int drain_left;
  int slots_since_zero;
  int last_commit_slot;
  bit [FULL_LINKS-1:0] bank_mask[2];
  crossing_record current;
  crossing_record upcoming;
  bit stop_next;

  // slot interface as the unit sees it, one cycle behind the port
  bit view_running;
  bit [PHASE_W-1:0] view_phase;
  bit view_start;
  tag_t view_tag;
  bit view_zero;
  bit view_resync;
  bit view_accept;
  bit view_test_pulse;
  bit view_commit;

  // link schedule
  bit schedule_valid[LINKS][SCHEDULE];
  bit schedule_sof[LINKS][SCHEDULE];
  bit [WORD_W-1:0] schedule_data[LINKS][SCHEDULE];
  bit skip_next[LINKS];
  bit drive_valid[LINKS];
  bit drive_sof[LINKS];
  bit [WORD_W-1:0] drive_data[LINKS];

  // reference and checking
  link_model model;
  crossing_record crossings[$];
  bit read_seen;
  bit [WORD_INDEX_W-1:0] row_seen;
  int errors;
  int beats_checked;
  int crossings_checked;
  int status_seen[STATUS_CODES];
  int injected_seen;
  int injected_masked_or_down;
  int wraps_seen;
  int resets_done;
  bit short_reset_phases[SLOT_CYCLES];
  int restarts_done;
  int frames_after_reset;
  bit started_after_reset[int];
  int commits_done;
  int kinds_sent[FRAME_KINDS];
  bit [BCID_W-1:0] last_checked_bcid;
  bit last_checked_valid;

  function automatic int plan_key(int number, int link);
    return number * 64 + int'(link);
  endfunction

  function automatic void report(string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("cycle %0d: %s", cycle, text);
    end
  endfunction

  // loops carry unroll_disable, because unrolled they make C++ files of tens of megabytes
  // that take gcc longer than the test budget

  // payload
  function automatic bit [TOWER_CODE_W-1:0] random_tower();
    int draw = $urandom_range(0, 99);
    if (draw < 45) begin
      return '0;
    end else if (draw < 60) begin
      return TOWER_CODE_W'($urandom_range(1, 255));
    end
    return TOWER_CODE_W'($urandom);
  endfunction

  function automatic bit [WORD_W-1:0] random_word();
    if ($urandom_range(0, 99) < 15) begin
      return '0;
    end
    return {random_tower(), random_tower()};
  endfunction

  function automatic bit [FULL_LINKS-1:0] random_links(int percent);
    bit [FULL_LINKS-1:0] links = '0;
    /* verilator unroll_disable */
    for (int link = 0; link < LINKS; link++) begin
      links[link] = $urandom_range(0, 99) < percent;
    end
    return links;
  endfunction

  // link frame model
  function automatic void place(int link, int at, bit valid, bit sof, bit [WORD_W-1:0] data);
    if (at < cycle) begin
      return;
    end
    schedule_valid[link][at%SCHEDULE] = valid;
    schedule_sof[link][at%SCHEDULE]   = sof;
    schedule_data[link][at%SCHEDULE]  = data;
  endfunction

  function automatic void place_frame(int link, int base_in, bit [BCID_W-1:0] frame_bcid,
                                      frame_kind_e kind, int argument);
    bit [WORD_W-1:0] words[PAYLOAD_WORDS];
    bit [WORD_W-1:0] header;
    int base = base_in;
    bit zero_frame = $urandom_range(0, 19) == 0;
    int flip;
    /* verilator unroll_disable */
    for (int index = 0; index < PAYLOAD_WORDS; index++) begin
      words[index] = zero_frame ? '0 : random_word();
    end
    header = {frame_bcid, 4'($urandom), crc_bytes(words)};
    kinds_sent[kind]++;

    flip = $urandom_range(0, WORD_W - 1);
    case (kind)
      FRAME_CRC: words[argument%PAYLOAD_WORDS][flip] ^= 1'b1;
      FRAME_HEADER_CRC: header[flip%CRC_W] ^= 1'b1;
      FRAME_BCID: header[HDR_BCID_LSB] ^= 1'b1;
      FRAME_BCID_CRC: begin
        header[HDR_BCID_LSB] ^= 1'b1;
        words[argument%PAYLOAD_WORDS][flip] ^= 1'b1;
      end
      FRAME_EARLY: base = base - 1;
      FRAME_LATE: begin
        base = base + SLOT_CYCLES;
        skip_next[link] = 1'b1;
      end
      default: ;
    endcase

    /* verilator unroll_disable */
    for (int index = 0; index <= PAYLOAD_WORDS; index++) begin
      bit valid = 1'b1;
      bit sof = index == 0;
      if (kind == FRAME_CUT && index >= argument) begin
        break;
      end
      if (kind == FRAME_HOLE && index == argument) begin
        valid = 1'b0;
        sof   = 1'b0;
      end
      if (kind == FRAME_NO_SOF && index == 0) begin
        sof = 1'b0;
      end
      if (kind == FRAME_EXTRA_SOF && index == argument) begin
        sof = 1'b1;
      end
      place(link, base + int'(index), valid, sof, index == 0 ? header : words[index-1]);
    end
    if (kind == FRAME_CUT) begin
      link_on[link] = 1'b0;
    end
  endfunction

  function automatic frame_kind_e random_error(output int argument);
    int draw = $urandom_range(0, 8);
    frame_kind_e kind;
    case (draw)
      0: kind = FRAME_CRC;
      1: kind = FRAME_HEADER_CRC;
      2: kind = FRAME_BCID;
      3: kind = FRAME_BCID_CRC;
      4: kind = FRAME_EARLY;
      5: kind = FRAME_LATE;
      6: kind = FRAME_HOLE;
      7: kind = FRAME_NO_SOF;
      default: kind = FRAME_EXTRA_SOF;
    endcase
    argument = (kind == FRAME_HOLE) ? $urandom_range(0, PAYLOAD_WORDS) :
        $urandom_range(1, PAYLOAD_WORDS);
    return kind;
  endfunction

  // frames of one slot on every link that is on
  function automatic void send_slot(int number, int start, bit [BCID_W-1:0] frame_bcid);
    /* verilator unroll_disable */
    for (int link = 0; link < LINKS; link++) begin
      frame_kind_e kind = FRAME_NORMAL;
      int argument = 0;
      int key = plan_key(number, link);
      if (frame_plan.exists(key)) begin
        kind = frame_plan[key];
        argument = frame_argument[key];
        frame_plan.delete(key);
        frame_argument.delete(key);
      end else if (error_rate > 0 && $urandom_range(0, 999) < error_rate) begin
        kind = random_error(argument);
      end
      if (!link_on[link]) begin
        skip_next[link] = 1'b0;
      end else if (skip_next[link] || kind == FRAME_SKIP) begin
        skip_next[link] = 1'b0;
        kinds_sent[FRAME_SKIP]++;
      end else begin
        place_frame(link, start + int'(link_skew[link]), frame_bcid, kind, argument);
      end
    end
  endfunction

  // control unit model
  function automatic crossing_record plan_after(crossing_record last);
    crossing_record next = new();
    int number = last.number + 1;
    next.number = number;
    next.tag.slot = last.tag.slot + SLOT_INDEX_W'(1);
    next.tag.epoch = last.commit ? !last.tag.epoch : last.tag.epoch;
    next.tag.valid = 1'b1;
    stop_next = 1'b0;
    if (draining) begin
      if (drain_left == 0) begin
        stop_next = 1'b1;
      end else begin
        drain_left--;
      end
      next.tag.valid = 1'b0;
    end else if (restart_request) begin
      restart_request = 1'b0;
      restarts_done++;
      draining = 1'b1;
      drain_left = RESTART_SLOTS - 1;
      next.tag.valid = 1'b0;
    end

    if (next.tag.valid) begin
      if (crossing_zero_plan.exists(number)) begin
        next.crossing_zero = 1'b1;
        crossing_zero_plan.delete(number);
      end
      if (orbit_length > 0 && slots_since_zero + 1 >= orbit_length) begin
        next.crossing_zero = 1'b1;
      end
      if (crossing_zero_rate > 0 && $urandom_range(0, 999) < crossing_zero_rate) begin
        next.crossing_zero = 1'b1;
      end
    end
    next.tag.bcid = next.crossing_zero ? '0 : last.tag.bcid + BCID_W'(1);

    if (commit_plan.exists(number)) begin
      if (next.tag.valid && number >= last_commit_slot + COMMIT_SPACING) begin
        next.commit = 1'b1;
        next.commit_mask = commit_plan[number];
      end else begin
        $display("scenario error: commit planned for slot %0d cannot be made", number);
        errors++;
      end
      commit_plan.delete(number);
    end else if (next.tag.valid && commit_rate > 0 && number >= last_commit_slot + COMMIT_SPACING
                 && $urandom_range(
            0, 999
        ) < commit_rate) begin
      next.commit = 1'b1;
      next.commit_mask = random_links(15);
    end
    if (next.commit) begin
      last_commit_slot = number;
    end

    if (next.tag.valid) begin
      if (inject_plan.exists(number)) begin
        next.select = inject_plan[number];
        inject_plan.delete(number);
      end else if (inject_rate > 0 && $urandom_range(0, 99) < inject_rate) begin
        next.select = random_links(30);
      end
    end
    /* verilator unroll_disable */
    for (int row = 0; row < PAYLOAD_WORDS; row++) begin
      /* verilator unroll_disable */
      for (int link = 0; link < FULL_LINKS; link++) begin
        next.pattern[row][link] = random_word();
      end
    end
    return next;
  endfunction

  function automatic void open_slot(crossing_record record);
    record.start = cycle;
    record.mask = bank_mask[record.tag.epoch];
    current = record;
    slot_number = record.number;
    slots_since_zero = record.crossing_zero ? 0 : slots_since_zero + 1;
    crossings.push_back(record);
    if (record.commit) begin
      commits_done++;
    end
  endfunction

  function automatic void step_slot();
    if (reset_now) begin
      running = 1'b0;
      phase = 0;
      draining = 1'b0;
      started_since_reset = 1'b0;
      restart_request = 1'b0;
      stop_next = 1'b0;
    end else if (!running) begin
      if (start_request) begin
        crossing_record first = new();
        start_request = 1'b0;
        running = 1'b1;
        phase = 0;
        first.number = slot_number + 1;
        first.tag.valid = 1'b1;
        first.tag.bcid = '0;
        first.tag.slot = started_since_reset ? current.tag.slot + SLOT_INDEX_W'(1) : '0;
        first.tag.epoch = started_since_reset ? current.tag.epoch : 1'b0;
        first.crossing_zero = 1'b1;
        started_since_reset = 1'b1;
        if (reset_last) begin
          started_after_reset[first.number] = 1'b1;
        end
        last_commit_slot = first.number - COMMIT_SPACING;
        open_slot(first);
        send_slot(first.number, cycle, '0);
        upcoming = plan_after(first);
        send_slot(upcoming.number, cycle + SLOT_CYCLES, upcoming.tag.bcid);
      end
    end else begin
      phase++;
      if (phase == SLOT_CYCLES) begin
        phase = 0;
        if (stop_next) begin
          running   = 1'b0;
          draining  = 1'b0;
          stop_next = 1'b0;
          model.stop();
        end else begin
          open_slot(upcoming);
          upcoming = plan_after(current);
          if (!stop_next) begin
            send_slot(upcoming.number, cycle + SLOT_CYCLES, upcoming.tag.bcid);
          end
        end
      end
    end

    // the commit of this slot writes the idle bank, in use from phase 3
    if (running && current.commit && phase == 3) begin
      bank_mask[!current.tag.epoch] = current.commit_mask;
    end

    view_running = running;
    view_phase = running ? PHASE_W'(phase) : '0;
    view_start = running && phase == 0;
    view_tag = running ? current.tag : '0;
    view_zero = view_start && current.crossing_zero;
    view_resync = view_start && current.commit;
    view_accept = view_start && $urandom_range(0, 3) == 0;
    view_test_pulse = view_start && $urandom_range(0, 3) == 0;
    view_commit = running && phase == 1 && current.commit;
  endfunction

  function automatic crossing_record find_record(int at, int first, bit need_valid,
                                                 int length = PAYLOAD_WORDS);
    /* verilator unroll_disable */
    foreach (crossings[index]) begin
      if ((!need_valid || crossings[index].tag.valid) && crossings[index].start + first <= at
          && at < crossings[index].start + first + length) begin
        return crossings[index];
      end
    end
    return null;
  endfunction

  // expected unit output
  function automatic link_status_e expected_status(crossing_record record, int link);
    return record.select[link] ? LINK_GOOD : record.status[link];
  endfunction

  function automatic bit [TOWER_CODE_W-1:0] expected_tower(crossing_record record, int group,
                                                           int position, int row);
    int link = position * LINKS_PER_COLUMN + row / TOWERS_PER_WORD;
    int half = row % TOWERS_PER_WORD;
    bit [WORD_W-1:0] word;
    if (COLUMNS_PER_WORD * group + position >= COLS) begin
      return '0;
    end
    if (record.select[link]) begin
      word = record.pattern[group][link];
    end else if (record.status[link] == LINK_GOOD) begin
      word = record.payload[link][group];
    end else begin
      word = '0;
    end
    return word[half*TOWER_CODE_W+:TOWER_CODE_W];
  endfunction

  function automatic void check_beat(crossing_record record);
    int group = int'(cycle - record.start) - FIRST_BEAT_CYCLE;
    int tower_errors = 0;
    if (!column.valid) begin
      report($sformatf("missing beat %0d of crossing %0d", group, record.tag.bcid));
      return;
    end
    beats_checked++;
    if (column.group != WORD_INDEX_W'(group)) begin
      report($sformatf("group %0d, expected %0d", column.group, group));
    end
    if (column.tag != record.tag) begin
      report($sformatf("tag %p, expected %p", column.tag, record.tag));
    end
    /* verilator unroll_disable */
    for (int link = 0; link < LINKS; link++) begin
      if (column.status[link] != expected_status(record, link)) begin
        report($sformatf(
               "crossing %0d link %0d status %0d, expected %0d",
               record.tag.bcid,
               link,
               column.status[link],
               expected_status(
                   record, link
               )
               ));
      end
    end
    /* verilator unroll_disable */
    for (int position = 0; position < COLUMNS_PER_WORD; position++) begin
      /* verilator unroll_disable */
      for (int row = 0; row < ROWS; row++) begin
        bit [TOWER_CODE_W-1:0] tower = expected_tower(record, group, position, row);
        if (column.code[position][row] != tower
            || column.nonzero[position][row] != (tower != '0)) begin
          tower_errors++;
          if (tower_errors <= 2) begin
            report($sformatf(
                   "crossing %0d group %0d column %0d row %0d: %h/%0d, expected %h",
                   record.tag.bcid,
                   group,
                   position,
                   row,
                   column.code[position][row],
                   column.nonzero[position][row],
                   tower
                   ));
          end
        end
      end
    end

    if (group == 0) begin
      crossings_checked++;
      /* verilator unroll_disable */
      for (int link = 0; link < LINKS; link++) begin
        if (int'(released_skew.skew[link]) != record.skew[link]) begin
          report($sformatf(
                 "crossing %0d link %0d skew %0d, expected %0d",
                 record.tag.bcid,
                 link,
                 released_skew.skew[link],
                 record.skew[link]
                 ));
        end
      end
      /* verilator unroll_disable */
      for (int link = 0; link < LINKS; link++) begin
        status_seen[expected_status(record, link)]++;
        if (record.select[link]) begin
          injected_seen++;
          if (record.status[link] == LINK_DOWN || record.status[link] == LINK_MASKED) begin
            injected_masked_or_down++;
          end
        end
      end
      if (started_after_reset.exists(record.number)) begin
        /* verilator unroll_disable */
        for (int link = 0; link < LINKS; link++) begin
          if (record.status[link] == LINK_GOOD && model.skew[link] == 0) begin
            frames_after_reset++;
          end
        end
      end
      if (last_checked_valid && last_checked_bcid == '1 && record.tag.bcid == '0
          && !record.crossing_zero) begin
        wraps_seen++;
      end
      last_checked_valid = 1'b1;
      last_checked_bcid  = record.tag.bcid;
    end
  endfunction

  function automatic void check_outputs();
    crossing_record beat = find_record(cycle, FIRST_BEAT_CYCLE, 1'b1);
    crossing_record read = find_record(cycle, FIRST_READ_CYCLE, 1'b1);
    if (beat != null) begin
      if (!beat.evaluated) begin
        report("crossing released before the model evaluated it");
      end
      check_beat(beat);
    end else if (column.valid) begin
      report("beat outside any release");
    end

    if (read != null) begin
      int row = int'(cycle - read.start) - FIRST_READ_CYCLE;
      if (!inject.read || inject.row != WORD_INDEX_W'(row)) begin
        report($sformatf("pattern read %0d row %0d, expected row %0d", inject.read, inject.row, row
               ));
      end
    end else if (inject.read) begin
      report("pattern read outside any release");
    end
    read_seen = inject.read;
    row_seen  = inject.row;
  endfunction

  // end of a port cycle
  function automatic void end_cycle();
    check_outputs();
    /* verilator unroll_disable */
    for (int link = 0; link < LINKS; link++) begin
      model.record(link, cycle, drive_valid[link] && !reset_now, drive_sof[link], drive_data[link]);
    end
    /* verilator unroll_disable */
    foreach (crossings[index]) begin
      if (!crossings[index].evaluated && crossings[index].start + LAST_WORD_CYCLE <= cycle) begin
        model.evaluate(crossings[index]);
      end
    end
    if (reset_now) begin
      crossings.delete();
      model.reset();
      last_checked_valid = 1'b0;
    end
    while (crossings.size() > 0
           && crossings[0].start + FIRST_BEAT_CYCLE + PAYLOAD_WORDS <= cycle) begin
      void'(crossings.pop_front());
    end
  endfunction

  // start of a port cycle
  function automatic void begin_cycle();
    crossing_record pattern_record;
    crossing_record select_record;
    reset_last = reset_now;
    reset_now  = reset_left > 0;
    if (reset_left > 0) begin
      reset_left--;
    end
    if (reset_now && !reset_last) begin
      resets_done++;
    end
    if (reset_now && !reset_last && reset_left == 0 && view_running) begin
      short_reset_phases[view_phase] = 1'b1;
    end

    slot.running <= view_running;
    slot.phase <= view_phase;
    slot.slot_start <= view_start;
    slot.tag <= view_tag;
    slot.crossing_zero <= view_zero;
    slot.resync <= view_resync;
    slot.accept <= view_accept;
    slot.test_pulse <= view_test_pulse;
    slot.commit <= view_commit;

    if (reset_last) begin
      bank_mask[0] = '0;
      bank_mask[1] = '0;
    end
    if (!running && !reset_now && stopped_mask_request) begin
      bank_mask[0] = stopped_mask;
      bank_mask[1] = stopped_mask;
      stopped_mask_request = 1'b0;
    end

    step_slot();

    cfg.bank[0].link_mask <= bank_mask[0];
    cfg.bank[1].link_mask <= bank_mask[1];

    // links
    /* verilator unroll_disable */
    for (int link = 0; link < LINKS; link++) begin
      int index = cycle % SCHEDULE;
      if (reset_now) begin
        schedule_valid[link] = '{default: 1'b0};
        schedule_sof[link]   = '{default: 1'b0};
      end
      if (schedule_valid[link][index] || schedule_sof[link][index]) begin
        drive_valid[link] = schedule_valid[link][index];
        drive_sof[link]   = schedule_sof[link][index];
        drive_data[link]  = schedule_data[link][index];
      end else if (idle_junk && (reset_now || !running)) begin
        drive_valid[link] = $urandom_range(0, 1) == 1;
        drive_sof[link]   = $urandom_range(0, 3) == 0;
        drive_data[link]  = $urandom;
      end else begin
        drive_valid[link] = 1'b0;
        drive_sof[link]   = 1'b0;
        drive_data[link]  = $urandom;
      end
      schedule_valid[link][index] = 1'b0;
      schedule_sof[link][index]   = 1'b0;
      link_valid[link] <= drive_valid[link];
      link_sof[link]   <= drive_sof[link];
      link_data[link]  <= drive_data[link];
    end
    rst <= reset_now;

    // pattern source: rows answer the read of the cycle before, and select is valid only
    // beside row 0 so that a receiver which does not hold it fails
    pattern_record = read_seen ? find_record(cycle - 1, FIRST_READ_CYCLE, 1'b1) : null;
    select_record  = find_record(cycle, FIRST_READ_CYCLE + 1, 1'b1, 1);
    /* verilator unroll_disable */
    for (int link = 0; link < LINKS; link++) begin
      inject.pattern[link] <= (pattern_record != null) ? pattern_record.pattern[row_seen][link] :
          $urandom;
    end
    inject.select <= (select_record != null) ? select_record.select[LINKS-1:0] :
        LINKS'(random_links(
        50
    ));
  endfunction

  // receivers of masked links hold still
  // A receiver that is down, on a link masked in both banks, must keep its input
  // word, nonzero flags, tower data and header phases whatever the link carries.
  logic [LINKS-1:0] still_due;
  logic [LINKS-1:0] still_offered;
  logic [LINKS-1:0] still_moved;
  int still_cycles;
  int still_offers;

  for (genvar link = 0; link < LINKS; link++) begin : g_still
    localparam int unsigned COLUMN = link / LINKS_PER_COLUMN;
    localparam int unsigned STORED =
        (COLS <= COLUMN) ? 0 :
        ((COLS - COLUMN + COLUMNS_PER_WORD - 1) / COLUMNS_PER_WORD > PAYLOAD_WORDS) ? PAYLOAD_WORDS :
        (COLS - COLUMN + COLUMNS_PER_WORD - 1) / COLUMNS_PER_WORD;
    localparam int unsigned FLAGS = 3 * STORED * TOWERS_PER_WORD;

    logic due_last;
    logic offered_last;
    logic [WORD_W-1:0] word_last;
    logic [BCID_W+CRC_W-1:0] header_last;
    logic [FLAGS-1:0] nonzero_last;
    logic [FLAGS*TOWER_CODE_W-1:0] payload_last;
    logic [3*SKEW_W-1:0] skew_last;

    always @(posedge clk) begin
      due_last <= !rst && slot.running && cfg.bank[0].link_mask[link] && cfg.bank[1].link_mask[link]
          && u_lnk_rx.g_link[link].u_link.state == '0;
      offered_last <= link_valid[link] && link_data[link] != '0;
      word_last <= u_lnk_rx.g_link[link].u_link.word;
      header_last <= {
        u_lnk_rx.g_link[link].u_link.header_bcid, u_lnk_rx.g_link[link].u_link.header_crc
      };
      nonzero_last <= u_lnk_rx.g_link[link].u_link.payload_nonzero;
      payload_last <= u_lnk_rx.g_link[link].u_link.payload;
      skew_last <= u_lnk_rx.g_link[link].u_link.header_skew;
    end

    assign still_due[link] = due_last;
    assign still_offered[link] = due_last && offered_last;
    assign still_moved[link] = due_last
        && (word_last != u_lnk_rx.g_link[link].u_link.word
        || header_last != {u_lnk_rx.g_link[link].u_link.header_bcid,
                           u_lnk_rx.g_link[link].u_link.header_crc}
        || nonzero_last != u_lnk_rx.g_link[link].u_link.payload_nonzero
        || payload_last != u_lnk_rx.g_link[link].u_link.payload
        || skew_last != u_lnk_rx.g_link[link].u_link.header_skew);
  end

  function automatic void check_still();
    /* verilator unroll_disable */
    for (int link = 0; link < LINKS; link++) begin
      still_cycles += int'(still_due[link]);
      still_offers += int'(still_offered[link]);
      if (still_moved[link]) begin
        report($sformatf("link %0d masked in both banks and down, but its receiver loaded", link));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (cycle >= 0) begin
      end_cycle();
      check_still();
    end
    cycle++;
    begin_cycle();
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  // scenario helpers
  task automatic wait_slots(int count);
    int target = slot_number + int'(count);
    while (slot_number < target || !running) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_and_start(int cycles);
    @(negedge clk);
    reset_left = cycles;
    start_request = 1'b1;
    wait_cycles(cycles + 1);
    while (!running) begin
      @(negedge clk);
    end
  endtask

  function automatic void plan_frame(int number, int link, frame_kind_e kind, int argument);
    frame_plan[plan_key(number, link)] = kind;
    frame_argument[plan_key(number, link)] = argument;
  endfunction

  function automatic void set_skews(int pattern);
    /* verilator unroll_disable */
    for (int link = 0; link < LINKS; link++) begin
      case (pattern)
        0: link_skew[link] = (link % 2 == 0) ? 0 : MAX_SKEW;
        1: link_skew[link] = link % SKEWS;
        2: link_skew[link] = 0;
        default: link_skew[link] = $urandom_range(0, MAX_SKEW);
      endcase
      link_on[link] = 1'b1;
    end
  endfunction

  function automatic void expect_aligned(int link, int skew, string where);
    if (!model.aligned[link] || model.skew[link] != skew) begin
      report($sformatf(
             "%s: link %0d aligned %0d skew %0d, expected skew %0d",
             where,
             link,
             model.aligned[link],
             model.skew[link],
             skew
             ));
    end
  endfunction

  function automatic void expect_down(int link, string where);
    if (model.aligned[link]) begin
      report($sformatf("%s: link %0d still aligned", where, link));
    end
  endfunction

  function automatic void quiet();
    error_rate = 0;
    inject_rate = 0;
    crossing_zero_rate = 0;
    commit_rate = 0;
    orbit_length = 0;
  endfunction

  // scenarios
  initial begin
    int unsigned seed;
    int link_a;
    int link_b;
    int link_c;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle = -1;
    model = new(LINKS);
    if (!crc_self_check()) begin
      report("testbench crc does not give the check value of crc-16/ccitt-false");
    end
    /* verilator unroll_disable */
    for (int bank = 0; bank < 2; bank++) begin
      cfg_t settings;
      /* verilator unroll_disable */
      for (int index = 0; index < $bits(cfg_t); index++) begin
        settings[index] = $urandom_range(0, 1) == 1;
      end
      settings.link_mask = '0;
      cfg.bank[bank] = settings;
    end
    inject.pattern = '0;
    inject.select = '0;
    link_valid = '0;
    link_sof = '0;
    link_data = '0;
    rst = 1'b1;
    idle_junk = 1'b1;
    quiet();
    set_skews(0);
    link_a = 3 % LINKS;
    link_b = 5 % LINKS;
    link_c = 7 % LINKS;

    $display("skew 0 and 8 side by side, frames from the first cycle after reset");
    reset_left = 4;
    start_request = 1'b1;
    wait_slots(60);

    $display("every skew");
    set_skews(1);
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(45);
    /* verilator unroll_disable */
    for (int link = 0; link < LINKS; link++) begin
      expect_aligned(link, link % SKEWS, "every skew");
    end

    $display("crc errors");
    /* verilator unroll_disable */
    for (int index = 0; index < 30; index++) begin
      plan_frame(slot_number + 2 + index, $urandom_range(0, LINKS - 1),
                 (index % 3 == 0) ? FRAME_HEADER_CRC : FRAME_CRC, $urandom_range(0, 7));
    end
    wait_slots(36);

    $display("crossing-number bit 0 errors");
    /* verilator unroll_disable */
    for (int index = 0; index < 30; index++) begin
      plan_frame(slot_number + 2 + index, $urandom_range(0, LINKS - 1),
                 (index % 5 == 0) ? FRAME_BCID_CRC : FRAME_BCID, $urandom_range(0, 7));
    end
    wait_slots(36);
    /* verilator unroll_disable */
    for (int link = 0; link < LINKS; link++) begin
      expect_aligned(link, link % SKEWS, "after header errors");
    end

    $display("frame one word early, frame nine words late");
    link_skew[link_a] = 0;
    link_skew[link_b] = MAX_SKEW;
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(6);
    expect_aligned(link_a, 0, "early set-up");
    expect_aligned(link_b, MAX_SKEW, "late set-up");
    plan_frame(slot_number + 2, link_a, FRAME_EARLY, 0);
    plan_frame(slot_number + 2, link_b, FRAME_LATE, 0);
    plan_frame(slot_number + 3, link_c, FRAME_EARLY, 0);
    plan_frame(slot_number + 4, 0, FRAME_LATE, 0);
    wait_slots(8);
    expect_down(link_a, "early");
    expect_down(link_b, "late");
    expect_down(link_c, "early");
    expect_down(0, "late");
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(6);
    expect_aligned(link_a, 0, "early, realigned");
    expect_aligned(link_b, MAX_SKEW, "late, realigned");

    $display("link dropped in mid-frame, back with another skew");
    link_skew[link_a] = 2;
    link_skew[link_b] = 7;
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(6);
    plan_frame(slot_number + 2, link_a, FRAME_CUT, 4);
    plan_frame(slot_number + 2, link_b, FRAME_CUT, 1);
    plan_frame(slot_number + 3, link_c, FRAME_HOLE, 6);
    plan_frame(slot_number + 3, 1 % LINKS, FRAME_NO_SOF, 0);
    plan_frame(slot_number + 3, 2 % LINKS, FRAME_EXTRA_SOF, 3);
    plan_frame(slot_number + 3, 4 % LINKS, FRAME_HOLE, 0);
    wait_slots(5);
    expect_down(link_a, "cut");
    expect_down(link_b, "cut");
    link_skew[link_a] = 7;
    link_skew[link_b] = 0;
    link_on[link_a]   = 1'b1;
    link_on[link_b]   = 1'b1;
    wait_slots(4);
    expect_down(link_a, "returned before crossing-zero");
    expect_down(link_b, "returned before crossing-zero");
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(6);
    expect_aligned(link_a, 7, "returned");
    expect_aligned(link_b, 0, "returned");
    expect_aligned(link_c, link_skew[link_c], "hole");

    $display("alignment frames with errors");
    link_skew[link_a] = 4;
    link_skew[link_b] = 1;
    link_skew[link_c] = 6;
    link_skew[0] = 8;
    wait_slots(5);
    expect_down(link_a, "skew moved");
    plan_frame(slot_number + 3, link_a, FRAME_CRC, 5);
    plan_frame(slot_number + 3, link_b, FRAME_BCID, 0);
    plan_frame(slot_number + 3, link_c, FRAME_HEADER_CRC, 0);
    plan_frame(slot_number + 3, 0, FRAME_NO_SOF, 0);
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(6);
    expect_down(link_a, "alignment with a crc error");
    expect_down(link_b, "alignment with a crossing-number error");
    expect_down(link_c, "alignment with a header crc error");
    expect_down(0, "alignment without start of frame");
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(6);
    expect_aligned(link_a, 4, "second alignment");
    expect_aligned(link_b, 1, "second alignment");
    expect_aligned(link_c, 6, "second alignment");
    expect_aligned(0, 8, "second alignment");

    $display("first header of a crossing-zero slot, frames moved at a crossing-zero");
    link_skew[link_a] = 5;
    link_skew[link_b] = 2;
    link_skew[link_c] = MAX_SKEW;
    link_on[link_a] = 1'b0;
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(6);
    expect_down(link_a, "silent");
    expect_aligned(link_b, 2, "moved later, set-up");
    expect_aligned(link_c, MAX_SKEW, "moved earlier, set-up");

    // The frames of the slot after next are placed when the next slot opens, so the
    // changes below take effect at the crossing-zero. The stray header word of link_a
    // comes at phase 2 of that slot, two idle cycles before its frame. The frames of
    // link_c move into the payload of its last skew-8 frame.
    link_on[link_a] = 1'b1;
    link_skew[link_b] = 6;
    link_skew[link_c] = 3;
    crossing_zero_plan[slot_number+2] = 1'b1;
    place(link_a, current.start + 2 * SLOT_CYCLES + 2, 1'b1, 1'b1, '0);
    wait_slots(6);
    expect_down(link_a, "stray header word before the crossing-zero frame");
    expect_down(link_b, "frames moved later at a crossing-zero");
    expect_aligned(link_c, 3, "frames moved earlier at a crossing-zero");
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(6);
    expect_aligned(link_a, 5, "stray header word, next crossing-zero");
    expect_aligned(link_b, 6, "moved later, next crossing-zero");
    expect_aligned(link_c, 3, "moved earlier, next crossing-zero");

    $display("odd orbit lengths");
    set_skews(3);
    crossing_zero_plan[slot_number+3] = 1'b1;
    error_rate = 10;
    orbit_length = 13;
    wait_slots(13 * 4);
    orbit_length = 14;
    wait_slots(14 * 4);
    quiet();
    wait_slots(4);

    $display("link mask changed at commits");
    set_skews(0);
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(6);
    commit_plan[slot_number+2] = FULL_LINKS'(1) << link_a | FULL_LINKS'(1) << link_b | 1;
    wait_slots(8);
    commit_plan[slot_number+2] = FULL_LINKS'(1) << link_c | 1;
    wait_slots(8);
    expect_down(link_a, "unmasked");
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(6);
    expect_aligned(link_a, link_skew[link_a], "unmasked, realigned");
    commit_plan[slot_number+2] = FULL_LINKS'(1) << link_a | FULL_LINKS'(1) << link_c;
    wait_slots(8);
    expect_down(link_a, "masked again");
    commit_plan[slot_number+2] = '0;
    crossing_zero_plan[slot_number+3] = 1'b1;
    wait_slots(8);
    expect_aligned(link_a, link_skew[link_a],
                   "unmasked with a crossing-zero in the first crossing");
    expect_aligned(link_c, link_skew[link_c],
                   "unmasked with a crossing-zero in the first crossing");

    $display("pattern injection");
    commit_plan[slot_number+2] = FULL_LINKS'(1) << link_b;
    plan_frame(slot_number + 3, link_c, FRAME_CUT, 5);
    inject_rate = 60;
    error_rate  = 20;
    wait_slots(40);
    quiet();
    commit_plan[slot_number+2] = '0;
    link_on[link_c] = 1'b1;
    crossing_zero_plan[slot_number+4] = 1'b1;
    wait_slots(8);

    $display("reset in mid-traffic");
    /* verilator unroll_disable */
    for (int index = 0; index < 5; index++) begin
      error_rate = 20;
      set_skews(index % 2 == 0 ? 0 : 3);
      wait_cycles($urandom_range(0, 2 * SLOT_CYCLES));
      reset_and_start(1 + index % 3);
      wait_slots(12);
    end
    quiet();

    $display("one-cycle reset at every phase of a slot");
    set_skews(1);
    /* verilator unroll_disable */
    for (int offset = 0; offset < SLOT_CYCLES; offset++) begin
      wait_slots(1);
      wait_cycles(offset);
      reset_and_start(1);
      wait_slots(4);
      /* verilator unroll_disable */
      for (int link = 0; link < LINKS; link++) begin
        expect_aligned(link, link % SKEWS, "after a one-cycle reset");
      end
    end

    $display("restart, drain and stop");
    restart_request = 1'b1;
    wait_slots(2);
    while (running) begin
      @(negedge clk);
    end
    wait_cycles(23);
    stopped_mask = FULL_LINKS'(1) << link_c;
    stopped_mask_request = 1'b1;
    start_request = 1'b1;
    wait_slots(12);

    $display("crossing-counter wrap at skew 0");
    set_skews(2);
    quiet();
    reset_and_start(2);
    wait_slots(WRAP_SLOTS);

    $display("random traffic");
    set_skews(3);
    reset_and_start(2);
    error_rate = 15;
    inject_rate = 20;
    crossing_zero_rate = 40;
    commit_rate = 60;
    /* verilator unroll_disable */
    for (int round = 0; round < 30; round++) begin
      wait_slots(20);
      /* verilator unroll_disable */
      for (int link = 0; link < LINKS; link++) begin
        if (!link_on[link]) begin
          link_skew[link] = $urandom_range(0, MAX_SKEW);
          link_on[link]   = 1'b1;
        end
      end
      plan_frame(slot_number + 2, $urandom_range(0, LINKS - 1), FRAME_CUT, $urandom_range(
                 1, PAYLOAD_WORDS));
      if (round % 7 == 3) begin
        wait_cycles($urandom_range(0, SLOT_CYCLES));
        reset_and_start(1);
      end
    end
    quiet();
    wait_slots(6);

    // summary
    $display("crossings %0d, beats %0d, resets %0d, restarts %0d, commits %0d", crossings_checked,
             beats_checked, resets_done, restarts_done, commits_done);
    $display("status good %0d, crc %0d, crossing %0d, down %0d, masked %0d", status_seen[0],
             status_seen[1], status_seen[2], status_seen[3], status_seen[4]);
    $display("injected links %0d (%0d on down or masked links), wraps %0d", injected_seen,
             injected_masked_or_down, wraps_seen);
    $display("frames taken in the first cycle after reset %0d", frames_after_reset);
    $display("one-cycle resets at %0d of %0d slot phases",
             short_reset_phases.sum() with (int'(item)), SLOT_CYCLES);
    $display("masked receivers held still for %0d link cycles, %0d of them with a nonzero word",
             still_cycles, still_offers);
    /* verilator unroll_disable */
    for (int skew = 0; skew < SKEWS; skew++) begin
      $display("skew %0d acquired %0d times", skew, model.acquired[skew]);
      if (model.acquired[skew] == 0) begin
        report($sformatf("skew %0d never acquired", skew));
      end
    end
    /* verilator unroll_disable */
    for (int kind = 0; kind < FRAME_KINDS; kind++) begin
      if (kinds_sent[kind] == 0) begin
        report($sformatf("frame kind %0d never sent", kind));
      end
    end
    /* verilator unroll_disable */
    for (int code = 0; code < STATUS_CODES; code++) begin
      if (status_seen[code] == 0) begin
        report($sformatf("status %0d never checked", code));
      end
    end
    if (injected_seen == 0 || injected_masked_or_down == 0) begin
      report("injection not exercised on good and on down or masked links");
    end
    if (frames_after_reset == 0) begin
      report("no frame taken in the first cycle after reset");
    end
    /* verilator unroll_disable */
    for (int slot_phase = 0; slot_phase < SLOT_CYCLES; slot_phase++) begin
      if (!short_reset_phases[slot_phase]) begin
        report($sformatf("no one-cycle reset at slot phase %0d", slot_phase));
      end
    end
    if (wraps_seen == 0) begin
      report("no crossing-counter wrap checked");
    end
    if (still_offers == 0) begin
      report("no masked receiver offered a nonzero word");
    end
    if (restarts_done == 0 || resets_done < 5 || commits_done < 4) begin
      report("restart, reset or commit cases not exercised");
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
