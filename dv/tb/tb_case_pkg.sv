package tb_case_pkg;
  import il_pkg::*;

  localparam int unsigned LINKS = FULL_LINKS;
  localparam int unsigned OBJ_WORDS = OUT_LINKS * FRAME_WORDS;
  localparam int unsigned FRAME_START_LAST = 2 * PHASES - 1;
  localparam int unsigned REPORT_LIMIT = 10;

  typedef enum int {
    CMD_RESET,
    CMD_IDLE,
    CMD_SLOT,
    CMD_WRITE,
    CMD_READ,
    CMD_END
  } command_kind_e;

  typedef struct packed {
    command_kind_e kind;
    int            count;
    int            index;
    int            line;
  } command_t;

  typedef struct packed {
    logic [PHASES-1:0][FAST_CMD_W-1:0] fast;
    int                                first_frame;
    int                                frames;
    int                                first_junk;
    int                                junks;
    int                                first_access;
    int                                accesses;
    int                                line;
  } block_t;

  typedef struct packed {
    int                                   link;
    int                                   start;
    logic [FRAME_WORDS-1:0]               gaps;
    logic [WORD_W-1:0]                    header;
    logic [PAYLOAD_WORDS-1:0][WORD_W-1:0] payload;
    int                                   line;
  } frame_t;

  typedef struct packed {
    int                link;
    int                phase;
    logic              sof;
    logic [WORD_W-1:0] word;
    int                line;
  } junk_t;

  typedef struct packed {
    logic                    write;
    logic [APB_ADDR_W-1:0]   addr;
    logic [APB_DATA_W-1:0]   data;
    logic [APB_DATA_W/8-1:0] strb;
    logic                    check_data;
    logic [APB_DATA_W-1:0]   data_mask;
    logic                    check_error;
    logic                    error;
    logic                    blocking;
    logic                    held;
    int                      phase;
    int                      line;
    int                      mark;
    int                      key;
  } access_t;

  typedef struct packed {
    int block;
    int phase;
    int plane;
    int cycles;
    int line;
  } flag_force_t;

  typedef struct packed {
    int   block;
    int   phase;
    logic value;
    int   line;
  } irq_check_t;

  typedef logic [OBJ_WORDS-1:0][WORD_W-1:0] obj_frame_t;

  localparam int unsigned LIBRARY_LAST = 1_000_000;
  localparam int unsigned EVENT_BEATS_MAX = 1_000;
  localparam logic [7:0] EVENT_MARK = 8'hEB;
  localparam int unsigned RECORD_FIXED_BEATS = 7;

  typedef logic [AXIS_W-1:0] beat_t;

  // one expected event of the readout stream, cut short by a reset when partial
  class tb_event;
    int    reset;
    bit    partial;
    beat_t beats      [$];
    int    records;
    int    line;
    // a may_drop event is dropped when the occupancy of the seen stream at the start of block
    // accept_block is above limit, and its dropped flag follows the numbers seen
    bit    may_drop;
    int    accept_block;
    int    limit;
    bit    flag_open;
    // sent whole, cut by the next reset or not at all, as long as the events sent before that
    // reset are the first ones of the list
    bit    reset_open;
    // lost form of the records of lost_offset, seven beats each
    int    lost_offset  [$];
    beat_t lost_beats   [$];
    // copy states: in state copy_state, the event kept goes to copy_kept with the records of
    // copy_lost (bit per offset) lost, and dropped goes to copy_dropped
    int    copy_state   [$];
    int    copy_kept    [$];
    int    copy_dropped [$];
    int    copy_lost    [$];
    // copy states in which the event, kept, loses other records with another copy start
    int    witness      [$];
  endclass

  // crc-16/ccitt-false, byte table
  class tb_crc;
    logic [CRC_W-1:0] table_entry[256];

    function new();
      for (int value = 0; value < 256; value++) begin
        logic [CRC_W-1:0] crc;
        crc = CRC_W'(value) << 8;
        for (int step = 0; step < 8; step++) begin
          crc = crc[CRC_W-1] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
        end
        table_entry[value] = crc;
      end
    endfunction

    function logic [CRC_W-1:0] add_byte(logic [CRC_W-1:0] crc, logic [7:0] data);
      return (crc << 8) ^ table_entry[crc[15:8]^data];
    endfunction

    function logic [CRC_W-1:0] payload(logic [PAYLOAD_WORDS-1:0][WORD_W-1:0] words);
      logic [CRC_W-1:0] crc = 16'hFFFF;
      for (int word = 0; word < PAYLOAD_WORDS; word++) begin
        for (int byte_index = 3; byte_index >= 0; byte_index--) begin
          crc = add_byte(crc, words[word][8*byte_index+:8]);
        end
      end
      return crc;
    endfunction

    // catalogue check value of crc-16/ccitt-false
    function bit self_test();
      string text = "123456789";
      logic [CRC_W-1:0] crc = 16'hFFFF;
      for (int index = 0; index < text.len(); index++) begin
        crc = add_byte(crc, text[index]);
      end
      return crc == 16'h29B1;
    endfunction
  endclass

  class tb_case;
    command_t                     commands          [ $];
    block_t                       blocks            [ $];
    frame_t                       frames            [ $];
    junk_t                        junks             [ $];
    access_t                      accesses          [ $];
    access_t                      waits_expect      [int];
    flag_force_t                  flag_forces       [ $];
    irq_check_t                   irq_checks        [ $];
    obj_frame_t                   expected          [];
    bit                           present           [];
    int                           expected_line     [];
    int                           expected_frames;
    string                        notes             [ $];
    int unsigned                  link_count = LINKS;

    // readout stream and crossing library
    tb_event                      events            [ $];
    int                           stream_events     = -1;
    string                        ready_pattern;
    int                           ready_block;
    int                           ready_beats;
    int                           throttle_percent  = -1;
    int                           throttle_first    [ $];
    int                           throttle_last     [ $];
    bit                           throttle_value    [ $];
    int                           hold_first        [ $];
    int                           hold_last         [ $];
    int                           drained_block     [ $];
    int                           drained_events    [ $];
    int                           drained_most      [ $];
    int                           cycles_first      [ $];
    int                           cycles_last       [ $];
    bit                           cycles_value      [ $];
    int                           pulse_index       [ $];
    logic [PAYLOAD_WORDS-1:0][WORD_W-1:0] library_payload [int];
    logic [CRC_W-1:0]             library_crc       [int];
    bit                           library_defined   [int];
    int                           skew              [LINKS];
    bit                           skew_given;
    int                           block_use         [int];
    logic [BCID_W-1:0]            block_use_bcid    [int];
    int                           block_use_line    [int];

    longint unsigned              fixed_cycles;
    int                           blocking_accesses;
    int                           errors;
    string                        error_text        [ $];
    tb_crc                        crc;

    local string                  file_name;
    local int                     line_number;
    local string                  line_text;
    local int                     open_block;
    local logic      [PHASES-1:0] fast_set;
    local bit                     fc_seen;
    local bit                     ended;
    local bit                     held_open;
    local int                     last_access = -1;

    function new();
      crc = new();
    endfunction

    function void error(string message);
      errors++;
      if (error_text.size() < REPORT_LIMIT) begin
        error_text.push_back($sformatf(
                             "%s:%0d: %s: '%s'", file_name, line_number, message, line_text));
      end
    endfunction

    static function void split(string line, ref string tokens[$]);
      int first = -1;
      tokens.delete();
      for (int index = 0; index <= line.len(); index++) begin
        byte character = index < line.len() ? line[index] : " ";
        bit  stop = character == "#";
        if (stop || character == " " || character == "\t" || character == "\r"
            || character == "\n") begin
          if (first >= 0) tokens.push_back(line.substr(first, index - 1));
          first = -1;
          if (stop) break;
        end else if (first < 0) begin
          first = index;
        end
      end
    endfunction

    static function bit to_hex(string text, int width, output logic [63:0] value);
      value = '0;
      if (text.len() == 0 || text.len() > 16) return 0;
      for (int index = 0; index < text.len(); index++) begin
        byte character = text[index];
        logic [3:0] digit;
        if (character >= "0" && character <= "9") digit = 4'(int'(character) - int'("0"));
        else if (character >= "a" && character <= "f") digit = 4'(int'(character) - int'("a") + 10);
        else if (character >= "A" && character <= "F") digit = 4'(int'(character) - int'("A") + 10);
        else return 0;
        value = {value[59:0], digit};
      end
      if (width < 64 && (value >> width) != 0) return 0;
      return 1;
    endfunction

    static function bit to_decimal(string text, int low, int high, output longint value);
      value = 0;
      if (text.len() == 0 || text.len() > 12) return 0;
      for (int index = 0; index < text.len(); index++) begin
        byte character = text[index];
        if (character < "0" || character > "9") return 0;
        value = value * 10 + longint'(character) - 48;
      end
      return value >= longint'(low) && value <= longint'(high);
    endfunction

    // number fields, an error names the field
    function bit hex_field(string text, int width, string name, output logic [63:0] value);
      if (to_hex(text, width, value)) return 1;
      error($sformatf("bad %s '%s'", name, text));
      return 0;
    endfunction

    function bit decimal_field(string text, int low, int high, string name, output int value);
      longint wide;
      if (to_decimal(text, low, high, wide)) begin
        value = int'(wide);
        return 1;
      end
      error($sformatf("bad %s '%s' (%0d to %0d)", name, text, low, high));
      value = 0;
      return 0;
    endfunction

    // expected value: hex, or x for no check
    function bit check_field(string text, int width, string name, output logic check,
                             output logic [63:0] value);
      check = 1'b0;
      value = '0;
      if (text == "x" || text == "X") return 1;
      check = 1'b1;
      return hex_field(text, width, name, value);
    endfunction

    function bit arity(string tokens[$], int low, int high);
      if (tokens.size() >= low && tokens.size() <= high) return 1;
      error($sformatf("'%s' takes %0d fields, found %0d", tokens[0], low - 1, tokens.size() - 1));
      return 0;
    endfunction

    function bit in_block(string tokens[$]);
      if (open_block >= 0) return 1;
      error($sformatf("'%s' outside a slot block", tokens[0]));
      return 0;
    endfunction

    function bit cycle_command(string tokens[$]);
      open_block = -1;
      if (!ended) return 1;
      error("command after end");
      return 0;
    endfunction

    function void add_command(command_kind_e kind, int count, int index);
      command_t command;
      command.kind  = kind;
      command.count = count;
      command.index = index;
      command.line  = line_number;
      commands.push_back(command);
    endfunction

    function void stim_line(string tokens[$]);
      logic [63:0] value;
      int number;
      string keyword = tokens[0];
      int previous = last_access;
      last_access = -1;

      // a held access keeps its access phase through the reset that must follow it
      if (held_open && keyword != "reset") error("'held' not followed by reset");
      held_open = 1'b0;

      case (keyword)
        "reset", "idle", "end": begin
          if (!cycle_command(tokens) || !arity(tokens, 2, 2)) return;
          if (!decimal_field(
                  tokens[1], keyword == "reset" ? 1 : 0, 100_000_000, "cycle count", number
              ))
            return;
          fixed_cycles += longint'(number);
          if (keyword == "reset") add_command(CMD_RESET, number, 0);
          else if (keyword == "idle") add_command(CMD_IDLE, number, 0);
          else begin
            add_command(CMD_END, number, 0);
            ended = 1'b1;
          end
        end

        "slot": begin
          block_t block;
          if (!cycle_command(tokens) || !arity(tokens, 1, 1)) return;
          block = '0;
          block.first_frame = frames.size();
          block.first_junk = junks.size();
          block.first_access = accesses.size();
          block.line = line_number;
          open_block = blocks.size();
          fast_set = '0;
          fc_seen = 1'b0;
          blocks.push_back(block);
          add_command(CMD_SLOT, PHASES, open_block);
          fixed_cycles += longint'(PHASES);
        end

        "fc", "fcat": begin
          int phase = 0;
          if (!in_block(tokens)) return;
          if (keyword == "fc") begin
            if (!arity(tokens, 2, 2) || !hex_field(tokens[1], FAST_CMD_W, "fast command", value))
              return;
            if (fc_seen) begin
              error("second fc in one block");
              return;
            end
            fc_seen = 1'b1;
          end else begin
            if (!arity(
                    tokens, 3, 3
                ) || !decimal_field(
                    tokens[1], 0, int'(PHASES - 1), "phase", phase
                ) || !hex_field(
                    tokens[2], FAST_CMD_W, "fast command", value
                ))
              return;
          end
          if (fast_set[phase]) begin
            error($sformatf("fast command at phase %0d set twice", phase));
            return;
          end
          fast_set[phase] = 1'b1;
          blocks[open_block].fast[phase] = value[FAST_CMD_W-1:0];
        end

        "frame": begin
          frame_t frame;
          logic [PAYLOAD_WORDS-1:0][WORD_W-1:0] payload;
          logic [BCID_W-1:0] bcid;
          logic [HDR_STATUS_W-1:0] status;
          logic [CRC_W-1:0] crc_xor;
          if (!in_block(tokens) || !arity(tokens, 14, 14)) return;
          frame = '0;
          if (!decimal_field(tokens[1], 0, int'(link_count) - 1, "link", frame.link)) return;
          if (!decimal_field(tokens[2], 0, int'(FRAME_START_LAST), "start", frame.start)) return;
          if (!hex_field(tokens[3], BCID_W, "bcid", value)) return;
          bcid = value[BCID_W-1:0];
          if (!hex_field(tokens[4], HDR_STATUS_W, "status", value)) return;
          status = value[HDR_STATUS_W-1:0];
          if (!hex_field(tokens[5], CRC_W, "crcxor", value)) return;
          crc_xor = value[CRC_W-1:0];
          for (int word = 0; word < PAYLOAD_WORDS; word++) begin
            if (!hex_field(tokens[6+word], WORD_W, "payload word", value)) return;
            payload[word] = value[WORD_W-1:0];
          end
          frame.payload = payload;
          frame.header = {bcid, status, crc.payload(payload) ^ crc_xor};
          frame.line = line_number;
          frames.push_back(frame);
          blocks[open_block].frames++;
        end

        "gap": begin
          int link;
          int word;
          int target = -1;
          if (!in_block(tokens) || !arity(tokens, 3, 3)) return;
          if (!decimal_field(tokens[1], 0, int'(link_count) - 1, "link", link)) return;
          if (!decimal_field(tokens[2], 0, int'(FRAME_WORDS - 1), "word", word)) return;
          for (
              int index = frames.size() - 1; index >= blocks[open_block].first_frame; index--
          ) begin
            if (frames[index].link == link) begin
              target = index;
              break;
            end
          end
          if (target < 0) begin
            error($sformatf("no frame of link %0d above in this block", link));
            return;
          end
          frames[target].gaps[word] = 1'b1;
        end

        "junk": begin
          junk_t junk;
          int sof;
          if (!in_block(tokens) || !arity(tokens, 5, 5)) return;
          junk = '0;
          if (!decimal_field(tokens[1], 0, int'(link_count) - 1, "link", junk.link)) return;
          if (!decimal_field(tokens[2], 0, int'(PHASES - 1), "phase", junk.phase)) return;
          if (!decimal_field(tokens[3], 0, 1, "sof", sof)) return;
          if (!hex_field(tokens[4], WORD_W, "word", value)) return;
          junk.sof  = sof[0];
          junk.word = value[WORD_W-1:0];
          junk.line = line_number;
          junks.push_back(junk);
          blocks[open_block].junks++;
        end

        "apb": begin
          access_t access;
          if (!in_block(tokens) || !arity(tokens, 6, 7)) return;
          if (tokens[2] == "write") begin
            if (!arity(tokens, 7, 7)) return;
          end else if (tokens[2] == "read") begin
            if (!arity(tokens, 6, 6)) return;
          end else begin
            error($sformatf("bad apb direction '%s'", tokens[2]));
            return;
          end
          access = '0;
          if (!decimal_field(tokens[1], 0, int'(PHASES - 1), "phase", access.phase)) return;
          if (!access_fields(tokens, 3, tokens[2] == "write", 1'b1, access)) return;
          accesses.push_back(access);
          last_access = accesses.size() - 1;
          blocks[open_block].accesses++;
        end

        // key <n> after an access names it, and waits <n> <w> <data> <err> after a later one
        // gives that access's expectation for key n completing after w wait states
        "key": begin
          if (!arity(tokens, 2, 2)) return;
          if (previous < 0) begin
            error("'key' does not follow an access");
            return;
          end
          if (!decimal_field(tokens[1], 1, 1_000_000, "key", number)) return;
          accesses[previous].mark = number;
          last_access = previous;
        end

        "waits": begin
          access_t alternative;
          string fields[$];
          int waits;
          if (!arity(tokens, 5, 5)) return;
          if (previous < 0) begin
            error("'waits' does not follow an access");
            return;
          end
          if (!decimal_field(tokens[1], 1, 1_000_000, "key", number)) return;
          if (accesses[previous].key != 0 && accesses[previous].key != number) begin
            error("one access takes its expectations from one key");
            return;
          end
          if (!decimal_field(tokens[2], 0, 7, "wait states", waits)) return;
          fields = '{"waits", $sformatf("%h", accesses[previous].addr), tokens[3], tokens[4]};
          alternative = accesses[previous];
          if (!access_fields(fields, 1, 1'b0, 1'b1, alternative)) return;
          alternative.write = accesses[previous].write;
          alternative.line = accesses[previous].line;
          if (alternative.write && alternative.check_data) begin
            error("a write has no read data");
            return;
          end
          accesses[previous].key = number;
          waits_expect[accesses[previous].line*8+waits] = alternative;
          last_access = previous;
        end

        "force_flags": begin
          flag_force_t flag_force;
          if (!in_block(tokens) || !arity(tokens, 4, 4)) return;
          flag_force = '0;
          flag_force.block = open_block;
          if (!decimal_field(tokens[1], 0, int'(PHASES - 1), "phase", flag_force.phase)) return;
          if (!decimal_field(tokens[2], 2, int'(FULL_PLANES), "plane", flag_force.plane)) return;
          if (!decimal_field(tokens[3], 1, 1000, "cycle count", flag_force.cycles)) return;
          flag_force.line = line_number;
          flag_forces.push_back(flag_force);
        end

        "irq": begin
          irq_check_t check;
          int level;
          if (!in_block(tokens) || !arity(tokens, 3, 3)) return;
          check = '0;
          check.block = open_block;
          if (!decimal_field(tokens[1], 0, int'(PHASES - 1), "phase", check.phase)) return;
          if (!decimal_field(tokens[2], 0, 1, "irq value", level)) return;
          check.value = level[0];
          check.line  = line_number;
          irq_checks.push_back(check);
        end

        "write", "read": begin
          access_t access;
          if (!cycle_command(tokens)) return;
          if (keyword == "write" ? !arity(tokens, 3, 4) : !arity(tokens, 4, 4)) return;
          access = '0;
          access.blocking = 1'b1;
          if (!access_fields(tokens, 1, keyword == "write", keyword == "read", access)) return;
          add_command(keyword == "write" ? CMD_WRITE : CMD_READ, 0, accesses.size());
          accesses.push_back(access);
          last_access = accesses.size() - 1;
          blocking_accesses++;
        end

        "held": begin
          access_t access;
          if (!cycle_command(tokens)) return;
          if (!arity(tokens, 5, 6)) return;
          if (tokens[1] != "write" && tokens[1] != "read") begin
            error("'held' takes write or read");
            return;
          end
          access = '0;
          access.blocking = 1'b1;
          access.held = 1'b1;
          if (!access_fields(tokens, 2, tokens[1] == "write", 1'b1, access)) return;
          add_command(tokens[1] == "write" ? CMD_WRITE : CMD_READ, 0, accesses.size());
          accesses.push_back(access);
          last_access = accesses.size() - 1;
          blocking_accesses++;
          held_open = 1'b1;
        end

        "skew", "lib", "use": library_line(tokens);

        default: error("unknown command");
      endcase
    endfunction

    // <addr> <data> [<strb>] [<err>] from token first on
    function bit access_fields(string tokens[$], int first, bit write, bit has_error,
                               ref access_t access);
      logic [63:0] value;
      logic check;
      int next = first + 2;
      access.write = write;
      access.line  = line_number;
      if (!hex_field(tokens[first], APB_ADDR_W, "address", value)) return 0;
      access.addr = value[APB_ADDR_W-1:0];
      if (write) begin
        if (!hex_field(tokens[first+1], APB_DATA_W, "data", value)) return 0;
        access.data = value[APB_DATA_W-1:0];
        access.strb = '1;
        if (next < tokens.size() && (!has_error || tokens.size() == next + 2)) begin
          if (!hex_field(tokens[next], APB_DATA_W / 8, "strobe", value)) return 0;
          access.strb = value[APB_DATA_W/8-1:0];
          next++;
        end
      end else begin
        // <data>/<mask> checks only the bits set in the mask
        string data_text = tokens[first+1];
        access.data_mask = '1;
        for (int index = 0; index < data_text.len(); index++) begin
          if (data_text[index] == "/") begin
            if (!hex_field(data_text.substr(index + 1, data_text.len() - 1), APB_DATA_W,
                           "read mask", value))
              return 0;
            access.data_mask = value[APB_DATA_W-1:0];
            data_text = data_text.substr(0, index - 1);
            break;
          end
        end
        if (!check_field(data_text, APB_DATA_W, "read data", check, value)) return 0;
        access.check_data = check;
        access.data = value[APB_DATA_W-1:0];
      end
      if (has_error) begin
        if (next != tokens.size() - 1) begin
          error("missing pslverr field");
          return 0;
        end
        if (!check_field(tokens[next], 1, "pslverr", check, value)) return 0;
        access.check_error = check;
        access.error = value[0];
      end
      return 1;
    endfunction

    function void expect_line(string tokens[$], string text);
      obj_frame_t frame;
      logic [63:0] value;
      int block;

      if (tokens[0] == "note") begin
        notes.push_back(text);
        return;
      end
      if (stream_line(tokens)) return;
      if (tokens[0] != "obj") begin
        error("unknown command");
        return;
      end
      if (!arity(tokens, 2 + OBJ_WORDS, 2 + OBJ_WORDS)) return;
      if (!decimal_field(tokens[1], 0, blocks.size() - 1, "block", block)) return;
      for (int word = 0; word < OBJ_WORDS; word++) begin
        if (!hex_field(tokens[2+word], WORD_W, "object word", value)) return;
        frame[word] = value[WORD_W-1:0];
      end
      if (present[block]) begin
        error($sformatf("block %0d already expected on line %0d", block, expected_line[block]));
        return;
      end

      // header fields must agree with each other and with the payload
      for (int link = 0; link < OUT_LINKS; link++) begin
        logic [WORD_W-1:0] header = frame[link*FRAME_WORDS];
        logic [PAYLOAD_WORDS-1:0][WORD_W-1:0] payload;
        for (int word = 0; word < PAYLOAD_WORDS; word++) begin
          payload[word] = frame[link*FRAME_WORDS+1+word];
        end
        if (header[HDR_CRC_LSB+:CRC_W] != crc.payload(payload)) begin
          error($sformatf("header crc of object link %0d does not match its payload", link));
        end
        if (header[WORD_W-1:HDR_STATUS_LSB] != frame[0][WORD_W-1:HDR_STATUS_LSB]) begin
          error($sformatf("header crossing or status of object link %0d differs from link 0", link
                ));
        end
      end
      expected[block] = frame;
      present[block] = 1'b1;
      expected_line[block] = line_number;
      expected_frames++;
    endfunction

    // skew and lib lines come before the first slot, a use line belongs to a block
    function void library_line(string tokens[$]);
      logic [63:0] value;
      int number;

      if (tokens[0] == "use") begin
        if (!in_block(tokens) || !arity(tokens, 3, 3)) return;
        if (!decimal_field(tokens[1], 0, int'(LIBRARY_LAST), "library crossing", number)) return;
        if (!hex_field(tokens[2], BCID_W, "bcid", value)) return;
        if (!library_defined.exists(number)) begin
          error($sformatf("library crossing %0d is not defined", number));
          return;
        end
        if (!skew_given) begin
          error("use without a skew line");
          return;
        end
        if (block_use.exists(open_block)) begin
          error("second use in one block");
          return;
        end
        block_use[open_block] = number;
        block_use_bcid[open_block] = value[BCID_W-1:0];
        block_use_line[open_block] = line_number;
        return;
      end

      if (blocks.size() != 0) begin
        error($sformatf("'%s' after the first slot", tokens[0]));
        return;
      end
      if (tokens[0] == "skew") begin
        if (!arity(tokens, 1 + LINKS, 1 + LINKS)) return;
        for (int link = 0; link < LINKS; link++) begin
          if (!decimal_field(tokens[1+link], 0, int'(PHASES - 1), "skew", skew[link])) return;
        end
        skew_given = 1'b1;
      end else begin
        int link;
        logic [PAYLOAD_WORDS-1:0][WORD_W-1:0] payload;
        if (!arity(tokens, 3 + PAYLOAD_WORDS, 3 + PAYLOAD_WORDS)) return;
        if (!decimal_field(tokens[1], 0, int'(LIBRARY_LAST), "library crossing", number)) return;
        if (!decimal_field(tokens[2], 0, int'(LINKS - 1), "link", link)) return;
        for (int word = 0; word < PAYLOAD_WORDS; word++) begin
          if (!hex_field(tokens[3+word], WORD_W, "payload word", value)) return;
          payload[word] = value[WORD_W-1:0];
        end
        if (library_payload.exists(number * LINKS + link)) begin
          error($sformatf("link %0d of library crossing %0d defined twice", link, number));
          return;
        end
        library_payload[number*LINKS+link] = payload;
        library_crc[number*LINKS+link] = crc.payload(payload);
        library_defined[number] = 1'b1;
      end
    endfunction

    // frames of the library crossing a block uses, at the skews of the skew line
    function void library_frames(int block, ref frame_t used[$]);
      used.delete();
      if (!block_use.exists(block)) return;
      for (int link = 0; link < LINKS; link++) begin
        int key = block_use[block] * LINKS + link;
        frame_t frame;
        if (!library_payload.exists(key)) continue;
        frame = '0;
        frame.link = link;
        frame.start = skew[link];
        frame.payload = library_payload[key];
        frame.header = {block_use_bcid[block], HDR_STATUS_W'(0), library_crc[key]};
        frame.line = block_use_line[block];
        used.push_back(frame);
      end
    endfunction

    // expect.txt lines of the readout stream, 1 when the keyword is one of them
    function bit stream_line(string tokens[$]);
      logic [63:0] value;

      case (tokens[0])
        "ready": begin
          if (!arity(tokens, 4, 4)) return 1;
          if (tokens[1] != "always" && tokens[1] != "random" && tokens[1] != "stall") begin
            error($sformatf("bad ready pattern '%s'", tokens[1]));
            return 1;
          end
          if (ready_pattern != "") begin
            error("second ready line");
            return 1;
          end
          ready_pattern = tokens[1];
          void'(decimal_field(tokens[2], 0, blocks.size(), "block", ready_block));
          void'(decimal_field(tokens[3], 0, 1_000_000_000, "beat count", ready_beats));
        end

        "stream": begin
          if (!arity(tokens, 2, 2)) return 1;
          if (stream_events >= 0) begin
            error("second stream line");
            return 1;
          end
          void'(decimal_field(tokens[1], 0, 100_000_000, "event count", stream_events));
        end

        "throttle": begin
          if (!arity(tokens, 2, 2)) return 1;
          void'(decimal_field(tokens[1], 0, 100, "throttle percentage", throttle_percent));
        end

        "throttle_at": begin
          int first;
          int last;
          int level;
          if (!arity(tokens, 4, 4)) return 1;
          if (!decimal_field(tokens[1], 0, blocks.size() - 1, "block", first)) return 1;
          if (!decimal_field(tokens[2], first, blocks.size() - 1, "block", last)) return 1;
          if (!decimal_field(tokens[3], 0, 1, "throttle value", level)) return 1;
          throttle_first.push_back(first);
          throttle_last.push_back(last);
          throttle_value.push_back(level[0]);
        end

        // tready held low from the start of block first to the start of block last
        "hold": begin
          int first;
          int last;
          if (!arity(tokens, 3, 3)) return 1;
          if (!decimal_field(tokens[1], 0, blocks.size() - 1, "block", first)) return 1;
          if (!decimal_field(tokens[2], first, blocks.size(), "block", last)) return 1;
          hold_first.push_back(first);
          hold_last.push_back(last);
        end

        "drained": begin
          int block;
          int count;
          int most;
          if (!arity(tokens, 3, 4)) return 1;
          if (!decimal_field(tokens[1], 0, blocks.size() - 1, "block", block)) return 1;
          if (!decimal_field(tokens[2], 0, 100_000_000, "event count", count)) return 1;
          most = count;
          if (tokens.size() == 4 && !decimal_field(tokens[3], count, 100_000_000, "event count",
                                                   most))
            return 1;
          drained_block.push_back(block);
          drained_events.push_back(count);
          drained_most.push_back(most);
        end

        "may_drop", "flag_open", "reset_open", "lost_form", "copy", "witness": begin
          tb_event entry;
          if (events.size() == 0) begin
            error("no event line before it");
            return 1;
          end
          entry = events[events.size()-1];
          case (tokens[0])
            "may_drop": begin
              if (!arity(tokens, 3, 3)) return 1;
              if (!decimal_field(tokens[1], 0, blocks.size() - 1, "block", entry.accept_block))
                return 1;
              if (!decimal_field(tokens[2], 0, 1_000, "occupancy limit", entry.limit)) return 1;
              entry.may_drop = 1'b1;
            end
            "flag_open": begin
              if (!arity(tokens, 1, 1)) return 1;
              entry.flag_open = 1'b1;
            end
            "witness": begin
              int state;
              if (!arity(tokens, 2, 2)) return 1;
              if (!decimal_field(tokens[1], 0, 1_000_000, "copy state", state)) return 1;
              entry.witness.push_back(state);
            end
            "reset_open": begin
              if (!arity(tokens, 1, 1)) return 1;
              if (entry.partial) begin
                error("reset_open on a partial event");
                return 1;
              end
              entry.reset_open = 1'b1;
            end
            "lost_form": begin
              int offset;
              if (!arity(tokens, 2 + int'(RECORD_FIXED_BEATS), 2 + int'(RECORD_FIXED_BEATS)))
                return 1;
              if (!decimal_field(tokens[1], 0, entry.records - 1, "record offset", offset))
                return 1;
              entry.lost_offset.push_back(offset);
              for (int index = 2; index < tokens.size(); index++) begin
                if (!hex_field(tokens[index], AXIS_W, "beat", value)) return 1;
                entry.lost_beats.push_back(value);
              end
            end
            default: begin
              int state;
              int kept;
              int dropped;
              int lost;
              if (!arity(tokens, 5, 5)) return 1;
              if (!decimal_field(tokens[1], 0, 1_000_000, "copy state", state)) return 1;
              if (!decimal_field(tokens[2], 0, 1_000_000, "copy state", kept)) return 1;
              if (tokens[3] == "-") dropped = -1;
              else if (!decimal_field(tokens[3], 0, 1_000_000, "copy state", dropped)) return 1;
              if (!decimal_field(tokens[4], 0, (1 << entry.records) - 1, "lost records", lost))
                return 1;
              entry.copy_state.push_back(state);
              entry.copy_kept.push_back(kept);
              entry.copy_dropped.push_back(dropped);
              entry.copy_lost.push_back(lost);
            end
          endcase
        end

        // throttle in every slot block cycle PHASES * block + phase from first to last
        "throttle_cycles": begin
          int first;
          int last;
          int level;
          if (!arity(tokens, 4, 4)) return 1;
          if (!decimal_field(tokens[1], 0, PHASES * blocks.size() - 1, "cycle index", first))
            return 1;
          if (!decimal_field(tokens[2], first, PHASES * blocks.size() - 1, "cycle index", last))
            return 1;
          if (!decimal_field(tokens[3], 0, 1, "throttle value", level)) return 1;
          if (cycles_last.size() != 0 && first <= cycles_last[cycles_last.size()-1]) begin
            error("throttle_cycles lines out of order");
            return 1;
          end
          cycles_first.push_back(first);
          cycles_last.push_back(last);
          cycles_value.push_back(level[0]);
        end

        // tready high in block cycle PHASES * block + phase over a hold, with a beat taken
        "ready_pulse": begin
          int index;
          if (!arity(tokens, 2, 2)) return 1;
          if (!decimal_field(tokens[1], 0, PHASES * blocks.size() - 1, "cycle index", index))
            return 1;
          if (pulse_index.size() != 0 && index <= pulse_index[pulse_index.size()-1]) begin
            error("ready_pulse lines out of order");
            return 1;
          end
          pulse_index.push_back(index);
        end

        "event", "partial": begin
          tb_event entry = new();
          int position = 1;
          if (!arity(tokens, 3, 2 + int'(EVENT_BEATS_MAX))) return 1;
          entry.partial = tokens[0] == "partial";
          entry.line = line_number;
          if (!decimal_field(tokens[1], 0, 1_000_000, "reset count", entry.reset)) return 1;
          for (int index = 2; index < tokens.size(); index++) begin
            if (!hex_field(tokens[index], AXIS_W, "beat", value)) return 1;
            entry.beats.push_back(value);
          end
          if (entry.beats[0][AXIS_W-1-:8] != EVENT_MARK) begin
            error("first beat is not an event header");
            return 1;
          end
          if (events.size() != 0 && events[events.size()-1].reset > entry.reset) begin
            error("reset count lower than on the line before");
            return 1;
          end
          while (position < entry.beats.size()) begin
            entry.records++;
            position += int'(RECORD_FIXED_BEATS) + (int'(entry.beats[position][8:0]) + 3) / 4;
          end
          events.push_back(entry);
        end

        default: return 0;
      endcase
      return 1;
    endfunction

    function void check_stream();
      line_text = "";
      if (stream_events < 0 && events.size() != 0) begin
        error("event lines without a stream line");
      end else if (stream_events >= 0 && events.size() != stream_events) begin
        error($sformatf("stream line names %0d events, %0d event lines follow", stream_events,
                        events.size()));
      end
    endfunction

    function bit read_file(string path, bit is_stim);
      int handle;
      string line;
      string tokens[$];

      file_name = is_stim ? "stim.txt" : "expect.txt";
      line_number = 0;
      line_text = "";
      handle = $fopen(path, "r");
      if (handle == 0) begin
        error($sformatf("cannot open %s", path));
        return 0;
      end
      while ($fgets(
          line, handle
      ) > 0) begin
        line_number++;
        line_text = line;
        while (line_text.len() > 0 && (line_text[line_text.len()-1] == "\n"
                                       || line_text[line_text.len()-1] == "\r")) begin
          line_text = line_text.substr(0, line_text.len() - 2);
        end
        split(line, tokens);
        if (tokens.size() == 0) continue;
        if (is_stim) stim_line(tokens);
        else expect_line(tokens, line_text);
      end
      $fclose(handle);
      return 1;
    endfunction

    function bit load(string directory);
      open_block = -1;
      ended = 1'b0;
      if (!crc.self_test()) begin
        file_name = "testbench";
        error("crc-16 check value of '123456789' is not 29b1");
      end
      if (read_file({directory, "/stim.txt"}, 1'b1) && !ended) begin
        line_number++;
        line_text = "";
        error("no end line");
      end
      expected = new[blocks.size()];
      present = new[blocks.size()];
      expected_line = new[blocks.size()];
      void'(read_file({directory, "/expect.txt"}, 1'b0));
      check_stream();
      return errors == 0;
    endfunction
  endclass

endpackage
