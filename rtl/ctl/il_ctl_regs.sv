module il_ctl_regs
  import il_pkg::*;
  import il_ctl_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst,
    input  word_addr_t                    word,
    input  logic                          write,
    input  logic       [  APB_DATA_W-1:0] write_data,
    input  logic       [APB_DATA_W/8-1:0] strobe,
    input  logic                          write_enable,
    input  logic                          refuse,
    output logic       [  APB_DATA_W-1:0] read_data,
    output logic                          error,
    output logic                          refused,
    input  logic                          running_view,
    input  logic                          draining_view,
    input  logic       [      BCID_W-1:0] bcid_view,
    input  logic       [SLOT_INDEX_W-1:0] slot_index_view,
    input  logic                          zero_ignored,
    input  logic                          commit,
    input  logic                          defer,
    input  logic                          deferred_next,
    input  logic                          epoch_next,
    input  logic       [       IRQ_W-1:0] irq_event,
    output logic                          commit_request,
    output logic                          restart_request,
    output cfg_t                          shadow,
    output logic                          irq
);

  logic     [APB_DATA_W-1:0] byte_mask;
  logic                      control_hit;
  logic                      shadow_hit;
  logic                      read_only;
  logic     [APB_DATA_W-1:0] control_view;
  logic     [APB_DATA_W-1:0] shadow_view;
  logic     [APB_DATA_W-1:0] merged;
  logic                      control_write;
  logic                      shadow_write;
  cfg_t                      shadow_q;
  cfg_t                      shadow_d;
  logic                      commit_request_q;
  logic                      commit_request_d;
  logic                      commit_request_set;
  logic     [     IRQ_W-1:0] irq_set;
  logic     [     IRQ_W-1:0] irq_clear;
  logic     [     IRQ_W-1:0] irq_status_q;
  logic     [     IRQ_W-1:0] irq_status_d;
  logic     [     IRQ_W-1:0] irq_enable_q;
  logic     [     IRQ_W-1:0] irq_enable_d;
  logic     [APB_DATA_W-1:0] scratch_q;
  logic     [APB_DATA_W-1:0] scratch_d;
  logic                      scratch_write;
  counter_t                  zero_ignored_count_q;
  counter_t                  zero_ignored_count_d;
  counter_t                  defer_count_q;
  counter_t                  defer_count_d;
  counter_t                  commit_count_q;
  counter_t                  commit_count_d;
  counter_t                  refused_count_q;
  counter_t                  refused_count_d;
  logic                      zero_ignored_count_load;
  logic                      defer_count_load;
  logic                      commit_count_load;
  logic                      refused_count_load;
  logic                      zero_ignored_count_clear;
  logic                      defer_count_clear;
  logic                      commit_count_clear;
  logic                      refused_count_clear;
  logic                      irq_q;
  logic                      commit_request_load;
  logic                      interrupt_load;

  for (genvar i = 0; i < APB_DATA_W / 8; i++) begin : g_byte_mask
    assign byte_mask[8*i+:8] = {8{strobe[i]}};
  end

  // Reads see the value each register holds in the access cycle. The access
  // is decoded one cycle earlier, in the setup phase, so the view is built
  // from next-state values.
  always_comb begin
    control_view = '0;
    control_hit = 1'b1;
    read_only = 1'b0;
    unique case (word)
      WORD_ID: begin
        control_view = CHIP_ID;
        read_only = 1'b1;
      end
      WORD_CTRL: control_view[CTRL_COMMIT_REQUEST] = commit_request_d;
      WORD_STATUS: begin
        control_view[STATUS_RUNNING] = running_view;
        control_view[STATUS_DRAINING] = draining_view;
        control_view[STATUS_WAITING] = !running_view;
        control_view[STATUS_COMMIT_PENDING] = commit_request_d;
        control_view[STATUS_COMMIT_DEFERRED] = deferred_next;
        control_view[STATUS_EPOCH] = epoch_next;
        read_only = 1'b1;
      end
      WORD_IRQ_STATUS: control_view[IRQ_W-1:0] = irq_status_d;
      WORD_IRQ_ENABLE: control_view[IRQ_W-1:0] = irq_enable_d;
      WORD_BCID: begin
        control_view[BCID_W-1:0] = bcid_view;
        read_only = 1'b1;
      end
      WORD_SLOT_INDEX: begin
        control_view[SLOT_INDEX_W-1:0] = slot_index_view;
        read_only = 1'b1;
      end
      WORD_CZ_IGNORED_COUNT: control_view = zero_ignored_count_d;
      WORD_DEFER_COUNT: control_view = defer_count_d;
      WORD_COMMIT_COUNT: control_view = commit_count_d;
      WORD_REFUSED_COUNT: control_view = refused_count_d;
      WORD_SCRATCH: control_view = scratch_d;
      default: control_hit = 1'b0;
    endcase
  end

  // shadow register view
  always_comb begin
    shadow_view = '0;
    shadow_hit  = 1'b0;
    for (int c = 0; c < CLASS_CODES; c++) begin
      if (word == WORD_CLASS_BASE + word_addr_t'(c)) begin
        shadow_hit = 1'b1;
        shadow_view[ET_W-1:0] = shadow_q.class_threshold[c];
        shadow_view[CLASS_ELECTRON_BIT] = shadow_q.class_electron[c];
      end
    end
    if (word == WORD_QUIET_BOUND) begin
      shadow_hit = 1'b1;
      shadow_view[ET_W-1:0] = shadow_q.quiet_bound;
    end
    for (int i = 0; i < BAND_EDGES; i++) begin
      if (word == WORD_BAND_EDGE_BASE + word_addr_t'(i)) begin
        shadow_hit = 1'b1;
        shadow_view[ET_W-1:0] = shadow_q.band_edge[i];
      end
    end
    for (int b = 0; b < BANDS; b++) begin
      if (word == WORD_RATIO_CUT_BASE + word_addr_t'(b)) begin
        shadow_hit = 1'b1;
        shadow_view[RATIO_W-1:0] = shadow_q.ratio_cut[b];
      end
    end
    if (word == WORD_PLANE_CTRL) begin
      shadow_hit = 1'b1;
      shadow_view[FULL_PLANES-1:0] = shadow_q.plane_enable;
      shadow_view[PLANE_SELFCHECK_BIT] = shadow_q.selfcheck;
      shadow_view[PLANE_THRESHOLD_LSB+:CLASS_W] = shadow_q.selfcheck_threshold;
    end
    if (word == WORD_JET_SEED) begin
      shadow_hit = 1'b1;
      shadow_view[SUPER_ET_W-1:0] = shadow_q.jet_seed;
    end
    if (word == WORD_SUM_THRESHOLD) begin
      shadow_hit = 1'b1;
      shadow_view[SUM_THRESHOLD_W-1:0] = shadow_q.sum_threshold;
    end
    if (word == WORD_READOUT) begin
      shadow_hit = 1'b1;
      shadow_view[LATENCY_W-1:0] = shadow_q.readout_latency;
      shadow_view[READOUT_WINDOW_LSB+:WINDOW_W] = shadow_q.readout_window;
    end
    if (word == WORD_PILEUP_CTRL) begin
      shadow_hit = 1'b1;
      shadow_view[PILEUP_ENABLE_BIT] = shadow_q.pileup_enable;
      shadow_view[PILEUP_MIN_COUNT_LSB+:QUIET_COUNT_W] = shadow_q.pileup_min_count;
      shadow_view[PILEUP_QUIET_LSB+:ET_W] = shadow_q.pileup_quiet;
    end
    if (word == WORD_PILEUP_FALLBACK) begin
      shadow_hit = 1'b1;
      shadow_view[PILEUP_W-1:0] = shadow_q.pileup_fallback;
    end
    for (int i = 0; i < LINK_MASK_WORDS; i++) begin
      if (word == WORD_LINK_MASK_BASE + word_addr_t'(i)) begin
        shadow_hit = 1'b1;
      end
    end
    for (int link = 0; link < FULL_LINKS; link++) begin
      if (word == WORD_LINK_MASK_BASE + word_addr_t'(link / APB_DATA_W)) begin
        shadow_view[link%APB_DATA_W] = shadow_q.link_mask[link];
      end
    end
    for (int i = 0; i < GEOM_MASK_WORDS; i++) begin
      if (word == WORD_GEOM_MASK_BASE + word_addr_t'(i)) begin
        shadow_hit = 1'b1;
      end
    end
    for (int group = 0; group < FULL_GEOM_GROUPS; group++) begin
      if (word == WORD_GEOM_MASK_BASE + word_addr_t'(group / APB_DATA_W)) begin
        shadow_view[group%APB_DATA_W] = shadow_q.geom_mask[group];
      end
    end
    for (int row = 0; row < FULL_ROWS; row++) begin
      if (word == WORD_ROW_FACTOR_BASE + word_addr_t'(row)) begin
        shadow_hit = 1'b1;
        shadow_view[FACTOR_W-1:0] = shadow_q.em_factor[row];
        shadow_view[HAD_FACTOR_LSB+:FACTOR_W] = shadow_q.had_factor[row];
      end
    end
    for (int c = 0; c < FULL_CORE; c++) begin
      if (word == WORD_COL_FACTOR_BASE + word_addr_t'(c)) begin
        shadow_hit = 1'b1;
        shadow_view[TRIG_W-1:0] = shadow_q.cos_factor[c];
        shadow_view[SIN_FACTOR_LSB+:TRIG_W] = shadow_q.sin_factor[c];
      end
    end
  end

  // access decode
  assign read_data = control_hit ? control_view : shadow_view;
  assign refused = write && shadow_hit && commit_request_d;
  assign error = !(control_hit || shadow_hit) || (write && control_hit && read_only) || refused;

  assign control_write = write_enable && control_hit;
  assign shadow_write = write_enable && shadow_hit;
  assign merged = (shadow_view & ~byte_mask) | (write_data & byte_mask);

  // shadow update
  always_comb begin
    shadow_d = shadow_q;
    if (shadow_write) begin
      for (int c = 0; c < CLASS_CODES; c++) begin
        if (word == WORD_CLASS_BASE + word_addr_t'(c)) begin
          shadow_d.class_threshold[c] = merged[ET_W-1:0];
          shadow_d.class_electron[c]  = merged[CLASS_ELECTRON_BIT];
        end
      end
      if (word == WORD_QUIET_BOUND) begin
        shadow_d.quiet_bound = merged[ET_W-1:0];
      end
      for (int i = 0; i < BAND_EDGES; i++) begin
        if (word == WORD_BAND_EDGE_BASE + word_addr_t'(i)) begin
          shadow_d.band_edge[i] = merged[ET_W-1:0];
        end
      end
      for (int b = 0; b < BANDS; b++) begin
        if (word == WORD_RATIO_CUT_BASE + word_addr_t'(b)) begin
          shadow_d.ratio_cut[b] = merged[RATIO_W-1:0];
        end
      end
      if (word == WORD_PLANE_CTRL) begin
        shadow_d.plane_enable = merged[FULL_PLANES-1:0];
        shadow_d.selfcheck = merged[PLANE_SELFCHECK_BIT];
        shadow_d.selfcheck_threshold = merged[PLANE_THRESHOLD_LSB+:CLASS_W];
      end
      if (word == WORD_JET_SEED) begin
        shadow_d.jet_seed = merged[SUPER_ET_W-1:0];
      end
      if (word == WORD_SUM_THRESHOLD) begin
        shadow_d.sum_threshold = merged[SUM_THRESHOLD_W-1:0];
      end
      if (word == WORD_READOUT) begin
        shadow_d.readout_latency = merged[LATENCY_W-1:0];
        shadow_d.readout_window  = merged[READOUT_WINDOW_LSB+:WINDOW_W];
      end
      if (word == WORD_PILEUP_CTRL) begin
        shadow_d.pileup_enable = merged[PILEUP_ENABLE_BIT];
        shadow_d.pileup_min_count = merged[PILEUP_MIN_COUNT_LSB+:QUIET_COUNT_W];
        shadow_d.pileup_quiet = merged[PILEUP_QUIET_LSB+:ET_W];
      end
      if (word == WORD_PILEUP_FALLBACK) begin
        shadow_d.pileup_fallback = merged[PILEUP_W-1:0];
      end
      for (int link = 0; link < FULL_LINKS; link++) begin
        if (word == WORD_LINK_MASK_BASE + word_addr_t'(link / APB_DATA_W)) begin
          shadow_d.link_mask[link] = merged[link%APB_DATA_W];
        end
      end
      for (int group = 0; group < FULL_GEOM_GROUPS; group++) begin
        if (word == WORD_GEOM_MASK_BASE + word_addr_t'(group / APB_DATA_W)) begin
          shadow_d.geom_mask[group] = merged[group%APB_DATA_W];
        end
      end
      for (int row = 0; row < FULL_ROWS; row++) begin
        if (word == WORD_ROW_FACTOR_BASE + word_addr_t'(row)) begin
          shadow_d.em_factor[row]  = merged[FACTOR_W-1:0];
          shadow_d.had_factor[row] = merged[HAD_FACTOR_LSB+:FACTOR_W];
        end
      end
      for (int c = 0; c < FULL_CORE; c++) begin
        if (word == WORD_COL_FACTOR_BASE + word_addr_t'(c)) begin
          shadow_d.cos_factor[c] = merged[TRIG_W-1:0];
          shadow_d.sin_factor[c] = merged[SIN_FACTOR_LSB+:TRIG_W];
        end
      end
    end
  end

  // control register update
  assign commit_request_set = control_write && word == WORD_CTRL && strobe[0] &&
      write_data[CTRL_COMMIT_REQUEST];
  assign restart_request = control_write && word == WORD_CTRL && strobe[0] &&
      write_data[CTRL_RESTART];

  // A request written in the cycle of a commit is taken by that commit. The
  // shadow cannot change while a request is pending, so nothing is lost.
  assign commit_request_d = (commit_request_q || commit_request_set) && !commit;

  always_comb begin
    irq_set = irq_event;
    irq_set[IRQ_COMMIT_DONE] = irq_event[IRQ_COMMIT_DONE] || commit;
    irq_set[IRQ_CZ_IGNORED] = irq_event[IRQ_CZ_IGNORED] || zero_ignored;
    irq_clear = '0;
    if (control_write && word == WORD_IRQ_STATUS) begin
      irq_clear = write_data[IRQ_W-1:0] & byte_mask[IRQ_W-1:0];
    end
  end

  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_d = control_write && word == WORD_IRQ_ENABLE ?
      (irq_enable_q & ~byte_mask[IRQ_W-1:0]) | (write_data[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) :
      irq_enable_q;
  assign scratch_write = control_write && word == WORD_SCRATCH;
  assign scratch_d = scratch_write ? (scratch_q & ~byte_mask) | (write_data & byte_mask) : scratch_q;

  // counters, cleared by any write
  assign zero_ignored_count_clear = control_write && word == WORD_CZ_IGNORED_COUNT;
  assign defer_count_clear = control_write && word == WORD_DEFER_COUNT;
  assign commit_count_clear = control_write && word == WORD_COMMIT_COUNT;
  assign refused_count_clear = control_write && word == WORD_REFUSED_COUNT;

  assign zero_ignored_count_d = count_next(
      zero_ignored_count_q, zero_ignored_count_clear, zero_ignored
  );
  assign defer_count_d = count_next(defer_count_q, defer_count_clear, defer);
  assign commit_count_d = count_next(commit_count_q, commit_count_clear, commit);
  assign refused_count_d = count_next(refused_count_q, refused_count_clear, refuse);

  // The scratch bytes and the counters load only on a write or their event,
  // so that each of them has one enable and is clock gated.
  assign zero_ignored_count_load = zero_ignored_count_clear || zero_ignored;
  assign defer_count_load = defer_count_clear || defer;
  assign commit_count_load = commit_count_clear || commit;
  assign refused_count_load = refused_count_clear || refuse;

  // the request changes only on a control write or a commit, and the interrupt
  // registers only on a control write or a cause
  assign commit_request_load = control_write || commit;
  assign interrupt_load = control_write || |irq_set;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_q <= CFG_RESET;
      commit_request_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      scratch_q <= '0;
      zero_ignored_count_q <= '0;
      defer_count_q <= '0;
      commit_count_q <= '0;
      refused_count_q <= '0;
      irq_q <= 1'b0;
    end else begin
      shadow_q <= shadow_d;
      if (commit_request_load) begin
        commit_request_q <= commit_request_d;
      end
      if (interrupt_load) begin
        irq_status_q <= irq_status_d;
        irq_enable_q <= irq_enable_d;
        irq_q <= |(irq_status_d & irq_enable_d);
      end
      for (int i = 0; i < APB_DATA_W / 8; i++) begin
        if (scratch_write && strobe[i]) begin
          scratch_q[8*i+:8] <= write_data[8*i+:8];
        end
      end
      if (zero_ignored_count_load) begin
        zero_ignored_count_q <= zero_ignored_count_d;
      end
      if (defer_count_load) begin
        defer_count_q <= defer_count_d;
      end
      if (commit_count_load) begin
        commit_count_q <= commit_count_d;
      end
      if (refused_count_load) begin
        refused_count_q <= refused_count_d;
      end
    end
  end

  assign commit_request = commit_request_q;
  assign shadow = shadow_q;
  assign irq = irq_q;

endmodule
