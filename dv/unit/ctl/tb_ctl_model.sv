module tb_ctl_model
  import il_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst,
    input  logic [  FAST_CMD_W-1:0] fast_cmd,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [       IRQ_W-1:0] irq_event,
    input  logic                    mon_ready,
    input  logic [  APB_DATA_W-1:0] mon_read_data,
    input  logic                    mon_error,
    input  logic                    readout_ready,
    input  logic [  APB_DATA_W-1:0] readout_read_data,
    input  logic                    readout_error,
    output logic                    initialized,
    output logic                    exp_running,
    output logic [     PHASE_W-1:0] exp_phase,
    output logic                    exp_slot_start,
    output tag_t                    exp_tag,
    output logic                    exp_crossing_zero,
    output logic                    exp_resync,
    output logic                    exp_accept,
    output logic                    exp_test_pulse,
    output logic                    exp_commit,
    output cfg_t [             1:0] exp_bank,
    output logic                    exp_pready,
    output logic [  APB_DATA_W-1:0] exp_prdata,
    output logic                    exp_pslverr,
    output logic                    exp_irq,
    output logic                    exp_mon_request,
    output logic                    exp_readout_request
);

  typedef enum int {
    STOPPED,
    RUNNING,
    DRAINING
  } mode_e;

  localparam int DRAIN = 6;
  localparam int SPACING = 6;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;

  // state held during the current cycle
  bit     [ 3:0] cmd;
  mode_e         mode;
  int            phase_now;
  int            drained;
  bit            restart_held;
  int            crossing;
  int            slot_count;
  bit            slot_epoch;
  bit            epoch;
  int            run_slot;
  bit            committed_in_run;
  int            last_commit_slot;
  bit            deferred;
  bit            write_due;
  bit            commit_request;
  bit            request_held;
  bit            just_stopped;
  // BCID and SLOT_INDEX as held from a stop to the next start (Registers)
  bit            regs_held;
  int            held_bcid;
  int            held_slot;
  cfg_t          shadow;
  cfg_t          bank               [2];
  bit     [ 7:0] irq_status;
  bit     [ 7:0] irq_enable;
  bit     [31:0] scratch;
  longint        zero_ignored_count;
  longint        defer_count;
  longint        commit_count;
  longint        refused_count;
  bit            irq_out;
  bit            previous_psel;
  bit            previous_rst;
  bit            previous_pready;
  bit            external_done;
  bit     [31:0] external_data;
  bit            external_error;

  // values of the current cycle
  bit            start;
  bit            running;
  bit            draining;
  int            phase;
  bit            slot_start;
  bit            zero_reload;
  bit            zero_ignored;
  bit            resync;
  int            this_slot;
  bit            spaced;
  bit            commit_running;
  bit            commit_stopped;
  bit            commit;
  bit            defer;
  bit            mon_range;
  bit            readout_range;
  bit            local_range;
  bit            local_known;
  bit            local_read_only;
  bit            local_shadow;
  bit     [31:0] local_value;
  bit     [11:0] bcid_reg;
  bit     [15:0] slot_index_reg;
  bit            local_error;
  bit            local_refused;
  tag_t          tag;

  function automatic cfg_t reset_cfg();
    cfg_t value;
    value = '0;
    for (int code = 1; code <= 6; code++) begin
      value.class_threshold[code-1] = 12'(16 * code);
      value.class_electron[code-1]  = 1'b1;
    end
    value.quiet_bound = 12'd8;
    for (int edge_index = 0; edge_index < 5; edge_index++) begin
      value.band_edge[edge_index] = 12'(64 * (edge_index + 1));
    end
    for (int band = 0; band < 6; band++) value.ratio_cut[band] = 8'd64;
    value.plane_enable = 6'h3F;
    value.selfcheck = 1'b0;
    value.selfcheck_threshold = 3'd1;
    value.jet_seed = 15'd32;
    value.pileup_enable = 1'b0;
    value.pileup_min_count = 8'd1;
    value.pileup_quiet = 12'd16;
    value.pileup_fallback = 16'd0;
    value.sum_threshold = 13'd0;
    for (int row = 0; row < 24; row++) begin
      value.em_factor[row]  = 10'd1023;
      value.had_factor[row] = 10'd1023;
    end
    value.readout_latency = 9'd100;
    value.readout_window  = 2'd1;
    return value;
  endfunction

  function automatic bit [31:0] strobe_mask(input bit [3:0] strobe);
    bit [31:0] mask;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      mask[8*byte_index+:8] = {8{strobe[byte_index]}};
    end
    return mask;
  endfunction

  // shadow register as software sees it, or known = 0
  function automatic bit [31:0] shadow_read(input cfg_t value, input int address, output bit known);
    bit [31:0] data;
    data  = '0;
    known = 1'b1;
    if (address >= 'h100 && address <= 'h114) begin
      data[11:0] = value.class_threshold[(address-'h100)/4];
      data[16]   = value.class_electron[(address-'h100)/4];
    end else if (address == 'h118) begin
      data[11:0] = value.quiet_bound;
    end else if (address >= 'h120 && address <= 'h130) begin
      data[11:0] = value.band_edge[(address-'h120)/4];
    end else if (address >= 'h140 && address <= 'h154) begin
      data[7:0] = value.ratio_cut[(address-'h140)/4];
    end else if (address == 'h160) begin
      data[5:0] = value.plane_enable;
      data[8] = value.selfcheck;
      data[18:16] = value.selfcheck_threshold;
    end else if (address == 'h164) begin
      data[14:0] = value.jet_seed;
    end else if (address == 'h168) begin
      data[12:0] = value.sum_threshold;
    end else if (address == 'h16C) begin
      data[8:0]   = value.readout_latency;
      data[17:16] = value.readout_window;
    end else if (address == 'h170) begin
      data = value.link_mask[31:0];
    end else if (address == 'h174) begin
      data[3:0] = value.link_mask[35:32];
    end else if (address >= 'h180 && address <= 'h190) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        int group = 32 * ((address - 'h180) / 4) + bit_index;
        if (group < 144) data[bit_index] = value.geom_mask[group];
      end
    end else if (address == 'h1A0) begin
      data[0] = value.pileup_enable;
      data[15:8] = value.pileup_min_count;
      data[27:16] = value.pileup_quiet;
    end else if (address == 'h1A4) begin
      data[15:0] = value.pileup_fallback;
    end else if (address >= 'h200 && address <= 'h25C) begin
      data[9:0]   = value.em_factor[(address-'h200)/4];
      data[25:16] = value.had_factor[(address-'h200)/4];
    end else if (address >= 'h280 && address <= 'h2BC) begin
      data[11:0]  = value.cos_factor[(address-'h280)/4];
      data[27:16] = value.sin_factor[(address-'h280)/4];
    end else begin
      known = 1'b0;
    end
    return data;
  endfunction

  function automatic cfg_t shadow_write(input cfg_t value, input int address,
                                        input bit [31:0] data);
    cfg_t next;
    next = value;
    if (address >= 'h100 && address <= 'h114) begin
      next.class_threshold[(address-'h100)/4] = data[11:0];
      next.class_electron[(address-'h100)/4]  = data[16];
    end else if (address == 'h118) begin
      next.quiet_bound = data[11:0];
    end else if (address >= 'h120 && address <= 'h130) begin
      next.band_edge[(address-'h120)/4] = data[11:0];
    end else if (address >= 'h140 && address <= 'h154) begin
      next.ratio_cut[(address-'h140)/4] = data[7:0];
    end else if (address == 'h160) begin
      next.plane_enable = data[5:0];
      next.selfcheck = data[8];
      next.selfcheck_threshold = data[18:16];
    end else if (address == 'h164) begin
      next.jet_seed = data[14:0];
    end else if (address == 'h168) begin
      next.sum_threshold = data[12:0];
    end else if (address == 'h16C) begin
      next.readout_latency = data[8:0];
      next.readout_window  = data[17:16];
    end else if (address == 'h170) begin
      next.link_mask[31:0] = data;
    end else if (address == 'h174) begin
      next.link_mask[35:32] = data[3:0];
    end else if (address >= 'h180 && address <= 'h190) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        int group = 32 * ((address - 'h180) / 4) + bit_index;
        if (group < 144) next.geom_mask[group] = data[bit_index];
      end
    end else if (address == 'h1A0) begin
      next.pileup_enable = data[0];
      next.pileup_min_count = data[15:8];
      next.pileup_quiet = data[27:16];
    end else if (address == 'h1A4) begin
      next.pileup_fallback = data[15:0];
    end else if (address >= 'h200 && address <= 'h25C) begin
      next.em_factor[(address-'h200)/4]  = data[9:0];
      next.had_factor[(address-'h200)/4] = data[25:16];
    end else if (address >= 'h280 && address <= 'h2BC) begin
      next.cos_factor[(address-'h280)/4] = data[11:0];
      next.sin_factor[(address-'h280)/4] = data[27:16];
    end
    return next;
  endfunction

  function automatic longint count(input longint value, input bit clear, input bit increment);
    longint next;
    next = clear ? 0 : value;
    if (increment && next < COUNT_MAX) next++;
    return next;
  endfunction

  // current cycle
  always_comb begin
    int address;
    bit known;
    start = mode == STOPPED && !just_stopped && cmd[FC_CROSSING_ZERO];
    running = mode != STOPPED || start;
    draining = mode == DRAINING;
    phase = start ? 0 : phase_now;
    slot_start = running && phase == 0;
    zero_reload = slot_start && cmd[FC_CROSSING_ZERO] && !draining;
    zero_ignored = cmd[FC_CROSSING_ZERO] && ((mode != STOPPED && (phase != 0 || draining)) || just_stopped);
    resync = slot_start && cmd[FC_RESYNC];
    tag.valid = running && !draining;
    tag.bcid = zero_reload ? '0 : 12'(crossing);
    tag.slot = 16'(slot_count);
    tag.epoch = slot_start ? epoch : slot_epoch;

    this_slot = start ? 0 : run_slot;
    spaced = start || !committed_in_run || this_slot - last_commit_slot >= SPACING;
    // a request written in the port cycle of the resync sample is too late for it
    commit_running = slot_start && commit_request && request_held && spaced && (resync || deferred);
    commit_stopped = commit_request && !running;
    commit = commit_running || commit_stopped;
    defer = slot_start && resync && commit_request && request_held && !deferred && !spaced;

    // No slot starts from the stop to the crossing-zero that starts the slot
    // again, so both registers hold the values of the last drained slot until
    // then. From that crossing-zero on they follow the slot as at every phase 0.
    bcid_reg = regs_held && !start ? 12'(held_bcid) : tag.bcid;
    slot_index_reg = regs_held && !start ? 16'(held_slot) : tag.slot;

    // apb
    address = int'({paddr[15:2], 2'b00});
    mon_range = address >= 'h1000 && address <= 'h7FFF;
    readout_range = address >= 'h8000 && address <= 'h80FF;
    local_range = !mon_range && !readout_range;
    local_known = 1'b1;
    local_read_only = 1'b0;
    local_shadow = 1'b0;
    local_value = '0;
    case (address)
      'h000: begin
        local_value = 32'h494C_4331;
        local_read_only = 1'b1;
      end
      'h004: local_value = {31'b0, commit_request};
      'h008: begin
        local_value = {26'b0, epoch, deferred, commit_request, !running, draining, running};
        local_read_only = 1'b1;
      end
      'h00C: local_value = {24'b0, irq_status};
      'h010: local_value = {24'b0, irq_enable};
      'h014: begin
        local_value = {20'b0, bcid_reg};
        local_read_only = 1'b1;
      end
      'h018: begin
        local_value = {16'b0, slot_index_reg};
        local_read_only = 1'b1;
      end
      'h01C: local_value = 32'(zero_ignored_count);
      'h020: local_value = 32'(defer_count);
      'h024: local_value = 32'(commit_count);
      'h028: local_value = 32'(refused_count);
      'h02C: local_value = scratch;
      default: begin
        local_value  = shadow_read(shadow, address, known);
        local_known  = known;
        local_shadow = known;
      end
    endcase
    local_refused = pwrite && local_shadow && commit_request;
    local_error   = !local_known || (pwrite && local_read_only) || local_refused;

    if (local_range) begin
      exp_pready = psel && penable && !rst && previous_psel && !previous_rst && !previous_pready;
    end else begin
      exp_pready = psel && penable && !rst && external_done;
    end
    exp_mon_request = psel && penable && !rst && mon_range && !exp_pready;
    exp_readout_request = psel && penable && !rst && readout_range && !exp_pready;
    exp_prdata = '0;
    exp_pslverr = 1'b0;
    if (exp_pready) begin
      if (local_range) begin
        exp_pslverr = local_error;
        if (!pwrite && !local_error) exp_prdata = local_value;
      end else begin
        exp_pslverr = external_error;
        if (!pwrite && !external_error) exp_prdata = external_data;
      end
    end

    exp_running = running;
    exp_phase = PHASE_W'(phase);
    exp_slot_start = slot_start;
    exp_tag = tag;
    exp_crossing_zero = zero_reload;
    exp_resync = resync;
    exp_accept = slot_start && cmd[FC_ACCEPT];
    exp_test_pulse = slot_start && cmd[FC_TEST_PULSE];
    exp_commit = write_due || commit_stopped;
    exp_bank[0] = bank[0];
    exp_bank[1] = bank[1];
    exp_irq = irq_out;
  end

  // end of cycle
  always @(posedge clk) begin
    if (rst) begin
      initialized <= 1'b1;
      cmd = '0;
      mode = STOPPED;
      phase_now = 0;
      drained = 0;
      restart_held = 1'b0;
      crossing = 0;
      slot_count = 0;
      slot_epoch = 1'b0;
      epoch = 1'b0;
      run_slot = 0;
      committed_in_run = 1'b0;
      last_commit_slot = 0;
      deferred = 1'b0;
      write_due = 1'b0;
      commit_request = 1'b0;
      request_held = 1'b0;
      just_stopped = 1'b0;
      regs_held = 1'b0;
      held_bcid = 0;
      held_slot = 0;
      shadow = reset_cfg();
      bank[0] = reset_cfg();
      bank[1] = reset_cfg();
      irq_status = '0;
      irq_enable = '0;
      scratch = '0;
      zero_ignored_count = 0;
      defer_count = 0;
      commit_count = 0;
      refused_count = 0;
      irq_out = 1'b0;
      previous_psel = 1'b0;
      previous_rst = 1'b1;
      previous_pready = 1'b0;
      external_done = 1'b0;
      external_data = '0;
      external_error = 1'b0;
    end else begin
      bit write_local;
      bit restart_now;
      bit request_set;
      bit [7:0] irq_clear;
      bit [31:0] mask;
      bit [31:0] merged;
      int address;
      bit known;
      cfg_t shadow_before;

      address = int'({paddr[15:2], 2'b00});
      mask = strobe_mask(pstrb);
      write_local = exp_pready && local_range && pwrite && !local_error;
      request_set = write_local && address == 'h004 && pstrb[0] && pwdata[0];
      restart_now = write_local && address == 'h004 && pstrb[0] && pwdata[1] && running && !draining;

      // counters and interrupt causes
      zero_ignored_count = count(zero_ignored_count, write_local && address == 'h01C, zero_ignored);
      defer_count = count(defer_count, write_local && address == 'h020, defer);
      commit_count = count(commit_count, write_local && address == 'h024, commit);
      refused_count = count(refused_count, write_local && address == 'h028,
                            exp_pready && local_range && local_refused);
      irq_clear = (write_local && address == 'h00C) ? pwdata[7:0] & mask[7:0] : '0;
      irq_status = (irq_status & ~irq_clear) | irq_event | {6'b0, zero_ignored, commit};
      if (write_local && address == 'h010) begin
        irq_enable = (irq_enable & ~mask[7:0]) | (pwdata[7:0] & mask[7:0]);
      end
      if (write_local && address == 'h02C) begin
        scratch = (scratch & ~mask) | (pwdata & mask);
      end
      irq_out = |(irq_status & irq_enable);

      // commit
      shadow_before = shadow;
      if (write_due) begin
        bank[!epoch] = shadow_before;
        epoch = !epoch;
      end
      if (commit_stopped) begin
        bank[0] = shadow_before;
        bank[1] = shadow_before;
      end
      write_due = commit_running;
      if (commit_running) begin
        committed_in_run = 1'b1;
        last_commit_slot = this_slot;
      end
      deferred = commit ? 1'b0 : deferred || defer;
      request_held = commit_request;
      commit_request = (commit_request || request_set) && !commit;

      // shadow write
      if (write_local && local_shadow) begin
        merged = (shadow_read(shadow_before, address, known) & ~mask) | (pwdata & mask);
        shadow = shadow_write(shadow_before, address, merged);
      end

      // slot
      just_stopped = 1'b0;
      if (start) begin
        regs_held = 1'b0;
        mode = RUNNING;
        run_slot = 0;
        committed_in_run = commit_running;
      end
      if (slot_start) slot_epoch = tag.epoch;
      if (zero_reload) crossing = 0;
      if (running) begin
        if (restart_now) restart_held = 1'b1;
        if (phase == 8) begin
          if (mode == DRAINING) begin
            drained++;
            if (drained == DRAIN) begin
              mode = STOPPED;
              just_stopped = 1'b1;
              regs_held = 1'b1;
              held_bcid = crossing;
              held_slot = slot_count;
            end
          end else if (restart_held) begin
            mode = DRAINING;
            drained = 0;
          end
          restart_held = 1'b0;
          crossing = (crossing + 1) % 4096;
          slot_count = (slot_count + 1) % 65536;
          run_slot++;
          phase_now = 0;
        end else begin
          phase_now = phase + 1;
        end
      end
      cmd = fast_cmd;

      // apb history
      external_done = (exp_mon_request && mon_ready) || (exp_readout_request && readout_ready);
      external_data = exp_mon_request ? mon_read_data : readout_read_data;
      external_error = exp_mon_request ? mon_error : readout_error;
      previous_psel = psel;
      previous_rst = 1'b0;
      previous_pready = exp_pready;
    end
  end

endmodule
