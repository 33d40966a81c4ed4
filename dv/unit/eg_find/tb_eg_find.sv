module tb_eg_find
  import il_pkg::*;
#(
    parameter int unsigned ROWS   = FULL_ROWS,
    parameter int unsigned COLS   = FULL_COLS,
    parameter int unsigned HALO   = FULL_HALO,
    parameter int unsigned PLANES = FULL_PLANES,
    parameter int unsigned SEED   = 1
);

  localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD;
  localparam int unsigned CORE = ROWS - 2 * HALO;
  localparam int unsigned REGION_ROWS = CORE / 2;
  localparam int unsigned REGION_COLS = CORE / 2;
  localparam int unsigned WORLD_ROWS = ROWS + CORE;
  localparam int unsigned WORLD_COLS = COLS + CORE;
  localparam int unsigned GROUPS = PAYLOAD_WORDS;
  localparam int unsigned MAX_ET = 4028;
  localparam int unsigned SATURATED_ET = 4095;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned ERROR_PRINTS = 20;
  localparam time HALF_PERIOD = 5ns;

  // group 0 is on the tower stream at t(N) + 24 and the last region beat is due by t(N) + 40
  localparam int unsigned LAST_BEAT_LIMIT = 16;

  // second quiet level: code 4 quiet and plane 4 off in the full build, code 1 and plane 1 when
  // the build has fewer planes
  localparam int unsigned QUIET_LEVEL = (PLANES >= 5) ? 4 : PLANES - 1;

  typedef struct packed {
    logic [FULL_PLANES-1:0] enable;
    logic                   selfcheck;
    logic [CLASS_W-1:0]     threshold;
  } menu_t;

  localparam menu_t NORMAL_MENU = '{enable: '1, selfcheck: 1'b0, threshold: CLASS_W'(1)};

  class grid_c;
    bit [CLASS_W-1:0] cls[ROWS][COLS];
    int unsigned et[ROWS][COLS];
    bit sat[ROWS][COLS];

    function new();
      foreach (cls[row, col]) begin
        cls[row][col] = '0;
        et[row][col]  = 0;
        sat[row][col] = 1'b0;
      end
    endfunction

    function void put(int row, int col, int unsigned code, int unsigned energy);
      cls[row][col] = CLASS_W'(code);
      et[row][col]  = energy;
      sat[row][col] = energy == SATURATED_ET;
    endfunction
  endclass

  class result_c;
    bit [REGION_CODE_W-1:0] code[REGION_ROWS][REGION_COLS];
    int unsigned et[REGION_ROWS][REGION_COLS];
    bit sat[REGION_ROWS][REGION_COLS];
    bit quiet[REGION_ROWS][REGION_COLS];
    bit flag[PLANES][REGION_ROWS][REGION_COLS];
  endclass

  class crossing_c;
    grid_c       grid;
    string       name;
    menu_t       menu;
    bit          epoch;
    tag_t        tag;
    int unsigned generation;
    result_c     expected;
    result_c     observed;
    bit          done;
    bit          group0_seen;
    int unsigned group0_cycle;

    function new(grid_c map, string label);
      grid = map;
      name = label;
      observed = new();
    endfunction
  endclass

  // reference: every template over the whole grid, then the region rules
  class model;
    static function bit in_core(int row, int col);
      return row >= int'(HALO) && row < int'(ROWS - HALO) && col >= int'(HALO) &&
          col < int'(COLS - HALO);
    endfunction

    static function bit region_of(int row, int col, output int region_row, output int region_col);
      region_row = (row - int'(HALO)) / 2;
      region_col = (col - int'(HALO)) / 2;
      return in_core(row, col);
    endfunction

    static function int unsigned plane_threshold(menu_t menu, int plane);
      return menu.selfcheck ? int'(menu.threshold) : plane + 1;
    endfunction

    static function bit plane_enabled(menu_t menu, int plane);
      return menu.selfcheck || menu.enable[plane];
    endfunction

    // evaluation function of Isolated Electron Pattern Logic, section 4.2, figure 7, with
    // BOTTOM and RIGHT at 0, q and e indexed [row A..D][column 0..3]
    static function bit evaluation(bit q[4][4], bit e[4][4]);
      bit c1, c2, c3, c4, d, n;
      c1 = (q[0][0] && q[0][1] && q[1][0]) || (!e[1][1] && q[0][1] && q[1][0]) ||
          (!e[1][1] && q[0][1] && !e[2][1]) || (!e[1][1] && q[1][0] && !e[1][2]) ||
          (!e[1][1] && !e[1][2] && !e[2][1]);
      c2 = (q[3][0] && q[3][1] && q[2][0]) || (!e[2][1] && q[3][1] && q[2][0]) ||
          (!e[2][1] && q[3][1] && !e[1][1]) || (!e[2][1] && q[2][0] && !e[2][2]) ||
          (!e[2][1] && !e[2][2] && !e[1][1]);
      c3 = (q[3][3] && q[3][2] && q[2][3]) || (!e[2][2] && q[3][2] && q[2][3]) ||
          (!e[2][2] && q[3][2] && !e[1][2]) || (!e[2][2] && q[2][3] && !e[2][1]) ||
          (!e[2][2] && !e[2][1] && !e[1][2]);
      c4 = (q[0][3] && q[0][2] && q[1][3]) || (!e[1][2] && q[0][2] && q[1][3]) ||
          (!e[1][2] && q[0][2] && !e[2][2]) || (!e[1][2] && q[1][3] && !e[1][1]) ||
          (!e[1][2] && !e[1][1] && !e[2][2]);
      d = (q[1][1] && q[2][1]) || (q[1][1] && q[1][2]);
      n = (!e[1][1] && !q[1][1]) || (!e[1][2] && !q[1][2]) || (!e[2][1] && !q[2][1]) ||
          (!e[2][2] && !q[2][2]);
      return c1 && c2 && c3 && c4 && !d && !n;
    endfunction

    static function result_c evaluate(grid_c grid, menu_t menu);
      result_c result = new();
      // target row of each fired template that assigns into the core, -1 otherwise
      int target[PLANES][ROWS][COLS];
      bit assigned[PLANES][ROWS][COLS];

      for (int plane = 0; plane < PLANES; plane++) begin
        int threshold = int'(plane_threshold(menu, plane));
        for (int row = 0; row < ROWS; row++) begin
          for (int col = 0; col < COLS; col++) begin
            target[plane][row][col]   = -1;
            assigned[plane][row][col] = 1'b0;
          end
        end
        if (!plane_enabled(menu, plane)) continue;
        for (int eta = int'(HALO) - 1; eta <= int'(ROWS - HALO) - 1; eta++) begin
          for (int phi = int'(HALO); phi <= int'(COLS - HALO) - 1; phi++) begin
            bit q[4][4];
            bit e[4][4];
            for (int a = 0; a < 4; a++) begin
              for (int b = 0; b < 4; b++) begin
                q[a][b] = int'(grid.cls[eta-1+a][phi-1+b]) < threshold;
                e[a][b] = int'(grid.cls[eta-1+a][phi-1+b]) == threshold;
              end
            end
            if (evaluation(q, e)) begin
              int row = e[1][1] ? eta : eta + 1;
              if (in_core(row, phi)) begin
                target[plane][eta][phi]   = row;
                assigned[plane][row][phi] = 1'b1;
              end
            end
          end
        end
      end

      for (int region_row = 0; region_row < REGION_ROWS; region_row++) begin
        for (int region_col = 0; region_col < REGION_COLS; region_col++) begin
          int top = HALO + 2 * region_row;
          int left = HALO + 2 * region_col;
          int winner = -1;
          bit quiet = 1'b1;
          for (int row = top; row < top + 2; row++) begin
            for (int col = left; col < left + 2; col++) begin
              if (grid.cls[row][col] != 0) quiet = 1'b0;
            end
          end
          for (int plane = 0; plane < PLANES; plane++) begin
            bit flag = assigned[plane][top][left] || assigned[plane][top][left+1] ||
                assigned[plane][top+1][left] || assigned[plane][top+1][left+1];
            result.flag[plane][region_row][region_col] = flag;
            if (flag) winner = plane;
          end
          result.quiet[region_row][region_col] = quiet;
          result.et[region_row][region_col] = 0;
          result.sat[region_row][region_col] = 1'b0;
          if (winner < 0) begin
            result.code[region_row][region_col] = quiet ? REGION_QUIET : REGION_NEITHER;
          end else begin
            int unsigned code = plane_threshold(menu, winner);
            result.code[region_row][region_col] = REGION_CODE_W'(code);
            if (code >= 1 && code <= 6) begin
              // the six templates in the order of the specification
              int eta_list[6] = '{top - 1, top, top + 1, top - 1, top, top + 1};
              int phi_list[6] = '{left, left, left, left + 1, left + 1, left + 1};
              for (int index = 0; index < 6; index++) begin
                int eta = eta_list[index];
                int phi = phi_list[index];
                int row = target[winner][eta][phi];
                if (row >= top && row <= top + 1 && phi >= left && phi <= left + 1) begin
                  int unsigned sum = 0;
                  bit sat = 1'b0;
                  for (int a = 0; a < 2; a++) begin
                    for (int b = 0; b < 2; b++) begin
                      sum += grid.et[eta+a][phi+b];
                      sat |= grid.sat[eta+a][phi+b];
                    end
                  end
                  result.et[region_row][region_col]  = sum;
                  result.sat[region_row][region_col] = sat;
                  break;
                end
              end
            end
          end
        end
      end
      return result;
    endfunction

    static function int count_code(result_c result, int unsigned code);
      int count = 0;
      for (int row = 0; row < REGION_ROWS; row++) begin
        for (int col = 0; col < REGION_COLS; col++) begin
          if (int'(result.code[row][col]) == code) count++;
        end
      end
      return count;
    endfunction
  endclass

  // stimulus

  class stimulus;
    static function int unsigned random_et();
      int unsigned pick = $urandom_range(99);
      if (pick < 3) return SATURATED_ET;
      if (pick < 10) return 0;
      return $urandom_range(MAX_ET);
    endfunction

    static function int unsigned random_class();
      int unsigned pick = $urandom_range(99);
      if (pick < 60) return 0;
      if (pick < 90) return 1 + $urandom_range(5);
      return 7;
    endfunction

    // class 0 everywhere, with some EM energy below the electron codes
    static function grid_c quiet_grid(bit with_energy);
      grid_c grid = new();
      if (with_energy) begin
        for (int row = 0; row < ROWS; row++) begin
          for (int col = 0; col < COLS; col++) begin
            if ($urandom_range(3) == 0) grid.put(row, col, 0, $urandom_range(MAX_ET));
          end
        end
      end
      return grid;
    endfunction

    static function grid_c random_grid(int unsigned density);
      grid_c grid = new();
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 0; col < COLS; col++) begin
          int unsigned code = ($urandom_range(99) < density) ? random_class() : 0;
          grid.put(row, col, code, random_et());
        end
      end
      return grid;
    endfunction

    static function menu_t random_menu();
      menu_t menu;
      menu.enable = FULL_PLANES'($urandom);
      menu.selfcheck = $urandom_range(7) == 0;
      menu.threshold = CLASS_W'($urandom);
      return menu;
    endfunction

    // shapes inside a 2x2 block, bit 0 top left, bit 1 top right, bit 2 bottom left
    static function int unsigned random_shape();
      int unsigned shapes[9] = '{1, 2, 4, 8, 3, 5, 6, 9, 7};
      return shapes[$urandom_range(8)];
    endfunction
  endclass

  typedef enum {
    ITEM_CROSSING,
    ITEM_CUT,
    ITEM_IDLE,
    ITEM_RESET,
    ITEM_BANK,
    ITEM_EPOCH
  } item_kind_e;

  class item_c;
    item_kind_e  kind;
    crossing_c   crossing;
    int unsigned count;
    bit          epoch;
    menu_t       menu;

    function new(item_kind_e item_kind);
      kind = item_kind;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst = 1'b1;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked_crossings = 0;
  int unsigned checked_regions = 0;
  int unsigned candidates_seen = 0;
  int unsigned generation = 0;
  int unsigned inflight[2] = '{0, 0};
  int measured_latency = -1;
  item_c items[$];
  bit driver_busy = 1'b1;
  crossing_c pending[$];
  crossing_c current;
  int unsigned beats_seen = 0;
  bit in_reset = 1'b0;

  always #(HALF_PERIOD) clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  il_cfg_if cfg ();
  il_twr_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) tower ();
  il_eg_if #(
      .REGION_ROWS(REGION_ROWS),
      .PLANES     (PLANES)
  ) region ();

  il_eg_find #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .HALO  (HALO),
      .PLANES(PLANES)
  ) u_eg_find (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg.unit),
      .tower (tower.sink),
      .region(region.source)
  );

  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $display("error at cycle %0d: %s", cycle, message);
    end
  endfunction

  // driver: one process plays the items in order

  bit lax_quiet = 1'b0;
  int unsigned bcid = 0;
  int unsigned slot_index = 0;
  menu_t bank_menu[2];
  bit current_epoch = 1'b0;

  task automatic drive_idle();
    tower.valid <= 1'b0;
    tower.group <= '0;
    tower.tag   <= '0;
  endtask

  task automatic drive_group(crossing_c crossing, int group);
    logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][CLASS_W-1:0] classes;
    logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][ET_W-1:0] energies;
    logic [COLUMNS_PER_WORD-1:0][ROWS-1:0] saturated;
    logic [COLUMNS_PER_WORD-1:0][ROWS-1:0] nonzero;
    logic [COLUMNS_PER_WORD-1:0] quiet;
    for (int lane = 0; lane < COLUMNS_PER_WORD; lane++) begin
      int col = COLUMNS_PER_WORD * group + lane;
      quiet[lane] = 1'b1;
      for (int row = 0; row < ROWS; row++) begin
        int unsigned code;
        int unsigned energy;
        if (col < COLS) begin
          code   = int'(crossing.grid.cls[row][col]);
          energy = crossing.grid.et[row][col];
        end else begin
          // words past the last column carry whatever the links send
          code   = $urandom_range(7);
          energy = stimulus::random_et();
        end
        if (code != 0) quiet[lane] = 1'b0;
        classes[lane][row]   = CLASS_W'(code);
        energies[lane][row]  = ET_W'(energy);
        saturated[lane][row] = energy == SATURATED_ET;
        nonzero[lane][row]   = energy != 0;
      end
      // a quiet flag may stay clear, it only lets the window hold still
      if (lax_quiet && $urandom_range(3) == 0) quiet[lane] = 1'b0;
    end
    tower.valid <= 1'b1;
    tower.group <= WORD_INDEX_W'(group);
    tower.tag <= crossing.tag;
    tower.eg_class <= classes;
    tower.eg_et <= energies;
    tower.eg_saturated <= saturated;
    tower.eg_nonzero <= nonzero;
    tower.column_eg_quiet <= quiet;
    tower.tower_et <= {COLUMNS_PER_WORD * ROWS{TOWER_ET_W'($urandom)}};
    tower.tower_saturated <= '0;
    tower.tower_nonzero <= '1;
    tower.column_et_zero <= '0;
    tower.link_bad <= '0;
  endtask

  task automatic drive_crossing(crossing_c crossing, int unsigned groups);
    crossing.epoch = current_epoch;
    crossing.menu = bank_menu[current_epoch];
    crossing.tag = '{
        valid: 1'b1,
        bcid: BCID_W'(bcid),
        slot: SLOT_INDEX_W'(slot_index),
        epoch: current_epoch
    };
    crossing.generation = generation;
    crossing.expected = model::evaluate(crossing.grid, crossing.menu);
    bcid = (bcid + 1) % 4096;
    slot_index++;
    pending.push_back(crossing);
    inflight[crossing.epoch]++;
    for (int group = 0; group < groups; group++) begin
      drive_group(crossing, group);
      @(posedge clk);
    end
  endtask

  initial begin : driver
    rst = 1'b1;
    drive_idle();
    for (int epoch = 0; epoch < 2; epoch++) begin
      cfg.bank[epoch] = '0;
      cfg.bank[epoch].plane_enable = '1;
      cfg.bank[epoch].selfcheck_threshold = CLASS_W'(1);
      bank_menu[epoch] = NORMAL_MENU;
    end
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    forever begin
      item_c item;
      if (items.size() == 0) begin
        driver_busy = 1'b0;
        drive_idle();
        @(posedge clk);
        continue;
      end
      driver_busy = 1'b1;
      item = items.pop_front();
      case (item.kind)
        ITEM_CROSSING: begin
          drive_crossing(item.crossing, GROUPS);
          drive_idle();
          @(posedge clk);
        end
        // beats that leave before the reset are still compared
        ITEM_CUT: drive_crossing(item.crossing, item.count);
        ITEM_IDLE: begin
          drive_idle();
          repeat (item.count) @(posedge clk);
        end
        ITEM_RESET: begin
          generation++;
          rst <= 1'b1;
          drive_idle();
          repeat (item.count) @(posedge clk);
          rst <= 1'b0;
        end
        // a bank is rewritten only once no crossing of its epoch is left in the unit
        ITEM_BANK: begin
          while (inflight[item.epoch] != 0) begin
            drive_idle();
            @(posedge clk);
          end
          // blocking, because no stage reads this bank now and two banks may be written in
          // one cycle
          cfg.bank[item.epoch].plane_enable = item.menu.enable;
          cfg.bank[item.epoch].selfcheck = item.menu.selfcheck;
          cfg.bank[item.epoch].selfcheck_threshold = item.menu.threshold;
          bank_menu[item.epoch] = item.menu;
        end
        ITEM_EPOCH: current_epoch = item.epoch;
        default: fail("unknown stimulus item");
      endcase
    end
  end

  // test side: queue items, then wait for the unit to finish them

  menu_t planned_menu[2] = '{NORMAL_MENU, NORMAL_MENU};
  bit planned_epoch = 1'b0;

  function automatic crossing_c send(grid_c grid, string name);
    item_c item = new(ITEM_CROSSING);
    item.crossing = new(grid, name);
    items.push_back(item);
    return item.crossing;
  endfunction

  function automatic void send_idle(int unsigned count);
    item_c item = new(ITEM_IDLE);
    item.count = count;
    items.push_back(item);
  endfunction

  function automatic void send_bank(bit epoch, menu_t menu);
    item_c item = new(ITEM_BANK);
    item.epoch = epoch;
    item.menu  = menu;
    items.push_back(item);
    planned_menu[epoch] = menu;
  endfunction

  function automatic void send_epoch(bit epoch);
    item_c item = new(ITEM_EPOCH);
    item.epoch = epoch;
    items.push_back(item);
    planned_epoch = epoch;
  endfunction

  // a commit: the idle bank takes the menu and the next crossings use it
  function automatic void send_menu(menu_t menu);
    if (planned_menu[planned_epoch] == menu) return;
    send_bank(!planned_epoch, menu);
    send_epoch(!planned_epoch);
  endfunction

  task automatic wait_done();
    do begin
      @(posedge clk);
    end while (items.size() != 0 || driver_busy || pending.size() != 0);
  endtask

  // monitor

  function automatic void compare_beat(crossing_c crossing, int region_col);
    for (int row = 0; row < REGION_ROWS; row++) begin
      crossing.observed.code[row][region_col] = region.code[row];
      crossing.observed.et[row][region_col] = int'(region.cluster_et[row]);
      crossing.observed.sat[row][region_col] = region.saturated[row];
      crossing.observed.quiet[row][region_col] = region.quiet[row];
      for (int plane = 0; plane < PLANES; plane++) begin
        crossing.observed.flag[plane][row][region_col] = region.plane_flag[plane][row];
      end
      checked_regions++;
      if (region.code[row] >= 1 && region.code[row] <= 6) candidates_seen++;
      if (region.code[row] != crossing.expected.code[row][region_col] ||
          region.cluster_et[row] != CLUSTER_ET_W'(crossing.expected.et[row][region_col]) ||
          region.saturated[row] != crossing.expected.sat[row][region_col] ||
          region.quiet[row] != crossing.expected.quiet[row][region_col]) begin
        fail($sformatf(
             "%s region (%0d,%0d): code %0d et %0d sat %0d quiet %0d, expected %0d %0d %0d %0d",
             crossing.name,
             row,
             region_col,
             region.code[row],
             region.cluster_et[row],
             region.saturated[row],
             region.quiet[row],
             crossing.expected.code[row][region_col],
             crossing.expected.et[row][region_col],
             crossing.expected.sat[row][region_col],
             crossing.expected.quiet[row][region_col]
             ));
      end
      for (int plane = 0; plane < PLANES; plane++) begin
        if (region.plane_flag[plane][row] != crossing.expected.flag[plane][row][region_col]) begin
          fail($sformatf(
               "%s region (%0d,%0d): plane %0d flag %0d, expected %0d",
               crossing.name,
               row,
               region_col,
               plane + 1,
               region.plane_flag[plane][row],
               crossing.expected.flag[plane][row][region_col]
               ));
        end
      end
    end
  endfunction

  function automatic void finish_crossing(crossing_c crossing);
    int latency;
    latency = int'(cycle - crossing.group0_cycle);
    if (!crossing.group0_seen) begin
      fail($sformatf("%s: last beat without group 0", crossing.name));
    end else if (latency > int'(LAST_BEAT_LIMIT)) begin
      fail($sformatf(
           "%s: last beat %0d cycles after group 0, budget %0d",
           crossing.name,
           latency,
           LAST_BEAT_LIMIT
           ));
    end
    if (measured_latency < 0) begin
      measured_latency = latency;
    end else if (latency != measured_latency) begin
      fail($sformatf(
           "%s: latency %0d, earlier crossings %0d", crossing.name, latency, measured_latency));
    end
    crossing.done = 1'b1;
    checked_crossings++;
    inflight[crossing.epoch]--;
  endfunction

  always @(posedge clk) begin
    in_reset <= rst;
    if (rst) begin
      // crossings started before the reset never complete
      for (int index = pending.size() - 1; index >= 0; index--) begin
        if (pending[index].generation != generation) begin
          inflight[pending[index].epoch]--;
          pending.delete(index);
        end
      end
      current = null;
      beats_seen = 0;
      if (region.valid && in_reset) fail("region beat while in reset");
    end else begin
      if (tower.valid && tower.group == '0) begin
        foreach (pending[index]) begin
          if (!pending[index].group0_seen) begin
            pending[index].group0_seen  = 1'b1;
            pending[index].group0_cycle = cycle;
            break;
          end
        end
      end
      if (region.valid) begin
        if (region.region_col == '0) begin
          if (current != null) fail("region column 0 before the previous crossing ended");
          current = null;
          if (pending.size() == 0) fail("region beat without a crossing");
          else current = pending[0];
          beats_seen = 0;
        end
        if (current != null) begin
          if (region.tag != current.tag) begin
            fail($sformatf("%s: beat tag %p, expected %p", current.name, region.tag, current.tag));
          end
          if (int'(region.region_col) != beats_seen) begin
            fail($sformatf(
                 "%s: region column %0d, expected %0d", current.name, region.region_col, beats_seen
                 ));
          end else begin
            compare_beat(current, beats_seen);
          end
          beats_seen++;
          if (beats_seen == REGION_COLS) begin
            finish_crossing(current);
            void'(pending.pop_front());
            current = null;
          end
        end
      end else if (current != null) begin
        fail($sformatf("%s: gap after region column %0d", current.name, beats_seen - 1));
        current = null;
      end
    end
  end

  // directed checks on the observed results

  // a single electron of class p at (row, col) with every other class 0
  function automatic void check_single(crossing_c crossing, int row, int col, int plane);
    int region_row, region_col;
    int unsigned sum = 0;
    bit sat = 1'b0;
    void'(model::region_of(row, col, region_row, region_col));
    for (int a = 0; a < 2; a++) begin
      for (int b = 0; b < 2; b++) begin
        sum += crossing.grid.et[row+a][col+b];
        sat |= crossing.grid.sat[row+a][col+b];
      end
    end
    for (int r = 0; r < REGION_ROWS; r++) begin
      for (int c = 0; c < REGION_COLS; c++) begin
        int unsigned code = (r == region_row && c == region_col) ? plane + 1 : 0;
        if (int'(crossing.observed.code[r][c]) != code) begin
          fail($sformatf(
               "%s: region (%0d,%0d) code %0d, expected %0d",
               crossing.name,
               r,
               c,
               crossing.observed.code[r][c],
               code
               ));
        end
        for (int p = 0; p < PLANES; p++) begin
          if (crossing.observed.flag[p][r][c] != (code != 0 && p == plane)) begin
            fail($sformatf("%s: region (%0d,%0d) plane %0d flag wrong", crossing.name, r, c, p + 1
                 ));
          end
        end
      end
    end
    if (crossing.observed.et[region_row][region_col] != sum ||
        crossing.observed.sat[region_row][region_col] != sat) begin
      fail($sformatf(
           "%s: cluster %0d sat %0d, expected %0d %0d",
           crossing.name,
           crossing.observed.et[region_row][region_col],
           crossing.observed.sat[region_row][region_col],
           sum,
           sat
           ));
    end
  endfunction

  // tests

  task automatic test_single_electrons();
    crossing_c crossings[$];
    int rows[$];
    int cols[$];
    int planes[$];
    send_menu(NORMAL_MENU);
    for (int plane = 0; plane < PLANES; plane++) begin
      for (int row = HALO; row < ROWS - HALO; row++) begin
        for (int col = HALO; col < COLS - HALO; col++) begin
          grid_c grid = stimulus::quiet_grid(1'b1);
          grid.put(row, col, plane + 1, stimulus::random_et());
          crossings.push_back(
              send(grid, $sformatf("single plane %0d at (%0d,%0d)", plane + 1, row, col)));
          rows.push_back(row);
          cols.push_back(col);
          planes.push_back(plane);
        end
      end
    end
    wait_done();
    foreach (crossings[index]) begin
      check_single(crossings[index], rows[index], cols[index], planes[index]);
    end
    $display("single electrons: %0d crossings", crossings.size());
  endtask

  // pairs and diagonals from every core tower, into the next region or the halo
  task automatic test_two_tower();
    int steps[4][2] = '{'{0, 1}, '{1, 0}, '{1, 1}, '{1, -1}};
    int found = 0;
    crossing_c crossings[$];
    int planes[$];
    send_menu(NORMAL_MENU);
    for (int row = HALO; row < ROWS - HALO; row++) begin
      for (int col = HALO; col < COLS - HALO; col++) begin
        for (int step = 0; step < 4; step++) begin
          int other_row = row + steps[step][0];
          int other_col = col + steps[step][1];
          int plane = $urandom_range(PLANES - 1);
          int region_row, region_col, other_region_row, other_region_col;
          bit other_core;
          grid_c grid;
          void'(model::region_of(row, col, region_row, region_col));
          other_core = model::region_of(other_row, other_col, other_region_row, other_region_col);
          if (other_core && other_region_row == region_row && other_region_col == region_col) begin
            continue;
          end
          grid = stimulus::quiet_grid(1'b1);
          grid.put(row, col, plane + 1, stimulus::random_et());
          grid.put(other_row, other_col, plane + 1, stimulus::random_et());
          crossings.push_back(send(
                              grid,
                              $sformatf(
                                  "pair plane %0d at (%0d,%0d) (%0d,%0d)",
                                  plane + 1,
                                  row,
                                  col,
                                  other_row,
                                  other_col)
                              ));
          planes.push_back(plane);
        end
      end
    end
    wait_done();
    foreach (crossings[index]) begin
      int count = model::count_code(crossings[index].observed, planes[index] + 1);
      if (count > 1) fail($sformatf("%s: reported %0d times", crossings[index].name, count));
      found += count;
    end
    $display("two-tower electrons: %0d crossings, %0d reported on this chip", crossings.size(),
             found);
  endtask

  // four chips on a world map, each shifted by the core size, report each electron once
  task automatic test_neighbour_chips();
    int offsets[4][2] = '{'{0, 0}, '{0, CORE}, '{CORE, 0}, '{CORE, CORE}};
    int scenarios = (CORE >= 8) ? 150 : 60;
    int electrons_total = 0;
    send_menu(NORMAL_MENU);
    for (int scenario = 0; scenario < scenarios; scenario++) begin
      bit [CLASS_W-1:0] world[WORLD_ROWS][WORLD_COLS];
      int unsigned world_et[WORLD_ROWS][WORLD_COLS];
      int electron_row[$];
      int electron_col[$];
      int unsigned electron_shape[$];
      int unsigned electron_plane[$];
      crossing_c chips[4];
      for (int row = 0; row < WORLD_ROWS; row++) begin
        for (int col = 0; col < WORLD_COLS; col++) begin
          world[row][col] = '0;
          world_et[row][col] = ($urandom_range(3) == 0) ? $urandom_range(MAX_ET) : 0;
        end
      end

      // electrons in the tiled cores, near a seam most of the time
      for (int attempt = 0; attempt < 12 && electron_row.size() < 3; attempt++) begin
        int row, col;
        bit clear = 1'b1;
        if ($urandom_range(3) != 0) begin
          row = HALO + CORE - 2 + $urandom_range(2);
          col = HALO + $urandom_range(2 * CORE - 2);
          if ($urandom_range(1) != 0) begin
            int swap = row;
            row = col;
            col = swap;
          end
        end else begin
          row = HALO + $urandom_range(2 * CORE - 2);
          col = HALO + $urandom_range(2 * CORE - 2);
        end
        foreach (electron_row[index]) begin
          if (row > electron_row[index] - 5 && row < electron_row[index] + 5 &&
              col > electron_col[index] - 5 && col < electron_col[index] + 5) begin
            clear = 1'b0;
          end
        end
        if (!clear) continue;
        electron_row.push_back(row);
        electron_col.push_back(col);
        electron_shape.push_back(stimulus::random_shape());
        electron_plane.push_back($urandom_range(PLANES - 1));
        for (int bit_index = 0; bit_index < 4; bit_index++) begin
          if (electron_shape[$][bit_index]) begin
            world[row+bit_index/2][col+bit_index%2] = CLASS_W'(electron_plane[$] + 1);
            world_et[row+bit_index/2][col+bit_index%2] = stimulus::random_et();
          end
        end
      end

      for (int chip = 0; chip < 4; chip++) begin
        grid_c grid = new();
        for (int row = 0; row < ROWS; row++) begin
          for (int col = 0; col < COLS; col++) begin
            grid.put(row, col, int'(world[row+offsets[chip][0]][col+offsets[chip][1]]),
                     world_et[row+offsets[chip][0]][col+offsets[chip][1]]);
          end
        end
        chips[chip] = send(grid, $sformatf("chip %0d of scenario %0d", chip, scenario));
      end
      wait_done();

      // union over the four chips
      foreach (electron_row[index]) begin
        int reports = 0;
        for (int chip = 0; chip < 4; chip++) begin
          for (int region_row = 0; region_row < REGION_ROWS; region_row++) begin
            for (int region_col = 0; region_col < REGION_COLS; region_col++) begin
              int top = offsets[chip][0] + HALO + 2 * region_row;
              int left = offsets[chip][1] + HALO + 2 * region_col;
              bit touches = 1'b0;
              for (int bit_index = 0; bit_index < 4; bit_index++) begin
                int row = electron_row[index] + bit_index / 2;
                int col = electron_col[index] + bit_index % 2;
                if (electron_shape[index][bit_index] && row >= top && row <= top + 1 &&
                    col >= left && col <= left + 1) begin
                  touches = 1'b1;
                end
              end
              if (touches && int'(chips[chip].observed.code[region_row][region_col]) ==
                  electron_plane[index] + 1) begin
                reports++;
              end
            end
          end
        end
        if (reports != 1) begin
          fail($sformatf(
               "scenario %0d: electron at (%0d,%0d) shape %b reported %0d times",
               scenario,
               electron_row[index],
               electron_col[index],
               electron_shape[index],
               reports
               ));
        end
      end
      electrons_total += electron_row.size();
      for (int chip = 0; chip < 4; chip++) begin
        int candidates = 0;
        for (int code = 1; code <= 6; code++) begin
          candidates += model::count_code(chips[chip].observed, code);
        end
        if (candidates > electron_row.size()) begin
          fail($sformatf(
               "scenario %0d chip %0d: %0d candidates for %0d electrons",
               scenario,
               chip,
               candidates,
               electron_row.size()
               ));
        end
      end
    end
    $display("neighbouring chips: %0d scenarios, %0d electrons checked for one report each",
             scenarios, electrons_total);
  endtask

  // an electron on the core edge whose ring lies partly in the halo
  task automatic test_halo_ring();
    int found = 0;
    int lost = 0;
    crossing_c crossings[$];
    int planes[$];
    int kinds[$];
    send_menu(NORMAL_MENU);
    for (int index = 0; index < 4 * CORE * 6; index++) begin
      int side = $urandom_range(3);
      int position = HALO + $urandom_range(CORE - 1);
      int row = (side == 0) ? HALO : (side == 1) ? ROWS - HALO - 1 : position;
      int col = (side == 2) ? HALO : (side == 3) ? COLS - HALO - 1 : position;
      int plane = $urandom_range(PLANES - 1);
      int kind = $urandom_range(3);
      grid_c grid = stimulus::quiet_grid(1'b1);
      grid.put(row, col, plane + 1, stimulus::random_et());
      // ring towers outside the core: quiet, lower class, hadronic or higher class
      for (int a = -1; a <= 1; a++) begin
        for (int b = -1; b <= 1; b++) begin
          if ((a != 0 || b != 0) && !model::in_core(
                  row + a, col + b
              ) && $urandom_range(
                  1
              ) != 0) begin
            int unsigned code = (kind == 0) ? 0 : (kind == 1) ? $urandom_range(
                plane
            ) : (kind == 2) ? 7 : plane + 2;
            grid.put(row + a, col + b, code, stimulus::random_et());
          end
        end
      end
      crossings.push_back(
          send(
          grid, $sformatf("halo ring kind %0d plane %0d at (%0d,%0d)", kind, plane + 1, row, col)));
      planes.push_back(plane);
      kinds.push_back(kind);
    end
    wait_done();
    foreach (crossings[index]) begin
      int count = model::count_code(crossings[index].observed, planes[index] + 1);
      if (kinds[index] <= 1 && count != 1) begin
        fail($sformatf("%s: quiet ring, reported %0d times", crossings[index].name, count));
      end
      if (count != 0) found++;
      else lost++;
    end
    $display("halo rings: %0d crossings, %0d isolated, %0d not isolated", crossings.size(), found,
             lost);
  endtask

  // hadronic towers next to an electron or two towers away
  task automatic test_hadronic_overlap();
    crossing_c crossings[$];
    int planes[$];
    int near[$];
    send_menu(NORMAL_MENU);
    for (int index = 0; index < 300; index++) begin
      int row = HALO + $urandom_range(CORE - 1);
      int col = HALO + $urandom_range(CORE - 1);
      int plane = $urandom_range(PLANES - 1);
      int distance = 1 + $urandom_range(1);
      int a, b;
      grid_c grid = stimulus::quiet_grid(1'b1);
      do begin
        a = int'($urandom_range(2 * distance)) - distance;
        b = int'($urandom_range(2 * distance)) - distance;
      end while ((a < 0 ? -a : a) != distance && (b < 0 ? -b : b) != distance);
      grid.put(row, col, plane + 1, stimulus::random_et());
      grid.put(row + a, col + b, 7, stimulus::random_et());
      crossings.push_back(send(
                          grid,
                          $sformatf(
                              "hadron at (%0d,%0d) from plane %0d electron (%0d,%0d)",
                              a,
                              b,
                              plane + 1,
                              row,
                              col)
                          ));
      planes.push_back(plane);
      near.push_back(int'(distance == 1));
    end
    wait_done();
    foreach (crossings[index]) begin
      int count = model::count_code(crossings[index].observed, planes[index] + 1);
      if (count != (near[index] != 0 ? 0 : 1)) begin
        fail($sformatf("%s: reported %0d times", crossings[index].name, count));
      end
    end
    $display("hadronic overlaps: %0d crossings", crossings.size());
  endtask

  // a quiet level below the top planes, its own plane off
  task automatic test_second_quiet_level();
    menu_t menu = NORMAL_MENU;
    crossing_c crossings[$];
    int rows[$];
    int cols[$];
    crossing_c lone;
    int lone_row = HALO + CORE / 2;
    int lone_col = HALO + CORE / 2;
    menu.enable[QUIET_LEVEL-1] = 1'b0;
    send_menu(menu);
    for (int index = 0; index < 100; index++) begin
      int row = HALO + $urandom_range(CORE - 1);
      int col = HALO + $urandom_range(CORE - 1);
      grid_c grid = stimulus::quiet_grid(1'b1);
      grid.put(row, col, QUIET_LEVEL + 1, stimulus::random_et());
      for (int a = -1; a <= 1; a++) begin
        for (int b = -1; b <= 1; b++) begin
          if ((a != 0 || b != 0) && $urandom_range(2) != 0) begin
            grid.put(row + a, col + b, QUIET_LEVEL, stimulus::random_et());
          end
        end
      end
      crossings.push_back(send(
                          grid,
                          $sformatf(
                              "plane %0d electron in code %0d towers at (%0d,%0d)",
                              QUIET_LEVEL + 1,
                              QUIET_LEVEL,
                              row,
                              col)
                          ));
      rows.push_back(row);
      cols.push_back(col);
    end

    // a lone tower of the quiet code is no candidate while its plane is off
    begin
      grid_c grid = stimulus::quiet_grid(1'b0);
      grid.put(lone_row, lone_col, QUIET_LEVEL, 100);
      lone = send(grid, "lone quiet-level tower");
    end
    wait_done();

    foreach (crossings[index]) begin
      int region_row, region_col;
      void'(model::region_of(rows[index], cols[index], region_row, region_col));
      if (int'(crossings[index].observed.code[region_row][region_col]) != QUIET_LEVEL + 1) begin
        fail($sformatf(
             "%s: code %0d, expected %0d",
             crossings[index].name,
             crossings[index].observed.code[region_row][region_col],
             QUIET_LEVEL + 1
             ));
      end
      if (model::count_code(crossings[index].observed, QUIET_LEVEL) != 0) begin
        fail($sformatf("%s: code of the disabled plane reported", crossings[index].name));
      end
    end
    begin
      int region_row, region_col;
      void'(model::region_of(lone_row, lone_col, region_row, region_col));
      if (lone.observed.code[region_row][region_col] != REGION_NEITHER) begin
        fail($sformatf(
             "lone quiet-level tower: code %0d, expected 7",
             lone.observed.code[region_row][region_col]
             ));
      end
    end
    $display("second quiet level: %0d crossings", crossings.size() + 1);
  endtask

  task automatic test_enable_patterns();
    int count = 0;
    for (int pattern = 0; pattern < (1 << PLANES); pattern++) begin
      menu_t menu = NORMAL_MENU;
      menu.enable = FULL_PLANES'(pattern);
      send_menu(menu);
      for (int index = 0; index < 3; index++) begin
        void'(send(
            stimulus::random_grid(
                20 + 10 * index
            ),
            $sformatf(
                "enable %b crossing %0d", menu.enable, index)
        ));
        count++;
      end
    end
    wait_done();
    $display("plane enables: %0d patterns, %0d crossings", 1 << PLANES, count);
  endtask

  task automatic test_selfcheck();
    crossing_c crossings[$];
    for (int threshold = 0; threshold < 8; threshold++) begin
      for (int variant = 0; variant < 3; variant++) begin
        menu_t menu;
        menu.selfcheck = 1'b1;
        menu.threshold = CLASS_W'(threshold);
        menu.enable = (variant == 0) ? '0 : (variant == 1) ? FULL_PLANES'($urandom) : '1;
        send_menu(menu);
        for (int index = 0; index < 3; index++) begin
          crossings.push_back(send(
                              stimulus::random_grid(
                                  30
                              ),
                              $sformatf(
                                  "self-check threshold %0d enable %b", threshold, menu.enable)
                              ));
        end
      end
    end
    wait_done();
    foreach (crossings[index]) begin
      for (int row = 0; row < REGION_ROWS; row++) begin
        for (int col = 0; col < REGION_COLS; col++) begin
          bit flag = crossings[index].observed.flag[0][row][col];
          for (int plane = 1; plane < PLANES; plane++) begin
            if (crossings[index].observed.flag[plane][row][col] != flag) begin
              fail($sformatf(
                   "%s: plane %0d differs from plane 1 at (%0d,%0d)",
                   crossings[index].name,
                   plane + 1,
                   row,
                   col
                   ));
            end
          end
          if (flag &&
              crossings[index].observed.code[row][col] != crossings[index].menu.threshold) begin
            fail($sformatf(
                 "%s: code %0d at (%0d,%0d)",
                 crossings[index].name,
                 crossings[index].observed.code[row][col],
                 row,
                 col
                 ));
          end
        end
      end
    end
    $display("self-check: %0d crossings", crossings.size());
  endtask

  task automatic test_random(int unsigned count);
    lax_quiet = 1'b1;
    for (int index = 0; index < count; index++) begin
      if ($urandom_range(15) == 0) send_menu(stimulus::random_menu());
      if ($urandom_range(7) == 0) send_idle($urandom_range(1, 20));
      void'(send(stimulus::random_grid($urandom_range(5, 100)), $sformatf("random %0d", index)));
    end
    wait_done();
    lax_quiet = 1'b0;
    $display("random class maps: %0d crossings", count);
  endtask

  // consecutive crossings on different banks
  task automatic test_bank_switch();
    menu_t menu[2];
    int count = 0;
    menu[0] = NORMAL_MENU;
    menu[1] = '{enable: FULL_PLANES'(6'b101010), selfcheck: 1'b0, threshold: CLASS_W'(1)};
    for (int round = 0; round < 4; round++) begin
      send_bank(1'b0, menu[0]);
      send_bank(1'b1, menu[1]);
      for (int index = 0; index < 60; index++) begin
        send_epoch(index[0]);
        void'(send(stimulus::random_grid(40), $sformatf("bank %0d round %0d", index[0], round)));
        count++;
      end
      wait_done();
      menu[0] = stimulus::random_menu();
      menu[1] = stimulus::random_menu();
    end

    // commits under traffic, the idle bank written once it has drained
    for (int index = 0; index < 200; index++) begin
      if ($urandom_range(3) == 0) send_menu(stimulus::random_menu());
      void'(send(stimulus::random_grid(40), $sformatf("commit traffic %0d", index)));
      count++;
    end
    wait_done();
    $display("bank switches: %0d crossings", count);
  endtask

  task automatic test_reset_in_traffic();
    int resets = 0;
    lax_quiet = 1'b1;
    for (int round = 0; round < 12; round++) begin
      int leading = $urandom_range(1, 4);
      item_c cut = new(ITEM_CUT);
      item_c reset = new(ITEM_RESET);
      for (int index = 0; index < leading; index++) begin
        void'(send(stimulus::random_grid(50), $sformatf("before reset %0d", round)));
      end
      // the next crossing is cut short by the reset
      cut.crossing = new(stimulus::random_grid(50), "cut by reset");
      cut.count = $urandom_range(1, GROUPS);
      items.push_back(cut);
      reset.count = $urandom_range(1, 3);
      items.push_back(reset);
      // the first crossing after it starts in the first cycle out of reset
      for (int index = 0; index < 3; index++) begin
        void'(send(stimulus::random_grid(50), $sformatf("after reset %0d", round)));
      end
      resets++;
    end
    wait_done();
    lax_quiet = 1'b0;
    $display("resets in traffic: %0d", resets);
  endtask

  // Two fired templates of one plane never assign into one region, so the priority order is
  // only seen where a template ahead of (or behind) the assigning one fires and assigns
  // elsewhere. Each pattern covers rows top - 1 to top + 2 and columns left to left + 2 of a
  // region: E is the class of the winning plane, L that of a lower plane, . class 0.
  localparam int unsigned DECOYS = 14;
  string decoy_rows[DECOYS][4] = '{
      '{"E..", "...", "E..", "..."},
      '{"E..", "..E", ".E.", "..."},
      '{"E..", "...", ".E.", "..."},
      '{".E.", "...", "E..", "..."},
      '{".E.", "...", ".E.", "..."},
      '{".E.", "E..", "..E", ".E."},
      '{"...", "E..", "..E", ".E."},
      '{"L..", "...", "E..", "..."},
      '{"L..", "..E", ".E.", "..."},
      '{"L..", "...", ".E.", "..."},
      '{".L.", "...", "E..", "..."},
      '{".L.", "...", ".E.", "..."},
      '{".E.", "E..", "..L", ".L."},
      '{"...", "E..", "..L", ".L."}
  };
  int decoy_position[DECOYS] = '{1, 1, 1, 4, 4, 6, 6, 1, 1, 1, 4, 4, 6, 6};
  int winning_position[DECOYS] = '{3, 5, 6, 3, 6, 1, 2, 3, 5, 6, 3, 6, 1, 2};

  // top-left inner tower of the template at a priority position of the region at (top, left)
  function automatic void template_origin(int top, int left, int position, output int row,
                                          output int col);
    int row_offset[6] = '{0, 1, 2, 0, 1, 2};
    int col_offset[6] = '{0, 0, 0, 1, 1, 1};
    row = top - 1 + row_offset[position-1];
    col = left + col_offset[position-1];
  endfunction

  function automatic bit in_inner(int row, int col, int origin_row, int origin_col);
    return row >= origin_row && row <= origin_row + 1 && col >= origin_col &&
        col <= origin_col + 1;
  endfunction

  task automatic test_priority_decoys();
    crossing_c crossings[$];
    int tops[$];
    int lefts[$];
    int decoys[$];
    int winners[$];
    int decoy_planes[$];
    int winning_plane = PLANES - 1;
    int lower_plane = PLANES / 2 - 1;
    int ahead = 0;
    send_menu(NORMAL_MENU);
    for (int pattern = 0; pattern < DECOYS; pattern++) begin
      // decoys at positions 1 and 4 assign upwards, at 6 downwards
      int edge_row = decoy_position[pattern] == 6 ? REGION_ROWS - 1 : 0;
      int rows[$];
      rows.push_back(edge_row);
      if (REGION_ROWS > 2) rows.push_back(1 + pattern % (REGION_ROWS - 2));
      foreach (rows[index]) begin
        for (int sat_in_winner = 0; sat_in_winner < 2; sat_in_winner++) begin
          int top = HALO + 2 * rows[index];
          int left = HALO + 2 * ((pattern + 3 * rows[index]) % REGION_COLS);
          int decoy_row, decoy_col, winner_row, winner_col;
          int choices_row[$];
          int choices_col[$];
          int pick;
          grid_c grid = stimulus::quiet_grid(1'b1);
          template_origin(top, left, decoy_position[pattern], decoy_row, decoy_col);
          template_origin(top, left, winning_position[pattern], winner_row, winner_col);
          for (int a = 0; a < 4; a++) begin
            for (int b = 0; b < 3; b++) begin
              int row = top - 1 + a;
              int col = left + b;
              byte symbol = decoy_rows[pattern][a][b];
              int unsigned code = symbol == "E" ? PLANES : symbol == "L" ? PLANES / 2 : 0;
              grid.put(row, col, code, $urandom_range(MAX_ET));
              // the saturated tower lies in one of the two templates only
              if ((sat_in_winner != 0) == in_inner(row, col, winner_row, winner_col) &&
                  (sat_in_winner != 0) != in_inner(row, col, decoy_row, decoy_col)) begin
                choices_row.push_back(row);
                choices_col.push_back(col);
              end
            end
          end
          pick = $urandom_range(choices_row.size() - 1);
          grid.put(choices_row[pick], choices_col[pick],
                   int'(grid.cls[choices_row[pick]][choices_col[pick]]), SATURATED_ET);
          crossings.push_back(send(grid, $sformatf(
                                   "decoy %0d %s plane, winner %0d, region at (%0d,%0d)",
                                   decoy_position[pattern],
                                   pattern < DECOYS / 2 ? "same" : "lower",
                                   winning_position[pattern],
                                   top,
                                   left
                                   )));
          tops.push_back(top);
          lefts.push_back(left);
          decoys.push_back(decoy_position[pattern]);
          winners.push_back(winning_position[pattern]);
          decoy_planes.push_back(pattern < DECOYS / 2 ? winning_plane : lower_plane);
          if (decoy_position[pattern] < winning_position[pattern]) ahead++;
        end
      end
    end
    wait_done();

    foreach (crossings[index]) begin
      crossing_c crossing = crossings[index];
      int top = tops[index];
      int left = lefts[index];
      int region_row = (top - int'(HALO)) / 2;
      int region_col = (left - int'(HALO)) / 2;
      int decoy_row, decoy_col, winner_row, winner_col, assigned_row;
      int unsigned decoy_sum = 0, winner_sum = 0;
      bit decoy_sat = 1'b0, winner_sat = 1'b0;
      bit q[4][4];
      bit e[4][4];
      template_origin(top, left, decoys[index], decoy_row, decoy_col);
      template_origin(top, left, winners[index], winner_row, winner_col);
      for (int a = 0; a < 2; a++) begin
        for (int b = 0; b < 2; b++) begin
          decoy_sum += crossing.grid.et[decoy_row+a][decoy_col+b];
          decoy_sat |= crossing.grid.sat[decoy_row+a][decoy_col+b];
          winner_sum += crossing.grid.et[winner_row+a][winner_col+b];
          winner_sat |= crossing.grid.sat[winner_row+a][winner_col+b];
        end
      end

      // the decoy fires in its plane and assigns outside the region
      for (int a = 0; a < 4; a++) begin
        for (int b = 0; b < 4; b++) begin
          int unsigned code = int'(crossing.grid.cls[decoy_row-1+a][decoy_col-1+b]);
          q[a][b] = code < decoy_planes[index] + 1;
          e[a][b] = code == decoy_planes[index] + 1;
        end
      end
      assigned_row = e[1][1] ? decoy_row : decoy_row + 1;
      if (!model::evaluation(q, e) || in_inner(assigned_row, decoy_col, top, left)) begin
        fail($sformatf("%s: the decoy does not fire or assigns into the region", crossing.name));
      end
      if (decoy_sum == winner_sum || decoy_sat == winner_sat) begin
        fail($sformatf("%s: decoy and winner sums or flags are equal", crossing.name));
      end
      if (crossing.expected.et[region_row][region_col] != winner_sum) begin
        fail($sformatf("%s: the reference takes cluster ET %0d, the winning template has %0d",
                       crossing.name, crossing.expected.et[region_row][region_col], winner_sum));
      end
      if (int'(crossing.observed.code[region_row][region_col]) != PLANES ||
          crossing.observed.et[region_row][region_col] != winner_sum ||
          crossing.observed.sat[region_row][region_col] != winner_sat) begin
        fail($sformatf(
             "%s: code %0d cluster %0d sat %0d, expected %0d %0d %0d (decoy %0d %0d)",
             crossing.name,
             crossing.observed.code[region_row][region_col],
             crossing.observed.et[region_row][region_col],
             crossing.observed.sat[region_row][region_col],
             PLANES,
             winner_sum,
             winner_sat,
             decoy_sum,
             decoy_sat
             ));
      end
    end
    $display("priority decoys: %0d crossings, %0d with the decoy ahead of the winning template",
             crossings.size(), ahead);
  endtask

  initial begin : tests
    void'($urandom(SEED));
    wait (!rst);
    $display("geometry %0dx%0d, halo %0d, %0d planes, seed %0d", ROWS, COLS, HALO, PLANES, SEED);
    test_single_electrons();
    test_two_tower();
    test_neighbour_chips();
    test_halo_ring();
    test_hadronic_overlap();
    test_second_quiet_level();
    test_enable_patterns();
    test_selfcheck();
    test_random(1500);
    test_bank_switch();
    test_reset_in_traffic();
    test_priority_decoys();
    repeat (20) @(posedge clk);

    $display("%0d crossings, %0d regions compared, %0d candidates", checked_crossings,
             checked_regions, candidates_seen);
    $display("last region beat %0d cycles after group 0 (%0d after group 7)", measured_latency,
             measured_latency - int'(GROUPS - 1));
    if (checked_crossings == 0 || candidates_seen == 0) begin
      fail("stimulus reached no candidate");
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
