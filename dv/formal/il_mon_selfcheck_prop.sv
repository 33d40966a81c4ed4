module il_mon_selfcheck_prop
  import il_pkg::*;
#(
    parameter int unsigned PLANES = FULL_PLANES
) (
    input logic                   clk,
    input logic                   rst,
    input logic [     PLANES-1:0] mismatch_set,
    input logic [FULL_PLANES-1:0] selfcheck_clear,
    input logic [FULL_PLANES-1:0] selfcheck_status,
    input logic                   selfcheck_event
);

  logic                   live_q;
  logic [FULL_PLANES-1:0] set_q;
  logic [FULL_PLANES-1:0] clear_q;
  logic [FULL_PLANES-1:0] status_q;

  always_ff @(posedge clk) begin
    live_q   <= !rst;
    set_q    <= FULL_PLANES'(mismatch_set);
    clear_q  <= selfcheck_clear;
    status_q <= selfcheck_status;
  end

  // self-check status, write one to clear
  selfcheck_set_by_mismatch :
  assert property (@(posedge clk) disable iff (rst) !live_q || (selfcheck_status & set_q) == set_q)
  else $error("self-check mismatch 0x%0x did not set its status bits", set_q);

  selfcheck_rises_only_by_mismatch :
  assert property (@(posedge clk) disable iff (rst)
      !live_q || (selfcheck_status & ~status_q & ~set_q) == '0)
  else $error("self-check status bit set without a mismatch");

  selfcheck_cleared_only_by_write :
  assert property (@(posedge clk) disable iff (rst)
      !live_q || (status_q & ~selfcheck_status & ~clear_q) == '0)
  else $error("self-check status bit cleared without a write");

  selfcheck_cleared_by_write :
  assert property (@(posedge clk) disable iff (rst)
      !live_q || (selfcheck_status & clear_q & ~set_q) == '0)
  else $error("self-check status bit survived its clearing write");

  selfcheck_cause :
  assert property (@(posedge clk) disable iff (rst) selfcheck_event == (mismatch_set != '0))
  else $error("self-check cause %0d with mismatch 0x%0x", selfcheck_event, mismatch_set);

endmodule
