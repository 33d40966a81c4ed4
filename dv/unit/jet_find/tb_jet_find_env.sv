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

    // hand-written expectation of directed cases: absolute super-tower row, column, ET
    bit hand_checked;
    int hand_row[$];
    int hand_col[$];
    int unsigned hand_et[$];
    bit hand_saturated[$];

    function new(string label, int unsigned rows, int unsigned cols);
      name = label;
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
    tower.link_bad = '0;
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
    crossing_number++;
    reference(x);
    check_hand(x);
    while (cycle < next_start) begin
      drive_idle();
      @(negedge clk);
    end
    pending.push_back(x);
    for (int unsigned group = 0; group < groups; group++) begin
      drive_group(x, group);
      @(negedge clk);
    end
    drive_idle();
    next_start += PHASES;
  endtask

  task automatic drain();
    while (pending.size() != 0) @(negedge clk);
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
    wait_cycles(3);
    rst = 1'b0;
    wait_cycles(1);
    next_start = cycle + 1 + pick(PHASES);
    for (int unsigned k = 0; k < 3; k++) begin
      send(random_map("after reset", 30, 3000, 0));
    end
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
    drain();
    wait_cycles(20);

    if (crossings_checked == 0 || jets_seen == 0) begin
      errors++;
      $display("error: no crossing checked");
    end
    $display("jet_find %0dx%0d: %0d crossings, %0d beats, %0d jets, first beat at t + %0d", ROWS,
             COLS, crossings_checked, beats_seen, jets_seen, latency);
    done = 1'b1;
  end

endmodule
