module il_ctl_prop
  import il_pkg::*;
#(
    // In a proof one bit of the settings, chosen by the solver, stands for
    // all of them, because whole-record compares are too slow for it.
    parameter bit PROBE = 1'b0,
    // a probed bit fixed here keeps the other bits out of the proof
    parameter int PROBE_BIT = -1
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    // only CTRL.COMMIT_REQUEST is decoded from the write
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    pready,
    input logic                    running,
    input logic                    slot_start,
    input logic                    tag_valid,
    input logic                    tag_epoch,
    input logic                    commit,
    input cfg_t [             1:0] bank,
    input cfg_t                    shadow
);

  localparam int unsigned LIFE = LATENCY_SLOTS * PHASES;
  localparam int unsigned LIFE_W = $clog2(LIFE);

  // bits of the settings that are compared
  localparam int unsigned CFG_W = $bits(cfg_t);
  localparam int unsigned PROBE_W = $clog2(CFG_W);
  localparam int unsigned SEEN_W = PROBE ? 1 : CFG_W;

  logic [SEEN_W-1:0] shadow_seen;
  logic [SEEN_W-1:0] bank_seen[2];

  if (PROBE) begin : g_probe
    logic [PROBE_W-1:0] probe;
    logic [PROBE_W-1:0] bit_index;

    // read_slang drops the anyconst attribute, so the choice is a register
    // that keeps its unconstrained initial value
    always_ff @(posedge clk) begin
      probe <= probe;
    end

    always_comb begin
      assume (probe < PROBE_W'(CFG_W));
    end

    assign bit_index = (PROBE_BIT >= 0) ? PROBE_W'(PROBE_BIT) : probe;
    assign shadow_seen = shadow[bit_index];
    assign bank_seen[0] = bank[0][bit_index];
    assign bank_seen[1] = bank[1][bit_index];
  end else begin : g_whole
    assign shadow_seen  = shadow;
    assign bank_seen[0] = bank[0];
    assign bank_seen[1] = bank[1];
  end

  // cycles left in the life of the last crossing of each epoch
  logic [       1:0][LIFE_W-1:0] life_q;
  logic [       1:0]             bank_changed;
  logic [SEEN_W-1:0]             bank_q       [2];

  always_ff @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (rst) begin
        life_q[e] <= '0;
      end else if (slot_start && tag_valid && tag_epoch == 1'(e)) begin
        life_q[e] <= LIFE_W'(LIFE - 1);
      end else if (life_q[e] != '0) begin
        life_q[e] <= life_q[e] - 1'b1;
      end
    end
    bank_q <= bank_seen;
  end

  for (genvar e = 0; e < 2; e++) begin : g_bank
    assign bank_changed[e] = bank_seen[e] != bank_q[e];

    bank_quiet_in_flight :
    assert property (@(posedge clk) disable iff (rst) !bank_changed[e] || life_q[e] == '0)
    else
      $error(
          "bank %0d written %0d cycles into the life of one of its crossings",
          e,
          LIFE - int'(life_q[e])
      );
  end

  // epoch held through the slot
  logic epoch_q;

  always_ff @(posedge clk) begin
    epoch_q <= tag_epoch;
  end

  epoch_fixed_in_slot :
  assert property (@(posedge clk) disable iff (rst)
      !(running && !slot_start) || tag_epoch == epoch_q)
  else $error("crossing epoch changed inside its slot");

  // commit request and copy
  logic              request_write;
  logic              pending_q;
  logic [SEEN_W-1:0] snapshot_q;
  logic              check_next_q;
  logic              epoch_before_q;
  logic [SEEN_W-1:0] copied_q;
  logic              stopped_copy_q;

  assign request_write = psel && penable && pwrite && pready && pstrb[0] &&
      pwdata[CTRL_COMMIT_REQUEST] && paddr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2];

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_q <= 1'b0;
      check_next_q <= 1'b0;
      stopped_copy_q <= 1'b0;
    end else begin
      stopped_copy_q <= commit && !running;
      if (commit) begin
        pending_q <= 1'b0;
        copied_q <= snapshot_q;
        check_next_q <= running;
        epoch_before_q <= tag_epoch;
      end else if (slot_start && tag_valid) begin
        check_next_q <= 1'b0;
      end
      // A request written while one is pending is taken by that commit. A
      // running commit clears the request bit a cycle before the bank is
      // written, so a request in that cycle is a new one.
      if (request_write && (!pending_q || (commit && running))) begin
        pending_q  <= 1'b1;
        snapshot_q <= shadow_seen;
      end
    end
  end

  commit_after_request :
  assert property (@(posedge clk) disable iff (rst) !commit || pending_q)
  else $error("commit without a request");

  shadow_held_while_pending :
  assert property (@(posedge clk) disable iff (rst) !pending_q || shadow_seen == snapshot_q)
  else $error("shadow register written between the commit request and the copy");

  stopped_commit_fills_both :
  assert property (@(posedge clk) disable iff (rst)
      !stopped_copy_q || (bank_seen[0] == copied_q && bank_seen[1] == copied_q))
  else $error("commit while stopped did not copy the shadow into both banks");

  next_crossing_uses_copy :
  assert property (@(posedge clk) disable iff (rst)
      !(check_next_q && slot_start && tag_valid) || bank_seen[tag_epoch] == copied_q)
  else $error("first crossing after a commit reads a bank that differs from the shadow");

  next_crossing_flips_epoch :
  assert property (@(posedge clk) disable iff (rst)
      !(check_next_q && slot_start && tag_valid) || tag_epoch != epoch_before_q)
  else $error("first crossing after a commit kept the old epoch");

endmodule
