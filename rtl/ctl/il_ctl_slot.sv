module il_ctl_slot
  import il_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst,
    input  logic [  FAST_CMD_W-1:0] fast_cmd,
    input  logic                    restart_request,
    input  logic                    epoch,
    output logic                    running,
    output logic [     PHASE_W-1:0] phase,
    output logic                    slot_start,
    output tag_t                    tag,
    output logic                    crossing_zero,
    output logic                    resync,
    output logic                    accept,
    output logic                    test_pulse,
    output logic                    slot_end,
    output logic                    stop,
    output logic                    zero_ignored,
    output logic                    running_view,
    output logic                    draining_view,
    output logic [      BCID_W-1:0] bcid_view,
    output logic [SLOT_INDEX_W-1:0] slot_index_view
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam int unsigned DRAIN_W = $clog2(RESTART_DRAIN_SLOTS);
  localparam logic [DRAIN_W-1:0] LAST_DRAIN_SLOT = DRAIN_W'(RESTART_DRAIN_SLOTS - 1);

  logic [  FAST_CMD_W-1:0] fast_cmd_d;
  logic [  FAST_CMD_W-1:0] fast_cmd_q;
  logic                    running_q;
  logic [     PHASE_W-1:0] phase_q;
  logic [     PHASE_W-1:0] phase_d;
  logic                    draining_q;
  logic                    draining_d;
  logic [     DRAIN_W-1:0] drain_count_q;
  logic [     DRAIN_W-1:0] drain_count_d;
  logic                    restart_pending_q;
  logic                    restart_pending_d;
  logic                    running_d;
  logic [      BCID_W-1:0] bcid_q;
  logic [      BCID_W-1:0] bcid_d;
  logic [SLOT_INDEX_W-1:0] slot_index_q;
  logic [SLOT_INDEX_W-1:0] slot_index_d;
  logic                    slot_epoch_q;
  logic                    stopped_q;
  logic                    index_held_q;
  logic                    slot_step;
  logic                    index_step;
  logic                    start;
  logic                    zero_accepted;
  logic                    restart_accepted;
  logic                    restart_due;
  logic                    start_next;
  logic                    running_next;
  logic                    zero_next;

  // fast command sample
  assign fast_cmd_d = rst ? '0 : fast_cmd;

  always_ff @(posedge clk) begin
    if (rst) begin
      fast_cmd_q <= '0;
    end else begin
      fast_cmd_q <= fast_cmd;
    end
  end

  // A crossing-zero seen while stopped starts the slot in the same cycle, so
  // the first internal cycle after the sample is already phase 0. One in the
  // cycle the slot stops is ignored, which keeps running low for at least a
  // cycle so that the receivers see the stop.
  assign start = !running_q && !stopped_q && fast_cmd_q[FC_CROSSING_ZERO];
  assign running = running_q || start;
  assign phase = phase_q;
  assign slot_start = running && phase_q == '0;
  assign slot_end = running_q && phase_q == LAST_PHASE;
  assign stop = slot_end && draining_q && drain_count_q == LAST_DRAIN_SLOT;

  // fast commands
  assign zero_accepted = slot_start && fast_cmd_q[FC_CROSSING_ZERO] && !draining_q;
  assign zero_ignored = fast_cmd_q[FC_CROSSING_ZERO]
      && ((running_q && (phase_q != '0 || draining_q)) || stopped_q);
  assign crossing_zero = zero_accepted;
  assign resync = slot_start && fast_cmd_q[FC_RESYNC];
  assign accept = slot_start && fast_cmd_q[FC_ACCEPT];
  assign test_pulse = slot_start && fast_cmd_q[FC_TEST_PULSE];

  // restart and drain
  assign restart_accepted = restart_request && running && !draining_q;
  assign restart_due = restart_pending_q || restart_accepted;

  always_comb begin
    draining_d = draining_q;
    drain_count_d = drain_count_q;
    restart_pending_d = restart_due;
    if (slot_end) begin
      restart_pending_d = 1'b0;
      if (draining_q) begin
        draining_d = !stop;
        drain_count_d = stop ? '0 : drain_count_q + 1'b1;
      end else if (restart_due) begin
        draining_d = 1'b1;
        drain_count_d = '0;
      end
    end
  end

  // phase and counters
  always_comb begin
    phase_d = '0;
    if (running && phase_q != LAST_PHASE) begin
      phase_d = phase_q + 1'b1;
    end
  end

  assign running_d = running && !stop;

  // No slot starts at the stop, so the crossing number and the slot index keep
  // the values of the last drained slot until the crossing-zero that starts the
  // slot again, which reloads the crossing number. A crossing-zero in the stop
  // cycle starts nothing and steps nothing. The index steps in the cycle before
  // the start, which start_next sees, so that the slot that starts has the
  // index of the last drained slot plus one.
  assign slot_step = slot_end && !stop;
  assign index_step = slot_step || (index_held_q && start_next);
  assign slot_index_d = index_step ? slot_index_q + 1'b1 : slot_index_q;

  always_comb begin
    bcid_d = bcid_q;
    if (zero_accepted) begin
      bcid_d = '0;
    end else if (slot_step) begin
      bcid_d = bcid_q + 1'b1;
    end
  end

  // Register reads are decoded one cycle ahead of the access phase, so the
  // slot view of the next cycle is rebuilt here from the unregistered command.
  assign start_next = !running_d && !stop && fast_cmd_d[FC_CROSSING_ZERO];
  assign running_next = running_d || start_next;
  assign zero_next = running_next && phase_d == '0 && fast_cmd_d[FC_CROSSING_ZERO] && !draining_d;
  assign running_view = running_next;
  assign draining_view = draining_d;
  assign bcid_view = zero_next ? '0 : bcid_d;
  assign slot_index_view = slot_index_d;

  always_ff @(posedge clk) begin
    if (rst) begin
      running_q <= 1'b0;
      phase_q <= '0;
      draining_q <= 1'b0;
      drain_count_q <= '0;
      restart_pending_q <= 1'b0;
      bcid_q <= '0;
      slot_index_q <= '0;
      slot_epoch_q <= 1'b0;
      stopped_q <= 1'b0;
      index_held_q <= 1'b0;
    end else begin
      stopped_q <= stop;
      index_held_q <= stop || (index_held_q && !start_next);
      running_q <= running_d;
      phase_q <= phase_d;
      draining_q <= draining_d;
      drain_count_q <= drain_count_d;
      restart_pending_q <= restart_pending_d;
      if (zero_accepted || slot_step) begin
        bcid_q <= bcid_d;
      end
      if (index_step) begin
        slot_index_q <= slot_index_d;
      end
      if (slot_start) begin
        slot_epoch_q <= epoch;
      end
    end
  end

  // crossing tag
  assign tag.valid = running && !draining_q;
  assign tag.bcid  = zero_accepted ? '0 : bcid_q;
  assign tag.slot  = slot_index_q;
  assign tag.epoch = slot_start ? epoch : slot_epoch_q;

endmodule
