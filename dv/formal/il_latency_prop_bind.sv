bind il_l1calo il_latency_prop u_latency_prop (
    .clk      (clk),
    .rst      (rst),
    .fast_cmd (fast_cmd),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .paddr    (paddr),
    .pwdata   (pwdata),
    .pstrb    (pstrb),
    .pready   (pready),
    .obj_valid(obj_valid),
    .obj_sof  (obj_sof)
);
