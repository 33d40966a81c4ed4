bind il_ctl il_ctl_irq_prop u_ctl_irq_prop (
    .clk         (clk),
    .rst         (rst),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pready      (pready),
    .prdata      (prdata),
    .pslverr     (pslverr),
    .irq         (irq),
    .irq_event   (mon_bus.irq_event | readout_bus.irq_event),
    .commit      (commit),
    .zero_ignored(zero_ignored)
);
