module tb_l1calo;
  import tb_env_pkg::*;

  localparam int HALF_PERIOD = 5;

  logic clk = 1'b1;

  always #(HALF_PERIOD) clk = !clk;

  tb_l1calo_if ports (.clk(clk));

  il_l1calo dut (
      .clk          (clk),
      .rst          (ports.rst),
      .link_data    (ports.link_data),
      .link_valid   (ports.link_valid),
      .link_sof     (ports.link_sof),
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

  // inputs change one time unit after the rising edge and outputs are sampled at the
  // falling edge, so the testbench never races the design
  initial begin
    tb_env env;
    env = new(ports);
    if (env.load()) begin
      #1;
      while (!env.finished) begin
        env.begin_cycle();
        if (env.finished) break;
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
