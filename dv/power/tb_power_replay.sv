`timescale 1ns / 100fs

module tb_power_replay;
  import il_pkg::*;

  // the chip clock, so that the trace gives toggle rates per second
  localparam realtime HALF_PERIOD = 1.3885;
  localparam realtime INPUT_DELAY = 0.5;
  localparam int unsigned CYCLES_PER_CROSSING = 9;

  logic                                clk = 1'b1;
  logic                                rst;
  logic [  FULL_LINKS-1:0][WORD_W-1:0] link_data;
  logic [  FULL_LINKS-1:0]             link_valid;
  logic [  FULL_LINKS-1:0]             link_sof;
  logic [   OUT_LINKS-1:0][WORD_W-1:0] obj_data;
  logic                                obj_valid;
  logic                                obj_sof;
  logic [  FAST_CMD_W-1:0]             fast_cmd;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [  APB_ADDR_W-1:0]             paddr;
  logic [  APB_DATA_W-1:0]             pwdata;
  logic [APB_DATA_W/8-1:0]             pstrb;
  logic [             2:0]             pprot;
  logic                                pready;
  logic [  APB_DATA_W-1:0]             prdata;
  logic                                pslverr;
  logic [      AXIS_W-1:0]             m_axis_tdata;
  logic                                m_axis_tvalid;
  logic                                m_axis_tready;
  logic                                m_axis_tlast;
  logic                                throttle;
  logic                                irq;

  // outputs recorded from the RTL
  logic [   OUT_LINKS-1:0][WORD_W-1:0] obj_data_rtl;
  logic                                obj_valid_rtl;
  logic                                obj_sof_rtl;
  logic                                pready_rtl;
  logic [  APB_DATA_W-1:0]             prdata_rtl;
  logic                                pslverr_rtl;
  logic [      AXIS_W-1:0]             m_axis_tdata_rtl;
  logic                                m_axis_tvalid_rtl;
  logic                                m_axis_tlast_rtl;
  logic                                throttle_rtl;
  logic                                irq_rtl;

  always #(HALF_PERIOD) clk = !clk;

  il_l1calo dut (
      .clk          (clk),
      .rst          (rst),
      .link_data    (link_data),
      .link_valid   (link_valid),
      .link_sof     (link_sof),
      .obj_data     (obj_data),
      .obj_valid    (obj_valid),
      .obj_sof      (obj_sof),
      .fast_cmd     (fast_cmd),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .throttle     (throttle),
      .irq          (irq)
  );

  function automatic bit outputs_match();
    return obj_data === obj_data_rtl && obj_valid === obj_valid_rtl && obj_sof === obj_sof_rtl
        && pready === pready_rtl && prdata === prdata_rtl && pslverr === pslverr_rtl
        && m_axis_tdata === m_axis_tdata_rtl && m_axis_tvalid === m_axis_tvalid_rtl
        && m_axis_tlast === m_axis_tlast_rtl && throttle === throttle_rtl && irq === irq_rtl;
  endfunction

  string vectors;
  string trace = "activity.vcd";
  int file;
  int fields;
  int unsigned warmup = 10;
  int unsigned crossings = 200;
  longint unsigned cycle = 0;
  longint signed window_start = -1;
  longint unsigned window_end = 0;
  int unsigned compared = 0;
  int unsigned mismatches = 0;

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors given");
    void'($value$plusargs("trace=%s", trace));
    void'($value$plusargs("warmup=%d", warmup));
    void'($value$plusargs("crossings=%d", crossings));
    file = $fopen(vectors, "r");
    if (file == 0) $fatal(1, "cannot open %s", vectors);

    forever begin
      if (window_start >= 0 && cycle == window_end) begin
        $display(
            "power window: cycles %0d to %0d, %0d crossings, outputs compared in %0d cycles, %0d mismatches",
            window_start, window_end, crossings, compared, mismatches);
        $display("%s", mismatches == 0 ? "TEST PASSED" : "TEST FAILED");
        $finish;
      end
      if (window_start >= 0 && cycle == longint'(window_start)) begin
        $dumpfile(trace);
        $dumpvars(0, dut);
      end

      #(INPUT_DELAY);
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rst,
          link_data,
          link_valid,
          link_sof,
          fast_cmd,
          psel,
          penable,
          pwrite,
          paddr,
          pwdata,
          pstrb,
          pprot,
          m_axis_tready,
          obj_data_rtl,
          obj_valid_rtl,
          obj_sof_rtl,
          pready_rtl,
          prdata_rtl,
          pslverr_rtl,
          m_axis_tdata_rtl,
          m_axis_tvalid_rtl,
          m_axis_tlast_rtl,
          throttle_rtl,
          irq_rtl
      );
      if (fields != 24) begin
        $display("power window: the vectors end at cycle %0d before the window is complete", cycle);
        $display("TEST FAILED");
        $finish;
      end

      // window of whole crossings, counted from the first crossing-zero command
      if (window_start < 0 && !rst && fast_cmd[FC_CROSSING_ZERO]) begin
        window_start = longint'(cycle + warmup * CYCLES_PER_CROSSING);
        window_end   = cycle + (warmup + crossings) * CYCLES_PER_CROSSING;
      end

      @(negedge clk);
      if (window_start >= 0 && cycle >= longint'(window_start)) begin
        compared++;
        if (!outputs_match()) begin
          mismatches++;
          if (mismatches <= 5) $display("mismatch at cycle %0d", cycle);
        end
      end

      @(posedge clk);
      cycle++;
    end
  end

endmodule
