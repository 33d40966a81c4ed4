module il_mon_chk
  import il_pkg::*;
#(
    parameter  int unsigned LINKS     = FULL_LINKS,
    localparam int unsigned SPY_ROWS  = SPY_SLOTS * FRAME_WORDS,
    localparam int unsigned SPY_ROW_W = $clog2(SPY_ROWS)
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    request,
    input logic                    write,
    input logic [  APB_ADDR_W-1:0] address,
    input logic                    ready,
    input logic                    error,
    input logic [  APB_DATA_W-1:0] read_data,
    input logic                    running,
    input logic                    slot_start,
    input logic                    inject_read,
    input logic [WORD_INDEX_W-1:0] inject_row,
    input logic [       LINKS-1:0] inject_select,
    input logic                    pattern_write,
    input logic                    refuse,
    input logic                    spy_write_enable,
    input logic [   SPY_ROW_W-1:0] spy_write_address,
    input logic                    spy_control_write,
    input logic                    spy_done_event
);


  // register bus
  request_held :
  assert property (@(posedge clk) disable iff (rst) request && !ready |=> request)
  else $error("request dropped before ready");

  address_held :
  assert property (@(posedge clk) disable iff (rst) request && !ready |=> $stable(
      address
  ) && $stable(
      write
  ))
  else $error("address or direction changed while waiting for ready");

  ready_with_request :
  assert property (@(posedge clk) disable iff (rst) ready |-> request)
  else $error("ready without a request");

  ready_after_wait :
  assert property (@(posedge clk) disable iff (rst) $rose(request) |-> !ready)
  else $error("ready in the first request cycle");

  answer_only_with_ready :
  assert property (@(posedge clk) disable iff (rst) !ready |-> !error && read_data == '0)
  else $error("read data or error without ready");

  // injection latch
  select_held_through_rows :
  assert property (@(posedge clk) disable iff (rst)
      inject_read && inject_row != WORD_INDEX_W'(PAYLOAD_WORDS - 1) |=> $stable(
      inject_select
  ))
  else $error("injection selection changed while the pattern rows were read");

  pattern_write_allowed :
  assert property (@(posedge clk) disable iff (rst) pattern_write |-> !refuse)
  else $error("pattern written while injection may read it");

  // spy capture
  spy_address_in_range :
  assert property (@(posedge clk) disable iff (rst)
      spy_write_enable |-> spy_write_address < SPY_ROW_W'(SPY_ROWS))
  else $error("spy write address %0d out of range", spy_write_address);

  spy_writes_while_running :
  assert property (@(posedge clk) disable iff (rst) spy_write_enable |-> running)
  else $error("spy write while the slot is stopped");

  spy_slot_aligned :
  assert property (@(posedge clk) disable iff (rst)
      spy_write_enable && spy_write_address % SPY_ROW_W'(FRAME_WORDS) == '0 |-> slot_start)
  else $error("spy slot does not start at phase 0");

  // only a SPY_CTRL write breaks off a capture inside a slot
  spy_consecutive :
  assert property (@(posedge clk) disable iff (rst)
      spy_write_enable && spy_write_address % SPY_ROW_W'(FRAME_WORDS) != SPY_ROW_W'(FRAME_WORDS - 1)
      && !spy_control_write |=> spy_write_enable)
  else $error("spy capture broke off inside a slot");

  spy_done_at_last_row :
  assert property (@(posedge clk) disable iff (rst)
      spy_done_event |-> spy_write_enable && spy_write_address == SPY_ROW_W'(SPY_ROWS - 1))
  else $error("spy done before the last row");

endmodule

bind il_mon il_mon_chk #(
    .LINKS(LINKS)
) u_mon_chk (
    .clk              (clk),
    .rst              (rst),
    .request          (bus.request),
    .write            (bus.write),
    .address          (bus.address),
    .ready            (bus.ready),
    .error            (bus.error),
    .read_data        (bus.read_data),
    .running          (slot.running),
    .slot_start       (slot.slot_start),
    .inject_read      (inject.read),
    .inject_row       (inject.row),
    .inject_select    (inject.select),
    .pattern_write    (pattern_write),
    .refuse           (refuse),
    .spy_write_enable (spy_write_enable),
    .spy_write_address(spy_write_address),
    .spy_control_write(spy_write),
    .spy_done_event   (spy_done_event)
);
