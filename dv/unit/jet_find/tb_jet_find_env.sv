module tb_jet_find_env
  import il_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned HALO = FULL_HALO,
    parameter int unsigned SEED = 1,
    parameter int unsigned RANDOM_CROSSINGS = 300
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / 2;
  localparam int unsigned JET_ROWS = (ROWS - 2 * HALO) / 2;
  localparam int unsigned JET_COLS = (COLS - 2 * HALO) / 2;
  localparam int unsigned SUPER_ROWS = ROWS / 2;
  localparam int unsigned SUPER_COLS = COLS / 2;
  localparam int unsigned ORIGIN = HALO / 2;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned FIRST_GROUP_OFFSET = 24;
  localparam int unsigned LAST_BEAT_OFFSET = 40;
  localparam int unsigned PILEUP_OFFSET = 37;
  localparam int unsigned SUPER_TOWERS = SUPER_ROWS * SUPER_COLS;
  localparam int unsigned MAX_TOWER_ET = 8190;

  // loop bounds held in variables, so that testbench loops stay loops in the compiled model
  int unsigned grid_rows = ROWS;
  int unsigned grid_cols = COLS;
  int unsigned jet_rows = JET_ROWS;
  int unsigned jet_cols = JET_COLS;
  int unsigned super_rows = SUPER_ROWS;
  int unsigned super_cols = SUPER_COLS;
  int unsigned beat_columns = COLUMNS_PER_WORD;

  logic rst;
  int unsigned cycle = 0;
  int unsigned beats_seen = 0;
  int unsigned jets_seen = 0;
  int unsigned crossings_checked = 0;
  int unsigned estimates_checked = 0;
  int unsigned estimates_enabled = 0;
  int unsigned estimates_fallback = 0;
  int unsigned excluded_jets_seen = 0;
  int unsigned links = LINKS;

  il_cfg_if cfg ();
  il_twr_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) tower ();
  il_jet_if #(.JET_ROWS(JET_ROWS)) jet ();
  il_pileup_if pileup ();

  il_jet_find #(
      .ROWS(ROWS),
      .COLS(COLS),
      .HALO(HALO)
  ) dut (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg.unit),
      .tower (tower.sink),
      .jet   (jet.source),
      .pileup(pileup.source)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // stimulus random numbers, independent of the simulator seed
  logic [31:0] random_state = 32'(SEED) * 32'h9E37_79B9 + 32'h1234_5677;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return next_random() % (limit + 1);
  endfunction

  // one crossing: tower map, tag, and the reference result
  class crossing_c;
    int unsigned et[ROWS][COLS];
    bit saturated[ROWS][COLS];
    bit eg_quiet;
    tag_t tag;
    int unsigned seed;
    int unsigned start;
    string name;

    int unsigned super_et[SUPER_ROWS][SUPER_COLS];
    bit super_saturated[SUPER_ROWS][SUPER_COLS];
    bit is_jet[JET_COLS][JET_ROWS];
    int unsigned jet_et[JET_COLS][JET_ROWS];
    bit jet_saturated[JET_COLS][JET_ROWS];

    // link statuses and pile-up settings of the crossing, and the expected estimate
    bit link_bad[LINKS];
    bit link_masked[LINKS];
    bit pileup_enable;
    int unsigned quiet_threshold;
    int unsigned min_count;
    int unsigned fallback_value;
    bit super_excluded[SUPER_ROWS][SUPER_COLS];
    bit jet_excluded[JET_COLS][JET_ROWS];
    int unsigned quiet_count;
    int unsigned quiet_sum;
    int unsigned pileup;
    bit fallback;

    // hand-written expectation of directed cases: absolute super-tower row, column, ET
    bit hand_checked;
    int hand_row[$];
    int hand_col[$];
    int unsigned hand_et[$];
    bit hand_saturated[$];

    function new(string label, int unsigned rows, int unsigned cols);
      name = label;
      for (int k = 0; k < LINKS; k++) begin
        link_bad[k] = 0;
        link_masked[k] = 0;
      end
      for (int r = 0; r < rows; r++) begin
        for (int c = 0; c < cols; c++) begin
          et[r][c] = 0;
          saturated[r][c] = 0;
        end
      end
    endfunction

    function void put(int row, int col, int unsigned value, bit hot = 0);
      et[row][col] = value;
      saturated[row][col] = hot;
    endfunction

    // the four towers of super-tower (i, j), each at the given ET
    function void put_super(int i, int j, int unsigned value);
      for (int r = 0; r < 2; r++) begin
        for (int c = 0; c < 2; c++) begin
          et[2*i+r][2*j+c] = value;
        end
      end
    endfunction

    function void expect_jet(int i, int j, int unsigned value, bit hot = 0);
      hand_checked = 1;
      hand_row.push_back(i);
      hand_col.push_back(j);
      hand_et.push_back(value);
      hand_saturated.push_back(hot);
    endfunction

    function void expect_none();
      hand_checked = 1;
    endfunction

    // super-tower (i, j) at sum S, spread unevenly over its four towers
    function void put_super_sum(int i, int j, int unsigned value, int unsigned split);
      int unsigned part[4];
      int unsigned left;
      left = value;
      for (int k = 0; k < 3; k++) begin
        part[k] = left == 0 ? 0 : (split >> (8 * k)) % (left + 1);
        if (part[k] > MAX_TOWER_ET) part[k] = MAX_TOWER_ET;
        left -= part[k];
      end
      part[3] = left;
      et[2*i][2*j] = part[0];
      et[2*i+1][2*j] = part[1];
      et[2*i][2*j+1] = part[2];
      et[2*i+1][2*j+1] = part[3];
      for (int k = 0; k < 4; k++) saturated[2*i+k/2][2*j+k%2] = 0;
    endfunction
  endclass

  // reference, written from the jet rules
  function automatic void reference(crossing_c x);
    for (int i = 0; i < super_rows; i++) begin
      for (int j = 0; j < super_cols; j++) begin
        x.super_et[i][j] = x.et[2*i][2*j] + x.et[2*i+1][2*j] + x.et[2*i][2*j+1] +
            x.et[2*i+1][2*j+1];
        x.super_saturated[i][j] = x.saturated[2*i][2*j] | x.saturated[2*i+1][2*j] |
            x.saturated[2*i][2*j+1] | x.saturated[2*i+1][2*j+1];
      end
    end
    for (int jc = 0; jc < jet_cols; jc++) begin
      for (int jr = 0; jr < jet_rows; jr++) begin
        int i, j;
        int unsigned s, sum;
        bit found, hot;
        i = jr + ORIGIN;
        j = jc + ORIGIN;
        s = x.super_et[i][j];
        found = s >= x.seed;
        sum = 0;
        hot = 0;
        for (int di = -1; di <= 1; di++) begin
          for (int dj = -1; dj <= 1; dj++) begin
            int unsigned other;
            other = x.super_et[i+di][j+dj];
            sum += other;
            hot |= x.super_saturated[i+di][j+dj];
            if (di < 0 || (di == 0 && dj < 0)) begin
              found &= s > other;
            end else if (di > 0 || dj > 0) begin
              found &= s >= other;
            end
          end
        end
        x.is_jet[jc][jr] = found;
        x.jet_et[jc][jr] = sum;
        x.jet_saturated[jc][jr] = hot;
      end
    end
  endfunction

  // pile-up reference, with its own reciprocal from an integer divide
  function automatic void reference_pileup(crossing_c x);
    longint unsigned reciprocal, product;
    x.quiet_count = 0;
    x.quiet_sum = 0;
    for (int i = 0; i < super_rows; i++) begin
      for (int j = 0; j < super_cols; j++) begin
        bit excluded;
        excluded = 0;
        for (int r = 2 * i; r < 2 * i + 2; r++) begin
          for (int c = 2 * j; c < 2 * j + 2; c++) begin
            int link;
            link = SUPER_ROWS * (c % 3) + r / 2;
            excluded |= x.link_bad[link] | x.link_masked[link];
          end
        end
        x.super_excluded[i][j] = excluded;
        if (!excluded && x.super_et[i][j] < x.quiet_threshold) begin
          x.quiet_count++;
          x.quiet_sum += x.super_et[i][j];
        end
      end
    end
    for (int jc = 0; jc < jet_cols; jc++) begin
      for (int jr = 0; jr < jet_rows; jr++) begin
        bit excluded;
        excluded = 0;
        for (int di = -1; di <= 1; di++) begin
          for (int dj = -1; dj <= 1; dj++) begin
            excluded |= x.super_excluded[jr+ORIGIN+di][jc+ORIGIN+dj];
          end
        end
        x.jet_excluded[jc][jr] = excluded && x.pileup_enable;
      end
    end
    x.fallback = x.quiet_count == 0 || x.quiet_count < x.min_count;
    if (x.fallback) begin
      x.pileup = x.fallback_value;
    end else begin
      reciprocal = (64'd9 * 64'd65536 + 64'(x.quiet_count / 2)) / 64'(x.quiet_count);
      product = 64'(x.quiet_sum) * reciprocal + 64'd32768;
      x.pileup = int'(product >> 16);
    end
    if (!x.pileup_enable) begin
      x.quiet_count = 0;
      x.quiet_sum = 0;
      x.pileup = 0;
      x.fallback = 0;
    end
  endfunction

  // directed cases: the reference must agree with the hand-written jets
  function automatic void check_hand(crossing_c x);
    int expected_count, count;
    if (!x.hand_checked) return;
    expected_count = x.hand_row.size();
    count = 0;
    for (int jc = 0; jc < jet_cols; jc++) begin
      for (int jr = 0; jr < jet_rows; jr++) begin
        if (x.is_jet[jc][jr]) begin
          bit listed;
          listed = 0;
          count++;
          for (int k = 0; k < expected_count; k++) begin
            if (x.hand_row[k] == jr + ORIGIN && x.hand_col[k] == jc + ORIGIN) begin
              listed = 1;
              if (x.hand_et[k] != x.jet_et[jc][jr] ||
                  x.hand_saturated[k] != x.jet_saturated[jc][jr]) begin
                errors++;
                $display("error: %s: reference jet (%0d, %0d) ET %0d sat %0d, hand %0d sat %0d",
                         x.name, jr + ORIGIN, jc + ORIGIN, x.jet_et[jc][jr],
                         x.jet_saturated[jc][jr], x.hand_et[k], x.hand_saturated[k]);
              end
            end
          end
          if (!listed) begin
            errors++;
            $display("error: %s: reference finds jet (%0d, %0d) not in the hand list", x.name,
                     jr + ORIGIN, jc + ORIGIN);
          end
        end
      end
    end
    if (count != expected_count) begin
      errors++;
      $display("error: %s: reference finds %0d jets, hand list %0d", x.name, count, expected_count);
    end
  endfunction

  // configuration banks and tags
  cfg_t bank[2];
  bit epoch = 0;
  int unsigned crossing_number = 0;
  int unsigned next_start = 0;
  crossing_c pending[$];
  crossing_c estimates[$];

  always_comb begin
    cfg.bank[0] = bank[0];
    cfg.bank[1] = bank[1];
  end

  function automatic bit epoch_in_flight(bit which);
    foreach (pending[k]) begin
      if (pending[k].tag.epoch == which) return 1;
    end
    return 0;
  endfunction

  function automatic bit estimate_in_flight(bit which);
    foreach (estimates[k]) begin
      if (estimates[k].tag.epoch == which) return 1;
    end
    return 0;
  endfunction

  // the estimate reads the bank until its output, after the last jet beat
  task automatic switch_pileup(bit enable, int unsigned quiet, int unsigned min_count,
                               int unsigned fallback_value, int unsigned seed_value);
    while (epoch_in_flight(!epoch) || estimate_in_flight(!epoch)) @(negedge clk);
    bank[!epoch].pileup_enable = enable;
    bank[!epoch].pileup_quiet = ET_W'(quiet);
    bank[!epoch].pileup_min_count = QUIET_COUNT_W'(min_count);
    bank[!epoch].pileup_fallback = PILEUP_W'(fallback_value);
    switch_epoch(seed_value);
  endtask

  // back to the other bank as it stands, so that neighbouring crossings read different banks
  task automatic flip_epoch();
    epoch = !epoch;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // rewrite the bank not in use, once no crossing of its epoch is left in flight
  task automatic write_idle_bank(int unsigned seed_value);
    while (epoch_in_flight(!epoch)) @(negedge clk);
    bank[!epoch].jet_seed = SUPER_ET_W'(seed_value);
    for (int unsigned word = 0; word < 4; word++) begin
      bank[!epoch].em_factor[word] = FACTOR_W'(next_random());
    end
  endtask

  task automatic switch_epoch(int unsigned seed_value);
    write_idle_bank(seed_value);
    epoch = !epoch;
  endtask

  task automatic drive_idle();
    tower.valid = 1'b0;
    tower.group = WORD_INDEX_W'(next_random());
    tower.tag   = tag_t'(next_random());
  endtask

  // one beat of three tower columns
  task automatic drive_group(crossing_c x, int unsigned group);
    tower.valid = 1'b1;
    tower.group = WORD_INDEX_W'(group);
    tower.tag   = x.tag;
    for (int unsigned position = 0; position < beat_columns; position++) begin
      int unsigned col;
      bit any;
      col = COLUMNS_PER_WORD * group + position;
      any = 0;
      for (int unsigned row = 0; row < grid_rows; row++) begin
        bit live;
        live = 0;
        if (col < COLS) live = x.et[row][col] != 0;
        any |= live;
        tower.tower_nonzero[position][row] = live;
        if (live) begin
          tower.tower_et[position][row] = TOWER_ET_W'(x.et[row][col]);
          tower.tower_saturated[position][row] = x.saturated[row][col];
        end else begin
          // a clear nonzero flag marks the value as stale, so drive junk behind it
          tower.tower_et[position][row] = pick(1) != 0 ? TOWER_ET_W'(next_random()) : '0;
          tower.tower_saturated[position][row] = pick(3) == 0;
        end
        if (col >= COLS) begin
          tower.tower_nonzero[position][row] = pick(1) == 1;
        end
        tower.eg_class[position][row] = x.eg_quiet ? CLASS_QUIET : CLASS_W'(next_random());
        tower.eg_et[position][row] = x.eg_quiet ? '0 : ET_W'(next_random());
        tower.eg_saturated[position][row] = x.eg_quiet ? 1'b0 : pick(7) == 0;
        tower.eg_nonzero[position][row] = x.eg_quiet ? 1'b0 : pick(1) == 1;
      end
      // the zero flag may stay clear on a zero column, but is never set on a live one
      tower.column_et_zero[position]  = col >= COLS ? pick(1) == 1 : !any && pick(7) != 0;
      tower.column_eg_quiet[position] = x.eg_quiet ? 1'b1 : pick(1) == 1;
    end
    for (int unsigned link = 0; link < links; link++) begin
      tower.link_bad[link] = x.link_bad[link];
      tower.link_masked[link] = x.link_masked[link];
    end
  endtask

  // tag, seed and reference, then groups from t + 24 on; a reset may cut the groups short
  task automatic send(crossing_c x, int unsigned skip_slots = 0, int unsigned groups = GROUPS);
    next_start += PHASES * skip_slots;
    if (next_start < cycle + 1) next_start = cycle + 1;
    x.start = next_start - FIRST_GROUP_OFFSET;
    x.tag.valid = 1'b1;
    x.tag.bcid = BCID_W'(crossing_number);
    x.tag.slot = SLOT_INDEX_W'(crossing_number + 7);
    x.tag.epoch = epoch;
    x.seed = 32'(bank[epoch].jet_seed);
    x.pileup_enable = bank[epoch].pileup_enable;
    x.quiet_threshold = 32'(bank[epoch].pileup_quiet);
    x.min_count = 32'(bank[epoch].pileup_min_count);
    x.fallback_value = 32'(bank[epoch].pileup_fallback);
    crossing_number++;
    reference(x);
    reference_pileup(x);
    check_hand(x);
    while (cycle < next_start) begin
      drive_idle();
      @(negedge clk);
    end
    pending.push_back(x);
    estimates.push_back(x);
    for (int unsigned group = 0; group < groups; group++) begin
      drive_group(x, group);
      @(negedge clk);
    end
    drive_idle();
    next_start += PHASES;
  endtask

  task automatic drain();
    while (pending.size() != 0 || estimates.size() != 0) @(negedge clk);
  endtask

  // beat monitor
  int unsigned beat_col = 0;
  int latency = -1;

  always @(negedge clk) begin
    if (!rst && pending.size() != 0 && cycle > pending[0].start + LAST_BEAT_OFFSET + 1) begin
      errors++;
      $display("error: %s: beats missing at t + %0d", pending[0].name, cycle - pending[0].start);
      void'(pending.pop_front());
      beat_col = 0;
    end
    if (rst) begin
      beat_col = 0;
    end else if (jet.valid) begin
      beats_seen++;
      if (pending.size() == 0) begin
        errors++;
        $display("error: jet beat, column %0d, with no crossing in flight at cycle %0d",
                 jet.jet_col, cycle);
      end else begin
        crossing_c x;
        x = pending[0];
        if (jet.tag !== x.tag || jet.jet_col !== JET_INDEX_W'(beat_col)) begin
          errors++;
          $display("error: %s: beat tag %h column %0d, expected tag %h column %0d", x.name,
                   jet.tag, jet.jet_col, x.tag, beat_col);
        end
        if (beat_col == 0) begin
          if (latency < 0) begin
            latency = int'(cycle - x.start);
          end else if (int'(cycle - x.start) != latency) begin
            errors++;
            $display("error: %s: first beat at t + %0d, earlier crossings at t + %0d", x.name,
                     cycle - x.start, latency);
          end
        end
        if (cycle > x.start + LAST_BEAT_OFFSET) begin
          errors++;
          $display("error: %s: column %0d at t + %0d, after t + %0d", x.name, beat_col,
                   cycle - x.start, LAST_BEAT_OFFSET);
        end
        for (int unsigned row = 0; row < jet_rows; row++) begin
          if (jet.is_jet[row] !== x.is_jet[beat_col][row]) begin
            errors++;
            $display("error: %s: position (%0d, %0d) is_jet %b, expected %b", x.name, row + ORIGIN,
                     beat_col + ORIGIN, jet.is_jet[row], x.is_jet[beat_col][row]);
          end else if (x.is_jet[beat_col][row]) begin
            jets_seen++;
            if (jet.et[row] !== WINDOW_ET_W'(x.jet_et[beat_col][row]) ||
                jet.saturated[row] !== x.jet_saturated[beat_col][row]) begin
              errors++;
              $display("error: %s: jet (%0d, %0d) ET %0d sat %b, expected %0d sat %b", x.name,
                       row + ORIGIN, beat_col + ORIGIN, jet.et[row], jet.saturated[row],
                       x.jet_et[beat_col][row], x.jet_saturated[beat_col][row]);
            end
            if (jet.excluded[row] !== x.jet_excluded[beat_col][row]) begin
              errors++;
              $display("error: %s: jet (%0d, %0d) excluded %b, expected %b", x.name, row + ORIGIN,
                       beat_col + ORIGIN, jet.excluded[row], x.jet_excluded[beat_col][row]);
            end
            if (x.jet_excluded[beat_col][row]) excluded_jets_seen++;
          end
        end
        beat_col++;
        if (beat_col == JET_COLS) begin
          beat_col = 0;
          crossings_checked++;
          void'(pending.pop_front());
        end
      end
    end
  end

  // estimate monitor
  int pileup_latency = -1;

  always @(negedge clk) begin
    if (!rst && estimates.size() != 0 && cycle > estimates[0].start + PILEUP_OFFSET) begin
      errors++;
      $display("error: %s: no estimate by t + %0d", estimates[0].name, PILEUP_OFFSET);
      void'(estimates.pop_front());
    end
    if (!rst && pileup.valid) begin
      if (estimates.size() == 0) begin
        errors++;
        $display("error: estimate with no crossing in flight at cycle %0d", cycle);
      end else begin
        crossing_c x;
        x = estimates.pop_front();
        estimates_checked++;
        if (x.pileup_enable) estimates_enabled++;
        if (x.fallback) estimates_fallback++;
        if (pileup_latency < 0) begin
          pileup_latency = int'(cycle - x.start);
        end else if (int'(cycle - x.start) != pileup_latency) begin
          errors++;
          $display("error: %s: estimate at t + %0d, earlier crossings at t + %0d", x.name,
                   cycle - x.start, pileup_latency);
        end
        if (pileup.tag !== x.tag || pileup.estimate.pileup !== PILEUP_W'(x.pileup) ||
            pileup.estimate.quiet_count !== QUIET_COUNT_W'(x.quiet_count) ||
            pileup.estimate.fallback !== x.fallback) begin
          errors++;
          $display("error: %s: estimate tag %h P %0d Nq %0d fallback %b, expected tag %h P %0d Nq %0d fallback %b",
                   x.name, pileup.tag, pileup.estimate.pileup, pileup.estimate.quiet_count,
                   pileup.estimate.fallback, x.tag, x.pileup, x.quiet_count, x.fallback);
        end
      end
    end
  end

  // random tower maps
  function automatic crossing_c random_map(string name, int unsigned density, int unsigned top,
                                           bit few_values);
    crossing_c x;
    x = new(name, grid_rows, grid_cols);
    for (int r = 0; r < grid_rows; r++) begin
      for (int c = 0; c < grid_cols; c++) begin
        if (pick(99) < density) begin
          if (few_values) begin
            x.et[r][c] = 10 * (1 + pick(2));
          end else begin
            case (pick(
                3
            ))
              0: x.et[r][c] = 1 + pick(63);
              1: x.et[r][c] = 1 + pick(top);
              2: x.et[r][c] = 1 + pick(1000);
              default: x.et[r][c] = 4095 + pick(MAX_TOWER_ET - 4095);
            endcase
            x.saturated[r][c] = x.et[r][c] >= 4095 && pick(3) == 0;
          end
        end
      end
    end
    return x;
  endfunction

  // directed cases on the full grid, positions are absolute super-towers
  task automatic directed_full();
    crossing_c x;

    x = new("one super-tower", grid_rows, grid_cols);
    x.put(2 * 5, 2 * 5 + 1, 200);
    x.put_super(3, 7, 50);
    x.expect_jet(5, 5, 200);
    x.expect_jet(3, 7, 200);
    send(x);

    x = new("spread over two, across", grid_rows, grid_cols);
    x.put_super(4, 4, 30);
    x.put(2 * 4, 2 * 5, 80);
    x.expect_jet(4, 4, 200);
    send(x);

    x = new("spread over two, down", grid_rows, grid_cols);
    x.put(2 * 7, 2 * 3, 90);
    x.put(2 * 8 + 1, 2 * 3 + 1, 110);
    x.expect_jet(8, 3, 200);
    send(x);

    x = new("plateau across", grid_rows, grid_cols);
    x.put(2 * 5, 2 * 5, 100);
    x.put(2 * 5 + 1, 2 * 6 + 1, 100);
    x.expect_jet(5, 5, 200);
    send(x);

    x = new("plateau down", grid_rows, grid_cols);
    x.put(2 * 3, 2 * 3, 100);
    x.put(2 * 4, 2 * 3, 100);
    x.expect_jet(3, 3, 200);
    send(x);

    x = new("plateau on the diagonal", grid_rows, grid_cols);
    x.put(2 * 6, 2 * 6, 100);
    x.put(2 * 7, 2 * 7, 100);
    x.expect_jet(6, 6, 200);
    send(x);

    x = new("plateau on the other diagonal", grid_rows, grid_cols);
    x.put(2 * 6, 2 * 3, 100);
    x.put(2 * 7, 2 * 2, 100);
    x.expect_jet(6, 3, 200);
    send(x);

    x = new("2x2 plateau", grid_rows, grid_cols);
    x.put_super(5, 5, 25);
    x.put_super(5, 6, 25);
    x.put_super(6, 5, 25);
    x.put_super(6, 6, 25);
    x.expect_jet(5, 5, 400);
    send(x);

    x = new("saturated tower", grid_rows, grid_cols);
    x.put(2 * 5, 2 * 5, MAX_TOWER_ET, 1);
    x.expect_jet(5, 5, MAX_TOWER_ET, 1);
    send(x);

    x = new("saturated halo tower in the window", grid_rows, grid_cols);
    x.put(2 * 2, 2 * 2, 4500);
    x.put(2 * 2 + 1, 2 * 2 + 1, 4500);
    x.put(2 * 1 + 1, 2 * 1 + 1, 4095, 1);
    x.put(2 * 0, 2 * 5, 4095, 1);
    x.expect_jet(2, 2, 13095, 1);
    send(x);

    x = new("saturated tower two super-towers away", grid_rows, grid_cols);
    x.put(2 * 5, 2 * 5, 300);
    x.put(2 * 7, 2 * 5, 5000, 1);
    x.expect_jet(5, 5, 300);
    x.expect_jet(7, 5, 5000, 1);
    send(x);

    x = new("core edge, halo counted", grid_rows, grid_cols);
    x.put(2 * 2, 2 * 5, 300);
    x.put(2 * 1 + 1, 2 * 5, 120);
    x.put(2 * 1, 2 * 6, 30);
    x.put(2 * 9 + 1, 2 * 9 + 1, 70);
    x.put(2 * 10, 2 * 10, 70);
    x.put(2 * 10 + 1, 2 * 9, 5);
    x.expect_jet(2, 5, 450);
    x.expect_jet(9, 9, 145);
    send(x);

    x = new("halo maximum hides the core", grid_rows, grid_cols);
    x.put(2 * 1, 2 * 5, 400);
    x.put(2 * 2, 2 * 5, 300);
    x.put(2 * 6, 2 * 1, 500);
    x.put(2 * 6, 2 * 2, 200);
    x.put(2 * 5, 2 * 10, 250);
    x.put(2 * 5, 2 * 9, 100);
    x.expect_none();
    send(x);

    x = new("halo equal to the core", grid_rows, grid_cols);
    x.put(2 * 1, 2 * 4, 200);
    x.put(2 * 2, 2 * 4, 200);
    x.put(2 * 6, 2 * 9, 150);
    x.put(2 * 6, 2 * 10, 150);
    x.put(2 * 9, 2 * 6, 90);
    x.put(2 * 10, 2 * 7, 90);
    x.expect_jet(6, 9, 300);
    x.expect_jet(9, 6, 180);
    send(x);

    x = new("outer halo ignored", grid_rows, grid_cols);
    x.put(0, 0, 8000);
    x.put(2 * 0 + 1, 2 * 5, 7000);
    x.put(2 * 11, 2 * 11, 6000);
    x.put(2 * 6, 2 * 11 + 1, 5000);
    x.put(2 * 3, 2 * 4, 40);
    x.expect_jet(3, 4, 40);
    send(x);

    x = new("overlapping jets", grid_rows, grid_cols);
    x.put(2 * 4, 2 * 4, 300);
    x.put(2 * 4, 2 * 5, 50);
    x.put(2 * 4, 2 * 6, 250);
    x.put(2 * 5, 2 * 5, 20);
    x.expect_jet(4, 4, 370);
    x.expect_jet(4, 6, 320);
    send(x);

    x = new("jets at every core corner", grid_rows, grid_cols);
    x.put(2 * 2, 2 * 2, 60);
    x.put(2 * 2, 2 * 9, 61);
    x.put(2 * 9, 2 * 2, 62);
    x.put(2 * 9, 2 * 9, 63);
    x.expect_jet(2, 2, 60);
    x.expect_jet(2, 9, 61);
    x.expect_jet(9, 2, 62);
    x.expect_jet(9, 9, 63);
    send(x);

    // nine super-towers of four towers at ET 30 add 1,080 to the window
    x = new("low towers, seed alone", grid_rows, grid_cols);
    x.put(2 * 5, 2 * 5, 500);
    x.eg_quiet = 1;
    x.expect_jet(5, 5, 500);
    send(x);

    x = new("low towers added", grid_rows, grid_cols);
    for (int i = 4; i <= 6; i++) begin
      for (int j = 4; j <= 6; j++) begin
        x.put_super(i, j, 30);
      end
    end
    x.put(2 * 5, 2 * 5, 530);
    x.eg_quiet = 1;
    x.expect_jet(5, 5, 500 + 1080);
    send(x);
  endtask

  // directed cases on the reduced grid: one jet position, super-tower (1, 1)
  task automatic directed_small();
    crossing_c x;

    x = new("small: one super-tower", grid_rows, grid_cols);
    x.put(2, 3, 200);
    x.expect_jet(1, 1, 200);
    send(x);

    x = new("small: halo counted", grid_rows, grid_cols);
    x.put(2, 2, 100);
    x.put(0, 0, 7);
    x.put(5, 5, 9);
    x.put(1, 4, 11);
    x.expect_jet(1, 1, 127);
    send(x);

    x = new("small: equal to a later halo neighbour", grid_rows, grid_cols);
    x.put(2, 2, 100);
    x.put(2, 4, 100);
    x.expect_jet(1, 1, 200);
    send(x);

    x = new("small: equal to an earlier halo neighbour", grid_rows, grid_cols);
    x.put(2, 2, 100);
    x.put(2, 0, 100);
    x.expect_none();
    send(x);

    x = new("small: saturated halo tower", grid_rows, grid_cols);
    x.put(3, 3, 5000);
    x.put(5, 0, 4095, 1);
    x.expect_jet(1, 1, 9095, 1);
    send(x);

    x = new("small: low towers, seed alone", grid_rows, grid_cols);
    x.put(2, 2, 500);
    x.eg_quiet = 1;
    x.expect_jet(1, 1, 500);
    send(x);

    x = new("small: low towers added", grid_rows, grid_cols);
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        x.put_super(i, j, 30);
      end
    end
    x.put(2, 2, 530);
    x.eg_quiet = 1;
    x.expect_jet(1, 1, 500 + 1080);
    send(x);
  endtask

  // seed at equality, and a bank switch between crossings
  task automatic seed_cases();
    crossing_c x;
    int unsigned row, col;
    row = 2 * (ORIGIN + JET_ROWS / 2);
    col = 2 * (ORIGIN + JET_COLS / 2);

    drain();
    switch_epoch(150);
    x = new("seed equal", grid_rows, grid_cols);
    x.put(row, col, 150);
    x.expect_jet(row / 2, col / 2, 150);
    send(x);
    x = new("seed one above", grid_rows, grid_cols);
    x.put(row, col, 149);
    x.expect_none();
    send(x);

    switch_epoch(100);
    x = new("bank switch, low seed", grid_rows, grid_cols);
    x.put(row, col, 300);
    x.expect_jet(row / 2, col / 2, 300);
    send(x);
    switch_epoch(500);
    x = new("bank switch, high seed", grid_rows, grid_cols);
    x.put(row, col, 300);
    x.expect_none();
    send(x);
    switch_epoch(300);
    x = new("bank switch, seed equal again", grid_rows, grid_cols);
    x.put(row, col, 300);
    x.expect_jet(row / 2, col / 2, 300);
    send(x);
    x = new("bank switch, back to back", grid_rows, grid_cols);
    x.put(row, col, 299);
    x.expect_none();
    send(x);
    switch_epoch(0);
    x = new("seed zero, empty map", grid_rows, grid_cols);
    x.expect_none();
    send(x);
    x = new("seed zero, one tower", grid_rows, grid_cols);
    x.put(row, col, 1);
    x.expect_jet(row / 2, col / 2, 1);
    send(x);
  endtask

  // reset while crossings are in the pipeline
  task automatic reset_case(int unsigned groups_before);
    send(random_map("before reset", 40, 3000, 0));
    send(random_map("cut by reset", 40, 3000, 0), 0, groups_before);
    rst = 1'b1;
    pending.delete();
    estimates.delete();
    wait_cycles(3);
    rst = 1'b0;
    wait_cycles(1);
    next_start = cycle + 1 + pick(PHASES);
    for (int unsigned k = 0; k < 3; k++) begin
      send(random_map("after reset", 30, 3000, 0));
    end
  endtask

  // exactly n super-towers below the threshold, every link good
  function automatic crossing_c count_map(string name, int unsigned count, int unsigned quiet);
    crossing_c x;
    int unsigned order[$];
    x = new(name, grid_rows, grid_cols);
    for (int unsigned k = 0; k < super_rows * super_cols; k++) order.push_back(k);
    for (int unsigned k = order.size() - 1; k > 0; k--) begin
      int unsigned other, swap;
      other = pick(k);
      swap = order[k];
      order[k] = order[other];
      order[other] = swap;
    end
    for (int unsigned k = 0; k < order.size(); k++) begin
      int unsigned value;
      value = k < count ? pick(quiet - 1) : quiet + pick(3000);
      x.put_super_sum(order[k] / super_cols, order[k] % super_cols, value, next_random());
    end
    return x;
  endfunction

  function automatic void random_links(crossing_c x, int unsigned percent);
    for (int unsigned link = 0; link < links; link++) begin
      x.link_bad[link] = pick(199) < percent;
      x.link_masked[link] = pick(199) < percent;
    end
  endfunction

  task automatic check_reference(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("error: reference: %s", what);
    end
  endtask

  // pile-up estimate and excluded flag
  task automatic pileup_cases();
    crossing_c x;
    int unsigned quiet, low;

    drain();
    quiet = 200 + pick(1000);
    switch_pileup(1, quiet, 0, 777, 32);
    for (int unsigned count = 0; count <= SUPER_TOWERS; count++) begin
      x = count_map($sformatf("exactly %0d quiet", count), count, quiet);
      send(x);
      check_reference(x.quiet_count == count && x.fallback == (count == 0), x.name);
    end

    low = SUPER_TOWERS / 3;
    switch_pileup(1, quiet, low, 1234, 32);
    x = count_map("one below the minimum count", low - 1, quiet);
    send(x);
    check_reference(x.fallback && x.pileup == 1234, x.name);
    send(count_map("at the minimum count", low, quiet));
    send(count_map("one above the minimum count", low + 1, quiet));

    switch_pileup(1, quiet, 1, 4321, 32);
    send(count_map("minimum count 1, none quiet", 0, quiet));
    send(count_map("minimum count 1, one quiet", 1, quiet));

    switch_pileup(1, 0, 0, 65535, 32);
    send(random_map("quiet threshold 0", 30, 3000, 0));
    x = new("quiet threshold 0, empty map", grid_rows, grid_cols);
    send(x);

    switch_pileup(1, 4095, 0, 9, 32);
    x = new("every sum 4094, threshold 4095", grid_rows, grid_cols);
    for (int i = 0; i < super_rows; i++) begin
      for (int j = 0; j < super_cols; j++) x.put_super_sum(i, j, 4094, next_random());
    end
    send(x);
    check_reference(x.pileup == 36846 && x.quiet_count == SUPER_TOWERS && !x.fallback, x.name);
    x = new("every sum 4095, threshold 4095", grid_rows, grid_cols);
    for (int i = 0; i < super_rows; i++) begin
      for (int j = 0; j < super_cols; j++) x.put_super_sum(i, j, 4095, next_random());
    end
    send(x);

    switch_pileup(0, 4095, 5, 1234, 32);
    for (int unsigned k = 0; k < 10; k++) begin
      x = random_map("disabled with settings", 20, 300, 0);
      random_links(x, 20);
      send(x);
    end

    switch_pileup(1, 300, SUPER_TOWERS / 10, 500, 32);
    x = random_map("masked halo row pair", 20, 300, 0);
    for (int m = 0; m < 3; m++) x.link_masked[SUPER_ROWS*m] = 1;
    send(x);
    x = random_map("one bad link", 20, 300, 0);
    x.link_bad[pick(LINKS - 1)] = 1;
    send(x);
    x = random_map("bad and masked links", 20, 300, 0);
    random_links(x, 10);
    send(x);
    x = new("jet beside a masked link", grid_rows, grid_cols);
    x.put(2 * ORIGIN, 2 * ORIGIN, 900);
    x.link_masked[SUPER_ROWS*pick(2)+ORIGIN-1] = 1;
    send(x);
    check_reference(x.is_jet[0][0] && x.jet_excluded[0][0], x.name);
    x = new("jet beside a bad link", grid_rows, grid_cols);
    x.put(2 * ORIGIN + 1, 2 * ORIGIN, 900);
    x.link_bad[SUPER_ROWS*pick(2)+ORIGIN+1] = 1;
    send(x);
    check_reference(x.is_jet[0][0] && x.jet_excluded[0][0], x.name);
    if (JET_ROWS > 1) begin
      x = new("jet two row pairs from a bad link", grid_rows, grid_cols);
      x.put(2 * ORIGIN, 2 * ORIGIN, 900);
      x.link_bad[SUPER_ROWS*pick(2)+ORIGIN+2] = 1;
      send(x);
      check_reference(x.is_jet[0][0] && !x.jet_excluded[0][0], x.name);
    end

    // both banks set, then the epoch alternates crossing by crossing
    switch_pileup(1, 500, 3, 100, 32);
    switch_pileup(0, 4095, 1, 200, 40);
    for (int unsigned k = 0; k < 20; k++) begin
      x = random_map("alternating banks", 20, 400, 0);
      random_links(x, 8);
      send(x);
      flip_epoch();
    end
    switch_pileup(1, 2000, 0, 300, 32);
    switch_pileup(1, 100, SUPER_TOWERS / 2, 400, 60);
    for (int unsigned k = 0; k < 10; k++) begin
      x = random_map("alternating thresholds", 30, 600, 0);
      random_links(x, 4);
      send(x);
      flip_epoch();
    end

    for (int unsigned k = 0; k < 200; k++) begin
      if (pick(7) == 0) begin
        switch_pileup(pick(3) != 0, pick(4095), pick(SUPER_TOWERS + 1), pick(65535), pick(500));
      end
      case (k % 4)
        0: x = random_map("random, subtraction", 5, 8190, 0);
        1: x = random_map("random, subtraction", 30, 1000, 0);
        2: x = random_map("random, subtraction", 100, 300, 0);
        default: x = count_map("random count", pick(SUPER_TOWERS), 1 + pick(4094));
      endcase
      random_links(x, pick(2) == 0 ? 0 : 6);
      send(x, pick(7) == 0 ? 1 : 0);
    end

    switch_pileup(1, 1000, 2, 50, 32);
    reset_case(4);
    reset_case(GROUPS);
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    rst = 1'b1;
    for (int unsigned which = 0; which < 2; which++) begin
      bank[which] = '0;
      for (int unsigned row = 0; row < FULL_ROWS; row++) begin
        bank[which].em_factor[row]  = FACTOR_W'(next_random());
        bank[which].had_factor[row] = FACTOR_W'(next_random());
      end
      bank[which].jet_seed = 15'd32;
    end
    drive_idle();
    wait_cycles(5);
    rst = 1'b0;
    wait_cycles(2);
    next_start = cycle + 3;

    if (JET_COLS >= 8 && JET_ROWS >= 8) begin
      directed_full();
    end else begin
      directed_small();
    end
    seed_cases();

    // random maps, with epoch switches and skipped slots
    for (int unsigned k = 0; k < RANDOM_CROSSINGS; k++) begin
      crossing_c x;
      case (k % 5)
        0: x = random_map("random sparse", 5, 8190, 0);
        1: x = random_map("random medium", 30, 2000, 0);
        2: x = random_map("random dense", 100, 500, 0);
        3: x = random_map("random ties", 60, 0, 1);
        default: begin
          x = random_map("random with a peak", 30, 300, 0);
          x.put_super(ORIGIN + pick(JET_ROWS - 1), ORIGIN + pick(JET_COLS - 1), 400 + pick(2000));
        end
      endcase
      if (pick(15) == 0) begin
        switch_epoch(pick(3) == 0 ? 0 : pick(2000));
      end
      send(x, pick(7) == 0 ? 1 + pick(2) : 0);
    end

    reset_case(1);
    reset_case(4);
    reset_case(GROUPS);
    pileup_cases();
    drain();
    wait_cycles(20);

    if (crossings_checked == 0 || jets_seen == 0) begin
      errors++;
      $display("error: no crossing checked");
    end
    if (estimates_enabled == 0 || estimates_fallback == 0 || excluded_jets_seen == 0) begin
      errors++;
      $display("error: no estimate, fallback or excluded jet checked");
    end
    $display("jet_find %0dx%0d: %0d crossings, %0d beats, %0d jets, first beat at t + %0d", ROWS,
             COLS, crossings_checked, beats_seen, jets_seen, latency);
    $display("jet_find %0dx%0d: %0d estimates, %0d enabled, %0d fallback, %0d excluded jets, estimate at t + %0d",
             ROWS, COLS, estimates_checked, estimates_enabled, estimates_fallback,
             excluded_jets_seen, pileup_latency);
    done = 1'b1;
  end

endmodule
