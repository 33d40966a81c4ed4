module il_ro_buf_harness
  import il_pkg::*;
#(
    parameter  int unsigned ROWS          = 6,
    parameter  int unsigned COLS          = 6,
    parameter  int unsigned HALO          = 2,
    parameter  int unsigned PIPE_DEPTH    = 4,
    parameter  int unsigned DERAND_EVENTS = 4,
    parameter  bit          RECORDS       = 1'b0,
    parameter  bit          CONTENTS      = 1'b0,
    parameter  bit          RESETS        = 1'b0,
    localparam int unsigned LINKS         = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD
) (
    input logic                                                            clk,
    input logic                                                            rst,
    input logic                                                            running,
    input logic         [         PHASE_W-1:0]                             phase,
    input logic                                                            slot_start,
    input tag_t                                                            tag,
    input logic                                                            accept,
    input cfg_t         [                 1:0]                             bank,
    input tag_t                                                            column_tag,
    input logic                                                            column_valid,
    input logic         [    WORD_INDEX_W-1:0]                             column_group,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0][TOWER_CODE_W-1:0] column_code,
    input logic         [COLUMNS_PER_WORD-1:0][ROWS-1:0]                   column_nonzero,
    input link_status_e [           LINKS-1:0]                             column_status,
    input logic                                                            request,
    input logic                                                            write,
    input logic         [      APB_ADDR_W-1:0]                             address,
    input logic         [      APB_DATA_W-1:0]                             write_data,
    input logic         [    APB_DATA_W/8-1:0]                             strobe,
    input logic                                                            m_axis_tready
);

  logic first = 1'b1;
  logic [AXIS_W-1:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tlast;

  il_slot_if slot ();
  il_cfg_if cfg ();
  il_reg_if bus ();
  il_col_if #(
      .ROWS (ROWS),
      .LINKS(LINKS)
  ) column ();

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  // a reset at the start, and later ones only where the task asks for them
  always_comb begin
    if (first) begin
      assume (rst);
    end else if (!RESETS) begin
      assume (!rst);
    end
  end

  // Events with records come within reach only in a narrower environment:
  // slots of nine cycles from the cycle after reset, each released on column
  // in its second and third cycle, and the only error-free window of the
  // reduced build (L = 4, W = 1).
  if (RECORDS) begin : g_records
    logic [3:0] since;
    logic started;
    tag_t slot_tag;
    logic [SLOT_INDEX_W-1:0] watched_slot;
    link_status_e [LINKS-1:0] status_q;
    logic ready_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        started <= 1'b0;
        since   <= '0;
      end else if (slot_start) begin
        started <= 1'b1;
        since   <= '0;
      end else if (since != 4'd15) begin
        since <= since + 1'b1;
      end
      if (slot_start) begin
        slot_tag <= tag;
      end
      watched_slot <= watched_slot;
      status_q <= column_status;
      ready_q <= m_axis_tready;
    end

    always_comb begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        assume (bank[epoch].readout_latency == LATENCY_W'(4));
        assume (bank[epoch].readout_window <= WINDOW_W'(1));
      end

      // slot timing, with an accept allowed from the first slot start
      assume (!rst || !slot_start);
      if (!rst && !started) begin
        assume (slot_start);
      end
      if (started) begin
        assume (slot_start == (since == 4'd8));
      end
      assume (!accept || slot_start);
      if (started && slot_start) begin
        assume (tag.slot == slot_tag.slot + 1'b1);
      end

      // il_lnk_rx holds the tag and statuses through a release
      assume (column_valid == (started && slot_tag.valid && (since == 4'd0 || since == 4'd1)));
      assume (column_group == ((since == 4'd1) ? WORD_INDEX_W'(1) : '0));
      assume (column_tag == slot_tag);
      if (since == 4'd1) begin
        assume (column_status == status_q);
      end

      // ready changes only at slot starts, which keeps the depth within reach
      if (started && !slot_start) begin
        assume (m_axis_tready == ready_q);
      end
      assume (!request);
    end

    if (CONTENTS) begin : g_contents
      il_ro_buf_record_prop #(
          .ROWS      (ROWS),
          .COLS      (COLS),
          .HALO      (HALO),
          .LINKS     (LINKS),
          .PIPE_DEPTH(PIPE_DEPTH)
      ) u_record_prop (
          .clk          (clk),
          .rst          (rst),
          .watched_slot (watched_slot),
          .column_valid (column_valid),
          .column_group (column_group),
          .column_tag   (column_tag),
          .column_code  (column_code),
          .column_status(column_status),
          .m_axis_tdata (m_axis_tdata),
          .m_axis_tvalid(m_axis_tvalid),
          .m_axis_tready(m_axis_tready),
          .m_axis_tlast (m_axis_tlast)
      );
    end
  end

  // The control unit holds a request with its address, direction, data and
  // strobes until ready, drops it in the completion cycle after ready, and
  // never requests in reset.
  logic                    request_q = 1'b0;
  logic                    ready_q = 1'b0;
  logic                    write_q;
  logic [  APB_ADDR_W-1:0] address_q;
  logic [  APB_DATA_W-1:0] data_q;
  logic [APB_DATA_W/8-1:0] strobe_q;

  always_ff @(posedge clk) begin
    request_q <= request && !rst;
    ready_q <= bus.ready;
    write_q <= write;
    address_q <= address;
    data_q <= write_data;
    strobe_q <= strobe;
  end

  always_comb begin
    if (rst || (request_q && ready_q)) begin
      assume (!request);
    end else if (request_q) begin
      assume (request && write == write_q && address == address_q && write_data == data_q
              && strobe == strobe_q);
    end
  end

  // every other input of the unit is free
  assign slot.running = running;
  assign slot.phase = phase;
  assign slot.slot_start = slot_start;
  assign slot.tag = tag;
  assign slot.crossing_zero = 1'b0;
  assign slot.resync = 1'b0;
  assign slot.accept = accept;
  assign slot.test_pulse = 1'b0;
  assign slot.commit = 1'b0;
  assign cfg.bank = bank;
  assign column.tag = column_tag;
  assign column.valid = column_valid;
  assign column.group = column_group;
  assign column.code = column_code;
  assign column.nonzero = column_nonzero;
  assign column.status = column_status;
  assign bus.request = request;
  assign bus.write = write;
  assign bus.address = address;
  assign bus.write_data = write_data;
  assign bus.strobe = strobe;

  /* verilator lint_off PINCONNECTEMPTY */
  il_ro_buf #(
      .ROWS         (ROWS),
      .COLS         (COLS),
      .HALO         (HALO),
      .PIPE_DEPTH   (PIPE_DEPTH),
      .DERAND_EVENTS(DERAND_EVENTS)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .slot         (slot.unit),
      .cfg          (cfg.unit),
      .column       (column.sink),
      .bus          (bus.target),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .throttle     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
