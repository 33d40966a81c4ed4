module tb_out_fmt;
  import il_pkg::*;

  localparam int unsigned ROWS = FULL_ROWS;
  localparam int unsigned HALO = FULL_HALO;
  localparam int unsigned LINKS = FULL_LINKS;
  localparam int unsigned REGION_ROWS = (ROWS - 2 * HALO) / 2;
  localparam int unsigned REGIONS = REGION_ROWS * REGION_ROWS;
  localparam int unsigned CROSSINGS = 400;
  localparam int unsigned WATCHDOG = (CROSSINGS + 20) * PHASES + 200;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_col_if #(.ROWS(ROWS), .LINKS(LINKS)) column ();
  il_eg_if #(.REGION_ROWS(REGION_ROWS), .PLANES(FULL_PLANES)) region ();
  il_sum_if sum ();
  il_obj_if objects ();

  logic [OUT_LINKS-1:0][WORD_W-1:0] obj_data;
  logic obj_valid;
  logic obj_sof;

  il_out_fmt #(
      .ROWS(ROWS),
      .HALO(HALO)
  ) dut (
      .clk      (clk),
      .rst      (rst),
      .slot     (slot.unit),
      .cfg      (cfg.unit),
      .column   (column.sink),
      .region   (region.sink),
      .sum      (sum.sink),
      .objects  (objects.sink),
      .obj_data (obj_data),
      .obj_valid(obj_valid),
      .obj_sof  (obj_sof)
  );

  // stimulus per crossing
  typedef struct {
    bit                          valid;
    logic [BCID_W-1:0]           bcid;
    bit                          epoch;
    link_status_e                status[LINKS];
    logic [REGION_CODE_W-1:0]    code[REGIONS];
    logic [TOTAL_ET_W-1:0]       total;
    logic signed [MISSING_W-1:0] missing_x;
    logic signed [MISSING_W-1:0] missing_y;
    bit                          sum_sat;
    eg_object_t                  eg[EG_OBJECTS];
    jet_object_t                 jet[JET_OBJECTS];
    pileup_t                     pileup;
  } crossing_t;

  crossing_t crossing[CROSSINGS];
  int errors;
  int frames = 0;
  bit watchdog_hit = 0;
  int cycle = 0;
  int slot_start_cycle[CROSSINGS + 20];

  function automatic logic [CRC_W-1:0] reference_crc(input logic [WORD_W-1:0] words[8]);
    logic [CRC_W-1:0] crc = 16'hFFFF;
    for (int w = 0; w < 8; w++) begin
      for (int b = 31; b >= 0; b--) begin
        logic feedback = crc[15] ^ words[w][b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic int clamp_signed(input longint value, output bit overflow);
    overflow = 0;
    if (value > 524287) begin
      overflow = 1;
      return 524287;
    end
    if (value < -524288) begin
      overflow = 1;
      return -524288;
    end
    return int'(value);
  endfunction

  // expected payload from the specification
  function automatic void expected_frame(input int n, output logic [WORD_W-1:0] words[4][9]);
    logic [WORD_W-1:0] payload[32];
    bit any_flag = 0;
    bit any_bad = 0;
    bit overflow;
    int limited;
    for (int k = 0; k < 32; k++) payload[k] = 0;
    for (int i = 0; i < EG_OBJECTS; i++) begin
      eg_object_t e = crossing[n].eg[i];
      if (e.valid) begin
        payload[i] = (32'(1) << 31) | (32'(e.code) << 21) | (32'(e.region) << 15)
            | (32'(e.saturated) << 14) | 32'(e.et);
        any_flag |= e.saturated;
      end
    end
    for (int i = 0; i < JET_OBJECTS; i++) begin
      jet_object_t j = crossing[n].jet[i];
      if (j.valid) begin
        payload[12+i] = (32'(1) << 31) | (32'(j.excluded) << 26) | (32'(j.position) << 20)
            | (32'(j.saturated) << 19) | 32'(j.et);
        any_flag |= j.saturated;
      end
    end
    overflow = crossing[n].total > 1048575;
    payload[20] = (32'(overflow) << 21) | (32'(crossing[n].sum_sat) << 20)
        | (overflow ? 32'd1048575 : 32'(crossing[n].total));
    any_flag |= overflow | crossing[n].sum_sat;
    limited = clamp_signed(longint'(crossing[n].missing_x), overflow);
    payload[21] = (32'(overflow) << 21) | (32'(crossing[n].sum_sat) << 20) | (32'(limited) & 32'hFFFFF);
    any_flag |= overflow;
    limited = clamp_signed(longint'(crossing[n].missing_y), overflow);
    payload[22] = (32'(overflow) << 21) | (32'(crossing[n].sum_sat) << 20) | (32'(limited) & 32'hFFFFF);
    any_flag |= overflow;
    for (int l = 0; l < LINKS; l++) begin
      bit bad = crossing[n].status[l] inside {LINK_CRC_ERR, LINK_BCID_ERR, LINK_DOWN};
      any_bad |= bad;
      payload[23+l/32] |= 32'(bad) << (l % 32);
    end
    payload[24] |= (32'(crossing[n].pileup.pileup) << 4)
        | (32'(crossing[n].pileup.quiet_count) << 20) | (32'(crossing[n].pileup.fallback) << 28);
    for (int r = 0; r < REGIONS; r++) begin
      payload[25+r/10] |= 32'(crossing[n].code[r]) << (3 * (r % 10));
    end
    for (int k = 0; k < 4; k++) begin
      logic [WORD_W-1:0] link_words[8];
      for (int w = 0; w < 8; w++) link_words[w] = payload[8*k+w];
      // bank 1 has self-check set, so status bit 3 follows the epoch
      words[k][0] = {crossing[n].bcid + 12'd6, {1'(crossing[n].epoch), 1'(crossing[n].epoch), 1'(any_flag), 1'(any_bad)},
                     reference_crc(link_words)};
      for (int w = 0; w < 8; w++) words[k][w+1] = link_words[w];
    end
  endfunction

  initial begin
    for (int n = 0; n < CROSSINGS; n++) begin
      crossing[n].valid = ($urandom % 8) != 0;
      crossing[n].bcid = 12'(4090 + n);
      crossing[n].epoch = (n / 17) % 2 == 1;
      for (int l = 0; l < LINKS; l++) begin
        crossing[n].status[l] = ($urandom % 20 == 0) ? link_status_e'($urandom % 5) : LINK_GOOD;
      end
      for (int r = 0; r < REGIONS; r++) crossing[n].code[r] = 3'($urandom);
      case (n % 4)
        0: crossing[n].total = 22'($urandom);
        1: crossing[n].total = 22'($urandom % 1048576);
        2: crossing[n].total = 22'd1048575;
        default: crossing[n].total = 22'd1048576;
      endcase
      crossing[n].missing_x = (n % 5 == 0) ? 25'sd524288 : 25'($urandom);
      crossing[n].missing_y = (n % 5 == 1) ? -25'sd524289 : ((n % 5 == 2) ? -25'sd524288 : 25'($urandom % 600000));
      crossing[n].sum_sat = ($urandom % 4) == 0;
      for (int i = 0; i < EG_OBJECTS; i++) begin
        crossing[n].eg[i] = (i < int'($urandom % 13)) ? eg_object_t'({1'b1, 24'($urandom)}) : '0;
      end
      for (int i = 0; i < JET_OBJECTS; i++) begin
        crossing[n].jet[i] = (i < int'($urandom % 9)) ? jet_object_t'({1'b1, 27'($urandom)}) : '0;
      end
      // Subtraction is enabled in bank 1 only, and a crossing of bank 0 carries neither pile-up
      // fields nor excluded flags, as in the chip. Some crossings of bank 1 have all fields 0,
      // and some have every field at its largest value.
      crossing[n].pileup = '0;
      if (crossing[n].epoch) begin
        case (n % 5)
          0: crossing[n].pileup = '0;
          1: crossing[n].pileup = '1;
          default: crossing[n].pileup = pileup_t'($urandom);
        endcase
      end else begin
        for (int i = 0; i < JET_OBJECTS; i++) crossing[n].jet[i].excluded = 1'b0;
      end
    end
  end

`ifdef ACTIVITY_COUNT
  // a quiet crossing: good links, few region codes, objects and small sums
  initial begin
    #0;
    for (int n = 0; n < CROSSINGS; n++) begin
      crossing[n].valid = 1'b1;
      for (int l = 0; l < LINKS; l++) crossing[n].status[l] = LINK_GOOD;
      for (int r = 0; r < REGIONS; r++) crossing[n].code[r] = ($urandom % 20 == 0) ? 3'($urandom) : '0;
      crossing[n].total = 22'($urandom % 2000);
      crossing[n].missing_x = 25'(int'($urandom % 500) - 250);
      crossing[n].missing_y = 25'(int'($urandom % 500) - 250);
      crossing[n].sum_sat = 1'b0;
      crossing[n].pileup = '0;
      for (int i = 0; i < EG_OBJECTS; i++) begin
        crossing[n].eg[i] = (i < int'($urandom % 4)) ? eg_object_t'({1'b1, 24'($urandom)}) : '0;
      end
      for (int i = 0; i < JET_OBJECTS; i++) begin
        crossing[n].jet[i] = (i < int'($urandom % 2)) ? jet_object_t'({1'b1, 1'b0, 26'($urandom)}) : '0;
      end
    end
  end

  // flip-flops with their load enable high, those without an enable every cycle
  localparam int unsigned FREE_FLOPS = 25;
  localparam int unsigned SUM_FLOPS = TOTAL_ET_W + 2 * MISSING_W + 1;
  longint unsigned activity_sum = 0;
  int unsigned activity_cycles = 0;

  always @(posedge clk) begin
    if (!rst) begin
      activity_sum += 64'(FREE_FLOPS + $countones(dut.data_load) * WORD_W +
          (column.valid && column.group == '0 ? $bits(tag_t) + LINKS : 0) +
          (region.valid ? REGION_ROWS * REGION_CODE_W : 0) + (sum.valid ? SUM_FLOPS : 0) +
          $countones(dut.eg_load) * $bits(eg_object_t) + $countones(dut.jet_load) * $bits(jet_object_t) +
          $countones(dut.pileup_load) * $bits(pileup_t) +
          $countones(dut.payload_load) * WORD_W + (slot.phase == 4'd4 && dut.frame_due ? BCID_W + HDR_STATUS_W : 0) +
          (slot.phase == 4'd5 && dut.frame_pending ? OUT_LINKS * CRC_W : 0) +
          $countones(dut.send_load) * WORD_W);
      activity_cycles++;
    end
  end

  final $display("activity: %0d cycles, %0.1f flip-flops loaded per cycle", activity_cycles,
                 real'(activity_sum) / real'(activity_cycles));
`endif

  // slot timing as ctl presents it
  int slot_number = 0;
  int phase_count = 0;
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      phase_count <= 0;
      slot_number <= 0;
    end else if (phase_count == PHASES - 1) begin
      phase_count <= 0;
      slot_number <= slot_number + 1;
    end else begin
      phase_count <= phase_count + 1;
    end
  end

  always_comb begin
    slot.running = !rst;
    slot.phase = PHASE_W'(phase_count);
    slot.slot_start = !rst && phase_count == 0;
    slot.tag.valid = slot_number < CROSSINGS && crossing[slot_number].valid;
    slot.tag.bcid = slot_number < CROSSINGS ? crossing[slot_number].bcid : '0;
    slot.tag.slot = SLOT_INDEX_W'(slot_number);
    slot.tag.epoch = slot_number < CROSSINGS ? crossing[slot_number].epoch : 1'b0;
    slot.crossing_zero = 1'b0;
    slot.resync = 1'b0;
    slot.accept = 1'b0;
    slot.test_pulse = 1'b0;
    slot.commit = 1'b0;
    cfg.bank = '0;
    cfg.bank[1].selfcheck = 1'b1;
    cfg.bank[1].pileup_enable = 1'b1;
    // the other pile-up settings do not reach the frame
    cfg.bank[0].pileup_quiet = '1;
    cfg.bank[0].pileup_min_count = 8'd7;
    cfg.bank[0].pileup_fallback = 16'hBEEF;
  end

  // internal cycle t(S)+1+p has phase p of slot S, so t(S)+d is phase d-1 of slot S
  function automatic bit at_offset(input int offset, output int n);
    int elapsed = slot_number * PHASES + phase_count + 1 - offset;
    n = elapsed / PHASES;
    return elapsed >= 0 && elapsed % PHASES == 0 && n < CROSSINGS && crossing[n].valid;
  endfunction

  always_comb begin
    int n;
    column.valid = 1'b0;
    column.group = '0;
    column.tag = '0;
    column.code = '0;
    column.nonzero = '0;
    for (int l = 0; l < LINKS; l++) column.status[l] = LINK_GOOD;
    for (int g = 0; g < 8; g++) begin
      if (at_offset(20 + g, n)) begin
        column.valid = 1'b1;
        column.group = 3'(g);
        column.tag = '{valid: 1'b1, bcid: crossing[n].bcid, slot: SLOT_INDEX_W'(n), epoch: crossing[n].epoch};
        for (int l = 0; l < LINKS; l++) column.status[l] = crossing[n].status[l];
      end
    end

    region.valid = 1'b0;
    region.region_col = '0;
    region.tag = '0;
    region.code = '0;
    region.cluster_et = '0;
    region.saturated = '0;
    region.quiet = '0;
    region.plane_flag = '0;
    for (int c = 0; c < REGION_ROWS; c++) begin
      if (at_offset(32 + c, n)) begin
        region.valid = 1'b1;
        region.region_col = 6'(c);
        region.tag = '{valid: 1'b1, bcid: crossing[n].bcid, slot: SLOT_INDEX_W'(n), epoch: crossing[n].epoch};
        for (int r = 0; r < REGION_ROWS; r++) region.code[r] = crossing[n].code[r*REGION_ROWS+c];
      end
    end

    sum.valid = at_offset(38, n);
    sum.tag = '{valid: 1'b1, bcid: crossing[n].bcid, slot: SLOT_INDEX_W'(n), epoch: crossing[n].epoch};
    sum.total_et = crossing[n].total;
    sum.missing_x = crossing[n].missing_x;
    sum.missing_y = crossing[n].missing_y;
    sum.saturated = crossing[n].sum_sat;

    objects.valid = at_offset(49, n);
    objects.tag = '{valid: 1'b1, bcid: crossing[n].bcid, slot: SLOT_INDEX_W'(n), epoch: crossing[n].epoch};
    for (int i = 0; i < EG_OBJECTS; i++) objects.eg[i] = crossing[n].eg[i];
    for (int i = 0; i < JET_OBJECTS; i++) objects.jet[i] = crossing[n].jet[i];
    objects.pileup = crossing[n].pileup;
  end

  // output check at t(N)+54 .. t(N)+62
  always_ff @(posedge clk) begin
    if (!rst) begin
      automatic int n;
      automatic bit due = 0;
      logic [WORD_W-1:0] words[4][9];
      for (int w = 0; w < 9; w++) begin
        if (at_offset(54 + w, n)) begin
          due = 1;
          expected_frame(n, words);
          if (!obj_valid || obj_sof != (w == 0)) begin
            errors++;
            $display("crossing %0d word %0d: valid %b sof %b", n, w, obj_valid, obj_sof);
          end
          for (int k = 0; k < 4; k++) begin
            if (obj_data[k] !== words[k][w]) begin
              errors++;
              if (errors < 20) begin
                $display("crossing %0d link %0d word %0d: expected %08h seen %08h", n, k, w, words[k][w],
                         obj_data[k]);
              end
            end
          end
          if (w == 8) frames++;
        end
      end
      if (!due && obj_valid) begin
        errors++;
        $display("cycle %0d: obj_valid outside a frame", cycle);
      end
    end
  end

  initial begin
    errors = 0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    while (slot_number < CROSSINGS + 8 && cycle < WATCHDOG) @(posedge clk);
    if (cycle >= WATCHDOG) begin
      $display("watchdog");
      watchdog_hit = 1;
    end
    $display("frames checked %0d, errors %0d", frames, errors);
    if (errors == 0 && !watchdog_hit && frames > CROSSINGS / 2) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
