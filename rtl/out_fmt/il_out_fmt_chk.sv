module il_out_fmt_chk
  import il_pkg::*;
(
    input logic                             clk,
    input logic                             rst,
    input logic                             assemble,
    input logic                             assemble_enable,
    // link 0 carries e/gamma objects only
    input logic [OUT_LINKS-1:1][WORD_W-1:0] obj_data,
    input logic                             obj_valid,
    input logic                             obj_sof
);

  localparam int unsigned WORD_JET = EG_OBJECTS;
  localparam int unsigned WORD_PILEUP = EG_OBJECTS + JET_OBJECTS + 4;
  localparam int unsigned PILEUP_LSB = 4;
  localparam int unsigned EXCLUDED_BIT = 26;

  // a frame is a header and eight payload words
  property frame_length;
    @(posedge clk) disable iff (rst) $rose(obj_sof) |-> obj_valid ##1 (obj_valid && !obj_sof) [* PAYLOAD_WORDS];
  endproperty
  assert property (frame_length);

  property sof_only_with_valid;
    @(posedge clk) disable iff (rst) obj_sof |-> obj_valid;
  endproperty
  assert property (sof_only_with_valid);

  property valid_only_in_frames;
    @(posedge clk) disable iff (rst) obj_valid && !obj_sof |-> $past(obj_valid);
  endproperty
  assert property (valid_only_in_frames);

  // Take the setting where the frame is assembled, which is where il_out_fmt reads the bank
  // of the crossing, and hold it while the frame is sent. The next assembly comes before the
  // frame has left.
  logic                  assembled_enable;
  logic                  frame_enable;
  logic [WORD_INDEX_W:0] frame_word;

  always_ff @(posedge clk) begin
    if (rst) begin
      assembled_enable <= 1'b0;
      frame_enable <= 1'b0;
      frame_word <= '0;
    end else begin
      if (assemble) begin
        assembled_enable <= assemble_enable;
      end
      if (obj_sof) begin
        frame_enable <= assembled_enable;
        frame_word <= 1;
      end else if (obj_valid) begin
        frame_word <= frame_word + 1'b1;
      end
    end
  end

  // payload word k is word (k mod 8) + 1 of link k / 8
  for (genvar link = 1; link < OUT_LINKS; link++) begin : g_link
    for (genvar word = 0; word < PAYLOAD_WORDS; word++) begin : g_word
      localparam int unsigned K = link * PAYLOAD_WORDS + word;

      if (K >= WORD_JET && K < WORD_JET + JET_OBJECTS) begin : g_jet
        jet_excluded_disabled :
        assert property (@(posedge clk) disable iff (rst)
            obj_valid && !obj_sof && !frame_enable && frame_word == (WORD_INDEX_W + 1)'(word + 1)
            |-> !obj_data[link][EXCLUDED_BIT])
        else $error("jet word %0d has the excluded flag with subtraction disabled", K);
      end

      if (K == WORD_PILEUP) begin : g_pileup
        pileup_disabled :
        assert property (@(posedge clk) disable iff (rst)
            obj_valid && !obj_sof && !frame_enable && frame_word == (WORD_INDEX_W + 1)'(word + 1)
            |-> obj_data[link][WORD_W-1:PILEUP_LSB] == '0)
        else $error("word %0d carries pile-up fields with subtraction disabled", K);
      end
    end
  end

endmodule

bind il_out_fmt il_out_fmt_chk u_il_out_fmt_chk (
    .clk            (clk),
    .rst            (rst),
    .assemble       (slot.running && slot.phase == PHASE_ASSEMBLE && frame_due),
    .assemble_enable(cfg.bank[entry_tag[frame_entry].epoch].pileup_enable),
    .obj_data       (obj_data[OUT_LINKS-1:1]),
    .obj_valid      (obj_valid),
    .obj_sof        (obj_sof)
);
