module il_ctl_harness
  import il_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic [  FAST_CMD_W-1:0] fast_cmd,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [             2:0] pprot,
    input logic [       IRQ_W-1:0] irq_event
);

  logic first = 1'b1;
  logic pready;

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_reg_if mon_bus ();
  il_reg_if readout_bus ();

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

  // the monitoring and readout ranges answer as in the top of this build
  assign mon_bus.ready = 1'b1;
  assign mon_bus.read_data = '0;
  assign mon_bus.error = 1'b1;
  assign readout_bus.ready = 1'b1;
  assign readout_bus.read_data = '0;
  assign readout_bus.error = 1'b1;
  assign mon_bus.irq_event = irq_event;
  assign readout_bus.irq_event = '0;

  il_ctl u_dut (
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

endmodule
