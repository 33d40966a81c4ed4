module il_lnk_rx_harness
  import il_pkg::*;
#(
    parameter  int unsigned ROWS  = 6,
    parameter  int unsigned COLS  = 24,
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD
) (
    input logic                                clk,
    input logic                                rst,
    input logic [       LINKS-1:0][WORD_W-1:0] link_data,
    input logic [       LINKS-1:0]             link_valid,
    input logic [       LINKS-1:0]             link_sof,
    input logic [  FAST_CMD_W-1:0]             fast_cmd,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic [  APB_ADDR_W-1:0]             paddr,
    input logic [  APB_DATA_W-1:0]             pwdata,
    input logic [APB_DATA_W/8-1:0]             pstrb,
    input logic [             2:0]             pprot,
    input logic [       IRQ_W-1:0]             irq_event
);

  logic first = 1'b1;
  logic pready;

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_reg_if mon_bus ();
  il_reg_if readout_bus ();
  il_inject_if #(.LINKS(LINKS)) inject ();
  il_skew_if #(.LINKS(LINKS)) link_skew ();
  il_col_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) column ();

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (rst);
    end
  end

  il_apb_assume u_apb_assume (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pready (pready)
  );

  // the units around the receivers as il_l1calo connects them
  assign mon_bus.ready = 1'b1;
  assign mon_bus.read_data = '0;
  assign mon_bus.error = 1'b1;
  assign readout_bus.ready = 1'b1;
  assign readout_bus.read_data = '0;
  assign readout_bus.error = 1'b1;
  assign mon_bus.irq_event = irq_event;
  assign readout_bus.irq_event = '0;
  assign inject.pattern = '0;
  assign inject.select = '0;

  il_ctl #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_ctl (
      .clk        (clk),
      .rst        (rst),
      .fast_cmd   (fast_cmd),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .pready     (pready),
      .prdata     (),
      .pslverr    (),
      .irq        (),
      .slot       (slot.ctl),
      .cfg        (cfg.ctl),
      .mon_bus    (mon_bus.host),
      .readout_bus(readout_bus.host)
  );

  il_lnk_rx #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_lnk_rx (
      .clk       (clk),
      .rst       (rst),
      .link_data (link_data),
      .link_valid(link_valid),
      .link_sof  (link_sof),
      .slot      (slot.unit),
      .cfg       (cfg.unit),
      .inject    (inject.receiver),
      .column    (column.source),
      .link_skew (link_skew.source)
  );

endmodule
