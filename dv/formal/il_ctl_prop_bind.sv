bind il_ctl il_ctl_prop u_ctl_prop (
    .clk       (clk),
    .rst       (rst),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .pready    (pready),
    .running   (slot.running),
    .slot_start(slot.slot_start),
    .tag_valid (slot.tag.valid),
    .tag_epoch (slot.tag.epoch),
    .commit    (slot.commit),
    .bank      (cfg.bank),
    .shadow    (shadow)
);
