`timescale 1ns / 100fs

module tb_gate_replay;
  import il_pkg::*;

  localparam realtime HALF_PERIOD = 1.3885;
  localparam realtime INPUT_DELAY = 0.5;
  localparam int unsigned OUTPUTS = 11;
  localparam int unsigned REPORT_LIMIT = 10;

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

  // start-up state of the cell and macro models in a replay built with GATE_RANDOM_START
  // The state is set in the first low clock phase. A clock edge at time 0 would
  // load X over it, and in that phase no flip-flop is clocked and every clock-gate
  // latch is open.
  localparam realtime START_TIME = 1.5 * HALF_PERIOD;
  integer start_seed;
  integer start_state;
  bit start_seeded = 0;

  function automatic logic [255:0] start_value();
    if (!start_seeded) begin
      if (!$value$plusargs("seed=%d", start_seed)) $fatal(1, "no +seed given for a random start");
      start_state  = start_seed;
      start_seeded = 1;
    end
    for (int part = 0; part < 8; part++) start_value[part*32+:32] = $random(start_state);
  endfunction

  // The cell and macro models wait on this event. A delay inside an automatic task took hours
  // on the full netlist, because vvp frees each task context by walking the list of live ones.
  event random_start;

`ifdef GATE_RANDOM_START
  initial begin
    #(START_TIME);
    ->random_start;
  end
`endif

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

  string names[OUTPUTS] = '{
      "obj_data",
      "obj_valid",
      "obj_sof",
      "pready",
      "prdata",
      "pslverr",
      "m_axis_tdata",
      "m_axis_tvalid",
      "m_axis_tlast",
      "throttle",
      "irq"
  };
  bit differs[OUTPUTS];
  int unsigned differ_count[OUTPUTS];

  // prdata and pslverr are undefined while rst is high, so they are left out there
  function automatic void compare(bit in_reset);
    differs[0]  = obj_data !== obj_data_rtl;
    differs[1]  = obj_valid !== obj_valid_rtl;
    differs[2]  = obj_sof !== obj_sof_rtl;
    differs[3]  = pready !== pready_rtl;
    differs[4]  = !in_reset && prdata !== prdata_rtl;
    differs[5]  = !in_reset && pslverr !== pslverr_rtl;
    differs[6]  = m_axis_tdata !== m_axis_tdata_rtl;
    differs[7]  = m_axis_tvalid !== m_axis_tvalid_rtl;
    differs[8]  = m_axis_tlast !== m_axis_tlast_rtl;
    differs[9]  = throttle !== throttle_rtl;
    differs[10] = irq !== irq_rtl;
  endfunction

  // reductions stand in for $isunknown, which gave wrong results on concatenations in Icarus
  function automatic bit control_unknown();
    return ^{obj_valid, obj_sof, pready, pslverr, m_axis_tvalid, m_axis_tlast, throttle, irq} === 1'bx;
  endfunction

  function automatic bit data_unknown();
    return (obj_valid === 1'b1 && ^obj_data === 1'bx) || (pready === 1'b1 && ^prdata === 1'bx)
        || (m_axis_tvalid === 1'b1 && ^m_axis_tdata === 1'bx);
  endfunction

  string vectors;
  int file;
  int fields;
  longint unsigned cycle = 0;
  bit sampled_reset = 0;
  bit reset_seen = 0;
  bit reset_done = 0;
  longint signed reset_end = -1;
  int unsigned reset_compared = 0;
  int unsigned compared = 0;
  int unsigned control_x = 0;
  int unsigned data_x = 0;
  int unsigned mismatches = 0;
  int unsigned reports = 0;
  bit failed;

  task automatic report(string text);
    reports++;
    if (reports <= REPORT_LIMIT) $display("cycle %0d: %s", cycle, text);
  endtask

  task automatic check_cycle();
    string text;
    bit in_reset;
    bit any;

    in_reset = rst === 1'b1;
    if (!in_reset && !reset_done) begin
      reset_done = 1;
      reset_end  = longint'(cycle);
    end

    if (!in_reset) begin
      compared++;
      if (control_unknown()) begin
        control_x++;
        report($sformatf(
               "control output unknown: obj_valid %b obj_sof %b pready %b pslverr %b m_axis_tvalid %b m_axis_tlast %b throttle %b irq %b",
               obj_valid,
               obj_sof,
               pready,
               pslverr,
               m_axis_tvalid,
               m_axis_tlast,
               throttle,
               irq
               ));
      end
      if (data_unknown()) begin
        data_x++;
        report("data output unknown while its valid is high");
      end
    end else begin
      reset_compared++;
    end

    compare(in_reset);
    any  = 0;
    text = "differs from the RTL:";
    for (int index = 0; index < OUTPUTS; index++) begin
      if (differs[index]) begin
        any = 1;
        differ_count[index]++;
        text = {text, " ", names[index]};
      end
    end
    if (any) begin
      mismatches++;
      if (differs[1] || differs[2])
        text = {
          text,
          $sformatf(
              " (obj_valid %b/%b obj_sof %b/%b)", obj_valid, obj_valid_rtl, obj_sof, obj_sof_rtl
          )
        };
      if (differs[3] || differs[4] || differs[5])
        text = {
          text,
          $sformatf(
              " (pready %b/%b prdata %h/%h pslverr %b/%b)",
              pready,
              pready_rtl,
              prdata,
              prdata_rtl,
              pslverr,
              pslverr_rtl
          )
        };
      if (differs[0]) text = {text, $sformatf(" (obj_data %h/%h)", obj_data, obj_data_rtl)};
      if (differs[6])
        text = {text, $sformatf(" (m_axis_tdata %h/%h)", m_axis_tdata, m_axis_tdata_rtl)};
      if (differs[7] || differs[8])
        text = {
          text,
          $sformatf(
              " (m_axis_tvalid %b/%b m_axis_tlast %b/%b)",
              m_axis_tvalid,
              m_axis_tvalid_rtl,
              m_axis_tlast,
              m_axis_tlast_rtl
          )
        };
      report({text, " (netlist/RTL)"});
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors given");
    file = $fopen(vectors, "r");
    if (file == 0) $fatal(1, "cannot open %s", vectors);

    forever begin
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
      if (fields != 24) break;

      // outputs follow a sampled reset from the cycle after the first one
      @(negedge clk);
      if (sampled_reset) reset_seen = 1;
      if (reset_seen) check_cycle();

      @(posedge clk);
      sampled_reset = rst === 1'b1;
      cycle++;
    end

    failed = 0;
    if (fields != -1) begin
      $display("gate replay: vector %0d cannot be read (%0d fields)", cycle, fields);
      failed = 1;
    end
    if (!reset_done) begin
      $display("gate replay: the vectors hold no reset that ends");
      failed = 1;
    end
    if (compared == 0) begin
      $display("gate replay: no cycle after reset was compared");
      failed = 1;
    end
    if (mismatches != 0) begin
      for (int index = 0; index < OUTPUTS; index++)
      if (differ_count[index] != 0)
        $display("gate replay: %s differs in %0d cycles", names[index], differ_count[index]);
    end
`ifdef GATE_RANDOM_START
    $display("gate replay: started from random values, seed %0d", start_seed);
`else
    $display("gate replay: started from X");
`endif
    $display("gate replay: %0d vectors, reset ends at cycle %0d", cycle, reset_end);
    $display("gate replay: %0d cycles compared after reset, %0d in reset", compared,
             reset_compared);
    $display(
        "gate replay: control outputs unknown in %0d cycles, data unknown under valid in %0d, outputs differ in %0d",
        control_x, data_x, mismatches);
    failed = failed || control_x != 0 || data_x != 0 || mismatches != 0;
    $display("%s", failed ? "TEST FAILED" : "TEST PASSED");
    $finish;
  end

endmodule
