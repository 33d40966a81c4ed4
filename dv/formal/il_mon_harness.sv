module il_mon_harness
  import il_pkg::*;
#(
    parameter  int unsigned ROWS   = 6,
    parameter  int unsigned COLS   = 6,
    parameter  int unsigned HALO   = 2,
    parameter  int unsigned PLANES = 2,
    localparam int unsigned LINKS  = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD,
    localparam int unsigned CORE   = ROWS - 2 * HALO
) (
    input logic                                                              clk,
    input logic                                                              rst,
    input logic                                                              slot_begin,
    input logic                                                              slot_stop,
    input logic                                                              fast_test_pulse,
    input logic                                                              crossing_valid,
    input tag_t                                                              tag,
    input cfg_t         [                 1:0]                               bank,
    input logic                                                              release_start,
    input tag_t                                                              column_tag,
    input logic         [COLUMNS_PER_WORD-1:0][  ROWS-1:0][TOWER_CODE_W-1:0] column_code,
    input logic         [COLUMNS_PER_WORD-1:0][  ROWS-1:0]                   column_nonzero,
    input link_status_e [           LINKS-1:0]                               column_status,
    input logic         [           LINKS-1:0][SKEW_W-1:0]                   column_skew,
    input tag_t                                                              region_tag,
    input logic                                                              region_valid,
    input logic         [  REGION_INDEX_W-1:0]                               region_col,
    input logic         [          PLANES-1:0][CORE/2-1:0]                   region_flag,
    input tag_t                                                              jet_tag,
    input logic                                                              jet_valid,
    input logic         [     JET_INDEX_W-1:0]                               jet_col,
    input logic         [          CORE/2-1:0]                               is_jet,
    input logic                                                              inject_read,
    input logic         [    WORD_INDEX_W-1:0]                               inject_row,
    input logic         [           LINKS-1:0][WORD_W-1:0]                   link_data,
    input logic         [       OUT_LINKS-1:0][WORD_W-1:0]                   obj_data,
    input logic                                                              request,
    input logic                                                              write,
    input logic         [      APB_ADDR_W-1:0]                               address,
    input logic         [      APB_DATA_W-1:0]                               write_data,
    input logic         [    APB_DATA_W/8-1:0]                               strobe
);

  localparam int unsigned GROUPS = (COLS + COLUMNS_PER_WORD - 1) / COLUMNS_PER_WORD;
  localparam int unsigned GAP_W = $clog2(PHASES + 1);

  logic first = 1'b1;

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_reg_if bus ();
  il_col_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) column ();
  il_skew_if #(.LINKS(LINKS)) link_skew ();
  il_eg_if #(
      .REGION_ROWS(CORE / 2),
      .PLANES     (PLANES)
  ) region ();
  il_jet_if #(.JET_ROWS(CORE / 2)) jet ();
  il_inject_if #(.LINKS(LINKS)) inject ();

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (rst);
    end
  end

  // slot timing as il_ctl gives it, started and stopped at will
  logic               running_q = 1'b0;
  logic [PHASE_W-1:0] phase_q = '0;
  logic               running;

  assign running = running_q || slot_begin;

  always_ff @(posedge clk) begin
    if (rst) begin
      running_q <= 1'b0;
      phase_q   <= '0;
    end else begin
      running_q <= running && !(slot_stop && phase_q == PHASE_W'(PHASES - 1));
      phase_q   <= running && phase_q != PHASE_W'(PHASES - 1) ? phase_q + 1'b1 : '0;
    end
  end

  assign slot.running = running;
  assign slot.phase = phase_q;
  assign slot.slot_start = running && phase_q == '0;
  assign slot.tag = '{
          valid: running && crossing_valid,
          bcid: tag.bcid,
          slot: tag.slot,
          epoch: tag.epoch
      };
  assign slot.crossing_zero = 1'b0;
  assign slot.resync = 1'b0;
  assign slot.accept = 1'b0;
  assign slot.test_pulse = running && phase_q == '0 && fast_test_pulse;
  assign slot.commit = 1'b0;
  assign cfg.bank = bank;

  // A release sends the column groups of the build on consecutive cycles, and
  // the next one comes at least a slot later.
  logic [GAP_W-1:0] since_release = GAP_W'(PHASES);
  logic             releasing;

  assign releasing = release_start && since_release >= GAP_W'(PHASES) && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      since_release <= GAP_W'(PHASES);
    end else if (releasing) begin
      since_release <= GAP_W'(1);
    end else if (since_release < GAP_W'(PHASES)) begin
      since_release <= since_release + 1'b1;
    end
  end

  assign column.tag = column_tag;
  assign column.valid = releasing || since_release < GAP_W'(GROUPS);
  assign column.group = releasing ? '0 : WORD_INDEX_W'(since_release);
  assign column.code = column_code;
  assign column.nonzero = column_nonzero;
  assign column.status = column_status;
  assign link_skew.skew = column_skew;

  assign region.tag = region_tag;
  assign region.valid = region_valid;
  assign region.region_col = region_col;
  assign region.code = '0;
  assign region.cluster_et = '0;
  assign region.saturated = '0;
  assign region.quiet = '0;
  assign region.plane_flag = region_flag;
  assign jet.tag = jet_tag;
  assign jet.valid = jet_valid;
  assign jet.jet_col = jet_col;
  assign jet.is_jet = is_jet;
  assign jet.et = '0;
  assign jet.saturated = '0;
  assign inject.read = inject_read;
  assign inject.row = inject_row;

  // The control unit holds a request with its address, direction, data and
  // strobes until ready, drops it in the completion cycle after ready, and
  // never requests in reset.
  logic                    request_q = 1'b0;
  logic                    ready_q = 1'b0;
  logic                    write_q;
  logic [  APB_ADDR_W-1:0] address_q;
  logic [  APB_DATA_W-1:0] data_q;
  logic [APB_DATA_W/8-1:0] strobe_q;

  always_ff @(posedge clk) begin
    request_q <= request && !rst;
    ready_q <= bus.ready;
    write_q <= write;
    address_q <= address;
    data_q <= write_data;
    strobe_q <= strobe;
  end

  always_comb begin
    if (rst || (request_q && ready_q)) begin
      assume (!request);
    end else if (request_q) begin
      assume (request && write == write_q && address == address_q && write_data == data_q
              && strobe == strobe_q);
    end
  end

  assign bus.request = request;
  assign bus.write = write;
  assign bus.address = address;
  assign bus.write_data = write_data;
  assign bus.strobe = strobe;

  /* verilator lint_off PINCONNECTEMPTY */
  il_mon #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .HALO  (HALO),
      .PLANES(PLANES)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .link_data(link_data),
      .obj_data (obj_data),
      .slot     (slot.unit),
      .cfg      (cfg.unit),
      .column   (column.sink),
      .link_skew(link_skew.sink),
      .region   (region.sink),
      .jet      (jet.sink),
      .inject   (inject.pattern_source),
      .bus      (bus.target)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
