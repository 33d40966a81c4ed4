`timescale 1ns / 1ps

module tb_gate_unit;
  import il_pkg::*;

  localparam int unsigned ROWS = FULL_ROWS;
  localparam int unsigned COLUMNS = COLUMNS_PER_WORD;
  localparam int unsigned REGION_ROWS = FULL_CORE / 2;
  localparam int unsigned PRINTS = 10;

  int unsigned seed = 1;
  int unsigned reset_cycles = 8;
  int unsigned crossings = 200;

  logic clk = 1'b0;
  logic rst;
  cfg_t [1:0] bank;
  tag_t tower_tag;
  logic tower_valid;
  logic [WORD_INDEX_W-1:0] tower_group;
  // flat vectors, because Icarus does not write packed arrays at a variable index
  logic [COLUMNS*ROWS*CLASS_W-1:0] eg_class;
  logic [COLUMNS*ROWS*ET_W-1:0] eg_et;
  logic [COLUMNS*ROWS-1:0] eg_saturated;
  logic [COLUMNS*ROWS-1:0] eg_nonzero;
  logic [COLUMNS*ROWS*TOWER_ET_W-1:0] tower_et;
  logic [COLUMNS*ROWS-1:0] tower_saturated;
  logic [COLUMNS*ROWS-1:0] tower_nonzero;
  logic [COLUMNS-1:0] column_eg_quiet;
  logic [COLUMNS-1:0] column_et_zero;
  logic [FULL_LINKS-1:0] link_bad;

  tag_t region_tag;
  logic region_valid;
  logic [REGION_INDEX_W-1:0] region_col;
  logic [REGION_ROWS-1:0][REGION_CODE_W-1:0] region_code;
  logic [REGION_ROWS-1:0][CLUSTER_ET_W-1:0] region_et;
  logic [REGION_ROWS-1:0] region_saturated;
  logic [REGION_ROWS-1:0] region_quiet;
  logic [FULL_PLANES-1:0][REGION_ROWS-1:0] region_flag;

  tag_t jet_tag;
  logic jet_valid;
  logic [JET_INDEX_W-1:0] jet_col;
  logic [REGION_ROWS-1:0] jet_is_jet;
  logic [REGION_ROWS*WINDOW_ET_W-1:0] jet_et;
  logic [REGION_ROWS-1:0] jet_saturated;

  always #1.39 clk = ~clk;

  il_eg_find u_eg_find (
      .clk                    (clk),
      .rst                    (rst),
      .\cfg.bank              (bank),
      .\tower.tag             (tower_tag),
      .\tower.valid           (tower_valid),
      .\tower.group           (tower_group),
      .\tower.eg_class        (eg_class),
      .\tower.eg_et           (eg_et),
      .\tower.eg_saturated    (eg_saturated),
      .\tower.eg_nonzero      (eg_nonzero),
      .\tower.tower_et        (tower_et),
      .\tower.tower_saturated (tower_saturated),
      .\tower.tower_nonzero   (tower_nonzero),
      .\tower.column_eg_quiet (column_eg_quiet),
      .\tower.column_et_zero  (column_et_zero),
      .\tower.link_bad        (link_bad),
      .\region.tag            (region_tag),
      .\region.valid          (region_valid),
      .\region.region_col     (region_col),
      .\region.code           (region_code),
      .\region.cluster_et     (region_et),
      .\region.saturated      (region_saturated),
      .\region.quiet          (region_quiet),
      .\region.plane_flag     (region_flag)
  );

  il_jet_find u_jet_find (
      .clk                    (clk),
      .rst                    (rst),
      .\cfg.bank              (bank),
      .\tower.tag             (tower_tag),
      .\tower.valid           (tower_valid),
      .\tower.group           (tower_group),
      .\tower.eg_class        (eg_class),
      .\tower.eg_et           (eg_et),
      .\tower.eg_saturated    (eg_saturated),
      .\tower.eg_nonzero      (eg_nonzero),
      .\tower.tower_et        (tower_et),
      .\tower.tower_saturated (tower_saturated),
      .\tower.tower_nonzero   (tower_nonzero),
      .\tower.column_eg_quiet (column_eg_quiet),
      .\tower.column_et_zero  (column_et_zero),
      .\tower.link_bad        (link_bad),
      .\jet.tag               (jet_tag),
      .\jet.valid             (jet_valid),
      .\jet.jet_col           (jet_col),
      .\jet.is_jet            (jet_is_jet),
      .\jet.et                (jet_et),
      .\jet.saturated         (jet_saturated)
  );

  // random settings, with low thresholds and seeds so that candidates and jets occur
  task automatic pick_settings();
    for (int index = 0; index < 2; index++) begin
      cfg_t settings;
      logic [CLASS_CODES*ET_W-1:0] thresholds;
      for (int code = 0; code < CLASS_CODES; code++) begin
        thresholds[code*ET_W+:ET_W] = ET_W'($urandom_range(400, 0));
      end
      settings = '0;
      settings.class_threshold = thresholds;
      settings.class_electron = CLASS_CODES'($urandom);
      settings.plane_enable = FULL_PLANES'($urandom);
      settings.selfcheck = $urandom_range(3, 0) == 0;
      settings.selfcheck_threshold = CLASS_W'($urandom_range(6, 1));
      settings.jet_seed = SUPER_ET_W'($urandom_range(600, 0));
      if (index == 0) bank[0] = settings;
      else bank[1] = settings;
    end
  endtask

  // every data input is X outside a beat, which is stricter than the held values of il_twr_cal
  task automatic clear_beat();
    tower_tag = 'x;
    tower_group = 'x;
    eg_class = 'x;
    eg_et = 'x;
    eg_saturated = 'x;
    eg_nonzero = 'x;
    tower_et = 'x;
    tower_saturated = 'x;
    tower_nonzero = 'x;
    column_eg_quiet = 'x;
    column_et_zero = 'x;
    link_bad = 'x;
  endtask

  task automatic make_beat(tag_t tag, int unsigned group);
    tower_tag = tag;
    tower_group = WORD_INDEX_W'(group);
    link_bad = '0;
    for (int column = 0; column < COLUMNS; column++) begin
      bit empty;
      empty = $urandom_range(3, 0) == 0;
      for (int row = 0; row < ROWS; row++) begin
        int unsigned energy;
        int unsigned sum;
        int unsigned index;
        index  = column * ROWS + row;
        energy = empty || $urandom_range(2, 0) == 0 ? 0 : $urandom_range(ET_SATURATED, 1);
        if ($urandom_range(40, 0) == 0 && !empty) energy = ET_SATURATED;
        sum = energy == 0 ? 0 : energy + $urandom_range(300, 0);
        eg_class[index*CLASS_W+:CLASS_W] = energy == 0 ? CLASS_QUIET :
            CLASS_W'($urandom_range(7, 1));
        eg_et[index*ET_W+:ET_W] = ET_W'(energy);
        eg_nonzero[index] = energy != 0;
        eg_saturated[index] = energy == ET_SATURATED;
        tower_et[index*TOWER_ET_W+:TOWER_ET_W] = TOWER_ET_W'(sum);
        tower_nonzero[index] = sum != 0;
        tower_saturated[index] = energy == ET_SATURATED;
      end
      column_eg_quiet[column] = eg_class[column*ROWS*CLASS_W+:ROWS*CLASS_W] == '0;
      column_et_zero[column]  = tower_et[column*ROWS*TOWER_ET_W+:ROWS*TOWER_ET_W] == '0;
    end
  endtask

  // checks from the first cycle whose outputs follow a sampled reset
  int unsigned cycle = 0;
  int unsigned checked = 0;
  int unsigned control_x = 0;
  int unsigned data_x = 0;
  int unsigned region_beats = 0;
  int unsigned jet_beats = 0;
  int unsigned jets = 0;
  int unsigned prints = 0;
  bit armed = 1'b0;

  always @(negedge clk) begin
    bit control_bad;
    bit data_bad;
    if (armed) begin
      checked++;
      control_bad = $isunknown(region_valid) || $isunknown(jet_valid);
      data_bad = 1'b0;
      if (region_valid === 1'b1) begin
        region_beats++;
        // Icarus 13 gives 1 for $isunknown of a concatenation holding a packed struct, so every
        // field is checked alone
        if ($isunknown(region_tag) || $isunknown(region_col) || $isunknown(region_code) ||
            $isunknown(region_et) || $isunknown(region_saturated) || $isunknown(region_quiet) ||
            $isunknown(region_flag)) begin
          data_bad = 1'b1;
          if (prints < PRINTS) begin
            $display("cycle %0d: region column %0d code %h et %h saturated %b quiet %b", cycle,
                     region_col, region_code, region_et, region_saturated, region_quiet);
            prints++;
          end
        end
      end
      if (jet_valid === 1'b1) begin
        jet_beats++;
        if ($isunknown(jet_tag) || $isunknown(jet_col) || $isunknown(jet_is_jet)) data_bad = 1'b1;
        for (int row = 0; row < REGION_ROWS; row++) begin
          if (jet_is_jet[row] === 1'b1) begin
            jets++;
            if ($isunknown(jet_et[row*WINDOW_ET_W+:WINDOW_ET_W]) ||
                $isunknown(jet_saturated[row])) begin
              data_bad = 1'b1;
            end
          end
        end
        if (data_bad && prints < PRINTS) begin
          $display("cycle %0d: jet column %0d is_jet %b et %h", cycle, jet_col, jet_is_jet, jet_et);
          prints++;
        end
      end
      if (control_bad) begin
        control_x++;
        if (prints < PRINTS) begin
          $display("cycle %0d: region valid %b, jet valid %b", cycle, region_valid, jet_valid);
          prints++;
        end
      end
      if (data_bad) data_x++;
    end
  end

  initial begin
    tag_t tag;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("reset=%d", reset_cycles));
    void'($value$plusargs("crossings=%d", crossings));
    void'($urandom(seed));
    pick_settings();
    clear_beat();
    rst = 1'b1;
    tower_valid = 1'bx;

    // reset, the upstream valid is unknown until the first edge
    for (int index = 0; index < reset_cycles; index++) begin
      @(posedge clk);
      #0.5;
      tower_valid = 1'b0;
      cycle++;
      armed = 1'b1;
    end
    rst = 1'b0;

    // crossings of eight beats in one nine-cycle slot, with an empty slot now and then
    tag = '0;
    for (int crossing = 0; crossing < crossings; crossing++) begin
      tag.valid = 1'b1;
      tag.bcid = BCID_W'(crossing);
      tag.slot = SLOT_INDEX_W'(crossing);
      tag.epoch = $urandom_range(1, 0);
      for (int group = 0; group < PAYLOAD_WORDS; group++) begin
        make_beat(tag, group);
        tower_valid = 1'b1;
        @(posedge clk);
        #0.5;
        cycle++;
      end
      clear_beat();
      tower_valid = 1'b0;
      repeat ($urandom_range(4, 0) == 0 ? 1 + PHASES : 1) begin
        @(posedge clk);
        #0.5;
        cycle++;
      end
    end
    repeat (40) begin
      @(posedge clk);
      #0.5;
      cycle++;
    end

    $display("gate unit: %0d cycles checked, %0d region beats, %0d jet beats, %0d jets", checked,
             region_beats, jet_beats, jets);
    $display("gate unit: control outputs unknown in %0d cycles, data unknown under valid in %0d",
             control_x, data_x);
    if (control_x == 0 && data_x == 0 && region_beats > 0 && jet_beats > 0 && jets > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
