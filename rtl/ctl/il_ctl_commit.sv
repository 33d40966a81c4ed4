module il_ctl_commit
  import il_pkg::*;
  import il_ctl_pkg::*;
(
    input  logic       clk,
    input  logic       rst,
    input  logic       running,
    input  logic       slot_start,
    input  logic       slot_end,
    input  logic       stop,
    input  logic       resync,
    input  logic       commit_request,
    input  cfg_t       shadow,
    output logic       commit,
    output logic       defer,
    output logic       deferred_next,
    output logic       epoch,
    output logic       epoch_next,
    output logic [1:0] bank_write,
    output cfg_t [1:0] bank
);

  localparam int unsigned GAP_W = $clog2(COMMIT_DRAIN_SLOTS + 1);
  localparam logic [GAP_W-1:0] GAP_CLEAR = GAP_W'(COMMIT_DRAIN_SLOTS);

  logic [GAP_W-1:0] gap_q;
  logic [GAP_W-1:0] gap_d;
  logic             deferred_q;
  logic             epoch_q;
  logic             write_pending_q;
  logic             spaced;
  logic             commit_running;
  logic             commit_stopped;
  logic             request_held_q;
  logic             request_sampled;

  // A request written in the port cycle of the resync sample reaches this
  // decision one cycle later, so only a request already held in that port
  // cycle counts for a resync.
  assign request_sampled = commit_request && request_held_q;

  // commit decision
  assign spaced = gap_q == GAP_CLEAR;
  assign commit_running = slot_start && request_sampled && spaced && (resync || deferred_q);
  assign commit_stopped = commit_request && !running;
  assign commit = commit_running || commit_stopped;
  assign defer = slot_start && resync && request_sampled && !deferred_q && !spaced;
  assign deferred_next = !commit && (deferred_q || defer);

  // slots since the last commit, saturating
  always_comb begin
    gap_d = gap_q;
    if (commit_running) begin
      gap_d = '0;
    end else if (stop) begin
      gap_d = GAP_CLEAR;
    end else if (slot_end && !spaced) begin
      gap_d = gap_q + 1'b1;
    end
  end

  // A running commit writes the idle bank one cycle after the decision, in
  // phase 1, and flips the epoch on the same edge. While stopped both banks are
  // written at the decision edge, so a slot started in the next cycle already
  // runs on the new settings.
  assign epoch = epoch_q;
  assign epoch_next = write_pending_q ? !epoch_q : epoch_q;
  assign bank_write[0] = commit_stopped || (write_pending_q && epoch_q);
  assign bank_write[1] = commit_stopped || (write_pending_q && !epoch_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      gap_q <= GAP_CLEAR;
      deferred_q <= 1'b0;
      epoch_q <= 1'b0;
      write_pending_q <= 1'b0;
      request_held_q <= 1'b0;
    end else begin
      request_held_q <= commit_request;
      gap_q <= gap_d;
      deferred_q <= deferred_next;
      epoch_q <= epoch_next;
      write_pending_q <= commit_running;
    end
  end

  // committed banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_ff @(posedge clk) begin
      if (rst) begin
        bank[b] <= CFG_RESET;
      end else if (bank_write[b]) begin
        bank[b] <= shadow;
      end
    end
  end

endmodule
