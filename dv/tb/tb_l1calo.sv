module tb_l1calo #(
    parameter int unsigned ROWS = il_pkg::FULL_ROWS,
    parameter int unsigned COLS = il_pkg::FULL_COLS,
    parameter int unsigned HALO = il_pkg::FULL_HALO,
    parameter int unsigned PLANES = il_pkg::FULL_PLANES,
    parameter int unsigned PIPE_DEPTH = 512,
    parameter int unsigned DERAND_EVENTS = 16
);
  import tb_env_pkg::*;

  localparam int unsigned LINKS = il_pkg::COLUMNS_PER_WORD * ROWS / il_pkg::TOWERS_PER_WORD;

  localparam int HALF_PERIOD = 5;

  logic clk = 1'b1;

  always #(HALF_PERIOD) clk = !clk;

  tb_l1calo_if ports (.clk(clk));

  // the interface carries the link lanes of the full build, the upper ones stay unused
  il_l1calo #(
      .ROWS         (ROWS),
      .COLS         (COLS),
      .HALO         (HALO),
      .PLANES       (PLANES),
      .PIPE_DEPTH   (PIPE_DEPTH),
      .DERAND_EVENTS(DERAND_EVENTS)
  ) dut (
      .clk          (clk),
      .rst          (ports.rst),
      .link_data    (ports.link_data[LINKS-1:0]),
      .link_valid   (ports.link_valid[LINKS-1:0]),
      .link_sof     (ports.link_sof[LINKS-1:0]),
      .obj_data     (ports.obj_data),
      .obj_valid    (ports.obj_valid),
      .obj_sof      (ports.obj_sof),
      .fast_cmd     (ports.fast_cmd),
      .psel         (ports.psel),
      .penable      (ports.penable),
      .pwrite       (ports.pwrite),
      .paddr        (ports.paddr),
      .pwdata       (ports.pwdata),
      .pstrb        (ports.pstrb),
      .pprot        (ports.pprot),
      .pready       (ports.pready),
      .prdata       (ports.prdata),
      .pslverr      (ports.pslverr),
      .m_axis_tdata (ports.m_axis_tdata),
      .m_axis_tvalid(ports.m_axis_tvalid),
      .m_axis_tready(ports.m_axis_tready),
      .m_axis_tlast (ports.m_axis_tlast),
      .throttle     (ports.throttle),
      .irq          (ports.irq)
  );

  logic [il_pkg::FULL_PLANES-1:0] flags_forced = '0;

  // region flags of a plane held low, to make a self-check mismatch
  for (genvar plane = 1; plane < PLANES; plane++) begin : g_flag_force
    always @(flags_forced[plane]) begin
      if (flags_forced[plane]) force dut.region.plane_flag[plane] = '0;
      else release dut.region.plane_flag[plane];
    end
  end

  // inputs change one time unit after the rising edge and outputs are sampled at the
  // falling edge, so the testbench never races the design
  initial begin
    tb_env env;
    env = new(ports);
    env.stim.link_count = LINKS;
    $display("build %0dx%0d towers, halo %0d, %0d planes, %0d links", ROWS, COLS, HALO, PLANES,
             LINKS);
    if (env.load()) begin
      #1;
      while (!env.finished) begin
        env.begin_cycle();
        if (env.finished) break;
        flags_forced = env.flag_force;
        @(negedge clk);
        env.end_cycle();
        @(posedge clk);
        #1;
      end
    end
    void'(env.report());
    $finish;
  end

endmodule
