package tb_env_pkg;
  import il_pkg::*;
  import tb_case_pkg::*;

  localparam int unsigned LINK_RING = 32;
  localparam int unsigned OBJ_RING = 128;
  localparam int unsigned HEADER_SEARCH = 27;
  localparam int unsigned APB_TIMEOUT = 1000;

  // wait states of a completed access
  localparam int unsigned CONTROL_WAITS = 0;
  localparam int unsigned RANGE_WAITS_MIN = 1;
  localparam int unsigned RANGE_WAITS_MAX = 7;
  localparam int unsigned BUFFER_READ_WAITS_MIN = 2;

  // ranges with wait states
  localparam int unsigned MONITOR_FIRST = 'h1000;
  localparam int unsigned MONITOR_LAST = 'h7FFF;
  localparam int unsigned READOUT_FIRST = 'h8000;
  localparam int unsigned READOUT_LAST = 'h80FF;
  localparam int unsigned SPY_DATA_BASE = 'h2000;
  localparam int unsigned SPY_DATA_WORDS = 16 * 9 * 4;
  localparam int unsigned PATTERN_BASE = 'h4000;
  localparam int unsigned PATTERN_LINK_STRIDE = 36;
  localparam int unsigned PATTERN_WORDS = 8;

  // control and shadow registers, first and last word of each run
  localparam int unsigned CONTROL_RUNS = 8;
  localparam int unsigned CONTROL_FIRST[CONTROL_RUNS] = '{
      'h0000,  // ID to SCRATCH
      'h0100,  // CLASS_CFG, QUIET_BOUND
      'h0120,  // BAND_EDGE
      'h0140,  // RATIO_CUT
      'h0160,  // PLANE_CTRL to LINK_MASK
      'h0180,  // GEOM_MASK
      'h0200,  // ROW_FACTOR
      'h0280  // COL_FACTOR
  };
  localparam int unsigned CONTROL_LAST[CONTROL_RUNS] = '{
      'h002C, 'h0118, 'h0130, 'h0154, 'h0174, 'h0190, 'h025C, 'h02BC
  };
  localparam int unsigned BLOCKING_ACCESS_CYCLES = 64;
  localparam longint unsigned WATCHDOG_MARGIN = 10_000;

  typedef struct packed {
    logic              valid;
    logic              sof;
    logic [WORD_W-1:0] data;
  } obj_sample_t;

  // errors by category, first few kept for the report
  class tb_log;
    int count[string];
    string first[string][$];
    string order[$];

    function void error(string category, string text);
      if (!count.exists(category)) begin
        count[category] = 0;
        order.push_back(category);
      end
      count[category]++;
      if (first[category].size() < REPORT_LIMIT) first[category].push_back(text);
    endfunction

    function int total(string category);
      return count.exists(category) ? count[category] : 0;
    endfunction

    function int all();
      int sum = 0;
      foreach (order[index]) sum += count[order[index]];
      return sum;
    endfunction

    function void print(string category);
      if (!count.exists(category)) return;
      foreach (first[category][index]) $display("  %s", first[category][index]);
      if (count[category] > REPORT_LIMIT) begin
        $display("  ... %0d more", count[category] - REPORT_LIMIT);
      end
    endfunction
  endclass

  class tb_link_driver;
    virtual tb_l1calo_if vif;
    tb_log log;
    logic [WORD_W-1:0] data[LINKS][LINK_RING];
    bit valid[LINKS][LINK_RING];
    bit sof[LINKS][LINK_RING];
    // 0 free, 1 frame word, 2 gap in a frame, 3 junk
    byte owner[LINKS][LINK_RING];
    int owner_line[LINKS][LINK_RING];
    int frames_sent;
    int words_cut;

    function new(virtual tb_l1calo_if vif, tb_log log);
      this.vif = vif;
      this.log = log;
      for (int link = 0; link < LINKS; link++) begin
        for (int slot = 0; slot < LINK_RING; slot++) begin
          owner[link][slot] = 0;
        end
      end
    endfunction

    function void put_frame(frame_t frame, longint unsigned start);
      for (int word = 0; word < FRAME_WORDS; word++) begin
        longint unsigned at = start + longint'(word);
        int slot = int'(at % longint'(LINK_RING));
        bit gap = frame.gaps[word];
        if (gap && owner[frame.link][slot] == 3) continue;
        if (owner[frame.link][slot] != 0) begin
          log.error("stimulus", $sformatf(
                    "stim.txt:%0d: frame on link %0d overlaps the word of line %0d at cycle %0d",
                    frame.line,
                    frame.link,
                    owner_line[frame.link][slot],
                    at
                    ));
          continue;
        end
        owner[frame.link][slot] = gap ? 2 : 1;
        owner_line[frame.link][slot] = frame.line;
        valid[frame.link][slot] = !gap;
        sof[frame.link][slot] = !gap && word == 0;
        data[frame.link][slot] = gap ? '0 : word == 0 ? frame.header : frame.payload[word-1];
      end
      frames_sent++;
    endfunction

    // a stray word may fill a gap of a frame, never a driven word
    function void put_junk(junk_t junk, longint unsigned at);
      int slot = int'(at % longint'(LINK_RING));
      if (owner[junk.link][slot] == 1 || owner[junk.link][slot] == 3) begin
        log.error("stimulus", $sformatf(
                  "stim.txt:%0d: junk on link %0d overlaps the word of line %0d at cycle %0d",
                  junk.line,
                  junk.link,
                  owner_line[junk.link][slot],
                  at
                  ));
        return;
      end
      owner[junk.link][slot] = 3;
      owner_line[junk.link][slot] = junk.line;
      valid[junk.link][slot] = 1'b1;
      sof[junk.link][slot] = junk.sof;
      data[junk.link][slot] = junk.word;
    endfunction

    // reset ends every frame on the links
    function void cut();
      for (int link = 0; link < LINKS; link++) begin
        for (int slot = 0; slot < LINK_RING; slot++) begin
          if (owner[link][slot] != 0) words_cut++;
          owner[link][slot] = 0;
        end
      end
    endfunction

    function void drive(longint unsigned cycle);
      int slot = int'(cycle % longint'(LINK_RING));
      logic [LINKS-1:0][WORD_W-1:0] link_data = '0;
      logic [LINKS-1:0] link_valid = '0;
      logic [LINKS-1:0] link_sof = '0;
      for (int link = 0; link < LINKS; link++) begin
        if (owner[link][slot] != 0) begin
          link_data[link] = data[link][slot];
          link_valid[link] = valid[link][slot];
          link_sof[link] = sof[link][slot];
          owner[link][slot] = 0;
        end
      end
      vif.link_data  = link_data;
      vif.link_valid = link_valid;
      vif.link_sof   = link_sof;
    endfunction
  endclass

  typedef enum int {
    RANGE_CONTROL,
    RANGE_MONITOR,
    RANGE_READOUT,
    RANGE_BUFFER_READ,
    RANGE_UNBOUNDED
  } access_range_e;

  class tb_apb_master;
    typedef enum int {
      APB_IDLE,
      APB_SETUP,
      APB_ACCESS
    } state_e;

    virtual tb_l1calo_if vif;
    tb_log log;
    access_t queue[$];
    longint unsigned start_at[$];
    access_t current;
    state_e state = APB_IDLE;
    int waits;
    bit held_setup;
    int completed;
    int max_waits;
    int aborted;
    int refused_writes;
    int keyed;
    logic [2:0] prot;
    tb_case stim;
    int key_waits[int];
    int bounded[RANGE_UNBOUNDED];
    int unbounded;

    function new(virtual tb_l1calo_if vif, tb_log log);
      this.vif = vif;
      this.log = log;
    endfunction

    function void push(access_t access, longint unsigned at);
      queue.push_back(access);
      start_at.push_back(at);
    endfunction

    function bit idle();
      return state == APB_IDLE && queue.size() == 0;
    endfunction

    function bit last_started();
      return state == APB_SETUP && queue.size() == 0;
    endfunction

    function access_range_e range_of(access_t access);
      int unsigned word = int'(access.addr) & ~3;
      int unsigned pattern = (word - PATTERN_BASE) / 4;
      for (int run = 0; run < CONTROL_RUNS; run++) begin
        if (word >= CONTROL_FIRST[run] && word <= CONTROL_LAST[run]) return RANGE_CONTROL;
      end
      if (!access.write && word >= SPY_DATA_BASE && word < SPY_DATA_BASE + 4 * SPY_DATA_WORDS)
        return RANGE_BUFFER_READ;
      // pattern words of links the build lacks are unmapped
      if (!access.write && word >= PATTERN_BASE && pattern < PATTERN_WORDS * PATTERN_LINK_STRIDE
          && pattern % PATTERN_LINK_STRIDE < stim.link_count)
        return RANGE_BUFFER_READ;
      if (word >= MONITOR_FIRST && word <= MONITOR_LAST) return RANGE_MONITOR;
      if (word >= READOUT_FIRST && word <= READOUT_LAST) return RANGE_READOUT;
      return RANGE_UNBOUNDED;
    endfunction

    static function string range_name(access_range_e range);
      case (range)
        RANGE_CONTROL: return "control register";
        RANGE_MONITOR: return "monitoring range";
        RANGE_READOUT: return "readout range";
        RANGE_BUFFER_READ: return "SPY_DATA or PATTERN read";
        default: return "unbounded";
      endcase
    endfunction

    function int checked();
      int sum = 0;
      foreach (bounded[range]) sum += bounded[range];
      return sum;
    endfunction

    function void check_waits(longint unsigned cycle);
      access_range_e range = range_of(current);
      int low = int'(RANGE_WAITS_MIN);
      int high = int'(RANGE_WAITS_MAX);
      case (range)
        RANGE_CONTROL: begin
          low  = int'(CONTROL_WAITS);
          high = int'(CONTROL_WAITS);
        end
        RANGE_BUFFER_READ: low = int'(BUFFER_READ_WAITS_MIN);
        RANGE_UNBOUNDED: begin
          unbounded++;
          return;
        end
        default: ;
      endcase
      bounded[range]++;
      if (waits < low || waits > high) begin
        log.error("apb", $sformatf("%s: %s access took %0d wait states, bounds %0d to %0d",
                                   name(cycle), range_name(range), waits, low, high));
      end
    endfunction

    function void drive_idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    function void drive(longint unsigned cycle, bit reset);
      if (reset && current.held && state == APB_SETUP) begin
        state = APB_ACCESS;
        waits = 0;
        held_setup = 1'b1;
        vif.penable = 1'b1;
        return;
      end
      if (reset && current.held && state == APB_ACCESS) begin
        waits = 0;
        held_setup = 1'b1;
        return;
      end
      if (reset) begin
        if (state != APB_IDLE) begin
          aborted++;
          state = APB_IDLE;
        end
        drive_idle();
        return;
      end
      case (state)
        APB_SETUP: begin
          state = APB_ACCESS;
          waits = 0;
          vif.penable = 1'b1;
        end
        APB_ACCESS: ;
        default: begin
          if (queue.size() != 0 && start_at[0] <= cycle) begin
            current = queue.pop_front();
            void'(start_at.pop_front());
            state = APB_SETUP;
            // pprot is ignored by the chip, so it is varied
            prot++;
            vif.psel = 1'b1;
            vif.penable = 1'b0;
            vif.pwrite = current.write;
            vif.paddr = current.addr;
            vif.pwdata = current.write ? current.data : '0;
            vif.pstrb = current.write ? current.strb : '0;
            vif.pprot = prot;
          end else begin
            drive_idle();
          end
        end
      endcase
    endfunction

    function string name(longint unsigned cycle);
      return $sformatf(
          "stim.txt:%0d: cycle %0d %s %h",
          current.line,
          cycle,
          current.write ? "write" : "read",
          current.addr
      );
    endfunction

    function void observe(longint unsigned cycle, bit reset);
      if (reset || state != APB_ACCESS) return;

      // the chip takes the first cycle after the reset as the setup phase of a held access
      if (held_setup) begin
        held_setup = 1'b0;
        if (vif.pready !== 1'b0) begin
          log.error("apb", $sformatf("%s: pready high in the first cycle after the reset",
                                     name(cycle)));
          completed++;
          state = APB_IDLE;
        end
        return;
      end
      if (vif.pready !== 1'b1) begin
        waits++;
        if (waits > APB_TIMEOUT) begin
          log.error("apb", $sformatf("%s: no pready after %0d cycles", name(cycle), APB_TIMEOUT));
          aborted++;
          state = APB_IDLE;
        end
        return;
      end

      // an access placed against a meet takes the expectation of the wait states of its key
      if (current.mark != 0) key_waits[current.mark] = waits;
      if (current.key != 0) begin
        if (!key_waits.exists(current.key)) begin
          log.error("apb", $sformatf("%s: key %0d has not completed", name(cycle), current.key));
        end else if (!stim.waits_expect.exists(current.line * 8 + key_waits[current.key])) begin
          log.error("apb", $sformatf("%s: no expectation for key %0d after %0d wait states",
                                     name(cycle), current.key, key_waits[current.key]));
        end else begin
          access_t chosen = stim.waits_expect[current.line*8+key_waits[current.key]];
          current.check_data = chosen.check_data;
          current.data = chosen.data;
          current.data_mask = chosen.data_mask;
          current.check_error = chosen.check_error;
          current.error = chosen.error;
          keyed++;
        end
      end
      if (current.check_error && vif.pslverr !== current.error) begin
        log.error("apb", $sformatf(
                  "%s: pslverr expected %0d seen %0d", name(cycle), current.error, vif.pslverr));
      end
      if (!current.write && current.check_data
          && (vif.prdata & current.data_mask) !== (current.data & current.data_mask)) begin
        log.error("apb", $sformatf(
                  "%s: prdata expected %h (mask %h) seen %h", name(cycle), current.data,
                  current.data_mask, vif.prdata));
      end
      if (current.write && !current.check_error && vif.pslverr === 1'b1) refused_writes++;
      check_waits(cycle);
      if (waits > max_waits) max_waits = waits;
      completed++;
      state = APB_IDLE;
    endfunction
  endclass

  class tb_axis_sink;
    virtual tb_l1calo_if vif;
    tb_log log;
    tb_case stim;
    string pattern;
    int unsigned random_state = 32'h2545_F491;
    bit accept_seen;
    bit holding;
    logic [AXIS_W-1:0] held_data;
    logic held_last;
    int beats;
    int events;

    // before the ready line's block, ready only until its beat count has been taken
    bit free;

    // stream contents against the expected events, in order
    bit compare;
    beat_t current[$];
    int reset_count;
    int next_event;
    int seen;
    int exact;
    int missing;
    int extra;
    int cut_events;
    int open_events;
    int open_whole;
    int open_cut;
    int records;
    int last_number = -1;

    // exact drops and lost records: the size and last beat cycle of every event seen since the
    // reset, the start cycle of every block, and the copy state the drops so far lead to
    int sent_size[$];
    longint unsigned sent_last[$];
    longint unsigned block_cycle[int];
    int copy_now;
    int drops_checked;
    int drops_sharp;
    int dropped_seen;
    int lost_records;
    int lost_checked;
    int witnesses_listed;
    int witnesses_met;

    // throttle at phase 0 of every slot block, and in the block cycles that expect.txt lists
    int throttle_slots;
    int throttle_high;
    int throttle_checked;
    int cycles_next;
    int cycles_checked;

    // tready held low over the hold lines, and the events sent by the drained blocks
    bit held;
    int drained_checked;

    // block cycle index of this cycle (-1 outside a slot block) and the ready pulses
    int index_now = -1;
    int pulse_next;
    bit pulse_now;
    int pulses_taken;

    function new(virtual tb_l1calo_if vif, tb_log log, tb_case stim, string pattern);
      this.vif = vif;
      this.log = log;
      this.stim = stim;
      this.pattern = pattern;
      free = stim.ready_pattern == "";
      compare = stim.stream_events >= 0;
    endfunction

    function bit next_ready(longint unsigned cycle);
      case (pattern)
        "always": return 1'b1;
        "random": begin
          random_state ^= random_state << 13;
          random_state ^= random_state >> 17;
          random_state ^= random_state << 5;
          return random_state[7];
        end
        // 32 ready cycles in every 512
        default:  return cycle % 512 < 32;
      endcase
    endfunction

    function void drive(longint unsigned cycle);
      bit ready = next_ready(cycle);
      while (pulse_next < stim.pulse_index.size() && index_now >= 0
             && stim.pulse_index[pulse_next] < index_now) begin
        log.error("stream", $sformatf("ready pulse at block cycle %0d never driven",
                                      stim.pulse_index[pulse_next]));
        pulse_next++;
      end
      pulse_now = pulse_next < stim.pulse_index.size()
          && stim.pulse_index[pulse_next] == index_now;
      if (pulse_now) pulse_next++;
      vif.m_axis_tready = pulse_now ? 1'b1 : held ? 1'b0 : free ? ready
          : beats < stim.ready_beats;
    endfunction

    function void start_block(longint unsigned cycle, int block);
      block_cycle[block] = cycle;
      if (block >= stim.ready_block) free = 1'b1;
      held = 1'b0;
      foreach (stim.hold_first[index]) begin
        if (block >= stim.hold_first[index] && block < stim.hold_last[index]) held = 1'b1;
      end
      foreach (stim.drained_block[index]) begin
        if (stim.drained_block[index] != block) continue;
        drained_checked++;
        if (events < stim.drained_events[index] || events > stim.drained_most[index]) begin
          log.error("stream", $sformatf(
                    "cycle %0d: %0d events sent by block %0d, the case expects the stream drained after %0d to %0d",
                    cycle,
                    events,
                    block,
                    stim.drained_events[index],
                    stim.drained_most[index]
                    ));
        end
      end
    endfunction

    function void check_throttle_cycle(longint unsigned cycle, int index);
      while (cycles_next < stim.cycles_last.size() && stim.cycles_last[cycles_next] < index) begin
        cycles_next++;
      end
      if (cycles_next >= stim.cycles_last.size() || stim.cycles_first[cycles_next] > index) return;
      cycles_checked++;
      if (vif.throttle !== stim.cycles_value[cycles_next]) begin
        log.error("throttle", $sformatf(
                  "cycle %0d: block %0d phase %0d throttle expected %0d seen %0d",
                  cycle,
                  index / int'(PHASES),
                  index % int'(PHASES),
                  stim.cycles_value[cycles_next],
                  vif.throttle
                  ));
      end
    endfunction

    function void sample_throttle(longint unsigned cycle, int block);
      throttle_slots++;
      if (vif.throttle === 1'b1) throttle_high++;
      foreach (stim.throttle_first[index]) begin
        if (block >= stim.throttle_first[index] && block <= stim.throttle_last[index]) begin
          throttle_checked++;
          if (vif.throttle !== stim.throttle_value[index]) begin
            log.error("throttle", $sformatf(
                      "cycle %0d: block %0d throttle expected %0d seen %0d",
                      cycle,
                      block,
                      stim.throttle_value[index],
                      vif.throttle
                      ));
          end
        end
      end
    endfunction

    function void reset();
      holding = 1'b0;
    endfunction

    function void observe(longint unsigned cycle);
      logic valid = vif.m_axis_tvalid;
      // a pulse stands for a sink that takes exactly one beat there, so the case needs one
      if (pulse_now) begin
        if (valid === 1'b1) pulses_taken++;
        else begin
          log.error("stream", $sformatf(
                    "cycle %0d: no beat offered in the ready pulse of block %0d phase %0d",
                    cycle, index_now / int'(PHASES), index_now % int'(PHASES)));
        end
      end
      if (holding && (valid !== 1'b1 || vif.m_axis_tdata !== held_data
                      || vif.m_axis_tlast !== held_last)) begin
        log.error("axis", $sformatf(
                  "cycle %0d: beat changed or withdrawn while tready was low", cycle));
      end
      if (valid === 1'b1 && !accept_seen) begin
        log.error("axis", $sformatf("cycle %0d: m_axis_tvalid high before any accept", cycle));
      end
      if (valid === 1'b1 && vif.m_axis_tready) begin
        beats++;
        if (vif.m_axis_tlast === 1'b1) events++;
        if (compare) begin
          current.push_back(vif.m_axis_tdata);
          if (vif.m_axis_tlast === 1'b1) finish_event(cycle, 1'b0);
        end
      end
      holding   = valid === 1'b1 && !vif.m_axis_tready;
      held_data = vif.m_axis_tdata;
      held_last = vif.m_axis_tlast;
    endfunction

    // crossings held at the accept of an event, from the events seen before it, with their
    // last beats moved by shift cycles
    function int occupancy(tb_event wanted, int shift);
      longint unsigned accept = block_cycle[wanted.accept_block];
      int held = 0;
      foreach (sent_size[index]) begin
        if (longint'(sent_last[index]) + shift >= longint'(accept)) held += sent_size[index];
      end
      return held;
    endfunction

    // the drop of a may_drop event against the occupancy of the stream seen, and the next copy
    // state, with the records lost in the event kept
    function int resolve(int index, bit kept);
      tb_event wanted = stim.events[index];
      int number = int'(wanted.beats[0][23:0]);
      int entry = -1;
      if (wanted.may_drop) begin
        int held = occupancy(wanted, 0);
        drops_checked++;
        if ((occupancy(wanted, -1) <= wanted.limit) != (occupancy(wanted, 1) <= wanted.limit))
          drops_sharp++;
        if (!kept) dropped_seen++;
        if (kept != (held <= wanted.limit)) begin
          log.error("stream", $sformatf(
                    "event %0d (expect.txt:%0d) %s beside an occupancy of %0d, kept up to %0d",
                    number,
                    wanted.line,
                    kept ? "sent" : "dropped",
                    held,
                    wanted.limit
                    ));
        end
      end else if (!kept) begin
        missing++;
        log.error("stream", $sformatf(
                  "event %0d of expect.txt:%0d never seen", number, wanted.line));
      end
      if (wanted.copy_state.size() == 0) return 0;
      if (wanted.witness.size() != 0) witnesses_listed++;
      foreach (wanted.witness[position]) begin
        if (kept && wanted.witness[position] == copy_now) witnesses_met++;
      end
      foreach (wanted.copy_state[position]) begin
        if (wanted.copy_state[position] == copy_now) entry = position;
      end
      if (entry < 0) begin
        log.error("stream", $sformatf(
                  "event %0d (expect.txt:%0d) has no copy state %0d",
                  number,
                  wanted.line,
                  copy_now
                  ));
        copy_now = -1;
        return 0;
      end
      if (kept) copy_now = wanted.copy_kept[entry];
      else if (wanted.copy_dropped[entry] >= 0) copy_now = wanted.copy_dropped[entry];
      return kept ? wanted.copy_lost[entry] : 0;
    endfunction

    // the seen event is matched by its number among the expected events of this reset
    function void finish_event(longint unsigned cycle, bit by_reset);
      beat_t header = current[0];
      int found = -1;
      seen++;
      if (header[AXIS_W-1-:8] == EVENT_MARK) begin
        for (
            int index = next_event;
            index < stim.events.size() && stim.events[index].reset == reset_count;
            index++
        ) begin
          if (stim.events[index].beats[0][23:0] == header[23:0]) begin
            found = index;
            break;
          end
        end
      end
      if (found < 0) begin
        extra++;
        log.error("stream", $sformatf(
                  "cycle %0d: event of %0d beats with header %h is not expected next",
                  cycle,
                  current.size(),
                  header
                  ));
      end else begin
        int lost;
        while (next_event < found) begin
          void'(resolve(next_event, 1'b0));
          next_event++;
        end
        lost = resolve(found, 1'b1);
        if (by_reset) cut_events++;
        if (stim.events[found].reset_open) begin
          open_events++;
          if (by_reset) open_cut++;
          else open_whole++;
        end
        if (same_event(cycle, stim.events[found], by_reset, lost)) begin
          exact++;
          if (!by_reset) records += stim.events[found].records;
        end
        sent_size.push_back(stim.events[found].records == 0 ? 1 : stim.events[found].records);
        sent_last.push_back(cycle);
        next_event  = found + 1;
        last_number = int'(header[23:0]);
      end
      current.delete();
    endfunction

    // the expected beats, with the lost form of the records that the copy state loses, and the
    // dropped flag from the numbers seen where the case leaves it open
    function void choose_beats(tb_event wanted, int lost, ref beat_t chosen[$]);
      int position = 1;
      int offset = 0;
      chosen = {wanted.beats[0]};
      if (wanted.flag_open) begin
        chosen[0][54] = int'(wanted.beats[0][23:0]) != ((last_number + 1) & 32'h00FF_FFFF);
      end
      while (position < wanted.beats.size()) begin
        int length = int'(RECORD_FIXED_BEATS) + (int'(wanted.beats[position][8:0]) + 3) / 4;
        int form = -1;
        foreach (wanted.lost_offset[index]) begin
          if (wanted.lost_offset[index] == offset) form = index;
        end
        if (form >= 0) lost_checked++;
        if (lost[offset] && form < 0) begin
          log.error("stream", $sformatf(
                    "expect.txt:%0d: record %0d is lost with no lost form given",
                    wanted.line,
                    offset
                    ));
        end
        if (lost[offset] && form >= 0) begin
          int first = int'(RECORD_FIXED_BEATS) * form;
          lost_records++;
          for (int beat = first; beat < first + int'(RECORD_FIXED_BEATS); beat++) begin
            chosen.push_back(wanted.lost_beats[beat]);
          end
        end else begin
          for (int beat = 0; beat < length && position + beat < wanted.beats.size(); beat++) begin
            chosen.push_back(wanted.beats[position+beat]);
          end
        end
        position += length;
        offset++;
      end
    endfunction

    function bit same_event(longint unsigned cycle, tb_event wanted, bit by_reset, int lost);
      int number = int'(wanted.beats[0][23:0]);
      beat_t chosen[$];
      choose_beats(wanted, lost, chosen);
      for (int index = 0; index < current.size() && index < chosen.size(); index++) begin
        if (current[index] !== chosen[index]) begin
          log.error("stream", $sformatf(
                    "cycle %0d: event %0d (expect.txt:%0d) beat %0d expected %h seen %h",
                    cycle,
                    number,
                    wanted.line,
                    index,
                    chosen[index],
                    current[index]
                    ));
          return 0;
        end
      end
      // an open event cut by the reset is checked on the beats sent, which lack the last one
      if (wanted.reset_open && by_reset ? current.size() >= chosen.size()
                                        : current.size() != chosen.size()) begin
        log.error("stream", $sformatf(
                  "cycle %0d: event %0d (expect.txt:%0d) has %0d beats, expected %0d%s",
                  cycle,
                  number,
                  wanted.line,
                  current.size(),
                  chosen.size(),
                  by_reset ? " before the reset" : ""
                  ));
        return 0;
      end
      if (wanted.partial != by_reset && !(wanted.reset_open && by_reset)) begin
        log.error("stream", $sformatf(
                  "cycle %0d: event %0d (expect.txt:%0d) %s",
                  cycle,
                  number,
                  wanted.line,
                  by_reset ? "cut by the reset" : "complete where the reset should cut it"
                  ));
        return 0;
      end
      return 1;
    endfunction

    // a reset ends the event in progress and every event expected before it, and an accept
    // in the first cycle after it counts for the stream rules
    function void cut(longint unsigned cycle);
      accept_seen = 1'b0;
      if (compare) begin
        if (current.size() != 0) finish_event(cycle, 1'b1);
        while (next_event < stim.events.size() && stim.events[next_event].reset <= reset_count)
        begin
          if (stim.events[next_event].reset_open) open_events++;
          else void'(resolve(next_event, 1'b0));
          next_event++;
        end
      end
      // the dropped flag of the event cut here follows the numbers seen before the reset
      last_number = -1;
      sent_size.delete();
      sent_last.delete();
      copy_now = 0;
      reset_count++;
    endfunction

    function void finish();
      if (pulse_next < stim.pulse_index.size()) begin
        log.error("stream", $sformatf("%0d ready pulses never driven",
                                      stim.pulse_index.size() - pulse_next));
      end
      if (!compare) return;
      if (current.size() != 0) begin
        log.error("stream", $sformatf(
                  "%0d beats left over after the last m_axis_tlast", current.size()));
      end
      while (next_event < stim.events.size()) begin
        void'(resolve(next_event, 1'b0));
        next_event++;
      end
      // the drops seen decide the copy states, and on some paths nothing tells the copy start
      if (witnesses_listed != 0 && witnesses_met == 0) begin
        log.error("stream", $sformatf(
                  "none of the %0d events with witness states was met in one of them, so the copy start was not tested",
                  witnesses_listed));
      end
    endfunction
  endclass

  class tb_obj_monitor;
    virtual tb_l1calo_if vif;
    tb_log log;
    tb_crc crc;
    int link;
    logic [FRAME_WORDS-1:0][WORD_W-1:0] words;
    int position = -1;
    int frames;

    function new(virtual tb_l1calo_if vif, tb_log log, tb_crc crc, int link);
      this.vif  = vif;
      this.log  = log;
      this.crc  = crc;
      this.link = link;
    endfunction

    function void restart();
      position = -1;
    endfunction

    // one word, and the header crc of every complete frame
    function obj_sample_t observe(longint unsigned cycle);
      obj_sample_t observed;
      observed.valid = vif.obj_valid;
      observed.sof   = vif.obj_sof;
      observed.data  = vif.obj_data[link];
      if (observed.valid !== 1'b1) begin
        position = -1;
      end else if (observed.sof === 1'b1) begin
        position = 1;
        words[0] = observed.data;
      end else if (position > 0) begin
        words[position] = observed.data;
        position++;
      end
      if (position == FRAME_WORDS) begin
        frames++;
        position = -1;
        if (crc.payload(words[FRAME_WORDS-1:1]) !== words[0][HDR_CRC_LSB+:CRC_W]) begin
          log.error("object crc", $sformatf(
                    "cycle %0d: object link %0d header %h, payload crc %h",
                    cycle,
                    link,
                    words[0],
                    crc.payload(
                        words[FRAME_WORDS-1:1]
                    )
                    ));
        end
      end
      return observed;
    endfunction
  endclass

  class tb_scoreboard;
    tb_case stim;
    tb_log log;

    bit used[OBJ_RING];
    longint unsigned due[OBJ_RING];
    int block_of[OBJ_RING];
    int word_of[OBJ_RING];

    // per block, state 0 none, 1 running, 2 checked, 3 cut by reset
    longint unsigned block_start[];
    int state[];
    int errors[];
    int input_crossing[];
    bit header_found[];
    int recent[$];

    bit active;
    int registered;
    int checked;
    int exact;
    int frames_cut;
    int mismatches;
    int quiet_checked;
    int latency_min = -1;
    int latency_max = -1;
    int latency_count;
    int crossings_expected;
    int crossings_expected_wrong;
    int crossings_seen;
    int crossings_seen_wrong;

    function new(tb_case stim, tb_log log);
      this.stim = stim;
      this.log = log;
      block_start = new[stim.blocks.size()];
      state = new[stim.blocks.size()];
      errors = new[stim.blocks.size()];
      input_crossing = new[stim.blocks.size()];
      header_found = new[stim.blocks.size()];
    endfunction

    function void register(int block, longint unsigned start, bit known, int crossing);
      logic [BCID_W-1:0] header_crossing;
      block_start[block] = start;
      input_crossing[block] = known ? crossing : -1;
      if (!stim.present[block]) return;
      if (!active) begin
        log.error("expect", $sformatf(
                  "expect.txt:%0d: block %0d starts before the first reset",
                  stim.expected_line[block],
                  block
                  ));
        return;
      end

      header_crossing = stim.expected[block][0][WORD_W-1:HDR_BCID_LSB];
      crossings_expected++;
      if (!known) begin
        crossings_expected_wrong++;
        log.error("crossing", $sformatf("block %0d: no crossing-zero since reset", block));
      end else if (header_crossing != BCID_W'(crossing + LATENCY_SLOTS)) begin
        crossings_expected_wrong++;
        log.error("crossing", $sformatf(
                  "block %0d: expected header crossing %0d, input crossing %0d",
                  block,
                  header_crossing,
                  crossing
                  ));
      end

      for (int word = 0; word < FRAME_WORDS; word++) begin
        longint unsigned at = start + longint'(LATENCY_CYCLES) + longint'(word);
        int slot = int'(at % longint'(OBJ_RING));
        if (used[slot]) begin
          log.error("expect", $sformatf(
                    "block %0d: frame overlaps the frame of block %0d", block, block_of[slot]));
          continue;
        end
        used[slot] = 1'b1;
        due[slot] = at;
        block_of[slot] = block;
        word_of[slot] = word;
      end
      state[block] = 1;
      registered++;
      recent.push_back(block);
    endfunction

    function void mismatch(longint unsigned cycle, int block, string text);
      mismatches++;
      if (block >= 0) errors[block]++;
      log.error("mismatch", $sformatf("cycle %0d %s", cycle, text));
    endfunction

    // a reset ends every frame in flight
    function void cut();
      active = 1'b1;
      for (int slot = 0; slot < OBJ_RING; slot++) begin
        if (used[slot] && state[block_of[slot]] == 1) begin
          state[block_of[slot]] = 3;
          frames_cut++;
        end
        used[slot] = 1'b0;
      end
    endfunction

    function void check(longint unsigned cycle, obj_sample_t observed[OUT_LINKS]);
      int slot = int'(cycle % longint'(OBJ_RING));
      if (!active) return;

      if (used[slot] && due[slot] == cycle) begin
        int block = block_of[slot];
        int word = word_of[slot];
        if (observed[0].valid !== 1'b1) begin
          mismatch(cycle, block, $sformatf("block %0d word %0d obj_valid low", block, word));
        end
        if (observed[0].sof !== (word == 0)) begin
          mismatch(cycle, block, $sformatf(
                   "block %0d word %0d obj_sof %0d", block, word, observed[0].sof));
        end
        for (int link = 0; link < OUT_LINKS; link++) begin
          logic [WORD_W-1:0] wanted = stim.expected[block][link*FRAME_WORDS+word];
          if (observed[link].data !== wanted) begin
            mismatch(cycle, block, $sformatf(
                     "block %0d link %0d word %0d expected %h seen %h",
                     block,
                     link,
                     word,
                     wanted,
                     observed[link].data
                     ));
          end
        end
        if (word == 0) check_crossing(block, observed);
        used[slot] = 1'b0;
        if (word == FRAME_WORDS - 1) begin
          state[block] = 2;
          checked++;
          if (errors[block] == 0) exact++;
        end
      end else begin
        // the model refuses a case whose slot runs outside slot blocks, so this also holds
        // through the blocking accesses made after a restart
        quiet_checked++;
        if (observed[0].valid !== 1'b0) mismatch(cycle, -1, "obj_valid high outside a frame");
        if (observed[0].sof !== 1'b0) mismatch(cycle, -1, "obj_sof high outside a frame");
      end

      if (observed[0].valid === 1'b1 && observed[0].sof === 1'b1) measure(cycle, observed);
    endfunction

    function void check_crossing(int block, obj_sample_t observed[OUT_LINKS]);
      if (input_crossing[block] < 0) return;
      crossings_seen++;
      for (int link = 0; link < OUT_LINKS; link++) begin
        if (observed[link].data[WORD_W-1:HDR_BCID_LSB]
            !== BCID_W'(input_crossing[block] + LATENCY_SLOTS)) begin
          crossings_seen_wrong++;
          break;
        end
      end
    endfunction

    // latency of a header wherever it shows up near its due cycle, matched by crossing number
    // so that a payload mismatch does not hide the timing
    function void measure(longint unsigned cycle, obj_sample_t observed[OUT_LINKS]);
      int best = -1;
      longint best_distance = 0;
      while (recent.size() != 0
             && block_start[recent[0]] + longint'(LATENCY_CYCLES) + longint'(HEADER_SEARCH) < cycle) begin
        void'(recent.pop_front());
      end
      foreach (recent[index]) begin
        int block = recent[index];
        longint distance = longint'(cycle) - longint'(block_start[block]) - longint'(LATENCY_CYCLES);
        bit same = !header_found[block];
        if (distance < 0) distance = -distance;
        for (int link = 0; link < OUT_LINKS; link++) begin
          if (observed[link].data[WORD_W-1:HDR_BCID_LSB]
              !== stim.expected[block][link*FRAME_WORDS][WORD_W-1:HDR_BCID_LSB]) begin
            same = 1'b0;
          end
        end
        if (same && distance <= longint'(HEADER_SEARCH) && (best < 0 || distance < best_distance)) begin
          best = block;
          best_distance = distance;
        end
      end
      if (best < 0) return;
      header_found[best] = 1'b1;
      begin
        int latency = int'(cycle - block_start[best]);
        if (latency_min < 0 || latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        latency_count++;
      end
    endfunction

    function int headers_missing();
      int missing = 0;
      foreach (state[block]) if (state[block] == 2 && !header_found[block]) missing++;
      return missing;
    endfunction

    function int unfinished();
      int count = 0;
      foreach (state[block])
      if (stim.present[block] && (state[block] == 0 || state[block] == 1)) count++;
      return count;
    endfunction
  endclass

  class tb_port_checker;
    typedef enum int {
      OUT_OBJ_VALID,
      OUT_OBJ_SOF,
      OUT_OBJ_DATA,
      OUT_TVALID,
      OUT_TLAST,
      OUT_TDATA,
      OUT_THROTTLE,
      OUT_IRQ,
      OUT_PRDATA,
      OUT_PSLVERR,
      OUT_PREADY,
      OUTPUTS
    } output_e;

    virtual tb_l1calo_if vif;
    tb_log log;
    string names[OUTPUTS];

    function new(virtual tb_l1calo_if vif, tb_log log);
      this.vif = vif;
      this.log = log;
      names = '{
          "obj_valid",
          "obj_sof",
          "obj_data",
          "m_axis_tvalid",
          "m_axis_tlast",
          "m_axis_tdata",
          "throttle",
          "irq",
          "prdata",
          "pslverr",
          "pready"
      };
    endfunction

    // strings are only built for a failing cycle
    function void flag(longint unsigned cycle, string category, logic [OUTPUTS-1:0] faults,
                       string text);
      for (int index = 0; index < OUTPUTS; index++) begin
        if (faults[index])
          log.error(category, $sformatf("cycle %0d: %s %s", cycle, names[index], text));
      end
    endfunction

    // reset_now is the rst of this cycle, reset_sampled that of the one before
    function void check(longint unsigned cycle, bit reset_now, bit reset_sampled, bit running);
      logic [OUTPUTS-1:0] faults = '0;

      if (reset_now && vif.pready !== 1'b0) begin
        log.error("reset", $sformatf("cycle %0d: pready high with rst high", cycle));
      end
      if (reset_sampled) begin
        faults[OUT_OBJ_VALID] = vif.obj_valid !== 1'b0;
        faults[OUT_OBJ_SOF] = vif.obj_sof !== 1'b0;
        faults[OUT_OBJ_DATA] = vif.obj_data !== '0;
        faults[OUT_TVALID] = vif.m_axis_tvalid !== 1'b0;
        faults[OUT_TLAST] = vif.m_axis_tlast !== 1'b0;
        faults[OUT_TDATA] = vif.m_axis_tdata !== '0;
        faults[OUT_THROTTLE] = vif.throttle !== 1'b0;
        faults[OUT_IRQ] = vif.irq !== 1'b0;
        faults[OUT_PRDATA] = vif.prdata !== '0;
        faults[OUT_PSLVERR] = vif.pslverr !== 1'b0;
        if (faults != 0) flag(cycle, "reset", faults, "not at its idle value after reset");
        return;
      end
      if (!running) return;

      faults[OUT_OBJ_VALID] = $isunknown(vif.obj_valid);
      faults[OUT_OBJ_SOF] = $isunknown(vif.obj_sof);
      faults[OUT_OBJ_DATA] = $isunknown(vif.obj_data);
      faults[OUT_TVALID] = $isunknown(vif.m_axis_tvalid);
      faults[OUT_TLAST] = $isunknown(vif.m_axis_tlast);
      faults[OUT_TDATA] = $isunknown(vif.m_axis_tdata);
      faults[OUT_THROTTLE] = $isunknown(vif.throttle);
      faults[OUT_IRQ] = $isunknown(vif.irq);
      faults[OUT_PRDATA] = vif.pready === 1'b1 && $isunknown(vif.prdata);
      faults[OUT_PSLVERR] = $isunknown(vif.pslverr);
      faults[OUT_PREADY] = $isunknown(vif.pready);
      if (faults != 0) flag(cycle, "unknown", faults, "has unknown bits");

      // prdata and pslverr are undefined while rst is high
      if (!reset_now && vif.pready !== 1'b1 && (vif.prdata !== '0 || vif.pslverr !== 1'b0)) begin
        log.error("apb idle", $sformatf(
                  "cycle %0d: prdata %h pslverr %0d without pready", cycle, vif.prdata, vif.pslverr
                  ));
      end
    endfunction
  endclass

  class tb_env;
    virtual tb_l1calo_if vif;
    string test_name;
    string case_dir;
    tb_case stim;
    tb_log log;
    tb_link_driver links;
    tb_apb_master apb;
    tb_axis_sink sink;
    tb_obj_monitor monitors[OUT_LINKS];
    tb_scoreboard board;
    tb_port_checker ports;

    longint unsigned cycle;
    longint unsigned watchdog;
    bit finished;
    bit watchdog_fired;
    bit loaded;

    int command_index;
    bit command_running;
    int remaining;
    command_kind_e kind;
    int block;
    longint unsigned block_start;
    bit crossing_known;
    int crossing;

    bit reset_now;
    bit reset_sampled;
    bit reset_seen;

    // region flags forced low by force_flags, plane p in bit p - 1
    logic [FULL_PLANES-1:0] flag_force = '0;
    longint unsigned force_from[FULL_PLANES];
    longint unsigned force_to[FULL_PLANES];
    int next_force;
    int forces_applied;

    // irq lines
    int next_irq_check;
    longint unsigned irq_due[$];
    irq_check_t irq_wanted[$];
    int irq_checked;

    function new(virtual tb_l1calo_if vif);
      this.vif = vif;
      log = new();
      stim = new();
      test_name = "unnamed";
      void'($value$plusargs("test=%s", test_name));
    endfunction

    static function string default_pattern(string test);
      case (test)
        "physics", "reconfig", "corners", "restart": return "random";
        "link_faults", "wrap", "reset_mid": return "stall";
        default: return "always";
      endcase
    endfunction

    function bit load();
      string pattern = default_pattern(test_name);
      void'($value$plusargs("ready=%s", pattern));
      if (pattern != "always" && pattern != "random" && pattern != "stall") begin
        log.error("setup", $sformatf("unknown ready pattern '%s'", pattern));
      end
      if (!$value$plusargs("casedir=%s", case_dir)) begin
        log.error("setup", "no +casedir given");
        return 0;
      end
      loaded = stim.load(case_dir);
      if (stim.ready_pattern != "" && !$test$plusargs("ready=")) pattern = stim.ready_pattern;
      links = new(vif, log);
      apb = new(vif, log);
      apb.stim = stim;
      sink = new(vif, log, stim, pattern);
      foreach (monitors[link]) monitors[link] = new(vif, log, stim.crc, link);
      board = new(stim, log);
      ports = new(vif, log);
      watchdog = stim.fixed_cycles + longint'(stim.blocking_accesses) * BLOCKING_ACCESS_CYCLES
          + WATCHDOG_MARGIN;
      foreach (stim.notes[index]) $display("%s", stim.notes[index]);
      return loaded;
    endfunction

    function void start_block();
      block_t current = stim.blocks[block];
      block_start = cycle;
      if (current.fast[0][FC_CROSSING_ZERO]) begin
        crossing_known = 1'b1;
        crossing = 0;
      end else if (crossing_known) begin
        crossing = (crossing + 1) % (1 << BCID_W);
      end
      for (int index = 0; index < current.frames; index++) begin
        frame_t frame = stim.frames[current.first_frame+index];
        links.put_frame(frame, cycle + longint'(frame.start));
      end
      for (int index = 0; index < current.junks; index++) begin
        junk_t junk = stim.junks[current.first_junk+index];
        links.put_junk(junk, cycle + longint'(junk.phase));
      end
      for (int index = 0; index < current.accesses; index++) begin
        access_t access = stim.accesses[current.first_access+index];
        apb.push(access, cycle + longint'(access.phase));
      end
      while (next_force < stim.flag_forces.size() && stim.flag_forces[next_force].block == block)
      begin
        flag_force_t entry = stim.flag_forces[next_force];
        force_from[entry.plane-1] = cycle + longint'(entry.phase);
        force_to[entry.plane-1] = force_from[entry.plane-1] + longint'(entry.cycles);
        forces_applied++;
        next_force++;
      end
      while (next_irq_check < stim.irq_checks.size()
             && stim.irq_checks[next_irq_check].block == block) begin
        irq_due.push_back(cycle + longint'(stim.irq_checks[next_irq_check].phase));
        irq_wanted.push_back(stim.irq_checks[next_irq_check]);
        next_irq_check++;
      end
      begin
        frame_t used[$];
        stim.library_frames(block, used);
        foreach (used[index]) links.put_frame(used[index], cycle + longint'(used[index].start));
      end
      sink.start_block(cycle, block);
      board.register(block, cycle, crossing_known, crossing);
    endfunction

    // next command whose cycles start now
    function void next_command();
      while (!command_running && !finished) begin
        command_t command;
        if (command_index >= stim.commands.size()) begin
          finished = 1'b1;
          return;
        end
        command = stim.commands[command_index];
        kind = command.kind;
        remaining = command.count;
        case (kind)
          CMD_SLOT: begin
            block = command.index;
            start_block();
          end
          CMD_WRITE, CMD_READ: apb.push(stim.accesses[command.index], cycle);
          CMD_RESET: crossing_known = 1'b0;
          default: ;
        endcase
        command_running = kind == CMD_WRITE || kind == CMD_READ || remaining > 0;
        if (!command_running) begin
          command_index++;
          if (kind == CMD_END) finished = 1'b1;
        end
      end
    endfunction

    function void begin_cycle();
      logic [FAST_CMD_W-1:0] fast = '0;
      next_command();
      if (finished) return;
      reset_now = kind == CMD_RESET;
      if (kind == CMD_SLOT) fast = stim.blocks[block].fast[int'(cycle-block_start)];
      if (reset_now && !reset_sampled) links.cut();
      vif.rst = reset_now;
      vif.fast_cmd = fast;
      links.drive(cycle);
      apb.drive(cycle, reset_now);
      sink.index_now = kind == CMD_SLOT ? block * int'(PHASES) + int'(cycle - block_start) : -1;
      sink.drive(cycle);
      if (!reset_now && fast[FC_ACCEPT]) sink.accept_seen = 1'b1;
      for (int plane = 1; plane < FULL_PLANES; plane++) begin
        flag_force[plane] = cycle >= force_from[plane] && cycle < force_to[plane];
      end
    endfunction

    function void end_cycle();
      obj_sample_t observed[OUT_LINKS];
      bit running = reset_seen && !reset_sampled;

      foreach (monitors[link]) observed[link] = monitors[link].observe(cycle);
      ports.check(cycle, reset_now, reset_sampled, running);
      // the outputs of the first reset cycle are not checked, because the specification can
      // be read as asking for idle values there or for the registered state of the cycle before
      if (reset_now && !reset_sampled) board.cut();
      else if (!reset_sampled) board.check(cycle, observed);
      if (reset_sampled) begin
        sink.reset();
        foreach (monitors[link]) monitors[link].restart();
      end
      if (running) sink.observe(cycle);
      if (reset_now && !reset_sampled) sink.cut(cycle);
      if (running && !reset_now && kind == CMD_SLOT && cycle == block_start)
        sink.sample_throttle(cycle, block);
      if (running && !reset_now && kind == CMD_SLOT)
        sink.check_throttle_cycle(cycle, block * int'(PHASES) + int'(cycle - block_start));
      apb.observe(cycle, reset_now);
      while (irq_due.size() != 0 && irq_due[0] <= cycle) begin
        irq_check_t check = irq_wanted.pop_front();
        void'(irq_due.pop_front());
        irq_checked++;
        if (vif.irq !== check.value) begin
          log.error("irq", $sformatf(
                    "stim.txt:%0d: cycle %0d irq expected %0d seen %0d",
                    check.line,
                    cycle,
                    check.value,
                    vif.irq
                    ));
        end
      end

      if (reset_sampled) reset_seen = 1'b1;
      reset_sampled = reset_now;
      if (kind == CMD_WRITE || kind == CMD_READ) begin
        // a held access ends its command in its setup cycle, so the reset follows at once
        if (stim.accesses[stim.commands[command_index].index].held ? apb.last_started()
                                                                   : apb.idle())
          command_running = 1'b0;
      end else begin
        remaining--;
        if (remaining == 0) command_running = 1'b0;
      end
      if (!command_running) begin
        command_index++;
        if (kind == CMD_END) finished = 1'b1;
      end

      cycle++;
      if (!finished && cycle >= watchdog) begin
        watchdog_fired = 1'b1;
        finished = 1'b1;
      end
    endfunction

    function void section(string title, int failures, string text, string category = "");
      string flag = failures != 0 ? "  << fail" : "";
      $display("%-18s %s%s", {title, ":"}, text, flag);
      if (category != "") log.print(category);
    endfunction

    function bit report();
      bit passed;
      bit latency_ok;
      int unfinished;
      int missing;
      string latency_text;

      $display("");
      $display("test %s, case %s", test_name, case_dir == "" ? "(none)" : case_dir);
      if (log.total("setup") != 0 || !loaded) begin
        section("setup", 1, $sformatf("%0d errors", log.total("setup") + stim.errors), "setup");
        foreach (stim.error_text[index]) $display("  %s", stim.error_text[index]);
        if (stim.errors > REPORT_LIMIT) $display("  ... %0d more", stim.errors - REPORT_LIMIT);
        $display("TEST FAILED");
        return 0;
      end

      unfinished = board.unfinished();
      missing = board.headers_missing();
      latency_ok = board.registered == 0 || (board.latency_count != 0
                                             && board.latency_min == int'(LATENCY_CYCLES)
                                             && board.latency_max == int'(LATENCY_CYCLES)
                                             && missing == 0);
      latency_text = board.latency_count == 0 ? "no headers measured" : $sformatf(
          "min %0d max %0d over %0d headers",
          board.latency_min,
          board.latency_max,
          board.latency_count
      );
      if (missing != 0)
        latency_text = {latency_text, $sformatf(", %0d headers not found", missing)};

      section("stimulus", log.total("stimulus"), $sformatf(
              "%0d cycles, %0d blocks, %0d link frames sent, %0d link words cut by reset, %0d errors",
              cycle,
              stim.blocks.size(),
              links.frames_sent,
              links.words_cut,
              log.total(
                  "stimulus"
              )
              ), "stimulus");
      section("watchdog", int'(watchdog_fired), watchdog_fired ? $sformatf(
              "fired at cycle %0d in command %0d", cycle, command_index) : $sformatf(
              "limit %0d cycles", watchdog));
      section("frames checked", unfinished + log.total("expect"), $sformatf(
              "%0d of %0d expected, %0d exact, %0d cut by reset, %0d not finished",
              board.checked,
              stim.expected_frames,
              board.exact,
              board.frames_cut,
              unfinished
              ), "expect");
      section("mismatches", log.total("mismatch"), $sformatf(
              "%0d, obj_valid low checked in %0d other cycles",
              log.total(
                  "mismatch"
              ),
              board.quiet_checked
              ), "mismatch");
      section("latency", int'(!latency_ok), latency_text);
      section("crossing numbers", board.crossings_expected_wrong + board.crossings_seen_wrong,
              $sformatf(
              "expected headers %0d of %0d at input + %0d, seen headers %0d of %0d",
              board.crossings_expected - board.crossings_expected_wrong,
              board.crossings_expected,
              LATENCY_SLOTS,
              board.crossings_seen - board.crossings_seen_wrong,
              board.crossings_seen
              ), "crossing");
      section("object crc", log.total("object crc"), $sformatf(
              "%0d frames on link 0, %0d errors", monitors[0].frames, log.total("object crc")),
              "object crc");
      section("apb", log.total("apb") + (apb.idle() ? 0 : 1), $sformatf(
              "%0d accesses, %0d errors, %0d left, %0d aborted by reset, max %0d wait states, %0d blocking writes answered with pslverr, %0d checked by the wait states of a key, %0d wait-state bounds checked (%0d control, %0d monitoring, %0d readout, %0d SPY_DATA or PATTERN reads), %0d without a bound",
              apb.completed,
              log.total(
                  "apb"
              ),
              apb.queue.size() + (apb.state != tb_apb_master::APB_IDLE),
              apb.aborted,
              apb.max_waits,
              apb.refused_writes,
              apb.keyed,
              apb.checked(),
              apb.bounded[RANGE_CONTROL],
              apb.bounded[RANGE_MONITOR],
              apb.bounded[RANGE_READOUT],
              apb.bounded[RANGE_BUFFER_READ],
              apb.unbounded
              ), "apb");
      section("apb idle", log.total("apb idle"), $sformatf("%0d errors", log.total("apb idle")),
              "apb idle");
      section("axis", log.total("axis"), $sformatf(
              "ready %s, %0d beats, %0d events, %0d errors%s",
              sink.pattern,
              sink.beats,
              sink.events,
              log.total(
                  "axis"
              ),
              sink.compare ? string'("") : string'(
              " (contents not checked, the case has no stream line)")
              ), "axis");
      sink.finish();
      if (sink.compare) begin
        section("events checked", log.total("stream"), $sformatf(
                "%0d exact of %0d expected, %0d seen, %0d missing, %0d extra, %0d cut by reset, %0d open at a reset (%0d whole, %0d cut, %0d not sent), %0d records, %0d of %0d drained points, %0d dropped of %0d drops decided by the stream (%0d of them change if releases move by a cycle), %0d lost of %0d records with a lost form, %0d of %0d ready pulses taken, %0d witness states met",
                sink.exact,
                stim.events.size(),
                sink.seen,
                sink.missing,
                sink.extra,
                sink.cut_events,
                sink.open_events,
                sink.open_whole,
                sink.open_cut,
                sink.open_events - sink.open_whole - sink.open_cut,
                sink.records,
                sink.drained_checked,
                stim.drained_block.size(),
                sink.dropped_seen,
                sink.drops_checked,
                sink.drops_sharp,
                sink.lost_records,
                sink.lost_checked,
                sink.pulses_taken,
                stim.pulse_index.size(),
                sink.witnesses_met
                ), "stream");
      end
      begin
        real fraction = sink.throttle_slots == 0 ? 0.0 :
            100.0 * real'(sink.throttle_high) / real'(sink.throttle_slots);
        if (stim.throttle_percent >= 0 && fraction >= real'(stim.throttle_percent)) begin
          log.error("throttle", $sformatf(
                    "throttle high in %0.3f%% of slots, limit %0d%%", fraction,
                    stim.throttle_percent));
        end
        section("throttle", log.total("throttle"), $sformatf(
                "high at phase 0 in %0d of %0d slot blocks (%0.3f%%)%s, %0d blocks and %0d block cycles checked",
                sink.throttle_high,
                sink.throttle_slots,
                fraction,
                stim.throttle_percent >= 0 ? $sformatf(
                ", limit below %0d%%", stim.throttle_percent) : "",
                sink.throttle_checked,
                sink.cycles_checked
                ), "throttle");
      end
      section("irq", log.total("irq"), $sformatf(
              "%0d checks, %0d errors, %0d region flag forces",
              irq_checked,
              log.total(
                  "irq"
              ),
              forces_applied
              ), "irq");
      section("reset values", log.total("reset"), $sformatf("%0d errors", log.total("reset")),
              "reset");
      section("unknown bits", log.total("unknown"), $sformatf("%0d errors", log.total("unknown")),
              "unknown");

      passed = latency_ok && !watchdog_fired && unfinished == 0 && apb.idle()
          && log.all() == 0 && reset_seen;
      if (!reset_seen) $display("no reset in the stimulus, outputs were never checked");
      $display("%s", passed ? "TEST PASSED" : "TEST FAILED");
      return passed;
    endfunction
  endclass

endpackage
