module tb_twr_cal;
  import il_pkg::*;

  parameter int unsigned ROWS = FULL_ROWS;
  parameter int unsigned COLS = FULL_COLS;
  parameter int unsigned HALO = FULL_HALO;
  parameter int unsigned SEED = 1;
  parameter int unsigned RANDOM_CROSSINGS = 600;
  parameter int unsigned CORNER_CROSSINGS = 400;

  localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD;
  localparam int unsigned LINKS_PER_COLUMN = ROWS / TOWERS_PER_WORD;
  localparam int unsigned LANES = COLUMNS_PER_WORD;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned FACTORS = 1 << FACTOR_W;
  localparam int unsigned CODES = 1 << CODE_W;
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
  il_col_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) column ();
  il_twr_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) tower ();

  il_twr_cal #(
      .ROWS(ROWS),
      .COLS(COLS),
      .HALO(HALO)
  ) dut (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg.unit),
      .column(column.sink),
      .tower (tower.source)
  );

  // reference model

  typedef struct packed {
    tower_class_t eg_class;
    logic [ET_W-1:0] eg_et;
    logic eg_saturated;
    logic [TOWER_ET_W-1:0] tower_et;
    logic tower_saturated;
  } tower_result_t;

  typedef struct packed {
    tag_t tag;
    logic [WORD_INDEX_W-1:0] group;
    logic [LANES-1:0][ROWS-1:0][CLASS_W-1:0] eg_class;
    logic [LANES-1:0][ROWS-1:0][ET_W-1:0] eg_et;
    logic [LANES-1:0][ROWS-1:0] eg_saturated;
    logic [LANES-1:0][ROWS-1:0] eg_nonzero;
    logic [LANES-1:0][ROWS-1:0][TOWER_ET_W-1:0] tower_et;
    logic [LANES-1:0][ROWS-1:0] tower_saturated;
    logic [LANES-1:0][ROWS-1:0] tower_nonzero;
    logic [LANES-1:0] column_eg_quiet;
    logic [LANES-1:0] column_et_zero;
    logic [LINKS-1:0] link_bad;
    logic [LINKS-1:0] link_masked;
  } beat_t;

  typedef struct {
    int unsigned present_cycle;
    beat_t beat;
  } expected_t;

  // plain formula: E from the exponent and mantissa, then (E * k + 512) >> 10
  function automatic int layer_et(input int code, input int factor, output bit saturated);
    int exponent;
    int mantissa;
    int energy;
    saturated = code == 255;
    if (saturated) return 4095;
    exponent = code / 32;
    mantissa = code % 32;
    energy   = (exponent == 0) ? mantissa : (32 + mantissa) * (1 << (exponent - 1));
    return (energy * factor + 512) / 1024;
  endfunction

  function automatic int band_of(input cfg_t settings, input int em);
    int band = 0;
    for (int edge_index = 0; edge_index < BAND_EDGES; edge_index++) begin
      if (em >= int'(settings.band_edge[edge_index])) band++;
    end
    return band;
  endfunction

  function automatic int class_of(input cfg_t settings, input int em, input int had);
    int band;
    int best;
    bit ratio_pass;
    band = band_of(settings, em);
    ratio_pass = had * 256 <= em * int'(settings.ratio_cut[band]);
    best = 0;
    if (ratio_pass) begin
      for (int code = 1; code <= CLASS_CODES; code++) begin
        if (settings.class_electron[code-1] && em >= int'(settings.class_threshold[code-1]))
          best = code;
      end
      if (best != 0) return best;
    end
    if (em + had < int'(settings.quiet_bound)) return 0;
    for (int code = 1; code <= CLASS_CODES; code++) begin
      if (!settings.class_electron[code-1] && int'(settings.class_threshold[code-1]) > em + had)
        return code;
    end
    return 7;
  endfunction

  function automatic bit status_bad(input link_status_e status);
    return status == LINK_CRC_ERR || status == LINK_BCID_ERR || status == LINK_DOWN;
  endfunction

  function automatic int link_of(input int lane, input int row);
    return lane * LINKS_PER_COLUMN + row / 2;
  endfunction

  function automatic int geom_group_of(input int col, input int row);
    return (COLS / 2) * (row / 2) + col / 2;
  endfunction

  // coverage of the calibration sweep and of the coder corners
  bit pair_seen[2][CODES][FACTORS];
  int unsigned hits_band_edge = 0;
  int unsigned hits_ratio_equal = 0;
  int unsigned hits_ratio_decisive = 0;
  int unsigned hits_edge_decisive = 0;
  int unsigned hits_electron_decisive = 0;
  int unsigned hits_bound_decisive = 0;
  int unsigned hits_ratio_above = 0;
  int unsigned hits_electron_equal = 0;
  int unsigned hits_bound_equal = 0;
  int unsigned hits_quiet_equal = 0;
  int unsigned hits_quiet_class = 0;
  int unsigned hits_code_ff = 0;
  int unsigned hits_code_high = 0;
  int unsigned hits_bad_energy = 0;
  int unsigned hits_bad_geom = 0;
  int unsigned hits_masked_energy = 0;
  int unsigned hits_geom_energy = 0;
  int unsigned hits_class[8] = '{default: 0};
  int unsigned hits_epoch_overlap = 0;
  int unsigned hits_reset_in_flight = 0;
  int unsigned hits_first_after_reset = 0;
  int unsigned beats_checked = 0;

  function automatic tower_result_t reference_tower(
      input cfg_t settings, input int col, input int row, input logic [15:0] code,
      input bit nonzero, input link_status_e status, input bit count);
    tower_result_t result;
    int em_code;
    int had_code;
    int em;
    int had;
    bit em_saturated;
    bit had_saturated;
    bit geom;
    int tower_class;
    result = '0;
    if (col >= int'(COLS)) return result;

    em_code = nonzero ? int'(code[7:0]) : 0;
    had_code = nonzero ? int'(code[15:8]) : 0;
    em = layer_et(em_code, int'(settings.em_factor[row]), em_saturated);
    had = layer_et(had_code, int'(settings.had_factor[row]), had_saturated);
    geom = settings.geom_mask[geom_group_of(col, row)];

    if (status_bad(status)) begin
      result.eg_class = CLASS_HADRONIC;
      if (count && (em_code != 0 || had_code != 0)) hits_bad_energy++;
      if (count && geom) hits_bad_geom++;
    end else if (status == LINK_MASKED) begin
      result.eg_class = CLASS_QUIET;
      if (count && code != 0) hits_masked_energy++;
    end else begin
      tower_class = class_of(settings, em, had);
      result.eg_class = CLASS_W'(tower_class);
      result.eg_et = ET_W'(em);
      result.eg_saturated = em_saturated;
      result.tower_et = TOWER_ET_W'(em + had);
      result.tower_saturated = em_saturated || had_saturated;
      if (count) begin
        pair_seen[0][em_code][settings.em_factor[row]]   = 1'b1;
        pair_seen[1][had_code][settings.had_factor[row]] = 1'b1;
        hits_class[tower_class]++;
        if (em_code == 255 || had_code == 255) hits_code_ff++;
        if ((em_code >= 'hC0 && em_code < 'hFF) || (had_code >= 'hC0 && had_code < 'hFF))
          hits_code_high++;
        for (int edge_index = 0; edge_index < BAND_EDGES; edge_index++) begin
          if (em == int'(settings.band_edge[edge_index]) && em != 0) hits_band_edge++;
        end
        if (em != 0 && had * 256 == em * int'(settings.ratio_cut[band_of(settings, em)]))
          hits_ratio_equal++;
        if (em != 0 && had * 256 > em * int'(settings.ratio_cut[band_of(
                settings, em
            )]) && had * 256 <= em * int'(settings.ratio_cut[band_of(
                settings, em
            )]) + 256)
          hits_ratio_above++;
        for (int code_index = 0; code_index < CLASS_CODES; code_index++) begin
          if (settings.class_electron[code_index] && em == int'(settings.class_threshold[code_index]))
            hits_electron_equal++;
          if (!settings.class_electron[code_index] &&
              em + had == int'(settings.class_threshold[code_index]))
            hits_quiet_equal++;
          if (!settings.class_electron[code_index] && tower_class == code_index + 1)
            hits_quiet_class++;
        end
        if (em + had == int'(settings.quiet_bound)) hits_bound_equal++;
        count_decisive(settings, em, had, tower_class);
        if (geom && em != 0) hits_geom_energy++;
      end
    end

    if (geom) begin
      result.eg_class = CLASS_QUIET;
      result.eg_et = '0;
      result.eg_saturated = 1'b0;
    end
    return result;
  endfunction

  function automatic bit electron_reached(input cfg_t settings, input int em);
    for (int code_index = 0; code_index < CLASS_CODES; code_index++) begin
      if (settings.class_electron[code_index] && em >= int'(settings.class_threshold[code_index]))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // corners whose equality decides the class
  function automatic void count_decisive(input cfg_t settings, input int em, input int had,
                                         input int tower_class);
    int band;
    bit electron;
    band = band_of(settings, em);
    electron = electron_reached(settings, em);
    if (em != 0 && electron && had * 256 == em * int'(settings.ratio_cut[band]))
      hits_ratio_decisive++;
    for (int edge_index = 0; edge_index < BAND_EDGES; edge_index++) begin
      if (em == int'(settings.band_edge[edge_index]) && band > 0 && electron &&
          (had * 256 <= em * int'(settings.ratio_cut[band])) !=
          (had * 256 <= em * int'(settings.ratio_cut[band-1])))
        hits_edge_decisive++;
    end
    for (int code_index = 0; code_index < CLASS_CODES; code_index++) begin
      if (settings.class_electron[code_index] && em == int'(settings.class_threshold[code_index]) &&
          tower_class == code_index + 1)
        hits_electron_decisive++;
    end
    if (em + had == int'(settings.quiet_bound) && tower_class != 0 &&
        (tower_class == 7 || !settings.class_electron[tower_class-1]))
      hits_bound_decisive++;
  endfunction

  // stimulus of the crossing being built

  logic [TOWER_CODE_W-1:0] stim_code[PAYLOAD_WORDS][LANES][ROWS];
  bit stim_nonzero[PAYLOAD_WORDS][LANES][ROWS];
  link_status_e stim_status[LINKS];
  cfg_t stim_settings;
  bit stim_epoch;

  expected_t expected_queue[$];
  int unsigned crossing_count = 0;
  int signed last_present[2] = '{-100, -100};
  cfg_t bank_shadow[2];
  bit last_epoch = 1'b0;
  int signed last_crossing_end = -100;
  int signed last_reset_cycle = -100;
  int unsigned reset_pulses = 0;

  function automatic beat_t reference_beat(input tag_t tag, input int group, input bit count);
    beat_t beat;
    beat = '0;
    beat.tag = tag;
    beat.group = WORD_INDEX_W'(group);
    for (int link = 0; link < int'(LINKS); link++)
    beat.link_bad[link] = status_bad(stim_status[link]);
    for (int link = 0; link < int'(LINKS); link++)
    beat.link_masked[link] = stim_status[link] == LINK_MASKED;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int row = 0; row < int'(ROWS); row++) begin
        tower_result_t result;
        result = reference_tower(
            stim_settings,
            int'(LANES) * group + lane,
            row,
            stim_code[group][lane][row],
            stim_nonzero[group][lane][row],
            stim_status[link_of(
                lane, row
            )],
            count
        );
        beat.eg_class[lane][row] = result.eg_class;
        beat.eg_et[lane][row] = result.eg_et;
        beat.eg_saturated[lane][row] = result.eg_saturated;
        beat.eg_nonzero[lane][row] = result.eg_et != 0;
        beat.tower_et[lane][row] = result.tower_et;
        beat.tower_saturated[lane][row] = result.tower_saturated;
        beat.tower_nonzero[lane][row] = result.tower_et != 0;
      end
      beat.column_eg_quiet[lane] = 1'b1;
      for (int row = 0; row < ROWS; row++) begin
        if (beat.eg_class[lane][row] != CLASS_QUIET) beat.column_eg_quiet[lane] = 1'b0;
      end
      beat.column_et_zero[lane]  = !(|beat.tower_nonzero[lane]);
    end
    return beat;
  endfunction

  // driver, on the falling edge

  task automatic drive_idle();
    column.valid <= 1'b0;
    column.tag   <= $bits(tag_t)'($urandom);
    column.group <= WORD_INDEX_W'($urandom);
    for (int lane = 0; lane < int'(LANES); lane++) begin
      for (int row = 0; row < int'(ROWS); row++) begin
        column.code[lane][row] <= TOWER_CODE_W'($urandom);
        column.nonzero[lane][row] <= 1'($urandom);
      end
    end
    for (int link = 0; link < int'(LINKS); link++)
      column.status[link] <= link_status_e'($urandom_range(0, 7));
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      drive_idle();
    end
  endtask

  // reset pulses are placed by the caller through this cycle window
  int signed   reset_start = -1;
  int unsigned reset_length = 0;

  always @(negedge clk) begin
    if (reset_start >= 0 && int'(cycle) >= reset_start && int'(cycle) < reset_start + int'(reset_length)) begin
      rst <= 1'b1;
    end else if (cycle >= 4) begin
      rst <= 1'b0;
    end else begin
      rst <= 1'b1;
    end
  end

  task automatic send_crossing(input int gap);
    tag_t tag;
    crossing_count++;
    tag.valid = 1'b1;
    tag.bcid  = BCID_W'(crossing_count);
    tag.slot  = SLOT_INDEX_W'(crossing_count);
    tag.epoch = stim_epoch;

    // a bank is rewritten only once its last crossing has left the unit
    if (bank_shadow[stim_epoch] != stim_settings) begin
      while (int'(cycle) + 1 <= last_present[stim_epoch] + int'(LATENCY)) idle_cycles(1);
    end

    for (int group = 0; group < int'(PAYLOAD_WORDS); group++) begin
      expected_t entry;
      @(negedge clk);
      if (group == 0) begin
        cfg.bank[stim_epoch] <= stim_settings;
        bank_shadow[stim_epoch] = stim_settings;
        if (stim_epoch != last_epoch && int'(cycle) <= last_crossing_end + int'(LATENCY) &&
            bank_shadow[0] != bank_shadow[1])
          hits_epoch_overlap++;
      end
      column.valid <= 1'b1;
      column.tag   <= tag;
      column.group <= WORD_INDEX_W'(group);
      for (int lane = 0; lane < int'(LANES); lane++) begin
        for (int row = 0; row < int'(ROWS); row++) begin
          column.code[lane][row] <= stim_code[group][lane][row];
          column.nonzero[lane][row] <= stim_nonzero[group][lane][row];
        end
      end
      for (int link = 0; link < int'(LINKS); link++) column.status[link] <= stim_status[link];
      entry.present_cycle = cycle;
      entry.beat = reference_beat(tag, group, 1'b1);
      expected_queue.push_back(entry);
    end
    last_present[stim_epoch] = int'(cycle);
    last_crossing_end = int'(cycle);
    last_epoch = stim_epoch;
    idle_cycles(gap);
  endtask

  // monitor, on the rising edge

  task automatic compare_beat(input beat_t want);
    beat_t got;
    got.tag = tower.tag;
    got.group = tower.group;
    got.eg_class = tower.eg_class;
    got.eg_et = tower.eg_et;
    got.eg_saturated = tower.eg_saturated;
    got.eg_nonzero = tower.eg_nonzero;
    got.tower_et = tower.tower_et;
    got.tower_saturated = tower.tower_saturated;
    got.tower_nonzero = tower.tower_nonzero;
    got.column_eg_quiet = tower.column_eg_quiet;
    got.column_et_zero = tower.column_et_zero;
    got.link_bad = tower.link_bad;
    got.link_masked = tower.link_masked;
    if (got !== want) begin
      errors++;
      if (errors <= 10) begin
        $display("cycle %0d: beat of crossing %0d group %0d differs", cycle, want.tag.slot,
                 want.group);
        if (got.tag !== want.tag || got.group !== want.group)
          $display(
              "  tag or group: got %0h/%0d want %0h/%0d", got.tag, got.group, want.tag, want.group
          );
        if (got.link_bad !== want.link_bad)
          $display("  link_bad: got %h want %h", got.link_bad, want.link_bad);
        if (got.link_masked !== want.link_masked)
          $display("  link_masked: got %h want %h", got.link_masked, want.link_masked);
        if (got.column_eg_quiet !== want.column_eg_quiet || got.column_et_zero !== want.column_et_zero)
          $display(
              "  column flags: got %b/%b want %b/%b",
              got.column_eg_quiet,
              got.column_et_zero,
              want.column_eg_quiet,
              want.column_et_zero
          );
        for (int lane = 0; lane < int'(LANES); lane++) begin
          for (int row = 0; row < int'(ROWS); row++) begin
            if (got.eg_class[lane][row] !== want.eg_class[lane][row] ||
                got.eg_et[lane][row] !== want.eg_et[lane][row] ||
                got.eg_saturated[lane][row] !== want.eg_saturated[lane][row] ||
                got.eg_nonzero[lane][row] !== want.eg_nonzero[lane][row] ||
                got.tower_et[lane][row] !== want.tower_et[lane][row] ||
                got.tower_saturated[lane][row] !== want.tower_saturated[lane][row] ||
                got.tower_nonzero[lane][row] !== want.tower_nonzero[lane][row])
              $display(
                  "  lane %0d row %0d: got class %0d eg %0d/%0b tower %0d/%0b, want class %0d eg %0d/%0b tower %0d/%0b",
                  lane,
                  row,
                  got.eg_class[lane][row],
                  got.eg_et[lane][row],
                  got.eg_saturated[lane][row],
                  got.tower_et[lane][row],
                  got.tower_saturated[lane][row],
                  want.eg_class[lane][row],
                  want.eg_et[lane][row],
                  want.eg_saturated[lane][row],
                  want.tower_et[lane][row],
                  want.tower_saturated[lane][row]
              );
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    int signed now;
    now = int'(cycle);

    // beats whose pipeline saw a reset are lost, every other one is due now
    while (expected_queue.size() > 0 &&
           int'(expected_queue[0].present_cycle) + int'(LATENCY) < now) begin
      if (last_reset_cycle < int'(expected_queue[0].present_cycle)) begin
        errors++;
        if (errors <= 10)
          $display(
              "cycle %0d: beat presented at %0d never came out",
              now,
              expected_queue[0].present_cycle
          );
      end
      void'(expected_queue.pop_front());
    end

    if (expected_queue.size() > 0 &&
        int'(expected_queue[0].present_cycle) + int'(LATENCY) == now) begin
      expected_t entry;
      entry = expected_queue.pop_front();
      if (last_reset_cycle >= int'(entry.present_cycle)) begin
        hits_reset_in_flight++;
        if (tower.valid) begin
          errors++;
          if (errors <= 10)
            $display("cycle %0d: beat came out although reset hit its pipeline", now);
        end
      end else if (!tower.valid) begin
        errors++;
        if (errors <= 10)
          $display("cycle %0d: beat presented at %0d is missing", now, entry.present_cycle);
      end else begin
        compare_beat(entry.beat);
        beats_checked++;
        if (int'(entry.present_cycle) == last_reset_cycle + 1) hits_first_after_reset++;
      end
    end else if (tower.valid && !rst) begin
      errors++;
      if (errors <= 10) $display("cycle %0d: unexpected tower beat", now);
    end

    if (rst) last_reset_cycle = now;
  end

  // stimulus generators

  function automatic int random_factor();
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return 1023;
      2: return $urandom_range(1, 4);
      3: return $urandom_range(1000, 1023);
      default: return $urandom_range(0, 1023);
    endcase
  endfunction

  function automatic int random_small_et();
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom_range(0, 40);
      1: return $urandom_range(0, 200);
      2: return $urandom_range(0, 1000);
      default: return $urandom_range(0, 4095);
    endcase
  endfunction

  function automatic cfg_t random_settings();
    cfg_t settings;
    logic [($bits(cfg_t) + 31) / 32 * 32 - 1:0] noise;
    for (int word = 0; word < ($bits(cfg_t) + 31) / 32; word++) noise[32*word+:32] = $urandom;
    settings = noise[$bits(cfg_t)-1:0];
    for (int row = 0; row < FULL_ROWS; row++) begin
      settings.em_factor[row]  = FACTOR_W'(random_factor());
      settings.had_factor[row] = FACTOR_W'(random_factor());
    end
    for (int edge_index = 0; edge_index < BAND_EDGES; edge_index++)
    settings.band_edge[edge_index] = ET_W'(random_small_et());
    for (int code_index = 0; code_index < CLASS_CODES; code_index++)
    settings.class_threshold[code_index] = ET_W'(random_small_et());
    settings.quiet_bound =
        ET_W'($urandom_range(0, 3) == 0 ? random_small_et() : $urandom_range(0, 16));
    case ($urandom_range(
        0, 3
    ))
      0: settings.geom_mask = '0;
      1: settings.geom_mask = ~FULL_GEOM_GROUPS'(0);
      default: begin
        for (int group = 0; group < FULL_GEOM_GROUPS; group++)
        settings.geom_mask[group] = $urandom_range(0, 7) == 0;
      end
    endcase
    return settings;
  endfunction

  function automatic int random_code();
    case ($urandom_range(
        0, 15
    ))
      0, 1, 2, 3, 4, 5, 6: return 0;
      7, 8: return $urandom_range(1, 63);
      9: return $urandom_range('hC0, 'hFE);
      10: return 'hFF;
      default: return $urandom_range(0, 255);
    endcase
  endfunction

  function automatic void random_status();
    for (int link = 0; link < int'(LINKS); link++) begin
      case ($urandom_range(
          0, 19
      ))
        0: stim_status[link] = LINK_CRC_ERR;
        1: stim_status[link] = LINK_BCID_ERR;
        2: stim_status[link] = LINK_DOWN;
        3: stim_status[link] = LINK_MASKED;
        default: stim_status[link] = LINK_GOOD;
      endcase
    end
  endfunction

  function automatic void all_good();
    for (int link = 0; link < int'(LINKS); link++) stim_status[link] = LINK_GOOD;
  endfunction

  function automatic void set_tower(input int group, input int lane, input int row,
                                    input int em_code, input int had_code);
    stim_code[group][lane][row] = TOWER_CODE_W'(had_code * 256 + em_code);
    stim_nonzero[group][lane][row] = em_code != 0 || had_code != 0;
  endfunction

  function automatic void random_towers(input bit junk_when_zero);
    for (int group = 0; group < int'(PAYLOAD_WORDS); group++) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        for (int row = 0; row < int'(ROWS); row++) begin
          set_tower(group, lane, row, random_code(), random_code());
          // a zero tower may carry any code, the flag decides
          if (junk_when_zero && !stim_nonzero[group][lane][row] && $urandom_range(0, 1) == 1)
            stim_code[group][lane][row] = TOWER_CODE_W'($urandom);
        end
      end
    end
  endfunction

  // all codes against all factors, both layers
  task automatic calibration_sweep();
    int slots_per_setting;
    int settings_count;
    int rounds;
    slots_per_setting = int'(ROWS);
    settings_count = (int'(FACTORS) + slots_per_setting - 1) / slots_per_setting;
    rounds = (int'(CODES) + int'(COLS) - 1) / int'(COLS);
    for (int setting = 0; setting < settings_count; setting++) begin
      stim_settings = random_settings();
      stim_settings.geom_mask = '0;
      for (int row = 0; row < int'(ROWS); row++) begin
        stim_settings.em_factor[row] = FACTOR_W'((setting * slots_per_setting + row) % int'(FACTORS));
        stim_settings.had_factor[row] =
            FACTOR_W'((setting * slots_per_setting + row + int'(FACTORS) / 2) % int'(FACTORS));
      end
      stim_epoch = 1'(setting);
      all_good();
      for (int round = 0; round < rounds; round++) begin
        for (int group = 0; group < int'(PAYLOAD_WORDS); group++) begin
          for (int lane = 0; lane < int'(LANES); lane++) begin
            for (int row = 0; row < int'(ROWS); row++) begin
              int col;
              col = int'(LANES) * group + lane;
              set_tower(group, lane, row, (round * int'(COLS) + col) % int'(CODES),
                        (round * int'(COLS) + col + 7 * row + 128) % int'(CODES));
            end
          end
        end
        send_crossing(1);
      end
    end
  endtask

  // the second quiet level: codes 1 to 3 electrons, code 4 a quiet level, 5 and 6 electrons
  task automatic second_quiet_level();
    int row;
    int group;
    int lane;
    stim_settings = random_settings();
    stim_settings.geom_mask = '0;
    for (int index = 0; index < FULL_ROWS; index++) begin
      stim_settings.em_factor[index]  = 10'd1023;
      stim_settings.had_factor[index] = 10'd1023;
    end
    stim_settings.class_electron = 6'b110111;
    stim_settings.class_threshold[0] = 12'd10;
    stim_settings.class_threshold[1] = 12'd20;
    stim_settings.class_threshold[2] = 12'd25;
    stim_settings.class_threshold[3] = 12'd30;
    stim_settings.class_threshold[4] = 12'd40;
    stim_settings.class_threshold[5] = 12'd60;
    stim_settings.quiet_bound = 12'd8;
    for (int edge_index = 0; edge_index < BAND_EDGES; edge_index++)
      stim_settings.band_edge[edge_index] = 12'd4000;
    stim_settings.ratio_cut = {BANDS{8'd64}};
    stim_epoch = !last_epoch;
    all_good();
    for (int group_index = 0; group_index < int'(PAYLOAD_WORDS); group_index++)
      for (int lane_index = 0; lane_index < int'(LANES); lane_index++)
        for (int row_index = 0; row_index < int'(ROWS); row_index++)
          set_tower(group_index, lane_index, row_index, 0, 0);

    // with k = 1023 a code below 0x40 gives ET = E
    row   = int'(HALO);
    group = int'(HALO) / int'(LANES);
    lane  = int'(HALO) % int'(LANES);
    set_tower(group, lane, row, 'h2D, 0);  // EM 45: plane-5 electron
    set_tower(group, lane, row + 1, 'h02, 'h14);  // EM 2, HAD 20: low hadronic neighbour
    set_tower(group, lane, row + 2, 'h23, 'h01);  // EM 35: between quiet level 30 and electron 40
    set_tower(group, lane, row + 3, 'h05, 'h19);  // EM 5, HAD 25: sum 30 is not below T4
    check_hand_class(row, 'h2D, 0, 5);
    check_hand_class(row + 1, 'h02, 'h14, 4);
    check_hand_class(row + 2, 'h23, 'h01, 3);
    check_hand_class(row + 3, 'h05, 'h19, 7);
    send_crossing(1);
  endtask

  // the reference must agree with classes worked out by hand from the five steps
  function automatic void check_hand_class(input int row, input int em_code, input int had_code,
                                           input int want);
    bit saturated;
    int got;
    got = class_of(stim_settings, layer_et(em_code, 1023, saturated),
                   layer_et(had_code, 1023, saturated));
    if (got != want) begin
      errors++;
      $display("reference gives class %0d for row %0d, worked example gives %0d", got, row, want);
    end
  endfunction

  // equality corners: settings drawn from ETs that the codes can reach
  int em_code_of [4096];
  int had_code_of[4096];

  task automatic corner_crossing();
    int em_factor;
    int had_factor;
    int em_et_of[CODES];
    int had_et_of[CODES];
    bit saturated;
    stim_settings = random_settings();
    em_factor = random_factor();
    had_factor = random_factor();
    for (int row = 0; row < FULL_ROWS; row++) begin
      stim_settings.em_factor[row]  = FACTOR_W'(em_factor);
      stim_settings.had_factor[row] = FACTOR_W'(had_factor);
    end
    for (int et = 0; et < 4096; et++) begin
      em_code_of[et]  = -1;
      had_code_of[et] = -1;
    end
    for (int code = 0; code < int'(CODES); code++) begin
      em_et_of[code]  = layer_et(code, em_factor, saturated);
      had_et_of[code] = layer_et(code, had_factor, saturated);
      if (em_code_of[em_et_of[code]] < 0 || $urandom_range(0, 1) == 1)
        em_code_of[em_et_of[code]] = code;
      if (had_code_of[had_et_of[code]] < 0 || $urandom_range(0, 1) == 1)
        had_code_of[had_et_of[code]] = code;
    end
    for (int edge_index = 0; edge_index < BAND_EDGES; edge_index++)
      stim_settings.band_edge[edge_index] = ET_W'(em_et_of[$urandom_range(1, 200)]);
    for (int code_index = 0; code_index < CLASS_CODES; code_index++) begin
      if (stim_settings.class_electron[code_index])
        stim_settings.class_threshold[code_index] = ET_W'(em_et_of[$urandom_range(0, 160)]);
      else
        stim_settings.class_threshold[code_index] = ET_W'(em_et_of[$urandom_range(
            0, 160
        )] + had_et_of[$urandom_range(
            0, 160
        )]);
    end
    stim_settings.quiet_bound =
        ET_W'(em_et_of[$urandom_range(0, 80)] + had_et_of[$urandom_range(0, 80)]);
    stim_epoch = !last_epoch;
    random_status();

    for (int group = 0; group < int'(PAYLOAD_WORDS); group++) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        for (int row = 0; row < int'(ROWS); row++) begin
          int em_code;
          int had_code;
          int target;
          int code_index;
          em_code  = random_code();
          had_code = random_code();
          case ($urandom_range(
              0, 6
          ))
            0: begin
              target = int'(stim_settings.band_edge[$urandom_range(0, BAND_EDGES-1)]);
              if (em_code_of[target] >= 0) em_code = em_code_of[target];
              had_code = $urandom_range(0, 40);
            end
            1, 2: begin
              // HAD * 256 against EM * R_b, on the cut or just above it
              em_code = $urandom_range(1, 254);
              target = em_et_of[em_code] *
                  int'(stim_settings.ratio_cut[band_of(stim_settings, em_et_of[em_code])]);
              if (target % 256 == 0 && target / 256 < 4096 && had_code_of[target / 256] >= 0 &&
                  $urandom_range(
                      0, 1
                  ) == 0)
                had_code = had_code_of[target/256];
              else if (target / 256 + 1 < 4096 && had_code_of[target/256+1] >= 0)
                had_code = had_code_of[target/256+1];
            end
            3: begin
              code_index = $urandom_range(0, CLASS_CODES - 1);
              target = int'(stim_settings.class_threshold[code_index]);
              if (target < 4096 && em_code_of[target] >= 0) em_code = em_code_of[target];
              had_code = $urandom_range(0, 2) == 0 ? random_code() : 0;
            end
            4, 5: begin
              // sum on the quiet bound or on a quiet-mode threshold
              code_index = $urandom_range(0, CLASS_CODES - 1);
              target = ($urandom_range(0, 1) == 0) ? int'(stim_settings.quiet_bound) :
                  int'(stim_settings.class_threshold[code_index]) - $urandom_range(0, 1);
              em_code = $urandom_range(0, 120);
              if (target - em_et_of[em_code] >= 0 && target - em_et_of[em_code] < 4096 &&
                  had_code_of[target - em_et_of[em_code]] >= 0)
                had_code = had_code_of[target-em_et_of[em_code]];
            end
            default: ;
          endcase
          set_tower(group, lane, row, em_code, had_code);
        end
      end
    end
    send_crossing($urandom_range(0, 3) == 0 ? 0 : 1);
  endtask

  task automatic random_crossing();
    stim_settings = ($urandom_range(0, 2) == 0) ? bank_shadow[!last_epoch] : random_settings();
    stim_epoch = !last_epoch;
    if ($urandom_range(0, 9) == 0) stim_epoch = last_epoch;
    random_status();
    random_towers(1'b1);

    // now and then a reset while beats are in flight
    if ($urandom_range(0, 24) == 0 && reset_start < int'(cycle)) begin
      reset_start  = int'(cycle) + $urandom_range(2, 12);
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
    drive_idle();
    idle_cycles(8);

    calibration_sweep();
    $display("calibration sweep done, %0d crossings", crossing_count);
    second_quiet_level();
    for (int index = 0; index < int'(CORNER_CROSSINGS); index++) corner_crossing();
    $display("coder corners done, %0d crossings", crossing_count);
    for (int index = 0; index < int'(RANDOM_CROSSINGS); index++) random_crossing();
    $display("random traffic done, %0d crossings, %0d reset pulses", crossing_count, reset_pulses);
    idle_cycles(2 * LATENCY + 2);

    if (expected_queue.size() != 0) begin
      errors++;
      $display("%0d beats still expected at the end", expected_queue.size());
    end
    report_coverage();

    $display("%0d beats checked, %0d errors", beats_checked, errors);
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
    int unsigned missing_pairs;
    missing_pairs = 0;
    for (int layer = 0; layer < 2; layer++)
      for (int code = 0; code < int'(CODES); code++)
        for (int factor = 0; factor < int'(FACTORS); factor++)
          if (!pair_seen[layer][code][factor]) missing_pairs++;
    $display("coverage:");
    require("code and factor pairs, both layers (all)",
            missing_pairs == 0 ? 2 * CODES * FACTORS : 0);
    require("towers with EM on a band edge", hits_band_edge);
    require("  where the edge decides the ratio cut", hits_edge_decisive);
    require("towers with HAD * 256 == EM * R_b", hits_ratio_equal);
    require("  with an electron threshold reached", hits_ratio_decisive);
    require("towers with HAD * 256 just above EM * R_b", hits_ratio_above);
    require("towers with EM on an electron threshold", hits_electron_equal);
    require("  classed by that code", hits_electron_decisive);
    require("towers with EM + HAD on the quiet bound", hits_bound_equal);
    require("  classed as neither electron nor 0", hits_bound_decisive);
    require("towers with EM + HAD on a quiet-mode threshold", hits_quiet_equal);
    require("towers classed by a quiet-mode code", hits_quiet_class);
    for (int tower_class = 0; tower_class < 8; tower_class++)
      require($sformatf("towers of class %0d from the coder", tower_class),
              hits_class[tower_class]);
    require("towers with a 0xFF layer", hits_code_ff);
    require("towers with a layer code 0xC0 to 0xFE", hits_code_high);
    require("bad-link towers with energy", hits_bad_energy);
    require("bad-link towers in a masked group", hits_bad_geom);
    require("masked-link towers with a nonzero code", hits_masked_energy);
    require("geometry-masked towers with EM energy", hits_geom_energy);
    require("crossings of two epochs in flight together", hits_epoch_overlap);
    require("beats lost to a reset in flight", hits_reset_in_flight);
    require("beats presented in the first cycle after reset", hits_first_after_reset);
  endtask

endmodule
