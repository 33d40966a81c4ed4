module eg_exclusive
  import il_pkg::*;
#(
    localparam int unsigned ROWS   = 6,
    localparam int unsigned COLS   = 6,
    localparam int unsigned HALO   = 2,
    localparam int unsigned PLANES = 2
) (
    input logic                                               clk,
    input logic                                               rst,
    input logic                                               start,
    input logic                                               start_epoch,
    input logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][CLASS_W-1:0] eg_class,
    input logic [COLUMNS_PER_WORD-1:0]                        quiet_hint,
    input logic [COLUMNS_PER_WORD-1:0][ROWS-1:0][   ET_W-1:0] eg_et,
    input logic [COLUMNS_PER_WORD-1:0][ROWS-1:0]              eg_saturated,
    input cfg_t [                 1:0]                        bank_next
);

  localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD;
  localparam int unsigned CORE = ROWS - 2 * HALO;
  localparam int unsigned REGION_ROWS = CORE / 2;
  localparam int unsigned REGION_COLS = CORE / 2;
  localparam logic [WORD_INDEX_W-1:0] FINAL_GROUP = WORD_INDEX_W'(PAYLOAD_WORDS - 1);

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

  // the proof starts from reset
  logic initial_cycle = 1'b1;

  always @(posedge clk) begin
    initial_cycle <= 1'b0;
    if (initial_cycle) begin
      assume (rst);
    end
  end

  // stream: eight consecutive groups per crossing, at least one idle cycle between crossings
  logic                    streaming;
  logic [WORD_INDEX_W-1:0] group;
  logic                    epoch;

  always_ff @(posedge clk) begin
    if (rst) begin
      streaming <= 1'b0;
      group     <= '0;
    end else if (streaming) begin
      streaming <= group != FINAL_GROUP;
      group     <= group + 1'b1;
    end else if (start) begin
      streaming <= 1'b1;
      group     <= '0;
      epoch     <= start_epoch;
    end
  end

  // classes and settings are free, the flags only promise what the data shows
  always_comb begin
    tower.valid = streaming;
    tower.group = group;
    tower.tag = '{valid: 1'b1, bcid: '0, slot: '0, epoch: epoch};
    tower.eg_class = eg_class;
    tower.eg_et = eg_et;
    tower.tower_et = '0;
    tower.tower_saturated = '0;
    tower.tower_nonzero = '0;
    tower.column_et_zero = '1;
    tower.link_bad = '0;
    for (int col = 0; col < COLUMNS_PER_WORD; col++) begin
      tower.column_eg_quiet[col] = quiet_hint[col];
      for (int row = 0; row < ROWS; row++) begin
        tower.eg_saturated[col][row] = eg_saturated[col][row];
        tower.eg_nonzero[col][row]   = eg_et[col][row] != '0 || eg_saturated[col][row];
        if (eg_class[col][row] != CLASS_QUIET) begin
          tower.column_eg_quiet[col] = 1'b0;
        end
      end
    end
  end

  // a bank changes only while none of its crossings is between group 0 and the last beat
  logic [1:0][1:0] inflight;
  cfg_t [1:0] bank;

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      if (rst) begin
        inflight[index] <= '0;
      end else begin
        inflight[index] <= inflight[index] +
            2'(tower.valid && tower.group == '0 && tower.tag.epoch == index) -
            2'(region.valid && region.region_col == REGION_INDEX_W'(REGION_COLS - 1) &&
               region.tag.epoch == index);
      end
      if (inflight[index] == '0) begin
        bank[index] <= bank_next[index];
      end
    end
  end

  assign cfg.bank = bank;

  // plane exclusivity outside self-check mode
  logic exclusive;

  always_comb begin
    exclusive = 1'b1;
    for (int row = 0; row < REGION_ROWS; row++) begin
      logic [PLANES-1:0] flags;
      for (int plane = 0; plane < PLANES; plane++) begin
        flags[plane] = region.plane_flag[plane][row];
      end
      if ((flags & (flags - 1'b1)) != '0) begin
        exclusive = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && region.valid && !bank[region.tag.epoch].selfcheck) begin
      plane_exclusive : assert (exclusive);
    end
  end

  // both planes can flag a region, so the assertion is not met vacuously
  always @(posedge clk) begin
    if (!rst && region.valid && !bank[region.tag.epoch].selfcheck) begin
      first_plane_flag : cover (region.plane_flag[0] != '0);
      last_plane_flag : cover (region.plane_flag[PLANES-1] != '0);
    end
  end

endmodule
