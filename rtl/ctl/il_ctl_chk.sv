module il_ctl_chk
  import il_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic                    pready,
    input logic [  APB_DATA_W-1:0] prdata,
    input logic                    pslverr,
    input logic                    mon_request,
    input logic                    mon_ready,
    input logic                    readout_request,
    input logic                    readout_ready,
    input logic                    running,
    input logic [     PHASE_W-1:0] phase,
    input logic                    slot_start,
    input tag_t                    tag,
    input logic                    crossing_zero,
    input logic                    resync,
    input logic                    accept,
    input logic                    test_pulse,
    input logic                    commit,
    input logic                    epoch,
    input logic [             1:0] bank_write,
    input cfg_t [             1:0] bank
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);

  logic                          local_range;
  logic                          seen_slot_q;
  logic [            BCID_W-1:0] last_bcid_q;
  logic [      SLOT_INDEX_W-1:0] last_slot_q;
  logic [COMMIT_DRAIN_SLOTS-1:0] history_valid_q;
  logic [COMMIT_DRAIN_SLOTS-1:0] history_epoch_q;
  logic [                   1:0] bank_in_flight;

  assign local_range = !(paddr >= REG_MON_BASE && paddr <= REG_MON_LIMIT) &&
      !(paddr >= REG_RO_BASE && paddr <= REG_RO_LIMIT);

  // apb requester
  setup_then_access :
  assert property (@(posedge clk) disable iff (rst) psel && !penable |=> psel && penable)
  else $error("apb setup phase not followed by an access phase");

  access_held :
  assert property (@(posedge clk) disable iff (rst)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("apb access changed before pready");

  // apb completer
  ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable)
  else $error("pready outside an access phase");

  no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !pready)
  else $error("pready while rst is high");

  error_with_ready :
  assert property (@(posedge clk) disable iff (rst) pslverr |-> pready)
  else $error("pslverr without pready");

  data_with_ready :
  assert property (@(posedge clk) disable iff (rst) prdata != '0 |-> pready && !pslverr && !pwrite)
  else $error("prdata nonzero outside a successful read");

  local_zero_wait :
  assert property (@(posedge clk) disable iff (rst)
      psel && !penable && local_range |=> rst || pready)
  else $error("control register access took a wait state");

  // register bus
  mon_request_in_access :
  assert property (@(posedge clk) mon_request |-> psel && penable && !rst)
  else $error("mon_bus request outside an apb access phase");

  readout_request_in_access :
  assert property (@(posedge clk) readout_request |-> psel && penable && !rst)
  else $error("readout_bus request outside an apb access phase");

  mon_request_held :
  assert property (@(posedge clk) disable iff (rst) mon_request && !mon_ready |=> mon_request)
  else $error("mon_bus request dropped before ready");

  readout_request_held :
  assert property (@(posedge clk) disable iff (rst)
      readout_request && !readout_ready |=> readout_request)
  else $error("readout_bus request dropped before ready");

  // slot timing
  phase_in_range :
  assert property (@(posedge clk) disable iff (rst) phase <= LAST_PHASE)
  else $error("phase %0d out of range", phase);

  phase_zero_when_stopped :
  assert property (@(posedge clk) disable iff (rst) !running |-> phase == '0)
  else $error("phase %0d while stopped", phase);

  phase_advances :
  assert property (@(posedge clk) disable iff (rst)
      running && phase != LAST_PHASE |=> running && phase == $past(
      phase
  ) + 1'b1)
  else $error("phase did not advance");

  phase_wraps :
  assert property (@(posedge clk) disable iff (rst) running && phase == LAST_PHASE |=> phase == '0)
  else $error("phase did not wrap");

  slot_start_at_phase_zero :
  assert property (@(posedge clk) disable iff (rst) slot_start == (running && phase == '0))
  else $error("slot_start does not match phase 0 of a running slot");

  strobes_at_slot_start :
  assert property (@(posedge clk) disable iff (rst)
      crossing_zero || resync || accept || test_pulse |-> slot_start)
  else $error("fast command strobe away from slot_start");

  valid_when_running :
  assert property (@(posedge clk) disable iff (rst) tag.valid |-> running)
  else $error("valid tag while stopped");

  tag_held_in_slot :
  assert property (@(posedge clk) disable iff (rst) running && !slot_start |-> tag == $past(tag))
  else $error("tag changed inside a slot");

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_slot_q <= 1'b0;
      last_bcid_q <= '0;
      last_slot_q <= '0;
    end else if (slot_start) begin
      seen_slot_q <= 1'b1;
      last_bcid_q <= tag.bcid;
      last_slot_q <= tag.slot;
    end
  end

  slot_index_steps :
  assert property (@(posedge clk) disable iff (rst)
      slot_start && seen_slot_q |-> tag.slot == last_slot_q + 1'b1)
  else $error("slot index %0d does not follow %0d", tag.slot, last_slot_q);

  first_slot_index :
  assert property (@(posedge clk) disable iff (rst) slot_start && !seen_slot_q |-> tag.slot == '0)
  else $error("first slot after reset has index %0d", tag.slot);

  crossing_zero_reloads :
  assert property (@(posedge clk) disable iff (rst) crossing_zero |-> tag.bcid == '0 && tag.valid)
  else $error("crossing-zero slot with crossing number %0d", tag.bcid);

  crossing_steps :
  assert property (@(posedge clk) disable iff (rst)
      slot_start && !crossing_zero && seen_slot_q |-> tag.bcid == last_bcid_q + 1'b1)
  else $error("crossing number %0d does not follow %0d", tag.bcid, last_bcid_q);

  // commit
  epoch_only_with_commit :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && epoch != $past(
      epoch
  ) |-> $past(
      |bank_write
  ))
  else $error("epoch changed without a commit");

  commit_is_bank_write :
  assert property (@(posedge clk) disable iff (rst) commit == |bank_write)
  else $error("slot.commit does not match the bank write");

  running_commit_in_phase_one :
  assert property (@(posedge clk) disable iff (rst)
      running && bank_write != '0 |-> phase == 1 && bank_write != 2'b11)
  else $error("bank written at phase %0d while running", phase);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    bank_idle_when_written :
    assert property (@(posedge clk) disable iff (rst) bank_write[b] && running |-> tag.epoch != b)
    else $error("bank %0d written while the current slot uses it", b);

    bank_drained_when_written :
    assert property (@(posedge clk) disable iff (rst) bank_write[b] |-> !bank_in_flight[b])
    else $error("bank %0d written while a crossing of the last six slots uses it", b);

    bank_changes_on_write :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) && bank[b] != $past(
        bank[b]
    ) |-> $past(
        bank_write[b]
    ))
    else $error("bank %0d changed without a write", b);
  end

  // epochs of the crossings of the last six slots, the current one included
  always_ff @(posedge clk) begin
    if (rst) begin
      history_valid_q <= '0;
      history_epoch_q <= '0;
    end else if (slot_start) begin
      history_valid_q <= {history_valid_q[COMMIT_DRAIN_SLOTS-2:0], tag.valid};
      history_epoch_q <= {history_epoch_q[COMMIT_DRAIN_SLOTS-2:0], tag.epoch};
    end
  end

  always_comb begin
    bank_in_flight = '0;
    for (int i = 0; i < COMMIT_DRAIN_SLOTS; i++) begin
      if (history_valid_q[i]) begin
        bank_in_flight[history_epoch_q[i]] = 1'b1;
      end
    end
  end

endmodule

bind il_ctl il_ctl_chk u_ctl_chk (
    .clk            (clk),
    .rst            (rst),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready),
    .prdata         (prdata),
    .pslverr        (pslverr),
    .mon_request    (mon_bus.request),
    .mon_ready      (mon_bus.ready),
    .readout_request(readout_bus.request),
    .readout_ready  (readout_bus.ready),
    .running        (running),
    .phase          (phase),
    .slot_start     (slot_start),
    .tag            (tag),
    .crossing_zero  (crossing_zero),
    .resync         (resync),
    .accept         (accept),
    .test_pulse     (test_pulse),
    .commit         (slot.commit),
    .epoch          (epoch),
    .bank_write     (bank_write),
    .bank           (bank)
);
