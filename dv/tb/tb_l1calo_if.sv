interface tb_l1calo_if
  import il_pkg::*;
(
    input logic clk
);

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

endinterface
