module il_mon_rate
  import il_pkg::*;
#(
    parameter  int unsigned REGION_ROWS = FULL_CORE / 2,
    parameter  int unsigned PLANES      = FULL_PLANES,
    localparam int unsigned INDEX_W     = 4
) (
    input  logic                                       clk,
    input  logic                                       rst,
    input  logic                                       release_valid,
    input  logic                                       release_parity,
    input  logic                                       region_parity,
    input  logic                                       jet_parity,
    input  logic                                       region_valid,
    input  logic [REGION_INDEX_W-1:0]                  region_col,
    input  logic [        PLANES-1:0][REGION_ROWS-1:0] region_flag,
    input  logic                                       region_selfcheck,
    input  logic                                       jet_valid,
    input  logic [   JET_INDEX_W-1:0]                  jet_col,
    input  logic [   REGION_ROWS-1:0]                  is_jet,
    input  logic                                       rate_write,
    input  logic                                       selfcheck_write,
    input  logic [       INDEX_W-1:0]                  word,
    input  logic [   FULL_PLANES-1:0]                  status_clear,
    output logic [    APB_DATA_W-1:0]                  rate_read_data,
    output logic [    APB_DATA_W-1:0]                  selfcheck_read_data,
    output logic                                       selfcheck_event
);

  localparam int unsigned REGION_COLS = REGION_ROWS;
  localparam int unsigned COLUMN_COUNT_W = $clog2(REGION_ROWS + 1);
  localparam int unsigned CROSSING_COUNT_W = $clog2(REGION_ROWS * REGION_COLS + 1);
  // release at t(N) + 20 to the count at t(N) + 41
  localparam int unsigned COMMIT_DELAY = 21;
  localparam logic [INDEX_W-1:0] WORD_JET_RATE = INDEX_W'((int'(REG_JET_RATE) - int'(REG_EG_RATE_BASE)) / 4);
  localparam logic [INDEX_W-1:0] WORD_SELFCHECK_STATUS = '0;
  localparam logic [INDEX_W-1:0] WORD_SELFCHECK_COUNT = INDEX_W'(1);

  function automatic logic [COLUMN_COUNT_W-1:0] count_ones(input logic [REGION_ROWS-1:0] flags);
    logic [COLUMN_COUNT_W-1:0] total;
    total = '0;
    for (int row = 0; row < REGION_ROWS; row++) begin
      total = total + COLUMN_COUNT_W'(flags[row]);
    end
    return total;
  endfunction

  localparam int unsigned PARITIES = 2;

  logic [PARITIES-1:0][PLANES-1:0][CROSSING_COUNT_W-1:0] eg_total;
  logic [PARITIES-1:0][CROSSING_COUNT_W-1:0] jet_total;
  logic [PARITIES-1:0][PLANES-1:0] mismatch;
  logic [PARITIES-1:0] selfcheck_crossing;
  logic [PLANES-1:0] column_mismatch;
  logic [COMMIT_DELAY-1:0] commit_line;
  logic [COMMIT_DELAY-1:0] parity_line;
  logic line_shift;
  logic commit;
  logic commit_parity;
  logic [PLANES-1:0] mismatch_set;
  logic [FULL_PLANES-1:0] selfcheck_status;
  logic [FULL_PLANES-1:0] selfcheck_clear;
  logic [PLANES-1:0][MON_COUNT_W-1:0] eg_rate;
  logic [MON_COUNT_W-1:0] jet_rate;
  logic [MON_COUNT_W-1:0] selfcheck_count;

  // Totals are kept per slot parity, because the regions of a crossing can
  // still arrive while those of the next one start.
  always_comb begin
    column_mismatch = '0;
    for (int plane = 1; plane < PLANES; plane++) begin
      column_mismatch[plane] = region_flag[plane] != region_flag[0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      eg_total <= '0;
      mismatch <= '0;
      selfcheck_crossing <= '0;
    end else if (region_valid) begin
      for (int plane = 0; plane < PLANES; plane++) begin
        eg_total[region_parity][plane] <=
            (region_col == '0 ? '0 : eg_total[region_parity][plane])
            + CROSSING_COUNT_W'(count_ones(region_flag[plane]));
      end
      mismatch[region_parity] <= (region_col == '0 ? '0 : mismatch[region_parity])
          | column_mismatch;
      selfcheck_crossing[region_parity] <= region_selfcheck;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      jet_total <= '0;
    end else if (jet_valid) begin
      jet_total[jet_parity] <= (jet_col == '0 ? '0 : jet_total[jet_parity])
          + CROSSING_COUNT_W'(count_ones(is_jet));
    end
  end

  // every crossing is counted at t(N) + 41, after its last region and jet column
  assign line_shift = release_valid || commit_line != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      commit_line <= '0;
      parity_line <= '0;
    end else if (line_shift) begin
      commit_line <= {commit_line[COMMIT_DELAY-2:0], release_valid};
      parity_line <= {parity_line[COMMIT_DELAY-2:0], release_parity};
    end
  end

  assign commit = commit_line[COMMIT_DELAY-1];
  assign commit_parity = parity_line[COMMIT_DELAY-1];

  // rate counters
  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
    il_mon_counter #(
        .STEP_W(CROSSING_COUNT_W)
    ) u_eg_rate (
        .clk  (clk),
        .rst  (rst),
        .clear(rate_write && word == INDEX_W'(plane)),
        .step (commit ? eg_total[commit_parity][plane] : '0),
        .count(eg_rate[plane])
    );
  end

  il_mon_counter #(
      .STEP_W(CROSSING_COUNT_W)
  ) u_jet_rate (
      .clk  (clk),
      .rst  (rst),
      .clear(rate_write && word == WORD_JET_RATE),
      .step (commit ? jet_total[commit_parity] : '0),
      .count(jet_rate)
  );

  // self-check against plane 1, which never differs from itself
  assign mismatch_set = (commit && selfcheck_crossing[commit_parity]) ?
      mismatch[commit_parity] : '0;
  assign selfcheck_event = mismatch_set != '0;

  always_comb begin
    selfcheck_clear = '0;
    if (selfcheck_write && word == WORD_SELFCHECK_STATUS) begin
      selfcheck_clear = status_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      selfcheck_status <= '0;
    end else if (selfcheck_write || selfcheck_event) begin
      selfcheck_status <= (selfcheck_status & ~selfcheck_clear) | FULL_PLANES'(mismatch_set);
    end
  end

  il_mon_counter u_selfcheck_count (
      .clk  (clk),
      .rst  (rst),
      .clear(selfcheck_write && word == WORD_SELFCHECK_COUNT),
      .step (selfcheck_event),
      .count(selfcheck_count)
  );

  // register read
  always_comb begin
    rate_read_data = '0;
    for (int plane = 0; plane < PLANES; plane++) begin
      if (word == INDEX_W'(plane)) begin
        rate_read_data = eg_rate[plane];
      end
    end
    if (word == WORD_JET_RATE) begin
      rate_read_data = jet_rate;
    end
  end

  always_comb begin
    selfcheck_read_data = '0;
    if (word == WORD_SELFCHECK_STATUS) begin
      selfcheck_read_data[FULL_PLANES-1:0] = selfcheck_status;
    end else if (word == WORD_SELFCHECK_COUNT) begin
      selfcheck_read_data = selfcheck_count;
    end
  end

endmodule
