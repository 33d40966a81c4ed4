// the reference classes live in the testbench package
// verilator lint_off DECLFILENAME
package tb_lnk_rx_pkg;
  import il_pkg::*;

  localparam int unsigned HISTORY = 64;
  localparam int unsigned SLOT_CYCLES = 9;
  localparam int unsigned SKEWS = 9;
  localparam int unsigned LAST_WORD_CYCLE = 17;
  localparam int unsigned FIRST_READ_CYCLE = 18;
  localparam int unsigned FIRST_BEAT_CYCLE = 20;

  // crc-16/ccitt-false, one byte at a time
  localparam bit [15:0] CRC_CHECK_VALUE = 16'h29B1;

  function automatic bit [15:0] crc_stream(input byte unsigned data[$]);
    bit [15:0] crc = 16'hFFFF;
    /* verilator unroll_disable */
    foreach (data[index]) begin
      crc = crc ^ {data[index], 8'h00};
      /* verilator unroll_disable */
      for (int step = 0; step < 8; step++) begin
        crc = crc[15] ? {crc[14:0], 1'b0} ^ 16'h1021 : {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  // payload words in order, most significant byte first
  function automatic bit [15:0] crc_bytes(input bit [31:0] words[PAYLOAD_WORDS]);
    byte unsigned data[$];
    /* verilator unroll_disable */
    for (int index = 0; index < PAYLOAD_WORDS; index++) begin
      /* verilator unroll_disable */
      for (int byte_index = 3; byte_index >= 0; byte_index--) begin
        data.push_back(words[index][byte_index*8+:8]);
      end
    end
    return crc_stream(data);
  endfunction

  // published check value of the algorithm, over the ascii digits 1 to 9
  function automatic bit crc_self_check();
    byte unsigned digits[$];
    /* verilator unroll_disable */
    for (int digit = 1; digit <= 9; digit++) begin
      digits.push_back(8'h30 + 8'(digit));
    end
    return crc_stream(digits) == CRC_CHECK_VALUE;
  endfunction

  // one crossing as the slot model produced it, and the model's verdict for it
  class crossing_record;
    int number;
    int start;
    tag_t tag;
    bit crossing_zero;
    bit commit;
    bit [FULL_LINKS-1:0] commit_mask;
    bit [FULL_LINKS-1:0] mask;
    bit [FULL_LINKS-1:0] select;
    bit [WORD_W-1:0] pattern[PAYLOAD_WORDS][FULL_LINKS];
    bit evaluated;
    link_status_e status[FULL_LINKS];
    int skew[FULL_LINKS];
    bit [WORD_W-1:0] payload[FULL_LINKS][PAYLOAD_WORDS];
  endclass

  // link alignment and status rules, applied to the words seen at the ports
  class link_model;
    int links;
    bit valid_history[];
    bit sof_history[];
    bit [WORD_W-1:0] data_history[];
    bit aligned[];
    int skew[];
    int acquired[SKEWS];

    function new(int link_count);
      links = link_count;
      valid_history = new[links * HISTORY];
      sof_history = new[links * HISTORY];
      data_history = new[links * HISTORY];
      aligned = new[links];
      skew = new[links];
      reset();
    endfunction

    function void reset();
      /* verilator unroll_disable */
      for (int link = 0; link < links; link++) begin
        aligned[link] = 0;
        skew[link] = 0;
      end
    endfunction

    // the slot stopped: every link is down
    function void stop();
      /* verilator unroll_disable */
      for (int link = 0; link < links; link++) begin
        aligned[link] = 0;
      end
    endfunction

    function void record(int link, int cycle, bit valid, bit sof, bit [WORD_W-1:0] data);
      int index = link * HISTORY + cycle % HISTORY;
      valid_history[index] = valid;
      sof_history[index]   = sof;
      data_history[index]  = data;
    endfunction

    function bit valid_at(int link, int cycle);
      return valid_history[link*HISTORY+cycle%HISTORY];
    endfunction

    function bit sof_at(int link, int cycle);
      return sof_history[link*HISTORY+cycle%HISTORY];
    endfunction

    function bit [WORD_W-1:0] data_at(int link, int cycle);
      return data_history[link*HISTORY+cycle%HISTORY];
    endfunction

    // index of the first word that breaks the frame starting at cycle, or -1
    function int first_break(int link, int cycle);
      /* verilator unroll_disable */
      for (int index = 0; index <= PAYLOAD_WORDS; index++) begin
        bit valid = valid_at(link, cycle + index);
        bit sof = sof_at(link, cycle + index);
        if (index == 0 ? !(valid && sof) : !(valid && !sof)) begin
          return index;
        end
      end
      return -1;
    endfunction

    function void read_payload(int link, int cycle, crossing_record crossing);
      /* verilator unroll_disable */
      for (int word = 1; word <= PAYLOAD_WORDS; word++) begin
        crossing.payload[link][word-1] = data_at(link, cycle + word);
      end
    endfunction

    function bit crc_correct(int link, int cycle);
      bit [31:0] words[PAYLOAD_WORDS];
      /* verilator unroll_disable */
      for (int word = 1; word <= PAYLOAD_WORDS; word++) begin
        words[word-1] = data_at(link, cycle + word);
      end
      return crc_bytes(words) == data_at(link, cycle) [15:0];
    endfunction

    function bit [BCID_W-1:0] header_bcid(int link, int cycle);
      return data_at(link, cycle) [31:20];
    endfunction

    // verdict for every link; needs the port words up to start + 16
    function void evaluate(crossing_record crossing);
      int start = crossing.start;
      /* verilator unroll_disable */
      for (int link = 0; link < links; link++) begin
        crossing.status[link] = LINK_DOWN;
        crossing.skew[link]   = SKEW_NONE;
        /* verilator unroll_disable */
        for (int word = 0; word < PAYLOAD_WORDS; word++) begin
          crossing.payload[link][word] = '0;
        end

        if (crossing.mask[link]) begin
          crossing.status[link] = LINK_MASKED;
          aligned[link] = 0;
        end else if (aligned[link]) begin
          // an aligned link keeps its skew, and a broken frame leaves it down until the next
          // crossing-zero, even when this crossing is one
          int header = start + skew[link];
          if (first_break(link, header) < 0) begin
            read_payload(link, header, crossing);
            if (!crc_correct(link, header)) begin
              crossing.status[link] = LINK_CRC_ERR;
            end else if (header_bcid(link, header) != crossing.tag.bcid) begin
              crossing.status[link] = LINK_BCID_ERR;
            end else begin
              crossing.status[link] = LINK_GOOD;
            end
            crossing.skew[link] = skew[link];
          end else begin
            aligned[link] = 0;
          end
        end else if (crossing.crossing_zero) begin
          // a down link tries only the first header of the slot, even one inside the frame
          // of the crossing before
          int header = -1;
          bit passes = 0;
          /* verilator unroll_disable */
          for (int cycle = start; cycle < start + SLOT_CYCLES; cycle++) begin
            if (valid_at(link, cycle) && sof_at(link, cycle)) begin
              header = cycle;
              break;
            end
          end
          if (header >= 0 && first_break(link, header) < 0) begin
            passes = crc_correct(link, header) && header_bcid(link, header) == '0;
          end
          if (passes) begin
            aligned[link] = 1;
            skew[link] = header - start;
            acquired[skew[link]]++;
            read_payload(link, header, crossing);
            crossing.status[link] = LINK_GOOD;
            crossing.skew[link]   = skew[link];
          end
        end
      end
      crossing.evaluated = 1;
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
