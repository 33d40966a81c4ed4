module il_ctl_counter_prop
  import il_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic [  FAST_CMD_W-1:0] fast_cmd,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    // only CTRL and the shadow words are decoded from the write
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    pready,
    input logic [  APB_DATA_W-1:0] prdata,
    input logic                    pslverr,
    input logic [  APB_DATA_W-1:0] zero_ignored_count,
    input logic [  APB_DATA_W-1:0] defer_count,
    input logic [  APB_DATA_W-1:0] commit_count,
    input logic [  APB_DATA_W-1:0] refused_count,
    // unit state, compared by the induction helpers only
    input logic                    unit_running,
    input logic [     PHASE_W-1:0] unit_phase,
    input logic                    unit_draining,
    input logic [             2:0] unit_drain,
    input logic                    unit_restart,
    input logic                    unit_stopped,
    input logic [  FAST_CMD_W-1:0] unit_fast_cmd,
    input logic                    unit_request,
    input logic                    unit_request_held,
    input logic                    unit_deferred,
    input logic [             2:0] unit_gap,
    input logic                    unit_zero_ignored,
    input logic                    unit_defer,
    input logic                    unit_commit,
    input logic                    unit_refuse
);

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam int unsigned DRAIN_W = $clog2(RESTART_DRAIN_SLOTS + 1);
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(RESTART_DRAIN_SLOTS);
  localparam int unsigned GAP_W = $clog2(COMMIT_DRAIN_SLOTS + 1);
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(COMMIT_DRAIN_SLOTS);

  typedef logic [APB_ADDR_W-3:0] word_t;

  // shadow registers of the specification, as word address and count
  function automatic logic shadow_word(input word_t word);
    return (word >= word_t'(REG_CLASS_BASE >> 2) && word < word_t'(REG_CLASS_BASE >> 2) + 6)
        || word == word_t'(REG_QUIET_BOUND >> 2)
        || (word >= word_t'(REG_BAND_EDGE_BASE >> 2) && word < word_t'(REG_BAND_EDGE_BASE >> 2) + 5)
        || (word >= word_t'(REG_RATIO_CUT_BASE >> 2) && word < word_t'(REG_RATIO_CUT_BASE >> 2) + 6)
        || word == word_t'(REG_PLANE_CTRL >> 2)
        || word == word_t'(REG_JET_SEED >> 2)
        || word == word_t'(REG_SUM_THRESHOLD >> 2)
        || word == word_t'(REG_READOUT >> 2)
        || (word >= word_t'(REG_LINK_MASK_BASE >> 2) && word < word_t'(REG_LINK_MASK_BASE >> 2) + 2)
        || (word >= word_t'(REG_GEOM_MASK_BASE >> 2) && word < word_t'(REG_GEOM_MASK_BASE >> 2) + 5)
        || word == word_t'(REG_PILEUP_CTRL >> 2)
        || word == word_t'(REG_PILEUP_FALLBACK >> 2)
        || (word >= word_t'(REG_ROW_FACTOR_BASE >> 2) && word < word_t'(REG_ROW_FACTOR_BASE >> 2) + 24)
        || (word >= word_t'(REG_COL_FACTOR_BASE >> 2) && word < word_t'(REG_COL_FACTOR_BASE >> 2) + 16);
  endfunction

  // registers describe the port cycle before
  logic                   running_q;
  logic  [   PHASE_W-1:0] phase_q;
  logic                   draining_q;
  logic  [   DRAIN_W-1:0] drain_q;
  logic                   restart_q;
  logic                   stop_q;
  logic  [FAST_CMD_W-1:0] fast_cmd_q;
  logic                   request_q;
  logic                   request_qq;
  logic                   copy_q;
  logic                   deferred_q;
  logic                   deferred_qq;
  logic  [     GAP_W-1:0] gap_q;
  logic  [     GAP_W-1:0] gap_seen_q;
  logic                   commit_running_q;

  // this port cycle
  word_t                  word;
  logic                   write_done;
  logic                   restart_write;
  logic                   request_write;
  logic                   shadow_write;
  logic                   boundary;
  logic                   start;
  logic                   stop;
  logic                   running;
  logic                   phase_zero;
  logic                   draining;
  logic  [   DRAIN_W-1:0] drain;
  logic                   restart;
  logic                   request;
  logic                   pending;
  logic  [     GAP_W-1:0] gap;
  logic                   spaced;
  logic                   resync;
  logic                   commit_running;
  logic                   commit_stopped;
  logic                   commit;
  logic                   defer;
  logic                   deferred;

  // causes, and the steps of the cycle after
  logic                   zero_ignored;
  logic                   refused;
  logic                   zero_ignored_step;
  logic                   defer_step;
  logic                   commit_step;

  // completed writes
  assign word = paddr[APB_ADDR_W-1:2];
  assign write_done = psel && penable && pready && pwrite;
  assign restart_write = write_done && word == word_t'(REG_CTRL >> 2) && pstrb[0]
      && pwdata[CTRL_RESTART];
  assign request_write = write_done && word == word_t'(REG_CTRL >> 2) && pstrb[0]
      && pwdata[CTRL_COMMIT_REQUEST];
  assign shadow_write = write_done && shadow_word(word);

  // slot timing, restart and drain
  assign boundary = running_q && phase_q == LAST_PHASE;
  assign stop = boundary && draining_q && drain_q == DRAIN_LAST;
  assign start = !rst && !running_q && fast_cmd[FC_CROSSING_ZERO];
  assign running = !rst && ((running_q && !stop) || start);
  assign phase_zero = running && (boundary || start);

  always_comb begin
    draining = draining_q;
    drain = drain_q;
    // a restart written with the starting crossing-zero finds the slot waiting
    if (start) begin
      draining = 1'b0;
      drain = '0;
    end else if (boundary) begin
      draining = draining_q || restart_q || restart_write;
      drain = draining_q ? drain_q + 1'b1 : DRAIN_W'(draining);
    end
    if (!running) begin
      draining = 1'b0;
      drain = '0;
    end
  end

  assign restart = running && !draining && !start && (restart_q || restart_write);

  // A crossing-zero is ignored while the slot runs, except at a phase 0 that
  // carries a crossing, and in the cycle the slot stops.
  assign zero_ignored = !rst && fast_cmd[FC_CROSSING_ZERO] && running_q && !(phase_zero && !draining);

  // commit request, held from the cycle after its write up to the copy
  assign request = request_q || request_write;
  assign pending = request_q && !copy_q;
  assign gap = (stop || start) ? GAP_FULL : (boundary && gap_q != GAP_FULL) ? gap_q + 1'b1 : gap_q;
  assign spaced = gap == GAP_FULL;
  assign resync = phase_zero && fast_cmd[FC_RESYNC];
  assign commit_running = phase_zero && pending && spaced && (resync || deferred_q);
  assign commit_stopped = !rst && !running && request && !copy_q;
  assign commit = commit_running || commit_stopped;
  assign defer = resync && pending && !deferred_q && !spaced;
  assign deferred = !commit && (deferred_q || defer);
  assign refused = shadow_write && request_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      running_q <= 1'b0;
      phase_q <= '0;
      draining_q <= 1'b0;
      drain_q <= '0;
      restart_q <= 1'b0;
      stop_q <= 1'b0;
      fast_cmd_q <= '0;
      request_q <= 1'b0;
      request_qq <= 1'b0;
      copy_q <= 1'b0;
      deferred_q <= 1'b0;
      deferred_qq <= 1'b0;
      gap_q <= GAP_FULL;
      gap_seen_q <= GAP_FULL;
      commit_running_q <= 1'b0;
      zero_ignored_step <= 1'b0;
      defer_step <= 1'b0;
      commit_step <= 1'b0;
    end else begin
      running_q <= running;
      phase_q <= phase_zero ? '0 : running ? phase_q + 1'b1 : '0;
      draining_q <= draining;
      drain_q <= drain;
      restart_q <= restart;
      stop_q <= stop;
      fast_cmd_q <= fast_cmd;
      request_q <= request && !copy_q;
      request_qq <= request_q;
      copy_q <= commit;
      deferred_q <= deferred;
      deferred_qq <= deferred_q;
      gap_q <= commit_running ? '0 : gap;
      gap_seen_q <= gap;
      commit_running_q <= commit_running;
      zero_ignored_step <= zero_ignored;
      defer_step <= defer;
      commit_step <= commit;
    end
  end

  // each counter follows its cause
  localparam logic [3:0][APB_ADDR_W-1:0] ADDRESSES = {
    REG_REFUSED_COUNT, REG_COMMIT_COUNT, REG_DEFER_COUNT, REG_CZ_IGNORED_COUNT
  };

  logic [3:0] steps;
  logic [3:0][APB_DATA_W-1:0] counts;

  assign steps  = {refused, commit_step, defer_step, zero_ignored_step};
  assign counts = {refused_count, commit_count, defer_count, zero_ignored_count};

  for (genvar counter = 0; counter < 4; counter++) begin : g_counter
    il_reg_counter_prop #(
        .ADDRESS(ADDRESSES[counter])
    ) u_counter_prop (
        .clk      (clk),
        .rst      (rst),
        .request  (psel && penable && pready),
        .write    (pwrite),
        .address  (paddr),
        .read_data(prdata),
        .error    (pslverr),
        .step     (steps[counter]),
        .count    (counts[counter])
    );
  end

  // induction helpers, the reference against the unit's registers
  slot_state_matches :
  assert property (@(posedge clk) disable iff (rst)
      unit_running == running_q && unit_stopped == stop_q && unit_fast_cmd == fast_cmd_q
      && unit_phase == phase_q && phase_q <= LAST_PHASE && unit_draining == draining_q)
  else $error("slot state differs from the reference");

  drain_state_matches :
  assert property (@(posedge clk) disable iff (rst)
      drain_q <= DRAIN_LAST
      && (!running_q || (draining_q ? 4'(unit_drain) + 1'b1 == 4'(drain_q) : !unit_draining))
      && (draining_q || unit_restart == restart_q))
  else $error("drain state differs from the reference");

  commit_state_matches :
  assert property (@(posedge clk) disable iff (rst)
      unit_request == request_q && unit_request_held == request_qq
      && unit_deferred == deferred_qq
      && unit_gap == (commit_running_q ? gap_seen_q : gap_q)
      && (running_q || gap_q == GAP_FULL) && (!deferred_q || request_q))
  else $error("commit state differs from the reference");

  steps_match :
  assert property (@(posedge clk) disable iff (rst)
      unit_zero_ignored == zero_ignored_step && unit_defer == defer_step
      && unit_commit == commit_step && unit_refuse == refused)
  else $error("counter steps differ from the reference");

endmodule
