module il_ro_buf_load
  import il_pkg::*;
  import il_ro_buf_pkg::*;
#(
    parameter int unsigned TOWERS = 256,
    parameter int unsigned DERAND_EVENTS = 16,
    localparam int unsigned ROW_TOWERS = TOWERS / PIPE_ROWS,
    localparam int unsigned ROW_W = ROW_TOWERS * TOWER_CODE_W,
    localparam int unsigned DERAND_ADDR_W = $clog2(4 * DERAND_EVENTS * PIPE_ROWS),
    localparam int unsigned GROUP = (TOWERS > 16) ? 16 : TOWERS,
    localparam int unsigned GROUPS = TOWERS / GROUP,
    localparam int unsigned LOCAL_W = $clog2(GROUP),
    localparam int unsigned GROUP_COUNT_W = LOCAL_W + 1,
    localparam int unsigned STORED_W = $clog2(4 * DERAND_EVENTS + 2)
) (
    input  logic                                       clk,
    input  logic                                       rst,
    input  logic                                       copied,
    output logic                                       read_request,
    output logic [DERAND_ADDR_W-1:0]                   read_address,
    input  logic                                       read_grant,
    input  logic                                       read_valid,
    input  logic [        ROW_W-1:0]                   read_codes,
    input  logic [   SIDE_ROW_W-1:0]                   read_side,
    input  logic                                       take,
    output logic                                       ready,
    output logic [     STORED_W-1:0]                   stored,
    output logic [       TOWERS-1:0][TOWER_CODE_W-1:0] code,
    output logic [       TOWERS-1:0][     LOCAL_W-1:0] local_rank,
    output logic [       GROUPS-1:0][      RANK_W-1:0] group_base,
    output logic [      COUNT_W-1:0]                   total,
    output logic [       SIDE_W-1:0]                   side
);

  localparam int unsigned CAPACITY = 4 * DERAND_EVENTS;
  localparam int unsigned AVAILABLE_W = $clog2(CAPACITY + 1);
  localparam int unsigned ROW_INDEX_W = $clog2(PIPE_ROWS);
  localparam int unsigned CROSSING_W = DERAND_ADDR_W - ROW_INDEX_W;
  localparam logic [ROW_INDEX_W-1:0] LAST_ROW = ROW_INDEX_W'(PIPE_ROWS - 1);

  typedef enum logic [2:0] {
    EMPTY,
    FETCH,
    ARRIVE,
    COUNT,
    PREFIX,
    FULL
  } state_e;

  state_e state;
  logic [AVAILABLE_W-1:0] available;
  logic [CROSSING_W-1:0] crossing;
  logic [ROW_INDEX_W-1:0] row;
  logic [ROW_INDEX_W-1:0] read_row;
  logic [TOWERS-1:0] nonzero;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;
  logic [GROUPS-1:0][LOCAL_W-1:0] local_next[GROUP];
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_next;
  logic [GROUPS-1:0][RANK_W-1:0] group_base_next;
  logic [COUNT_W-1:0] total_next;
  logic start;

  // crossings copied and not yet fetched, the next fetch starts as the buffer is taken
  assign start  = (state == EMPTY || (state == FULL && take)) && available != '0;
  assign stored = STORED_W'(available) + STORED_W'(state != EMPTY);

  always_ff @(posedge clk) begin
    if (rst) begin
      available <= '0;
    end else begin
      available <= available + AVAILABLE_W'(copied) - AVAILABLE_W'(start);
    end
  end

  // fetch, one row per granted read
  assign read_request = state == FETCH || (state == FULL && start);
  assign read_address = {crossing, row};

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= EMPTY;
      crossing <= '0;
      row <= '0;
    end else begin
      case (state)
        EMPTY: begin
          if (start) begin
            state <= FETCH;
          end
        end
        FETCH: begin
          if (read_grant) begin
            row <= row + 1'b1;
            if (row == LAST_ROW) begin
              state <= ARRIVE;
              crossing <= crossing + 1'b1;
            end
          end
        end
        ARRIVE: begin
          if (read_valid) begin
            state <= COUNT;
          end
        end
        COUNT:   state <= PREFIX;
        PREFIX:  state <= FULL;
        FULL: begin
          if (start) begin
            state <= FETCH;
            if (read_grant) begin
              row <= row + 1'b1;
            end
          end else if (take) begin
            state <= EMPTY;
          end
        end
        default: state <= EMPTY;
      endcase
    end
  end

  assign ready = state == FULL;

  always_ff @(posedge clk) begin
    if (read_grant) begin
      read_row <= row;
    end
  end

  // rows land in the buffer
  always_ff @(posedge clk) begin
    for (int index = 0; index < PIPE_ROWS; index++) begin
      if (read_valid && read_row == ROW_INDEX_W'(index)) begin
        code[ROW_TOWERS*index+:ROW_TOWERS] <= read_codes;
        side[SIDE_ROW_W*index+:SIDE_ROW_W] <= read_side;
      end
    end
  end

  for (genvar tower = 0; tower < TOWERS; tower++) begin : g_nonzero
    assign nonzero[tower] = code[tower] != '0;
  end

  // ranks within groups of 16 towers, Kogge-Stone
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP-1:0][GROUP_COUNT_W-1:0] sum;
      for (int member = 0; member < GROUP; member++) begin
        sum[member] = GROUP_COUNT_W'(nonzero[GROUP*group+member]);
      end
      for (int span = 1; span < GROUP; span = span * 2) begin
        for (int member = GROUP - 1; member >= span; member--) begin
          sum[member] = sum[member] + sum[member-span];
        end
      end
      for (int member = 0; member < GROUP; member++) begin
        local_next[member][group] = LOCAL_W'(sum[member] - GROUP_COUNT_W'(nonzero[GROUP*group+member]));
      end
      group_count_next[group] = sum[GROUP-1];
    end
  end

  always_ff @(posedge clk) begin
    if (state == COUNT) begin
      for (int group = 0; group < GROUPS; group++) begin
        for (int member = 0; member < GROUP; member++) begin
          local_rank[GROUP*group+member] <= local_next[member][group];
        end
      end
      group_count <= group_count_next;
    end
  end

  // bases of the groups
  always_comb begin
    logic [GROUPS-1:0][COUNT_W-1:0] sum;
    for (int group = 0; group < GROUPS; group++) begin
      sum[group] = COUNT_W'(group_count[group]);
    end
    for (int span = 1; span < GROUPS; span = span * 2) begin
      for (int group = GROUPS - 1; group >= span; group--) begin
        sum[group] = sum[group] + sum[group-span];
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_base_next[group] = RANK_W'(sum[group] - COUNT_W'(group_count[group]));
    end
    total_next = sum[GROUPS-1];
  end

  always_ff @(posedge clk) begin
    if (state == PREFIX) begin
      group_base <= group_base_next;
      total <= total_next;
    end
  end

endmodule
