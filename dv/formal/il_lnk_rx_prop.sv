module il_lnk_rx_prop
  import il_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    // In a proof one link and one skew are chosen by the solver, because
    // following every link and skew with data is too large for it.
    parameter bit WATCH = 1'b0,
    // a watched link fixed here keeps the other receivers out of the proof
    parameter int WATCH_LINK = -1,
    // proofs clear this, because the solver cannot carry the CRC logic in time
    parameter bit CRC = 1'b1,
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD
) (
    input logic                                                                  clk,
    input logic                                                                  rst,
    input logic         [      FAST_CMD_W-1:0]                                   fast_cmd,
    input logic                                                                  psel,
    input logic                                                                  penable,
    input logic                                                                  pwrite,
    input logic         [      APB_ADDR_W-1:0]                                   paddr,
    input logic         [      APB_DATA_W-1:0]                                   pwdata,
    input logic         [    APB_DATA_W/8-1:0]                                   pstrb,
    input logic                                                                  pready,
    input logic         [           LINKS-1:0][    WORD_W-1:0]                   link_data,
    input logic         [           LINKS-1:0]                                   link_valid,
    input logic         [           LINKS-1:0]                                   link_sof,
    input logic                                                                  slot_start,
    input logic                                                                  slot_valid,
    input logic         [    SLOT_INDEX_W-1:0]                                   slot_index_seen,
    input logic                                                                  slot_epoch,
    input logic         [                 1:0][FULL_LINKS-1:0]                   link_mask,
    input logic         [           LINKS-1:0]                                   inject_select,
    input logic                                                                  column_valid,
    input logic         [    WORD_INDEX_W-1:0]                                   column_group,
    input logic                                                                  column_crossing,
    input logic         [          BCID_W-1:0]                                   column_bcid,
    input logic         [    SLOT_INDEX_W-1:0]                                   column_slot,
    input link_status_e [           LINKS-1:0]                                   column_status,
    input logic         [COLUMNS_PER_WORD-1:0][      ROWS-1:0][TOWER_CODE_W-1:0] column_code
);

  localparam int unsigned LINKS_PER_COLUMN = ROWS / TOWERS_PER_WORD;
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned SKEWS = MAX_SKEW + 1;
  localparam int unsigned CHECKED = WATCH ? 1 : LINKS;
  localparam int unsigned LINK_W = $clog2(LINKS);

  logic                    running;
  logic [     PHASE_W-1:0] phase;
  logic                    crossing;
  logic                    crossing_start;
  logic                    zero;
  logic [      BCID_W-1:0] bcid;
  logic [SLOT_INDEX_W-1:0] slot_index;
  logic                    links_down;

  il_slot_ref u_slot_ref (
      .clk           (clk),
      .rst           (rst),
      .fast_cmd      (fast_cmd),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pready        (pready),
      .running       (running),
      .phase         (phase),
      .crossing      (crossing),
      .crossing_start(crossing_start),
      .zero          (zero),
      .bcid          (bcid),
      .slot_index    (slot_index),
      .links_down    (links_down)
  );

  // crossings started by the reference, by slot index
  logic [ENTRIES-1:0]                   entry_open;
  logic [ENTRIES-1:0][SLOT_INDEX_W-1:0] entry_slot;
  logic [ENTRIES-1:0][      BCID_W-1:0] entry_bcid;
  logic [ENTRY_W-1:0]                   start_entry;

  assign start_entry = slot_index[ENTRY_W-1:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_open <= '0;
    end else if (crossing_start) begin
      entry_open[start_entry] <= 1'b1;
      entry_slot[start_entry] <= slot_index;
      entry_bcid[start_entry] <= bcid;
    end
  end

  // epoch of each crossing as the slot interface gave it, for the link masks
  logic [ENTRIES-1:0]                   epoch_open;
  logic [ENTRIES-1:0][SLOT_INDEX_W-1:0] epoch_slot;
  logic [ENTRIES-1:0]                   epoch_bit;

  always_ff @(posedge clk) begin
    if (rst) begin
      epoch_open <= '0;
    end else if (slot_start && slot_valid) begin
      epoch_open[slot_index_seen[ENTRY_W-1:0]] <= 1'b1;
      epoch_slot[slot_index_seen[ENTRY_W-1:0]] <= slot_index_seen;
      epoch_bit[slot_index_seen[ENTRY_W-1:0]]  <= slot_epoch;
    end
  end

  // released crossing
  logic               release_cycle;
  logic [ENTRY_W-1:0] release_entry;
  logic               release_known;

  assign release_cycle = column_valid && column_crossing;
  assign release_entry = column_slot[ENTRY_W-1:0];
  assign release_known = entry_open[release_entry] && entry_slot[release_entry] == column_slot
      && entry_bcid[release_entry] == column_bcid;

  released_crossing_started :
  assert property (@(posedge clk) disable iff (rst) !release_cycle || release_known)
  else
    $error(
        "released crossing %0d (slot %0d) was not started with that number",
        column_bcid,
        column_slot
    );

  // checked links
  logic [CHECKED-1:0][LINK_W-1:0] checked_link;
  logic [PHASE_W-1:0] watch_skew;

  if (WATCH) begin : g_watch
    logic [ LINK_W-1:0] link;
    logic [PHASE_W-1:0] skew;

    // read_slang drops the anyconst attribute, so each choice is a register
    // that keeps its unconstrained initial value
    always_ff @(posedge clk) begin
      link <= link;
      skew <= skew;
    end

    always_comb begin
      assume (link < LINK_W'(LINKS));
      assume (skew <= PHASE_W'(MAX_SKEW));
    end

    assign checked_link[0] = (WATCH_LINK >= 0) ? LINK_W'(WATCH_LINK) : link;
    assign watch_skew = skew;
  end else begin : g_every
    for (genvar c = 0; c < CHECKED; c++) begin : g_link
      assign checked_link[c] = LINK_W'(c);
    end
    assign watch_skew = '0;
  end

  for (genvar c = 0; c < CHECKED; c++) begin : g_check
    logic [LINK_W-1:0] link;
    logic              valid;
    logic              sof;
    logic [WORD_W-1:0] word;

    assign link  = checked_link[c];
    assign valid = link_valid[link];
    assign sof   = link_sof[link];
    assign word  = link_data[link];

    function automatic logic masked_in(input logic [SLOT_INDEX_W-1:0] slot);
      logic [ENTRY_W-1:0] entry;
      entry = slot[ENTRY_W-1:0];
      return epoch_open[entry] && epoch_slot[entry] == slot &&
          link_mask[epoch_bit[entry]][int'(link)];
    endfunction

    // one frame chain per skew, with data where it is checked
    logic [SKEWS:0]                                done;
    logic [SKEWS:0]                                locked;
    logic [SKEWS:0]                                header_ok;
    logic [SKEWS:0]                                crc_ok;
    logic [SKEWS:0][ SLOT_INDEX_W-1:0]             frame_slot;
    logic [SKEWS:0][PAYLOAD_WORDS-1:0][WORD_W-1:0] payload;
    logic [SKEWS:0]                                counted;
    logic [SKEWS:0]                                with_data;

    for (genvar s = 0; s <= SKEWS; s++) begin : g_skew
      localparam bit WATCHED = s == SKEWS;

      if (!WATCHED || WATCH) begin : g_frame
        logic [PHASE_W-1:0] skew;
        logic               masked;

        assign skew   = WATCHED ? watch_skew : PHASE_W'(s);
        assign masked = masked_in(frame_slot[s]);

        il_lnk_rx_prop_frame #(
            .CRC(CRC && (WATCHED || !WATCH))
        ) u_frame (
            .clk       (clk),
            .skew      (skew),
            .valid     (valid),
            .sof       (sof),
            .word      (word),
            .running   (running),
            .phase     (phase),
            .crossing  (crossing),
            .zero      (zero),
            .bcid      (bcid),
            .slot_index(slot_index),
            .links_down(links_down),
            .masked    (masked),
            .frame_slot(frame_slot[s]),
            .done      (done[s]),
            .locked    (locked[s]),
            .header_ok (header_ok[s]),
            .crc_ok    (crc_ok[s]),
            .payload   (payload[s])
        );
      end else begin : g_none
        assign done[s] = 1'b0;
        assign locked[s] = 1'b0;
        assign header_ok[s] = 1'b0;
        assign crc_ok[s] = 1'b0;
        assign frame_slot[s] = '0;
        assign payload[s] = '0;
      end

      // the watched skew replaces the framing-only chain of the same skew
      if (WATCHED) begin : g_counted
        assign counted[s]   = WATCH;
        assign with_data[s] = 1'b1;
      end else begin : g_counted
        assign counted[s]   = !WATCH || PHASE_W'(s) != watch_skew;
        assign with_data[s] = !WATCH;
      end
    end

    // frame results per crossing
    logic [ENTRIES-1:0]                                result_locked;
    logic [ENTRIES-1:0]                                result_data;
    logic [ENTRIES-1:0]                                result_header_ok;
    logic [ENTRIES-1:0]                                result_crc_ok;
    logic [ENTRIES-1:0][PAYLOAD_WORDS-1:0][WORD_W-1:0] result_payload;

    always_ff @(posedge clk) begin
      if (rst) begin
        result_locked <= '0;
      end else begin
        if (crossing_start) begin
          result_locked[start_entry] <= 1'b0;
        end
        for (int s = 0; s <= SKEWS; s++) begin
          if (done[s] && counted[s] && locked[s] &&
              entry_slot[frame_slot[s][ENTRY_W-1:0]] == frame_slot[s]) begin
            result_locked[frame_slot[s][ENTRY_W-1:0]] <= 1'b1;
            result_data[frame_slot[s][ENTRY_W-1:0]]   <= with_data[s];
            if (with_data[s]) begin
              result_header_ok[frame_slot[s][ENTRY_W-1:0]] <= header_ok[s];
              result_crc_ok[frame_slot[s][ENTRY_W-1:0]] <= crc_ok[s];
              result_payload[frame_slot[s][ENTRY_W-1:0]] <= payload[s];
            end
          end
        end
      end
    end

    // towers of this link in the released column group
    logic [$clog2(COLUMNS_PER_WORD)-1:0]                   position;
    logic [            $clog2(ROWS)-1:0]                   row;
    logic                                                  in_grid;
    logic [         TOWERS_PER_WORD-1:0][TOWER_CODE_W-1:0] towers;
    logic [                  WORD_W-1:0]                   expected;
    logic                                                  injected_q;
    logic                                                  injected_held;
    logic                                                  injected;
    logic                                                  good;

    assign position = ($clog2(COLUMNS_PER_WORD))'(int'(link) / LINKS_PER_COLUMN);
    assign row = ($clog2(ROWS))'(TOWERS_PER_WORD * (int'(link) % LINKS_PER_COLUMN));
    assign in_grid = COLUMNS_PER_WORD * int'(column_group) + int'(position) < COLS;
    assign towers[0] = column_code[position][row];
    assign towers[1] = column_code[position][row+1];
    assign expected = result_payload[release_entry][column_group];

    // Pattern injection replaces a link's payload and status, so such a link is
    // not checked. The receiver samples the selection one cycle before group 0
    // and keeps it for the crossing, whatever the selection does later.
    always_ff @(posedge clk) begin
      injected_q <= inject_select[link];
      if (release_cycle && column_group == '0) begin
        injected_held <= injected_q;
      end
    end

    assign injected = (column_group == '0) ? injected_q : injected_held;
    assign good = column_status[link] == LINK_GOOD;

    released_good_has_frame :
    assert property (@(posedge clk) disable iff (rst)
        !release_cycle || !good || injected || result_locked[release_entry])
    else
      $error(
          "link %0d released good for crossing %0d with no intact frame chain", link, column_bcid
      );

    released_good_header :
    assert property (@(posedge clk) disable iff (rst)
        !release_cycle || !good || injected || !result_locked[release_entry] ||
        !result_data[release_entry] ||
        (result_header_ok[release_entry] && result_crc_ok[release_entry]))
    else
      $error(
          "link %0d released good for crossing %0d with a header or CRC error", link, column_bcid
      );

    released_good_towers :
    assert property (@(posedge clk) disable iff (rst)
        !release_cycle || !good || injected || !result_locked[release_entry] ||
        !result_data[release_entry] || !in_grid || towers == expected)
    else
      $error(
          "link %0d crossing %0d word %0d: towers %h, frame word %h",
          link,
          column_bcid,
          column_group + 1,
          towers,
          expected
      );

    released_bad_zero :
    assert property (@(posedge clk) disable iff (rst)
        !release_cycle || good || injected || !in_grid || towers == '0)
    else
      $error(
          "link %0d crossing %0d word %0d: status %0d with towers %h",
          link,
          column_bcid,
          column_group + 1,
          column_status[link],
          towers
      );
  end

endmodule
