module il_latency_prop
  import il_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic [  FAST_CMD_W-1:0] fast_cmd,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic                    pready,
    input logic                    obj_valid,
    input logic                    obj_sof
);

  logic                      crossing_start;
  logic [LATENCY_CYCLES-1:0] started_q;
  // starts at zero, so that the first reset cycle is never checked
  /* verilator lint_off PROCASSINIT */
  logic                      rst_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                      header_due;

  // only the crossing starts are needed here
  /* verilator lint_off PINCONNECTEMPTY */
  il_slot_ref u_slot_ref (
      .clk           (clk),
      .rst           (rst),
      .fast_cmd      (fast_cmd),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pready        (pready),
      .running       (),
      .phase         (),
      .crossing      (),
      .crossing_start(crossing_start),
      .zero          (),
      .bcid          (),
      .slot_index    (),
      .links_down    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // crossings started in the last 54 cycles, a reset drops them
  always_ff @(posedge clk) begin
    if (rst) begin
      started_q <= '0;
    end else begin
      started_q <= {started_q[LATENCY_CYCLES-2:0], crossing_start};
    end
    rst_q <= rst;
  end

  assign header_due = started_q[LATENCY_CYCLES-1];

  header_exactly_at_latency :
  assert property (@(posedge clk) disable iff (rst) obj_sof == header_due)
  else $error("obj_sof %0d where a header is %0sdue", obj_sof, header_due ? "" : "not ");

  header_with_valid :
  assert property (@(posedge clk) disable iff (rst) !obj_sof || obj_valid)
  else $error("obj_sof without obj_valid");

  // the first cycle of a reset shows the state from before it
  no_header_in_reset :
  assert property (@(posedge clk) !(rst && rst_q) || !obj_sof)
  else $error("obj_sof while rst is high");

endmodule
