module il_l1calo_harness
  import il_pkg::*;
#(
    parameter  int unsigned ROWS   = 6,
    parameter  int unsigned COLS   = 6,
    parameter  int unsigned HALO   = 2,
    parameter  int unsigned PLANES = 2,
    localparam int unsigned LINKS  = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD
) (
    input logic                                clk,
    input logic                                rst,
    input logic [       LINKS-1:0][WORD_W-1:0] link_data,
    input logic [       LINKS-1:0]             link_valid,
    input logic [       LINKS-1:0]             link_sof,
    input logic [  FAST_CMD_W-1:0]             fast_cmd,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic [  APB_ADDR_W-1:0]             paddr,
    input logic [  APB_DATA_W-1:0]             pwdata,
    input logic [APB_DATA_W/8-1:0]             pstrb,
    input logic [             2:0]             pprot,
    input logic                                m_axis_tready
);

  logic first = 1'b1;
  logic pready;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (rst);
    end
  end

  il_apb_assume u_apb_assume (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pready (pready)
  );

  il_l1calo #(
      .ROWS         (ROWS),
      .COLS         (COLS),
      .HALO         (HALO),
      .PLANES       (PLANES),
      .PIPE_DEPTH   (4),
      .DERAND_EVENTS(4)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .link_data    (link_data),
      .link_valid   (link_valid),
      .link_sof     (link_sof),
      .obj_data     (),
      .obj_valid    (),
      .obj_sof      (),
      .fast_cmd     (fast_cmd),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (),
      .pslverr      (),
      .m_axis_tdata (),
      .m_axis_tvalid(),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (),
      .throttle     (),
      .irq          ()
  );

endmodule
