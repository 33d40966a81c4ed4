module il_ro_buf_accept
  import il_pkg::*;
  import il_ro_buf_pkg::*;
#(
    parameter int unsigned PIPE_DEPTH = 512,
    parameter int unsigned DERAND_EVENTS = 16,
    localparam int unsigned OCCUPANCY_W = 8
) (
    input  logic                             clk,
    input  logic                             rst,
           il_slot_if.unit                   slot,
           il_cfg_if.unit                    cfg,
    input  logic           [            7:0] high_mark,
    input  logic           [            7:0] low_mark,
    input  logic                             release_event,
    input  logic           [   WINDOW_W-1:0] release_size,
    output logic                             event_push,
    output event_t                           event_entry,
    output logic                             copy_push,
    output copy_job_t                        copy_entry,
    output logic           [OCCUPANCY_W-1:0] occupancy,
    output logic                             throttle,
    output logic                             accepted,
    output logic                             dropped,
    output logic                             window_error,
    output logic                             throttle_slot
);

  localparam int unsigned CAPACITY = 4 * DERAND_EVENTS;
  localparam int unsigned REACH = (PIPE_DEPTH < 64) ? WINDOW_MIN_AGE : PIPE_DEPTH - WINDOW_MARGIN;
  localparam int unsigned MAX_WINDOW = 2 ** WINDOW_W - 1;

  logic [REACH-1:0] carried;
  logic [2**LATENCY_W-1:0] carried_by_age;
  logic [1:0] pre_error;
  logic [1:0][WINDOW_W-1:0] pre_window;
  logic [1:0][LATENCY_W-1:0] pre_latency;
  logic [1:0] pre_error_next;
  logic [1:0][WINDOW_W-1:0] pre_window_next;
  logic [1:0][LATENCY_W-1:0] pre_latency_next;
  logic pre_load;
  logic pre_reload;
  logic [EVENT_NUMBER_W-1:0] next_number;
  logic drop_pending;
  logic [WINDOW_W-1:0] release_size_q;
  logic throttle_last;
  logic error;
  logic [WINDOW_W-1:0] window;
  logic [WINDOW_W-1:0] size;
  logic [OCCUPANCY_W-1:0] grown;
  logic fits;
  logic kept;
  logic [OCCUPANCY_W-1:0] occupancy_next;
  logic occupancy_load;

  // Carried-a-crossing flags by age: bit a is the slot a + 1 slots before the
  // next one. Flags reset to 0, so slots before the start read as empty.
  always_ff @(posedge clk) begin
    if (rst) begin
      carried <= '0;
    end else if (slot.slot_start) begin
      carried <= {carried[REACH-2:0], slot.tag.valid};
    end
  end

  // ages beyond the reach read as empty, and every latency indexes in range
  assign carried_by_age = (2 ** LATENCY_W)'(carried);

  // Window checks for both banks, one cycle ahead of the slot start, so the
  // settings of the accept's sample cycle are used and the flag lookups are
  // off the occupancy path.
  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      logic [LATENCY_W-1:0] latency;
      logic [WINDOW_W-1:0] width;
      logic bad;
      latency = cfg.bank[epoch].readout_latency;
      width   = cfg.bank[epoch].readout_window;
      if (width == '0) begin
        width = WINDOW_W'(1);
      end
      bad = latency > LATENCY_W'(REACH) || latency < LATENCY_W'(WINDOW_MIN_AGE - 1) + LATENCY_W'(width);
      for (int offset = 0; offset < MAX_WINDOW; offset++) begin
        if (!bad && offset < int'(width)
            && !carried_by_age[latency-LATENCY_W'(1)-LATENCY_W'(offset)]) begin
          bad = 1'b1;
        end
      end
      pre_error_next[epoch]   = bad || rst;
      pre_window_next[epoch]  = width;
      pre_latency_next[epoch] = latency;
    end
  end

  // The checks are reloaded only when one of them changes, so that they can
  // be clock gated. Every reset cycle reloads them, as they have no reset, and
  // sets the error: the flags are cleared only at the end of the reset cycle,
  // and an accept in the first cycle after a one-cycle reset must not read a
  // window from before it.
  // The first cycle after reset reloads them too. A one-cycle reset loads the
  // settings from before it, unknown at power-up, and the change compare alone
  // would then never load known values in a simulation from X.
  always_ff @(posedge clk) begin
    if (rst) begin
      pre_reload <= 1'b1;
    end else begin
      pre_reload <= 1'b0;
    end
  end

  assign pre_load = rst || pre_reload || pre_error_next != pre_error
      || pre_window_next != pre_window || pre_latency_next != pre_latency;

  always_ff @(posedge clk) begin
    if (pre_load) begin
      pre_error   <= pre_error_next;
      pre_window  <= pre_window_next;
      pre_latency <= pre_latency_next;
    end
  end

  // accept
  assign error = pre_error[slot.tag.epoch];
  assign window = pre_window[slot.tag.epoch];
  assign size = error ? WINDOW_W'(1) : window;
  assign grown = occupancy + OCCUPANCY_W'(size);
  assign fits = grown <= OCCUPANCY_W'(CAPACITY);
  assign kept = slot.accept && fits;

  assign event_push = kept;
  assign event_entry.number = next_number;
  assign event_entry.accept_slot = slot.tag.slot;
  assign event_entry.first_slot = slot.tag.slot - SLOT_INDEX_W'(pre_latency[slot.tag.epoch]);
  assign event_entry.window = window;
  assign event_entry.error = error;
  assign event_entry.after_drop = drop_pending;

  assign copy_push = kept && !error;
  assign copy_entry.first_slot = event_entry.first_slot;
  assign copy_entry.window = window;

  assign accepted = slot.accept;
  assign dropped = slot.accept && !fits;
  assign window_error = kept && error;

  always_ff @(posedge clk) begin
    if (rst) begin
      next_number  <= '0;
      drop_pending <= 1'b0;
    end else if (slot.accept) begin
      next_number  <= next_number + 1'b1;
      drop_pending <= !fits;
    end
  end

  // Occupancy lags the specification by one cycle, because the accept is seen
  // one cycle after its sample. The release is delayed to match, and throttle
  // is decided from the next value.
  always_ff @(posedge clk) begin
    if (rst) begin
      release_size_q <= '0;
    end else begin
      release_size_q <= release_event ? release_size : '0;
    end
  end

  assign occupancy_next = (kept ? grown : occupancy) - OCCUPANCY_W'(release_size_q);
  assign occupancy_load = kept || release_size_q != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      occupancy <= '0;
      throttle <= 1'b0;
      throttle_last <= 1'b0;
    end else begin
      if (occupancy_load) begin
        occupancy <= occupancy_next;
      end
      if (occupancy_next >= high_mark) begin
        throttle <= 1'b1;
      end else if (occupancy_next <= low_mark) begin
        throttle <= 1'b0;
      end
      throttle_last <= throttle;
    end
  end

  // throttle at the port phase 0, one cycle before the slot start is seen
  assign throttle_slot = slot.slot_start && throttle_last;

endmodule
