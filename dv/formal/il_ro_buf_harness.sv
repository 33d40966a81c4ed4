module il_ro_buf_harness
  import il_pkg::*;
#(
    parameter  int unsigned ROWS          = 6,
    parameter  int unsigned COLS          = 6,
    parameter  int unsigned HALO          = 2,
    parameter  int unsigned PIPE_DEPTH    = 4,
    parameter  int unsigned DERAND_EVENTS = 4,
    localparam int unsigned LINKS         = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD
) (
    input logic                                                            clk,
    input logic                                                            rst,
    input logic                                                            running,
    input logic         [         PHASE_W-1:0]                             phase,
    input logic                                                            slot_start,
    input tag_t                                                            tag,
    input logic                                                            accept,
    input cfg_t         [                 1:0]                             bank,
    input tag_t                                                            column_tag,
    input logic                                                            column_valid,
    input logic         [    WORD_INDEX_W-1:0]                             column_group,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0][TOWER_CODE_W-1:0] column_code,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0]                   column_nonzero,
    input link_status_e [           LINKS-1:0]                             column_status,
    input logic                                                            request,
    input logic                                                            write,
    input logic         [      APB_ADDR_W-1:0]                             address,
    input logic         [      APB_DATA_W-1:0]                             write_data,
    input logic         [    APB_DATA_W/8-1:0]                             strobe,
    input logic                                                            m_axis_tready
);

  logic first = 1'b1;

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_reg_if bus ();
  il_col_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) column ();

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  // one reset at the start, since a later one only clears what is checked
  always_comb begin
    assume (rst == first);
  end

  // every input of the unit is free
  assign slot.running = running;
  assign slot.phase = phase;
  assign slot.slot_start = slot_start;
  assign slot.tag = tag;
  assign slot.crossing_zero = 1'b0;
  assign slot.resync = 1'b0;
  assign slot.accept = accept;
  assign slot.test_pulse = 1'b0;
  assign slot.commit = 1'b0;
  assign cfg.bank = bank;
  assign column.tag = column_tag;
  assign column.valid = column_valid;
  assign column.group = column_group;
  assign column.code = column_code;
  assign column.nonzero = column_nonzero;
  assign column.status = column_status;
  assign bus.request = request;
  assign bus.write = write;
  assign bus.address = address;
  assign bus.write_data = write_data;
  assign bus.strobe = strobe;

  /* verilator lint_off PINCONNECTEMPTY */
  il_ro_buf #(
      .ROWS         (ROWS),
      .COLS         (COLS),
      .HALO         (HALO),
      .PIPE_DEPTH   (PIPE_DEPTH),
      .DERAND_EVENTS(DERAND_EVENTS)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .slot         (slot.unit),
      .cfg          (cfg.unit),
      .column       (column.sink),
      .bus          (bus.target),
      .m_axis_tdata (),
      .m_axis_tvalid(),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (),
      .throttle     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
