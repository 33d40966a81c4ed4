module il_l1calo_cov (
    input logic clk,
    input logic rst,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic irq
);

  apb_wait_state: cover property (@(posedge clk) disable iff (rst) psel && penable && !pready);
  apb_error: cover property (@(posedge clk) disable iff (rst) pready && pslverr);
  irq_raised: cover property (@(posedge clk) disable iff (rst) irq);

endmodule

bind il_l1calo il_l1calo_cov u_l1calo_cov (
    .clk    (clk),
    .rst    (rst),
    .psel   (psel),
    .penable(penable),
    .pready (pready),
    .pslverr(pslverr),
    .irq    (irq)
);
