module il_lnk_rx_prop_frame
  import il_pkg::*;
#(
    // without a CRC check every frame counts as having a correct CRC
    parameter bit CRC = 1'b1
) (
    input  logic                                 clk,
    input  logic [      PHASE_W-1:0]             skew,
    input  logic                                 valid,
    input  logic                                 sof,
    input  logic [       WORD_W-1:0]             word,
    input  logic                                 running,
    input  logic [      PHASE_W-1:0]             phase,
    input  logic                                 crossing,
    input  logic                                 zero,
    input  logic [       BCID_W-1:0]             bcid,
    input  logic [ SLOT_INDEX_W-1:0]             slot_index,
    input  logic                                 links_down,
    input  logic                                 masked,
    output logic [ SLOT_INDEX_W-1:0]             frame_slot,
    output logic                                 done,
    output logic                                 locked,
    output logic                                 header_ok,
    output logic                                 crc_ok,
    output logic [PAYLOAD_WORDS-1:0][WORD_W-1:0] payload
);

  localparam logic [WORD_INDEX_W:0] LAST_POSITION = (WORD_INDEX_W + 1)'(PAYLOAD_WORDS);

  logic                                 chain_q;
  logic                                 active_q;
  logic [   WORD_INDEX_W:0]             position_q;
  logic                                 intact_q;
  logic                                 zero_q;
  logic [       BCID_W-1:0]             bcid_q;
  logic [ SLOT_INDEX_W-1:0]             slot_q;
  logic [       BCID_W-1:0]             header_bcid_q;
  logic [        CRC_W-1:0]             header_crc_q;
  logic [        CRC_W-1:0]             crc_q;
  logic [PAYLOAD_WORDS-1:0][WORD_W-1:0] payload_q;

  logic                                 header_cycle;
  logic                                 intact;
  logic [        CRC_W-1:0]             crc_next;
  logic                                 aligns;

  // header of the crossing of this slot at this skew
  assign header_cycle = running && crossing && phase == skew;

  assign done = !links_down && active_q && position_q == LAST_POSITION;
  assign intact = intact_q && valid && !sof;
  assign crc_next = CRC ? crc16_word(crc_q, word) : '0;
  assign crc_ok = !CRC || crc_next == header_crc_q;
  assign header_ok = header_bcid_q == bcid_q;
  assign aligns = zero_q && header_bcid_q == '0 && crc_ok;
  assign locked = !masked && intact && (chain_q || aligns);
  assign frame_slot = slot_q;

  always_comb begin
    payload = payload_q;
    payload[PAYLOAD_WORDS-1] = word;
  end

  always_ff @(posedge clk) begin
    if (links_down) begin
      chain_q <= 1'b0;
      active_q <= 1'b0;
      position_q <= '0;
    end else if (header_cycle) begin
      active_q   <= 1'b1;
      position_q <= (WORD_INDEX_W + 1)'(1);
    end else if (active_q) begin
      position_q <= position_q + 1'b1;
      if (done) begin
        active_q <= 1'b0;
        chain_q  <= locked;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_cycle) begin
      intact_q <= valid && sof;
      zero_q <= zero;
      bcid_q <= bcid;
      slot_q <= slot_index;
      header_bcid_q <= word[HDR_BCID_LSB+:BCID_W];
      header_crc_q <= word[HDR_CRC_LSB+:CRC_W];
      crc_q <= CRC_INIT;
    end else if (active_q) begin
      intact_q <= intact;
      crc_q <= crc_next;
      payload_q[WORD_INDEX_W'(position_q-1'b1)] <= word;
    end
  end

endmodule
