module il_l1calo
  import il_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned HALO = FULL_HALO,
    parameter int unsigned PLANES = FULL_PLANES,
    parameter int unsigned PIPE_DEPTH = 512,
    parameter int unsigned DERAND_EVENTS = 16,
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD,
    localparam int unsigned CORE = ROWS - 2 * HALO
) (
    input  logic                                 clk,
    input  logic                                 rst,
    input  logic [LINKS-1:0][WORD_W-1:0]         link_data,
    input  logic [LINKS-1:0]                     link_valid,
    input  logic [LINKS-1:0]                     link_sof,
    output logic [OUT_LINKS-1:0][WORD_W-1:0]     obj_data,
    output logic                                 obj_valid,
    output logic                                 obj_sof,
    input  logic [FAST_CMD_W-1:0]                fast_cmd,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic [APB_ADDR_W-1:0]                paddr,
    input  logic [APB_DATA_W-1:0]                pwdata,
    input  logic [APB_DATA_W/8-1:0]              pstrb,
    input  logic [2:0]                           pprot,
    output logic                                 pready,
    output logic [APB_DATA_W-1:0]                prdata,
    output logic                                 pslverr,
    output logic [AXIS_W-1:0]                    m_axis_tdata,
    output logic                                 m_axis_tvalid,
    input  logic                                 m_axis_tready,
    output logic                                 m_axis_tlast,
    output logic                                 throttle,
    output logic                                 irq
);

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
  il_twr_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) tower ();
  il_eg_if #(
      .REGION_ROWS(CORE / 2),
      .PLANES     (PLANES)
  ) region ();
  il_jet_if #(.JET_ROWS(CORE / 2)) jet ();
  il_pileup_if pileup ();
  il_sum_if sum ();
  il_obj_if objects ();

  // control, registers and slot timing
  il_ctl #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .HALO  (HALO),
      .PLANES(PLANES)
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
      .prdata     (prdata),
      .pslverr    (pslverr),
      .irq        (irq),
      .slot       (slot.ctl),
      .cfg        (cfg.ctl),
      .mon_bus    (mon_bus.host),
      .readout_bus(readout_bus.host)
  );

  // link receivers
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

  // tower calibration
  il_twr_cal #(
      .ROWS(ROWS),
      .COLS(COLS),
      .HALO(HALO)
  ) u_twr_cal (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg.unit),
      .column(column.sink),
      .tower (tower.source)
  );

  // e/gamma planes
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

  // jet window
  il_jet_find #(
      .ROWS(ROWS),
      .COLS(COLS),
      .HALO(HALO)
  ) u_jet_find (
      .clk   (clk),
      .rst   (rst),
      .cfg   (cfg.unit),
      .tower (tower.sink),
      .jet   (jet.source),
      .pileup(pileup.source)
  );

  // energy sums
  il_esum #(
      .ROWS(ROWS),
      .COLS(COLS),
      .HALO(HALO)
  ) u_esum (
      .clk  (clk),
      .rst  (rst),
      .cfg  (cfg.unit),
      .tower(tower.sink),
      .sum  (sum.source)
  );

  // object selection
  il_obj_sort #(
      .REGION_ROWS(CORE / 2),
      .PLANES     (PLANES)
  ) u_obj_sort (
      .clk    (clk),
      .rst    (rst),
      .region (region.sink),
      .jet    (jet.sink),
      .pileup (pileup.sink),
      .objects(objects.source)
  );

  // output framing
  il_out_fmt #(
      .ROWS(ROWS),
      .HALO(HALO)
  ) u_out_fmt (
      .clk      (clk),
      .rst      (rst),
      .slot     (slot.unit),
      .cfg      (cfg.unit),
      .column   (column.sink),
      .region   (region.sink),
      .sum      (sum.sink),
      .objects  (objects.sink),
      .obj_data (obj_data),
      .obj_valid(obj_valid),
      .obj_sof  (obj_sof)
  );

  // monitoring
  il_mon #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .HALO  (HALO),
      .PLANES(PLANES)
  ) u_mon (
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
      .bus      (mon_bus.target)
  );

  // readout
  il_ro_buf #(
      .ROWS         (ROWS),
      .COLS         (COLS),
      .HALO         (HALO),
      .PIPE_DEPTH   (PIPE_DEPTH),
      .DERAND_EVENTS(DERAND_EVENTS)
  ) u_ro_buf (
      .clk          (clk),
      .rst          (rst),
      .slot         (slot.unit),
      .cfg          (cfg.unit),
      .column       (column.sink),
      .bus          (readout_bus.target),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .throttle     (throttle)
  );

endmodule
