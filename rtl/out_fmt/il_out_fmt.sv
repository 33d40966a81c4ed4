module il_out_fmt
  import il_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned HALO = FULL_HALO,
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD,
    localparam int unsigned REGION_ROWS = (ROWS - 2 * HALO) / 2,
    localparam int unsigned REGIONS = REGION_ROWS * REGION_ROWS
) (
    input  logic                                       clk,
    input  logic                                       rst,
           il_slot_if.unit                             slot,
           il_cfg_if.unit                              cfg,
           il_col_if.sink                              column,
           il_eg_if.sink                               region,
           il_sum_if.sink                              sum,
           il_obj_if.sink                              objects,
    output logic           [OUT_LINKS-1:0][WORD_W-1:0] obj_data,
    output logic                                       obj_valid,
    output logic                                       obj_sof
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned PAYLOAD = OUT_LINKS * PAYLOAD_WORDS;
  localparam int unsigned REGION_WORDS = 7;
  localparam int unsigned WORD_EG = 0;
  localparam int unsigned WORD_JET = WORD_EG + EG_OBJECTS;
  localparam int unsigned WORD_TOTAL = WORD_JET + JET_OBJECTS;
  localparam int unsigned WORD_MISSING_X = WORD_TOTAL + 1;
  localparam int unsigned WORD_MISSING_Y = WORD_TOTAL + 2;
  localparam int unsigned WORD_BAD = WORD_TOTAL + 3;
  localparam int unsigned WORD_REGION = WORD_BAD + 2;
  localparam int unsigned BAD_BITS = 2 * WORD_W;
  localparam int unsigned PILEUP_LSB = 4;
  localparam int unsigned REGION_BITS = REGION_WORDS * WORD_W;
  localparam logic [PHASE_W-1:0] PHASE_ASSEMBLE = 4'd4;
  localparam logic [PHASE_W-1:0] PHASE_CRC = 4'd5;
  localparam logic [PHASE_W-1:0] PHASE_LAUNCH = 4'd7;
  localparam logic [OUT_SUM_W-1:0] TOTAL_LIMIT = '1;
  localparam logic signed [MISSING_W-1:0] MISSING_MAX = (1 <<< (OUT_SUM_W - 1)) - 1;
  localparam logic signed [MISSING_W-1:0] MISSING_MIN = -(1 <<< (OUT_SUM_W - 1));

  typedef logic [PAYLOAD-1:0][WORD_W-1:0] payload_t;

  // per-crossing collection, indexed by slot index
  tag_t                                             entry_tag        [ENTRIES];
  logic                                             entry_seen       [ENTRIES];
  logic        [      LINKS-1:0]                    entry_bad        [ENTRIES];
  logic        [REGION_ROWS-1:0][REGION_CODE_W-1:0] entry_code       [ENTRIES] [REGION_ROWS];
  logic                                             entry_has_regions[ENTRIES];
  logic                                             entry_has_sum    [ENTRIES];
  logic        [ TOTAL_ET_W-1:0]                    entry_total      [ENTRIES];
  logic signed [  MISSING_W-1:0]                    entry_missing_x  [ENTRIES];
  logic signed [  MISSING_W-1:0]                    entry_missing_y  [ENTRIES];
  logic                                             entry_sum_sat    [ENTRIES];
  logic                                             entry_has_objects[ENTRIES];
  eg_object_t  [ EG_OBJECTS-1:0]                    entry_eg         [ENTRIES];
  jet_object_t [JET_OBJECTS-1:0]                    entry_jet        [ENTRIES];
  pileup_t                                          entry_pileup     [ENTRIES];

  logic        [    ENTRY_W-1:0]                    column_entry;
  logic        [    ENTRY_W-1:0]                    region_entry;
  logic        [    ENTRY_W-1:0]                    sum_entry;
  logic        [    ENTRY_W-1:0]                    objects_entry;

  assign column_entry  = column.tag.slot[ENTRY_W-1:0];
  assign region_entry  = region.tag.slot[ENTRY_W-1:0];
  assign sum_entry     = sum.tag.slot[ENTRY_W-1:0];
  assign objects_entry = objects.tag.slot[ENTRY_W-1:0];

  // link status opens an entry
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_seen[entry] <= 1'b0;
        entry_has_regions[entry] <= 1'b0;
        entry_has_sum[entry] <= 1'b0;
        entry_has_objects[entry] <= 1'b0;
      end
    end else begin
      if (column.valid && column.group == '0) begin
        entry_seen[column_entry] <= 1'b1;
        entry_has_regions[column_entry] <= 1'b0;
        entry_has_sum[column_entry] <= 1'b0;
        entry_has_objects[column_entry] <= 1'b0;
      end
      if (region.valid) begin
        entry_has_regions[region_entry] <= 1'b1;
      end
      if (sum.valid) begin
        entry_has_sum[sum_entry] <= 1'b1;
      end
      if (objects.valid) begin
        entry_has_objects[objects_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (column.valid && column.group == '0) begin
      entry_tag[column_entry] <= column.tag;
      for (int link = 0; link < LINKS; link++) begin
        entry_bad[column_entry][link] <= column.status[link] inside {LINK_CRC_ERR, LINK_BCID_ERR, LINK_DOWN};
      end
    end
  end

  // One load per entry and region column, so that every column of codes
  // shares one enable and can be clock gated. Codes are stored by column.
  logic [ENTRIES-1:0][REGION_ROWS-1:0] code_load;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_code_entry
    for (genvar region_col = 0; region_col < REGION_ROWS; region_col++) begin : g_code_col
      assign code_load[entry][region_col] = region.valid && region_entry == ENTRY_W'(entry)
          && region.region_col == REGION_INDEX_W'(region_col);

      always_ff @(posedge clk) begin
        if (code_load[entry][region_col]) begin
          entry_code[entry][region_col] <= region.code;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum.valid) begin
      entry_total[sum_entry] <= sum.total_et;
      entry_missing_x[sum_entry] <= sum.missing_x;
      entry_missing_y[sum_entry] <= sum.missing_y;
      entry_sum_sat[sum_entry] <= sum.saturated;
    end
    // the sums are read behind their flag by the limit comparators, so they hold no start-up X
    if (rst) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_total[entry] <= '0;
        entry_missing_x[entry] <= '0;
        entry_missing_y[entry] <= '0;
        entry_sum_sat[entry] <= 1'b0;
      end
    end
  end

  // An object loads only when it or the held one is valid. The reset clears the valid
  // flags, which the load enables read.
  logic [ENTRIES-1:0][ EG_OBJECTS-1:0] eg_load;
  logic [ENTRIES-1:0][JET_OBJECTS-1:0] jet_load;
  logic [ENTRIES-1:0]                  pileup_load;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int object = 0; object < EG_OBJECTS; object++) begin
        eg_load[entry][object] = objects.valid && objects_entry == ENTRY_W'(entry) &&
            (objects.eg[object].valid || entry_eg[entry][object].valid);
      end
      for (int object = 0; object < JET_OBJECTS; object++) begin
        jet_load[entry][object] = objects.valid && objects_entry == ENTRY_W'(entry) &&
            (objects.jet[object].valid || entry_jet[entry][object].valid);
      end
      pileup_load[entry] = objects.valid && objects_entry == ENTRY_W'(entry) &&
          (objects.pileup != '0 || entry_pileup[entry] != '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int object = 0; object < EG_OBJECTS; object++) begin
        if (rst) begin
          entry_eg[entry][object] <= '0;
        end else if (eg_load[entry][object]) begin
          entry_eg[entry][object] <= objects.eg[object];
        end
      end
      for (int object = 0; object < JET_OBJECTS; object++) begin
        if (rst) begin
          entry_jet[entry][object] <= '0;
        end else if (jet_load[entry][object]) begin
          entry_jet[entry][object] <= objects.jet[object];
        end
      end
      if (rst) begin
        entry_pileup[entry] <= '0;
      end else if (pileup_load[entry]) begin
        entry_pileup[entry] <= objects.pileup;
      end
    end
  end

  // output schedule
  logic [SLOT_INDEX_W-1:0] frame_slot;
  logic [ENTRY_W-1:0] frame_entry;
  logic frame_due;

  assign frame_slot = slot.tag.slot - SLOT_INDEX_W'(LATENCY_SLOTS - 1);
  assign frame_entry = frame_slot[ENTRY_W-1:0];
  assign frame_due = slot.running && entry_seen[frame_entry]
      && entry_tag[frame_entry].valid && entry_tag[frame_entry].slot == frame_slot;

  function automatic logic [WORD_W-1:0] limit_missing(input logic signed [MISSING_W-1:0] value,
                                                      input logic saturated);
    logic [OUT_SUM_W-1:0] limited;
    logic overflow;
    overflow = value > MISSING_MAX || value < MISSING_MIN;
    if (value > MISSING_MAX) begin
      limited = {1'b0, {(OUT_SUM_W - 1) {1'b1}}};
    end else if (value < MISSING_MIN) begin
      limited = {1'b1, {(OUT_SUM_W - 1) {1'b0}}};
    end else begin
      limited = value[OUT_SUM_W-1:0];
    end
    return {10'd0, overflow, saturated, limited};
  endfunction

  // payload assembly
  payload_t payload_next;
  logic     flagged_next;

  always_comb begin
    logic [BAD_BITS-1:0] bad_bits;
    logic [REGION_BITS-1:0] region_bits;
    logic [TOTAL_ET_W-1:0] total;
    logic total_overflow;
    logic sum_sat;

    payload_next = '0;
    flagged_next = 1'b0;

    for (int object = 0; object < EG_OBJECTS; object++) begin
      eg_object_t eg;
      eg = entry_eg[frame_entry][object];
      if (entry_has_objects[frame_entry] && eg.valid) begin
        payload_next[WORD_EG+object] = {1'b1, 7'd0, eg.code, eg.region, eg.saturated, eg.et};
        flagged_next = flagged_next | eg.saturated;
      end
    end

    for (int object = 0; object < JET_OBJECTS; object++) begin
      jet_object_t jet;
      jet = entry_jet[frame_entry][object];
      if (entry_has_objects[frame_entry] && jet.valid) begin
        payload_next[WORD_JET+object] = {
          1'b1, 4'd0, jet.excluded, jet.position, jet.saturated, jet.et
        };
        flagged_next = flagged_next | jet.saturated;
      end
    end

    total = entry_has_sum[frame_entry] ? entry_total[frame_entry] : '0;
    sum_sat = entry_has_sum[frame_entry] && entry_sum_sat[frame_entry];
    total_overflow = |total[TOTAL_ET_W-1:OUT_SUM_W];
    payload_next[WORD_TOTAL] = {
      10'd0, total_overflow, sum_sat, total_overflow ? TOTAL_LIMIT : total[OUT_SUM_W-1:0]
    };
    if (entry_has_sum[frame_entry]) begin
      payload_next[WORD_MISSING_X] = limit_missing(entry_missing_x[frame_entry], sum_sat);
      payload_next[WORD_MISSING_Y] = limit_missing(entry_missing_y[frame_entry], sum_sat);
    end
    flagged_next = flagged_next | payload_next[WORD_TOTAL][21] | payload_next[WORD_TOTAL][20]
        | payload_next[WORD_MISSING_X][21] | payload_next[WORD_MISSING_Y][21];

    bad_bits = '0;
    bad_bits[LINKS-1:0] = entry_bad[frame_entry];
    if (entry_has_objects[frame_entry]) begin
      bad_bits[WORD_W+PILEUP_LSB+:$bits(pileup_t)] = entry_pileup[frame_entry];
    end
    payload_next[WORD_BAD] = bad_bits[WORD_W-1:0];
    payload_next[WORD_BAD+1] = bad_bits[BAD_BITS-1:WORD_W];

    region_bits = '0;
    for (int index = 0; index < REGIONS; index++) begin
      if (entry_has_regions[frame_entry]) begin
        region_bits[(index/OUT_REGION_CODES_PER_WORD)*WORD_W
                    +(index%OUT_REGION_CODES_PER_WORD)*REGION_CODE_W+:REGION_CODE_W] =
            entry_code[frame_entry][index%REGION_ROWS][index/REGION_ROWS];
      end
    end
    for (int word = 0; word < REGION_WORDS; word++) begin
      payload_next[WORD_REGION+word] = region_bits[word*WORD_W+:WORD_W];
    end
  end

  // assembled frame
  payload_t                               payload;
  logic     [   OUT_LINKS-1:0][CRC_W-1:0] payload_crc;
  logic     [      BCID_W-1:0]            frame_bcid;
  logic     [HDR_STATUS_W-1:0]            frame_status;
  logic                                   frame_pending;
  logic                                   frame_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_pending <= 1'b0;
      frame_ready   <= 1'b0;
    end else begin
      if (slot.running && slot.phase == PHASE_ASSEMBLE) begin
        frame_pending <= frame_due;
      end else if (slot.running && slot.phase == PHASE_CRC) begin
        frame_pending <= 1'b0;
      end
      if (slot.running && slot.phase == PHASE_CRC) begin
        frame_ready <= frame_pending;
      end else if (slot.running && slot.phase == PHASE_LAUNCH) begin
        frame_ready <= 1'b0;
      end
    end
  end

  // A payload word loads only when it or the held word is nonzero, so the zero words of a
  // quiet crossing hold still. The reset gives the held words their zero.
  logic [PAYLOAD-1:0] payload_load;

  always_comb begin
    for (int word = 0; word < PAYLOAD; word++) begin
      payload_load[word] = slot.running && slot.phase == PHASE_ASSEMBLE && frame_due &&
          (payload_next[word] != '0 || payload[word] != '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int word = 0; word < PAYLOAD; word++) begin
      if (rst) begin
        payload[word] <= '0;
      end else if (payload_load[word]) begin
        payload[word] <= payload_next[word];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot.running && slot.phase == PHASE_ASSEMBLE && frame_due) begin
      frame_bcid <= entry_tag[frame_entry].bcid + BCID_W'(LATENCY_SLOTS);
      frame_status <= {
        cfg.bank[entry_tag[frame_entry].epoch].selfcheck,
        entry_tag[frame_entry].epoch,
        flagged_next,
        |entry_bad[frame_entry]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (slot.running && slot.phase == PHASE_CRC && frame_pending) begin
      for (int link = 0; link < OUT_LINKS; link++) begin
        logic [CRC_W-1:0] crc;
        crc = CRC_INIT;
        for (int word = 0; word < PAYLOAD_WORDS; word++) begin
          crc = crc16_word(crc, payload[link*PAYLOAD_WORDS+word]);
        end
        payload_crc[link] <= crc;
      end
    end
  end

  // transmission
  payload_t                  send_payload;
  logic     [WORD_INDEX_W:0] send_word;
  logic                      sending;
  logic                      launch;

  assign launch = slot.running && slot.phase == PHASE_LAUNCH && frame_ready;

  logic [PAYLOAD-1:0] send_load;

  always_comb begin
    for (int word = 0; word < PAYLOAD; word++) begin
      send_load[word] = launch && (payload[word] != '0 || send_payload[word] != '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int word = 0; word < PAYLOAD; word++) begin
      if (rst) begin
        send_payload[word] <= '0;
      end else if (send_load[word]) begin
        send_payload[word] <= payload[word];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sending   <= 1'b0;
      send_word <= '0;
      obj_valid <= 1'b0;
      obj_sof   <= 1'b0;
    end else if (launch) begin
      sending   <= 1'b1;
      send_word <= 1;
      obj_valid <= 1'b1;
      obj_sof   <= 1'b1;
    end else if (sending) begin
      obj_valid <= 1'b1;
      obj_sof   <= 1'b0;
      if (send_word == (WORD_INDEX_W + 1)'(PAYLOAD_WORDS)) begin
        sending <= 1'b0;
      end
      send_word <= send_word + 1;
    end else begin
      obj_valid <= 1'b0;
      obj_sof   <= 1'b0;
    end
  end

  // link words
  logic [OUT_LINKS-1:0][WORD_W-1:0] data_next;

  always_comb begin
    for (int link = 0; link < OUT_LINKS; link++) begin
      if (launch) begin
        data_next[link] = {frame_bcid, frame_status, payload_crc[link]};
      end else if (sending) begin
        data_next[link] = send_payload[link*PAYLOAD_WORDS+int'(send_word)-1];
      end else begin
        data_next[link] = '0;
      end
    end
  end

  // a link word loads only when it or the word on the link is nonzero
  logic [OUT_LINKS-1:0] data_load;

  always_comb begin
    for (int link = 0; link < OUT_LINKS; link++) begin
      data_load[link] = data_next[link] != '0 || obj_data[link] != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int link = 0; link < OUT_LINKS; link++) begin
      if (rst) begin
        obj_data[link] <= '0;
      end else if (data_load[link]) begin
        obj_data[link] <= data_next[link];
      end
    end
  end

endmodule
