module il_lnk_rx_link_chk
  import il_pkg::*;
#(
    localparam int unsigned BUFFERS = 3,
    localparam int unsigned BUFFER_W = 2,
    localparam int unsigned POSITION_W = PHASE_W
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          valid,
    input logic                          sof,
    input logic                          quiet,
    input logic                          slot_start,
    input logic         [  BUFFER_W-1:0] write_buffer,
    input logic         [  BUFFER_W-1:0] window_buffer,
    input logic         [POSITION_W-1:0] position,
    input logic                          header_accept,
    input logic                          payload_accept,
    input logic                          last_word,
    input logic                          release_load,
    input logic         [  BUFFER_W-1:0] release_buffer,
    input link_status_e                  verdict,
    input link_status_e                  status,
    input logic                          read_enable,
    input logic         [  BUFFER_W-1:0] read_buffer
);

  localparam int unsigned ID_W = 16;
  localparam int unsigned OFFSET_W = 4;
  localparam logic [OFFSET_W-1:0] NO_OFFSET = '1;

  // origin of every word held in a buffer: the frame it came from, its place in
  // that frame and the slot in which the frame's header arrived
  typedef struct packed {
    logic [ID_W-1:0]         frame;
    logic [OFFSET_W-1:0]     offset;
    logic [SLOT_INDEX_W-1:0] slot;
  } stamp_t;

  logic [ID_W-1:0] frame_count;
  logic [ID_W-1:0] frame_now;
  logic [OFFSET_W-1:0] offset_last;
  logic [OFFSET_W-1:0] offset_now;
  logic [SLOT_INDEX_W-1:0] slot_count;
  logic [SLOT_INDEX_W-1:0] slot_now;
  stamp_t stamp[BUFFERS][PAYLOAD_WORDS+1];
  logic write_any;
  logic [BUFFER_W-1:0] write_target;
  logic frame_verdict;
  logic one_frame;
  logic quiet_last;

  // frames as they arrive, independent of the receiver
  assign frame_now = (valid && sof) ? frame_count + ID_W'(1) : frame_count;
  assign slot_now  = slot_start ? slot_count + SLOT_INDEX_W'(1) : slot_count;

  always_comb begin
    if (valid && sof) begin
      offset_now = '0;
    end else if (valid && offset_last < NO_OFFSET - OFFSET_W'(1)) begin
      offset_now = offset_last + OFFSET_W'(1);
    end else begin
      offset_now = NO_OFFSET;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_count <= '0;
      offset_last <= NO_OFFSET;
      slot_count  <= '0;
    end else begin
      frame_count <= frame_now;
      offset_last <= offset_now;
      slot_count  <= slot_now;
    end
  end

  always_ff @(posedge clk) begin
    if (header_accept) begin
      stamp[write_buffer][0] <= '{frame: frame_now, offset: offset_now, slot: slot_now};
    end
    if (payload_accept) begin
      stamp[window_buffer][position] <= '{frame: frame_now, offset: offset_now, slot: '0};
    end
  end

  assign write_any = header_accept || payload_accept;
  assign write_target = header_accept ? write_buffer : window_buffer;

  // a frame verdict must rest on the nine words of one frame of the released crossing
  assign frame_verdict = verdict == LINK_GOOD || verdict == LINK_CRC_ERR || verdict == LINK_BCID_ERR;

  always_comb begin
    one_frame = stamp[release_buffer][0].slot == slot_count - SLOT_INDEX_W'(1);
    for (int offset = 0; offset <= PAYLOAD_WORDS; offset++) begin
      if (stamp[release_buffer][offset].frame != stamp[release_buffer][0].frame
          || stamp[release_buffer][offset].offset != OFFSET_W'(offset)) begin
        one_frame = 1'b0;
      end
    end
  end

  never_mixes_frames :
  assert property (@(posedge clk) disable iff (rst) !(release_load && frame_verdict) || one_frame)
  else
    $error(
        "buffer %0d released as one frame of slot %0d, holds header of slot %0d, words %p",
        release_buffer,
        slot_count - SLOT_INDEX_W'(1),
        stamp[release_buffer][0].slot,
        stamp[release_buffer]
    );

  // buffer ownership
  no_write_to_read_buffer :
  assert property (@(posedge clk) disable iff (rst)
      !(read_enable && write_any && write_target == read_buffer))
  else $error("write into the buffer being read");

  no_clear_of_read_buffer :
  assert property (@(posedge clk) disable iff (rst)
      !(read_enable && slot_start && write_buffer == read_buffer))
  else $error("buffer being read reopened by a slot start");

  no_write_at_release :
  assert property (@(posedge clk) disable iff (rst)
      !(release_load && write_any && write_target == release_buffer))
  else $error("write into the buffer whose verdict is being latched");

  no_clear_of_finishing_frame :
  assert property (@(posedge clk) disable iff (rst)
      !(last_word && slot_start && window_buffer == write_buffer))
  else $error("slot start reopens a buffer in the cycle its frame completes");

  // skipped input loads
  always_ff @(posedge clk) begin
    if (rst) begin
      quiet_last <= 1'b0;
    end else begin
      quiet_last <= quiet;
    end
  end

  skipped_word_unused :
  assert property (@(posedge clk) disable iff (rst) !(quiet_last && write_any))
  else $error("input word used in the cycle after its load was skipped");

  // state
  position_in_frame :
  assert property (@(posedge clk) disable iff (rst) position <= POSITION_W'(PAYLOAD_WORDS))
  else $error("frame position %0d out of range", position);

  status_code_legal :
  assert property (@(posedge clk) disable iff (rst) status <= LINK_MASKED)
  else $error("illegal link status code %0d", status);

endmodule

bind il_lnk_rx_link il_lnk_rx_link_chk u_link_chk (
    .clk           (clk),
    .rst           (rst),
    .valid         (valid),
    .sof           (sof),
    .quiet         (quiet),
    .slot_start    (slot_start),
    .write_buffer  (write_buffer),
    .window_buffer (window_buffer),
    .position      (position),
    .header_accept (header_accept),
    .payload_accept(payload_accept),
    .last_word     (last_word),
    .release_load  (release_load),
    .release_buffer(release_buffer),
    .verdict       (verdict),
    .status        (status),
    .read_enable   (read_enable),
    .read_buffer   (read_buffer)
);
