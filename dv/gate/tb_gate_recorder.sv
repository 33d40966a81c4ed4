module tb_gate_recorder
  import il_pkg::*;
(
    input logic                                clk,
    input logic                                rst,
    input logic [  FULL_LINKS-1:0][WORD_W-1:0] link_data,
    input logic [  FULL_LINKS-1:0]             link_valid,
    input logic [  FULL_LINKS-1:0]             link_sof,
    input logic [   OUT_LINKS-1:0][WORD_W-1:0] obj_data,
    input logic                                obj_valid,
    input logic                                obj_sof,
    input logic [  FAST_CMD_W-1:0]             fast_cmd,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic [  APB_ADDR_W-1:0]             paddr,
    input logic [  APB_DATA_W-1:0]             pwdata,
    input logic [APB_DATA_W/8-1:0]             pstrb,
    input logic [             2:0]             pprot,
    input logic                                pready,
    input logic [  APB_DATA_W-1:0]             prdata,
    input logic                                pslverr,
    input logic [      AXIS_W-1:0]             m_axis_tdata,
    input logic                                m_axis_tvalid,
    input logic                                m_axis_tready,
    input logic                                m_axis_tlast,
    input logic                                throttle,
    input logic                                irq
);

  int file = 0;
  string path;

  initial begin
    if ($value$plusargs("vectors=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "cannot open %s", path);
    end
  end

  // the testbench changes inputs after the rising edge, so both sides are settled here
  always @(negedge clk) begin
    if (file != 0) begin
      $fwrite(file, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
              rst, link_data, link_valid, link_sof, fast_cmd, psel, penable, pwrite, paddr, pwdata,
              pstrb, pprot, m_axis_tready, obj_data, obj_valid, obj_sof, pready, prdata, pslverr,
              m_axis_tdata, m_axis_tvalid, m_axis_tlast, throttle, irq);
    end
  end

  final begin
    if (file != 0) $fclose(file);
  end

endmodule

bind il_l1calo tb_gate_recorder u_gate_recorder (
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
