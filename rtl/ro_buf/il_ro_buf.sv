module il_ro_buf
  import il_pkg::*;
  import il_ro_buf_pkg::*;
#(
    parameter int unsigned ROWS = FULL_ROWS,
    parameter int unsigned COLS = FULL_COLS,
    parameter int unsigned HALO = FULL_HALO,
    parameter int unsigned PIPE_DEPTH = 512,
    parameter int unsigned DERAND_EVENTS = 16,
    localparam int unsigned LINKS = COLUMNS_PER_WORD * ROWS / TOWERS_PER_WORD
) (
    input  logic                         clk,
    input  logic                         rst,
           il_slot_if.unit               slot,
           il_cfg_if.unit                cfg,
           il_col_if.sink                column,
           il_reg_if.target              bus,
    output logic            [AXIS_W-1:0] m_axis_tdata,
    output logic                         m_axis_tvalid,
    input  logic                         m_axis_tready,
    output logic                         m_axis_tlast,
    output logic                         throttle
);

  localparam int unsigned CORE = ROWS - 2 * HALO;
  localparam int unsigned TOWERS = CORE * CORE;
  localparam int unsigned ROW_W = TOWERS / PIPE_ROWS * TOWER_CODE_W;
  localparam int unsigned CAPACITY = 4 * DERAND_EVENTS;
  localparam int unsigned PIPE_ADDR_W = $clog2(PIPE_DEPTH * PIPE_ROWS);
  localparam int unsigned DERAND_ADDR_W = $clog2(CAPACITY * PIPE_ROWS);
  localparam int unsigned GROUP = (TOWERS > 16) ? 16 : TOWERS;
  localparam int unsigned GROUPS = TOWERS / GROUP;
  localparam int unsigned LOCAL_W = $clog2(GROUP);
  localparam int unsigned OCCUPANCY_W = 8;
  localparam int unsigned QUEUE_COUNT_W = $clog2(CAPACITY + 2);

  // accept queue
  logic [7:0] high_mark;
  logic [7:0] low_mark;
  logic event_push;
  event_t event_in;
  logic copy_push;
  copy_job_t copy_in;
  logic [OCCUPANCY_W-1:0] occupancy;
  logic accepted;
  logic dropped;
  logic window_error;
  logic throttle_slot;
  logic release_event;
  logic [WINDOW_W-1:0] release_size;
  logic event_valid;
  event_t event_out;
  logic event_pop;
  logic [QUEUE_COUNT_W-1:0] event_count;
  logic event_full;
  logic job_valid;
  copy_job_t job;
  logic job_pop;
  logic [QUEUE_COUNT_W-1:0] job_count;
  logic job_full;

  // pipeline and copy
  logic pipe_read_request;
  logic [PIPE_ADDR_W-1:0] pipe_read_address;
  logic pipe_read_grant;
  logic pipe_read_valid;
  logic [ROW_W-1:0] pipe_read_codes;
  logic [SIDE_ROW_W-1:0] pipe_read_side;
  logic derand_write_enable;
  logic [DERAND_ADDR_W-1:0] derand_write_address;
  logic [ROW_W-1:0] derand_write_codes;
  logic [SIDE_ROW_W-1:0] derand_write_side;
  logic copied;

  // derandomizer reads and suppressor
  logic derand_read_request;
  logic [DERAND_ADDR_W-1:0] derand_read_address;
  logic derand_read_grant;
  logic derand_read_valid;
  logic [ROW_W-1:0] derand_read_codes;
  logic [SIDE_ROW_W-1:0] derand_read_side;
  logic take;
  logic load_ready;
  logic [QUEUE_COUNT_W-1:0] load_stored;
  logic [TOWERS-1:0][TOWER_CODE_W-1:0] load_code;
  logic [TOWERS-1:0][LOCAL_W-1:0] load_local_rank;
  logic [GROUPS-1:0][RANK_W-1:0] load_group_base;
  logic [COUNT_W-1:0] load_total;
  logic [SIDE_W-1:0] load_side;

  // the status beats hold 36 links
  if (LINKS * STATUS_W > STATUS_FIELD_W) begin : g_links_checked
    $error("%0d links do not fit the status beats", LINKS);
  end

  // registers
  il_ro_buf_regs #(
      .DERAND_EVENTS(DERAND_EVENTS)
  ) u_regs (
      .clk          (clk),
      .rst          (rst),
      .bus          (bus),
      .occupancy    (occupancy),
      .accepted     (accepted),
      .dropped      (dropped),
      .window_error (window_error),
      .throttle_slot(throttle_slot),
      .high_mark_q  (high_mark),
      .low_mark_q   (low_mark)
  );

  // accepts, occupancy and throttle
  il_ro_buf_accept #(
      .PIPE_DEPTH   (PIPE_DEPTH),
      .DERAND_EVENTS(DERAND_EVENTS)
  ) u_accept (
      .clk          (clk),
      .rst          (rst),
      .slot         (slot),
      .cfg          (cfg),
      .high_mark    (high_mark),
      .low_mark     (low_mark),
      .release_event(release_event),
      .release_size (release_size),
      .event_push   (event_push),
      .event_entry  (event_in),
      .copy_push    (copy_push),
      .copy_entry   (copy_in),
      .occupancy    (occupancy),
      .throttle     (throttle),
      .accepted     (accepted),
      .dropped      (dropped),
      .window_error (window_error),
      .throttle_slot(throttle_slot)
  );

  // Every held event counts at least one crossing, so neither queue can hold
  // more entries than the derandomizer has crossings.
  il_ro_buf_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(CAPACITY)
  ) u_event_queue (
      .clk      (clk),
      .rst      (rst),
      .push     (event_push),
      .push_data(event_in),
      .pop      (event_pop),
      .valid    (event_valid),
      .data     (event_out),
      .count    (event_count),
      .full     (event_full)
  );

  il_ro_buf_fifo #(
      .WIDTH($bits(copy_job_t)),
      .DEPTH(CAPACITY)
  ) u_copy_queue (
      .clk      (clk),
      .rst      (rst),
      .push     (copy_push),
      .push_data(copy_in),
      .pop      (job_pop),
      .valid    (job_valid),
      .data     (job),
      .count    (job_count),
      .full     (job_full)
  );

  // pipeline
  il_ro_buf_pipe #(
      .ROWS      (ROWS),
      .COLS      (COLS),
      .HALO      (HALO),
      .PIPE_DEPTH(PIPE_DEPTH)
  ) u_pipe (
      .clk         (clk),
      .rst         (rst),
      .column      (column),
      .read_request(pipe_read_request),
      .read_address(pipe_read_address),
      .read_grant  (pipe_read_grant),
      .read_valid  (pipe_read_valid),
      .read_codes  (pipe_read_codes),
      .read_side   (pipe_read_side)
  );

  // copy engine
  il_ro_buf_copy #(
      .ROW_W        (ROW_W),
      .PIPE_DEPTH   (PIPE_DEPTH),
      .DERAND_EVENTS(DERAND_EVENTS)
  ) u_copy (
      .clk          (clk),
      .rst          (rst),
      .job_valid    (job_valid),
      .job          (job),
      .job_pop      (job_pop),
      .read_request (pipe_read_request),
      .read_address (pipe_read_address),
      .read_grant   (pipe_read_grant),
      .read_valid   (pipe_read_valid),
      .read_codes   (pipe_read_codes),
      .read_side    (pipe_read_side),
      .write_enable (derand_write_enable),
      .write_address(derand_write_address),
      .write_codes  (derand_write_codes),
      .write_side   (derand_write_side),
      .copied       (copied)
  );

  // derandomizer
  il_ro_buf_derand #(
      .ROW_W        (ROW_W),
      .DERAND_EVENTS(DERAND_EVENTS)
  ) u_derand (
      .clk          (clk),
      .rst          (rst),
      .write_enable (derand_write_enable),
      .write_address(derand_write_address),
      .write_codes  (derand_write_codes),
      .write_side   (derand_write_side),
      .read_request (derand_read_request),
      .read_address (derand_read_address),
      .read_grant   (derand_read_grant),
      .read_valid   (derand_read_valid),
      .read_codes   (derand_read_codes),
      .read_side    (derand_read_side)
  );

  // crossing load and ranks
  il_ro_buf_load #(
      .TOWERS       (TOWERS),
      .DERAND_EVENTS(DERAND_EVENTS)
  ) u_load (
      .clk         (clk),
      .rst         (rst),
      .copied      (copied),
      .read_request(derand_read_request),
      .read_address(derand_read_address),
      .read_grant  (derand_read_grant),
      .read_valid  (derand_read_valid),
      .read_codes  (derand_read_codes),
      .read_side   (derand_read_side),
      .take        (take),
      .ready       (load_ready),
      .stored      (load_stored),
      .code        (load_code),
      .local_rank  (load_local_rank),
      .group_base  (load_group_base),
      .total       (load_total),
      .side        (load_side)
  );

  // zero suppression and stream
  il_ro_buf_zs #(
      .TOWERS       (TOWERS),
      .DERAND_EVENTS(DERAND_EVENTS)
  ) u_zs (
      .clk            (clk),
      .rst            (rst),
      .event_valid    (event_valid),
      .event_entry    (event_out),
      .event_pop      (event_pop),
      .load_ready     (load_ready),
      .load_stored    (load_stored),
      .load_code      (load_code),
      .load_local_rank(load_local_rank),
      .load_group_base(load_group_base),
      .load_total     (load_total),
      .load_side      (load_side),
      .take           (take),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tlast   (m_axis_tlast),
      .release_event  (release_event),
      .release_size   (release_size)
  );

endmodule
