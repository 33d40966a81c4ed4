module il_ctl
  import il_pkg::*;
#(
    // The register map and the configuration record are the same in every
    // build, so the geometry parameters only keep the instance uniform.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned ROWS   = FULL_ROWS,
    parameter int unsigned COLS   = FULL_COLS,
    parameter int unsigned HALO   = FULL_HALO,
    parameter int unsigned PLANES = FULL_PLANES
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                             clk,
    input  logic                             rst,
    input  logic          [  FAST_CMD_W-1:0] fast_cmd,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic          [  APB_ADDR_W-1:0] paddr,
    input  logic          [  APB_DATA_W-1:0] pwdata,
    input  logic          [APB_DATA_W/8-1:0] pstrb,
    // protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             pready,
    output logic          [  APB_DATA_W-1:0] prdata,
    output logic                             pslverr,
    output logic                             irq,
           il_slot_if.ctl                    slot,
           il_cfg_if.ctl                     cfg,
           il_reg_if.host                    mon_bus,
           il_reg_if.host                    readout_bus
);

  logic                    running;
  logic [     PHASE_W-1:0] phase;
  logic                    slot_start;
  tag_t                    tag;
  logic                    crossing_zero;
  logic                    resync;
  logic                    accept;
  logic                    test_pulse;
  logic                    slot_end;
  logic                    stop;
  logic                    zero_ignored;
  logic                    running_view;
  logic                    draining_view;
  logic [      BCID_W-1:0] bcid_view;
  logic [SLOT_INDEX_W-1:0] slot_index_view;
  logic                    restart_request;
  logic                    commit_request;
  logic                    commit;
  logic                    defer;
  logic                    deferred_next;
  logic                    epoch;
  logic                    epoch_next;
  logic [             1:0] bank_write;
  cfg_t                    shadow;
  cfg_t [             1:0] bank;
  logic [  APB_DATA_W-1:0] local_read_data;
  logic                    local_error;
  logic                    local_refused;
  logic                    write_enable;
  logic                    refuse;

  // slot timing and fast commands
  il_ctl_slot u_slot (
      .clk            (clk),
      .rst            (rst),
      .fast_cmd       (fast_cmd),
      .restart_request(restart_request),
      .epoch          (epoch),
      .running        (running),
      .phase          (phase),
      .slot_start     (slot_start),
      .tag            (tag),
      .crossing_zero  (crossing_zero),
      .resync         (resync),
      .accept         (accept),
      .test_pulse     (test_pulse),
      .slot_end       (slot_end),
      .stop           (stop),
      .zero_ignored   (zero_ignored),
      .running_view   (running_view),
      .draining_view  (draining_view),
      .bcid_view      (bcid_view),
      .slot_index_view(slot_index_view)
  );

  // commit sequencing and banks
  il_ctl_commit u_commit (
      .clk           (clk),
      .rst           (rst),
      .running       (running),
      .slot_start    (slot_start),
      .slot_end      (slot_end),
      .stop          (stop),
      .resync        (resync),
      .commit_request(commit_request),
      .shadow        (shadow),
      .commit        (commit),
      .defer         (defer),
      .deferred_next (deferred_next),
      .epoch         (epoch),
      .epoch_next    (epoch_next),
      .bank_write    (bank_write),
      .bank          (bank)
  );

  // register file
  il_ctl_regs u_regs (
      .clk            (clk),
      .rst            (rst),
      .word           (paddr[APB_ADDR_W-1:2]),
      .write          (pwrite),
      .write_data     (pwdata),
      .strobe         (pstrb),
      .write_enable   (write_enable),
      .refuse         (refuse),
      .read_data      (local_read_data),
      .error          (local_error),
      .refused        (local_refused),
      .running_view   (running_view),
      .draining_view  (draining_view),
      .bcid_view      (bcid_view),
      .slot_index_view(slot_index_view),
      .zero_ignored   (zero_ignored),
      .commit         (commit),
      .defer          (defer),
      .deferred_next  (deferred_next),
      .epoch_next     (epoch_next),
      .irq_event      (mon_bus.irq_event | readout_bus.irq_event),
      .commit_request (commit_request),
      .restart_request(restart_request),
      .shadow         (shadow),
      .irq            (irq)
  );

  // apb slave
  il_ctl_apb u_apb (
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
      .local_read_data(local_read_data),
      .local_error    (local_error),
      .local_refused  (local_refused),
      .write_enable   (write_enable),
      .refuse         (refuse),
      .mon_bus        (mon_bus),
      .readout_bus    (readout_bus)
  );

  assign slot.running = running;
  assign slot.phase = phase;
  assign slot.slot_start = slot_start;
  assign slot.tag = tag;
  assign slot.crossing_zero = crossing_zero;
  assign slot.resync = resync;
  assign slot.accept = accept;
  assign slot.test_pulse = test_pulse;
  assign slot.commit = |bank_write;
  assign cfg.bank = bank;

endmodule
