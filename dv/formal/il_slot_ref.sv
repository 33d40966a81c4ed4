module il_slot_ref
  import il_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst,
    input  logic [  FAST_CMD_W-1:0] fast_cmd,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    // only CTRL.RESTART is decoded from the write
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    pready,
    output logic                    running,
    output logic [     PHASE_W-1:0] phase,
    output logic                    crossing,
    output logic                    crossing_start,
    output logic                    zero,
    output logic [      BCID_W-1:0] bcid,
    output logic [SLOT_INDEX_W-1:0] slot_index,
    output logic                    links_down
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam int unsigned DRAIN_W = $clog2(RESTART_DRAIN_SLOTS + 1);
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(RESTART_DRAIN_SLOTS);

  logic                    running_q;
  logic [     PHASE_W-1:0] phase_q;
  logic                    crossing_q;
  logic                    zero_q;
  logic                    draining_q;
  logic [     DRAIN_W-1:0] drain_q;
  logic                    restart_q;
  logic [      BCID_W-1:0] bcid_q;
  logic [SLOT_INDEX_W-1:0] slot_q;
  logic                    started_q;

  logic                    boundary;
  logic                    stop;
  logic                    start;
  logic                    draining;
  logic [     DRAIN_W-1:0] drain;
  logic                    restart_write;
  logic                    restart_taken;
  logic                    restart_d;

  // the values below describe the current port cycle, the registers the cycle before
  assign boundary = running_q && phase_q == LAST_PHASE;
  assign stop = boundary && draining_q && drain_q == DRAIN_LAST;
  // a crossing-zero in the cycle of the stop is ignored
  assign start = !rst && !running_q && fast_cmd[FC_CROSSING_ZERO];

  always_comb begin
    running = running_q && !stop;
    phase = (phase_q == LAST_PHASE) ? '0 : phase_q + 1'b1;
    crossing = crossing_q;
    zero = zero_q;
    draining = draining_q;
    drain = drain_q;
    bcid = bcid_q;
    slot_index = slot_q;

    if (boundary && !stop) begin
      slot_index = slot_q + 1'b1;
      draining = draining_q || restart_taken;
      drain = draining_q ? drain_q + 1'b1 : DRAIN_W'(restart_taken);
      crossing = !draining;
      zero = crossing && fast_cmd[FC_CROSSING_ZERO];
      bcid = zero ? '0 : bcid_q + 1'b1;
    end

    if (start) begin
      running = 1'b1;
      phase = '0;
      crossing = 1'b1;
      zero = 1'b1;
      draining = 1'b0;
      drain = '0;
      bcid = '0;
      slot_index = started_q ? slot_q + 1'b1 : '0;
    end

    if (rst || !running) begin
      running = 1'b0;
      crossing = 1'b0;
      zero = 1'b0;
    end
  end

  assign crossing_start = running && crossing && phase == '0;
  assign links_down = rst || stop;

  // restart request, acted on at the first phase 0 from the cycle of the write on, and
  // ignored in the cycle of the crossing-zero that starts the slot
  assign restart_write = psel && penable && pwrite && pready && pstrb[0] && pwdata[CTRL_RESTART] &&
      paddr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2];
  assign restart_taken = restart_q || (restart_write && running_q && !draining_q);
  assign restart_d = restart_taken && !boundary;

  always_ff @(posedge clk) begin
    if (rst) begin
      running_q <= 1'b0;
      phase_q <= '0;
      crossing_q <= 1'b0;
      zero_q <= 1'b0;
      draining_q <= 1'b0;
      drain_q <= '0;
      restart_q <= 1'b0;
      bcid_q <= '0;
      slot_q <= '0;
      started_q <= 1'b0;
    end else begin
      running_q <= running;
      phase_q <= phase;
      crossing_q <= crossing;
      zero_q <= zero;
      draining_q <= draining && running;
      drain_q <= drain;
      restart_q <= restart_d && running;
      bcid_q <= bcid;
      slot_q <= slot_index;
      started_q <= started_q || start;
    end
  end

endmodule
