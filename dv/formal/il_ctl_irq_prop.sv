module il_ctl_irq_prop
  import il_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    // only the interrupt registers and their byte 0 are decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    pready,
    input logic [  APB_DATA_W-1:0] prdata,
    input logic                    pslverr,
    input logic                    irq,
    input logic [       IRQ_W-1:0] irq_event,
    input logic                    commit,
    input logic                    zero_ignored
);

  logic             complete;
  logic             status_access;
  logic             enable_access;
  logic [IRQ_W-1:0] cause;
  logic [IRQ_W-1:0] clear;
  logic [IRQ_W-1:0] status;
  logic [IRQ_W-1:0] enable;

  assign complete = psel && penable && pready;
  assign status_access = complete && paddr[APB_ADDR_W-1:2] == REG_IRQ_STATUS[APB_ADDR_W-1:2];
  assign enable_access = complete && paddr[APB_ADDR_W-1:2] == REG_IRQ_ENABLE[APB_ADDR_W-1:2];

  // the control unit raises the commit and crossing-zero causes itself
  always_comb begin
    cause = irq_event;
    cause[IRQ_COMMIT_DONE] = irq_event[IRQ_COMMIT_DONE] || commit;
    cause[IRQ_CZ_IGNORED] = irq_event[IRQ_CZ_IGNORED] || zero_ignored;
  end

  assign clear = status_access && pwrite && pstrb[0] ? pwdata[IRQ_W-1:0] : '0;

  // A cause sets its bit in the next cycle, and so does a clearing write that
  // completes, but a cause in the cycle of the write wins.
  always_ff @(posedge clk) begin
    if (rst) begin
      status <= '0;
      enable <= '0;
    end else begin
      status <= (status & ~clear) | cause;
      if (enable_access && pwrite && pstrb[0]) begin
        enable <= pwdata[IRQ_W-1:0];
      end
    end
  end

  irq_is_enabled_status :
  assert property (@(posedge clk) disable iff (rst) irq == ((status & enable) != '0))
  else $error("irq %0d with IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x", irq, status, enable);

  irq_status_read :
  assert property (@(posedge clk) disable iff (rst)
      !(status_access && !pwrite) || (!pslverr && prdata == APB_DATA_W'(status)))
  else $error("IRQ_STATUS reads 0x%08x, expected 0x%02x", prdata, status);

  irq_enable_read :
  assert property (@(posedge clk) disable iff (rst)
      !(enable_access && !pwrite) || (!pslverr && prdata == APB_DATA_W'(enable)))
  else $error("IRQ_ENABLE reads 0x%08x, expected 0x%02x", prdata, enable);

  irq_write_accepted :
  assert property (@(posedge clk) disable iff (rst)
      !((status_access || enable_access) && pwrite) || !pslverr)
  else $error("write to IRQ_STATUS or IRQ_ENABLE refused");

endmodule
