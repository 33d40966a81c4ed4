module tb_esum;
  import il_pkg::*;

  parameter int unsigned ROWS = FULL_ROWS;
  parameter int unsigned COLS = FULL_COLS;
  parameter int unsigned HALO = FULL_HALO;
  parameter int unsigned SEED = 1;
  parameter int unsigned RANDOM_CROSSINGS = 3000;

  localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD;
  localparam int unsigned LANES = COLUMNS_PER_WORD;
  localparam int unsigned CORE = ROWS - 2 * HALO;
  localparam int unsigned TOWER_ET_MAX = 2 * ET_SATURATED;
  // the sum beat is due by t(N) + 40 and group 0 arrives at t(N) + 24
  localparam int unsigned DEADLINE = 16;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam time HALF_PERIOD = 5ns;

  logic clk = 1'b0;
  logic rst = 1'b1;
  int unsigned cycle = 0;
  int unsigned errors = 0;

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
  il_sum_if sum ();

  il_esum #(
      .ROWS(ROWS),
      .COLS(COLS),
      .HALO(HALO)
  ) dut (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg.unit),
      .tower(tower.sink),
      .sum  (sum.source)
  );

  // stimulus of the crossing being built

  int stim_et[PAYLOAD_WORDS][LANES][ROWS];
  bit stim_nonzero[PAYLOAD_WORDS][LANES][ROWS];
  bit stim_saturated[PAYLOAD_WORDS][LANES][ROWS];
  cfg_t stim_settings;
  bit stim_epoch;

  // reference model

  typedef struct {
    tag_t tag;
    longint total_et;
    longint missing_x;
    longint missing_y;
    bit saturated;
    int present_cycle;
  } expected_t;

  int unsigned hits_negative_round = 0;
  int unsigned hits_negative_exact = 0;
  int unsigned hits_threshold_equal = 0;
  int unsigned hits_halo_energy = 0;
  int unsigned hits_total_max = 0;
  int unsigned hits_factor_min = 0;
  int unsigned hits_factor_max = 0;
  int unsigned hits_saturated = 0;
  int unsigned hits_unsaturated = 0;
  int unsigned hits_saturation_ignored = 0;
  int unsigned hits_epoch_overlap = 0;
  int unsigned hits_reset_lost = 0;
  int unsigned hits_first_after_reset = 0;
  int unsigned sums_checked = 0;

  // arithmetic shift by 10 after adding 512, written as a floor division
  function automatic longint round_column(input longint column_sum, input longint factor);
    longint numerator;
    longint quotient;
    numerator = column_sum * factor + 512;
    quotient  = numerator / 1024;
    if (numerator % 1024 != 0 && numerator < 0) quotient = quotient - 1;
    if (numerator < 0 && numerator % 1024 != 0 && column_sum != 0) hits_negative_round++;
    if (numerator == 0 && column_sum != 0) hits_negative_exact++;
    return quotient;
  endfunction

  function automatic longint signed_factor(input logic [TRIG_W-1:0] bits);
    return bits[TRIG_W-1] ? longint'(bits) - (longint'(1) << TRIG_W) : longint'(bits);
  endfunction

  function automatic expected_t reference_sum(input tag_t tag);
    expected_t result;
    longint threshold;
    bit ignored_saturation;
    ignored_saturation = 1'b0;
    result.tag = tag;
    result.total_et = 0;
    result.missing_x = 0;
    result.missing_y = 0;
    result.saturated = 1'b0;
    threshold = longint'(stim_settings.sum_threshold);
    for (int group = 0; group < int'(PAYLOAD_WORDS); group++) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        int col;
        longint column_sum;
        col = int'(LANES) * group + lane;
        column_sum = 0;
        for (int row = 0; row < int'(ROWS); row++) begin
          bit core;
          core = row >= int'(HALO) && row < int'(HALO + CORE) && col >= int'(HALO) &&
              col < int'(HALO + CORE);
          if (!core && stim_nonzero[group][lane][row]) hits_halo_energy++;
          if (stim_saturated[group][lane][row] &&
              (!core || longint'(stim_et[group][lane][row]) < threshold))
            ignored_saturation = 1'b1;
          if (core && stim_nonzero[group][lane][row] && longint'(stim_et[group][lane][row]) == threshold)
            hits_threshold_equal++;
          if (core && stim_nonzero[group][lane][row] && longint'(stim_et[group][lane][row]) >= threshold) begin
            column_sum += longint'(stim_et[group][lane][row]);
            result.saturated |= stim_saturated[group][lane][row];
          end
        end
        if (col >= int'(HALO) && col < int'(HALO + CORE)) begin
          longint cos_factor;
          longint sin_factor;
          cos_factor = signed_factor(stim_settings.cos_factor[col-int'(HALO)]);
          sin_factor = signed_factor(stim_settings.sin_factor[col-int'(HALO)]);
          if (column_sum != 0 && (cos_factor == -2048 || sin_factor == -2048)) hits_factor_min++;
          if (column_sum != 0 && (cos_factor == 2047 || sin_factor == 2047)) hits_factor_max++;
          result.total_et += column_sum;
          result.missing_x += round_column(column_sum, cos_factor);
          result.missing_y += round_column(column_sum, sin_factor);
        end
      end
    end
    if (result.total_et == longint'(CORE) * CORE * TOWER_ET_MAX) hits_total_max++;
    if (result.saturated) hits_saturated++;
    else hits_unsaturated++;
    if (!result.saturated && ignored_saturation) hits_saturation_ignored++;
    return result;
  endfunction

  // driver, on the falling edge

  expected_t expected_queue[$];
  int unsigned crossing_count = 0;
  int signed last_present[2] = '{-100, -100};
  cfg_t bank_shadow[2];
  bit last_epoch = 1'b0;
  int signed last_crossing_end = -100;
  int signed last_reset_cycle = -100;
  int signed reset_start = -1;
  int unsigned reset_length = 0;
  int unsigned reset_pulses = 0;

  always @(negedge clk) begin
    if (reset_start >= 0 && int'(cycle) >= reset_start && int'(cycle) < reset_start + int'(reset_length)) begin
      rst <= 1'b1;
    end else if (cycle >= 4) begin
      rst <= 1'b0;
    end else begin
      rst <= 1'b1;
    end
  end

  task automatic drive_junk(input bit valid);
    tower.valid <= valid;
    if (!valid) begin
      tower.tag <= $bits(tag_t)'($urandom);
      tower.group <= WORD_INDEX_W'($urandom);
      tower.column_et_zero <= LANES'($urandom);
      for (int lane = 0; lane < int'(LANES); lane++) begin
        for (int row = 0; row < int'(ROWS); row++) begin
          tower.tower_et[lane][row] <= TOWER_ET_W'($urandom);
          tower.tower_nonzero[lane][row] <= 1'($urandom);
          tower.tower_saturated[lane][row] <= 1'($urandom);
        end
      end
    end
    // fields that esum does not read
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int row = 0; row < int'(ROWS); row++) begin
        tower.eg_class[lane][row] <= CLASS_W'($urandom);
        tower.eg_et[lane][row] <= ET_W'($urandom);
        tower.eg_saturated[lane][row] <= 1'($urandom);
        tower.eg_nonzero[lane][row] <= 1'($urandom);
      end
    end
    tower.column_eg_quiet <= LANES'($urandom);
    tower.link_bad <= LINKS'({$urandom, $urandom});
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      drive_junk(1'b0);
    end
  endtask

  task automatic send_crossing(input int gap);
    tag_t tag;
    expected_t entry;
    crossing_count++;
    tag.valid = 1'b1;
    tag.bcid  = BCID_W'(crossing_count);
    tag.slot  = SLOT_INDEX_W'(crossing_count);
    tag.epoch = stim_epoch;

    // a bank is rewritten only once the sum of its last crossing is due
    if (bank_shadow[stim_epoch] != stim_settings) begin
      while (int'(cycle) + 1 <= last_present[stim_epoch] + int'(DEADLINE) - int'(PAYLOAD_WORDS) + 1)
      idle_cycles(1);
    end

    for (int group = 0; group < int'(PAYLOAD_WORDS); group++) begin
      @(negedge clk);
      drive_junk(1'b1);
      if (group == 0) begin
        cfg.bank[stim_epoch] <= stim_settings;
        bank_shadow[stim_epoch] = stim_settings;
        if (stim_epoch != last_epoch && int'(cycle) <= last_crossing_end + int'(DEADLINE) &&
            bank_shadow[0] != bank_shadow[1])
          hits_epoch_overlap++;
        entry = reference_sum(tag);
        entry.present_cycle = int'(cycle);
        expected_queue.push_back(entry);
      end
      tower.tag   <= tag;
      tower.group <= WORD_INDEX_W'(group);
      for (int lane = 0; lane < int'(LANES); lane++) begin
        bit column_zero;
        column_zero = 1'b1;
        for (int row = 0; row < int'(ROWS); row++) begin
          // a zero tower may carry any ET, its flag decides
          tower.tower_et[lane][row] <= stim_nonzero[group][lane][row] ?
              TOWER_ET_W'(stim_et[group][lane][row]) : TOWER_ET_W'($urandom_range(
              0, 3
          ) == 0 ? $urandom : 0);
          tower.tower_nonzero[lane][row] <= stim_nonzero[group][lane][row];
          tower.tower_saturated[lane][row] <= stim_saturated[group][lane][row];
          if (stim_nonzero[group][lane][row]) column_zero = 1'b0;
        end
        tower.column_et_zero[lane] <= column_zero;
      end
    end
    last_present[stim_epoch] = int'(cycle);
    last_crossing_end = int'(cycle);
    last_epoch = stim_epoch;
    idle_cycles(gap);
  endtask

  // monitor, on the rising edge

  int signed sum_offset = -1;

  always @(posedge clk) begin
    int signed now;
    now = int'(cycle);

    // a crossing that met a reset may lose its sum, every other one is due by the deadline
    while (expected_queue.size() > 0 && expected_queue[0].present_cycle + int'(DEADLINE) < now) begin
      if (last_reset_cycle < expected_queue[0].present_cycle) begin
        errors++;
        if (errors <= 10)
          $display("cycle %0d: no sum for crossing %0d", now, expected_queue[0].tag.slot);
      end else begin
        hits_reset_lost++;
      end
      void'(expected_queue.pop_front());
    end

    // before the first reset edge the output register still holds its power-up value
    if (sum.valid && !(rst && (expected_queue.size() == 0 || expected_queue[0].tag != sum.tag))) begin
      while (expected_queue.size() > 0 && expected_queue[0].tag != sum.tag &&
             last_reset_cycle >= expected_queue[0].present_cycle) begin
        hits_reset_lost++;
        void'(expected_queue.pop_front());
      end
      if (expected_queue.size() == 0 || expected_queue[0].tag != sum.tag) begin
        errors++;
        if (errors <= 10)
          $display("cycle %0d: sum beat for crossing %0d not expected", now, sum.tag.slot);
      end else begin
        expected_t want;
        want = expected_queue.pop_front();
        sums_checked++;
        if (want.present_cycle == last_reset_cycle + 1) hits_first_after_reset++;
        if (sum_offset < 0) sum_offset = now - want.present_cycle;
        if (now - want.present_cycle != sum_offset || sum_offset > int'(DEADLINE)) begin
          errors++;
          if (errors <= 10)
            $display(
                "cycle %0d: sum of crossing %0d came %0d cycles after group 0, first was %0d",
                now,
                want.tag.slot,
                now - want.present_cycle,
                sum_offset
            );
        end
        if (longint'(sum.total_et) != want.total_et || longint'(sum.missing_x) != want.missing_x ||
            longint'(sum.missing_y) != want.missing_y || sum.saturated != want.saturated) begin
          errors++;
          if (errors <= 10)
            $display(
                "cycle %0d: crossing %0d sums got %0d %0d %0d %0b want %0d %0d %0d %0b",
                now,
                want.tag.slot,
                sum.total_et,
                sum.missing_x,
                sum.missing_y,
                sum.saturated,
                want.total_et,
                want.missing_x,
                want.missing_y,
                want.saturated
            );
        end
      end
    end

    if (rst) last_reset_cycle = now;
  end

  // stimulus generators

  function automatic cfg_t random_settings();
    cfg_t settings;
    logic [($bits(cfg_t) + 31) / 32 * 32 - 1:0] noise;
    for (int word = 0; word < ($bits(cfg_t) + 31) / 32; word++) noise[32*word+:32] = $urandom;
    settings = noise[$bits(cfg_t)-1:0];
    case ($urandom_range(
        0, 4
    ))
      0: settings.sum_threshold = '0;
      1: settings.sum_threshold = SUM_THRESHOLD_W'($urandom_range(0, 50));
      2: settings.sum_threshold = SUM_THRESHOLD_W'($urandom_range(0, 2000));
      default: ;
    endcase
    for (int col = 0; col < FULL_CORE; col++) begin
      case ($urandom_range(
          0, 5
      ))
        0: settings.cos_factor[col] = 12'h800;
        1: settings.cos_factor[col] = 12'h7FF;
        default: ;
      endcase
      case ($urandom_range(
          0, 5
      ))
        0: settings.sin_factor[col] = 12'h800;
        1: settings.sin_factor[col] = 12'h7FF;
        default: ;
      endcase
    end
    return settings;
  endfunction

  function automatic void clear_towers();
    for (int group = 0; group < int'(PAYLOAD_WORDS); group++)
    for (int lane = 0; lane < int'(LANES); lane++)
    for (int row = 0; row < int'(ROWS); row++) begin
      stim_et[group][lane][row] = 0;
      stim_nonzero[group][lane][row] = 1'b0;
      stim_saturated[group][lane][row] = 1'b0;
    end
  endfunction

  function automatic void set_tower(input int col, input int row, input int et,
                                    input bit saturated);
    int group;
    int lane;
    group = col / int'(LANES);
    lane = col % int'(LANES);
    stim_et[group][lane][row] = et;
    stim_nonzero[group][lane][row] = et != 0;
    stim_saturated[group][lane][row] = saturated;
  endfunction

  function automatic void random_towers();
    int mode;
    int saturation_rate;
    mode = $urandom_range(0, 3);
    saturation_rate = $urandom_range(0, 2) * 8;
    for (int col = 0; col < int'(PAYLOAD_WORDS * LANES); col++) begin
      bit empty_column;
      empty_column = $urandom_range(0, 3) == 0;
      for (int row = 0; row < int'(ROWS); row++) begin
        int et;
        bit saturated;
        saturated = 1'b0;
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3, 4: et = 0;
          5, 6: et = $urandom_range(1, 60);
          7: et = $urandom_range(1, 4095);
          8:
          et = (mode == 0) ? int'(stim_settings.sum_threshold) + $urandom_range(0, 2) - 1 :
              $urandom_range(1, TOWER_ET_MAX);
          default: begin
            saturated = $urandom_range(0, 15) < saturation_rate;
            et = saturated ? $urandom_range(int'(ET_SATURATED), TOWER_ET_MAX) :
                int'($urandom_range(1, int'(ET_SATURATED) - 1));
          end
        endcase
        if (empty_column || et < 0) et = 0;
        if (et > int'(TOWER_ET_MAX)) et = TOWER_ET_MAX;
        if (et == 0) saturated = 1'b0;
        set_tower(col, row, et, saturated);
      end
    end
  endfunction

  // every tower of the grid saturated at the largest tower ET
  task automatic all_saturated(input bit negative);
    stim_settings = random_settings();
    stim_settings.sum_threshold = '0;
    for (int col = 0; col < FULL_CORE; col++) begin
      stim_settings.cos_factor[col] = negative ? 12'h800 : 12'h7FF;
      stim_settings.sin_factor[col] = negative ? 12'h7FF : 12'h800;
    end
    stim_epoch = !last_epoch;
    for (int col = 0; col < int'(PAYLOAD_WORDS * LANES); col++)
      for (int row = 0; row < int'(ROWS); row++)
        set_tower(col, row, col < int'(COLS) ? TOWER_ET_MAX : 0, col < int'(COLS));
    send_crossing(1);
  endtask

  // small column sums with factors that put C * f + 512 just below, on and above a multiple of 1024
  task automatic negative_rounding();
    int column_sums[8] = '{1, 1, 1, 3, 5, 1000, 2, 7};
    int factors[8] = '{-512, -513, -1536, -1000, -103, -1, -1, -2048};
    stim_settings = random_settings();
    stim_settings.sum_threshold = '0;
    stim_epoch = !last_epoch;
    clear_towers();
    for (int index = 0; index < int'(CORE); index++) begin
      int pick;
      pick = index % 8;
      stim_settings.cos_factor[index] = TRIG_W'(factors[pick]);
      stim_settings.sin_factor[index] = TRIG_W'(-factors[(pick+3)%8]);
      set_tower(int'(HALO) + index, int'(HALO) + index % int'(CORE), column_sums[pick], 1'b0);
    end
    send_crossing(1);
  endtask

  // energy only in the halo
  task automatic halo_only();
    stim_settings = random_settings();
    stim_settings.sum_threshold = '0;
    stim_epoch = !last_epoch;
    clear_towers();
    for (int col = 0; col < int'(COLS); col++)
      for (int row = 0; row < int'(ROWS); row++)
        if (row < int'(HALO) || row >= int'(HALO + CORE) || col < int'(HALO) || col >= int'(HALO + CORE))
          set_tower(col, row, TOWER_ET_MAX, 1'b1);
    send_crossing(1);
  endtask

  // a crossing whose group 0 comes in the first cycle after reset
  task automatic reset_then_crossing();
    stim_epoch = !last_epoch;
    stim_settings = bank_shadow[stim_epoch];
    random_towers();
    idle_cycles(int'(DEADLINE));
    reset_start  = int'(cycle) + 1;
    reset_length = 2;
    reset_pulses++;
    idle_cycles(2);
    send_crossing(1);
  endtask

  task automatic random_crossing();
    stim_settings = ($urandom_range(0, 2) == 0) ? bank_shadow[!last_epoch] : random_settings();
    stim_epoch = !last_epoch;
    if ($urandom_range(0, 9) == 0) stim_epoch = last_epoch;
    random_towers();
    if ($urandom_range(0, 40) == 0 && reset_start < int'(cycle)) begin
      reset_start  = int'(cycle) + $urandom_range(2, 14);
      reset_length = $urandom_range(1, 3);
      reset_pulses++;
    end
    send_crossing($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 3));
  endtask

  // sequence

  initial begin
    void'($urandom(SEED));
    cfg.bank[0] = random_settings();
    cfg.bank[1] = random_settings();
    bank_shadow[0] = cfg.bank[0];
    bank_shadow[1] = cfg.bank[1];
    drive_junk(1'b0);
    idle_cycles(8);

    all_saturated(1'b0);
    all_saturated(1'b1);
    negative_rounding();
    halo_only();
    for (int index = 0; index < int'(RANDOM_CROSSINGS); index++) begin
      random_crossing();
      if (index % 200 == 0) begin
        reset_then_crossing();
        negative_rounding();
        all_saturated(index % 400 == 0);
      end
    end
    idle_cycles(2 * DEADLINE);
    $display("%0d crossings, %0d reset pulses", crossing_count, reset_pulses);

    if (expected_queue.size() != 0) begin
      errors++;
      $display("%0d sums still expected at the end", expected_queue.size());
    end
    report_coverage();

    $display("%0d sums checked, sum beat %0d cycles after group 0, %0d errors", sums_checked,
             sum_offset, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  task automatic require(input string name, input int unsigned count);
    $display("  %-44s %0d", name, count);
    if (count == 0) begin
      errors++;
      $display("  ^ not reached");
    end
  endtask

  task automatic report_coverage();
    $display("coverage:");
    require("columns with C * f + 512 negative, not exact", hits_negative_round);
    require("columns with C * f + 512 == 0", hits_negative_exact);
    require("core towers on the threshold", hits_threshold_equal);
    require("halo towers with energy", hits_halo_energy);
    require("crossings with every core tower at 8190", hits_total_max);
    require("columns with a factor of -2048", hits_factor_min);
    require("columns with a factor of 2047", hits_factor_max);
    require("crossings with a saturated sum", hits_saturated);
    require("crossings with an unsaturated sum", hits_unsaturated);
    require("  with saturated towers in the halo or below threshold", hits_saturation_ignored);
    require("crossings of two epochs in flight together", hits_epoch_overlap);
    require("sums lost to a reset", hits_reset_lost);
    require("crossings started in the first cycle after reset", hits_first_after_reset);
  endtask

endmodule
