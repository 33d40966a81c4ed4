module tb_obj_sort_env
  import il_pkg::*;
#(
    parameter int unsigned REGION_ROWS = 8,
    parameter int unsigned PLANES = FULL_PLANES,
    parameter int unsigned SEED = 1,
    parameter int unsigned RANDOM_CROSSINGS = 400,
    parameter bit FOREIGN_CASE = 1'b0
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned BEATS = REGION_ROWS;
  localparam int unsigned LAST_BEAT_OFFSET = 40;
  localparam int unsigned OBJECTS_OFFSET = 49;
  localparam int unsigned MAX_CLUSTER_ET = 2 ** CLUSTER_ET_W - 1;
  localparam int unsigned MAX_JET_ET = 2 ** WINDOW_ET_W - 1;
  localparam int unsigned MAX_PILEUP = 2 ** PILEUP_W - 1;
  localparam int unsigned MAX_QUIET_COUNT = 2 ** QUIET_COUNT_W - 1;
  // objects beat after the later last beat, as given for each build in doc/obj_sort.rst
  localparam int unsigned OBJECTS_LATENCY = REGION_ROWS > 1 ? 8 : 5;

  // loop bounds held in variables, so that testbench loops stay loops in the compiled model
  int unsigned rows = REGION_ROWS;
  int unsigned beats = BEATS;
  int unsigned eg_objects = EG_OBJECTS;
  int unsigned jet_objects = JET_OBJECTS;

  logic rst;
  bit foreign_case = FOREIGN_CASE;
  int unsigned cycle = 0;
  int unsigned crossings_checked = 0;
  int unsigned eg_seen = 0;
  int unsigned jets_seen = 0;
  int unsigned pileup_seen = 0;
  int unsigned jets_dropped = 0;

  il_eg_if #(
      .REGION_ROWS(REGION_ROWS),
      .PLANES     (PLANES)
  ) region ();
  il_jet_if #(.JET_ROWS(REGION_ROWS)) jet ();
  il_pileup_if pileup ();
  il_obj_if objects ();

  il_obj_sort #(
      .REGION_ROWS(REGION_ROWS),
      .PLANES     (PLANES)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .region (region.sink),
      .jet    (jet.sink),
      .pileup (pileup.sink),
      .objects(objects.source)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // stimulus random numbers, independent of the simulator seed
  logic [31:0] random_state = 32'(SEED) * 32'h9E37_79B9 + 32'h2545_F491;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return next_random() % (limit + 1);
  endfunction

  // when the pile-up estimate of a crossing arrives: before its pair at the chip's offset or
  // anywhere the hold allows, never, at its pair (one cycle late), or under another slot index
  typedef enum {
    ESTIMATE_CHIP,
    ESTIMATE_EARLY,
    ESTIMATE_NONE,
    ESTIMATE_LATE,
    ESTIMATE_FOREIGN
  } estimate_e;

  // one crossing: candidates of both streams, beat cycles and the expected lists
  class crossing_c;
    string name;
    tag_t tag;
    int unsigned code[BEATS][REGION_ROWS];
    int unsigned cluster_et[BEATS][REGION_ROWS];
    bit region_saturated[BEATS][REGION_ROWS];
    bit is_jet[BEATS][REGION_ROWS];
    int unsigned jet_et[BEATS][REGION_ROWS];
    bit jet_saturated[BEATS][REGION_ROWS];
    bit jet_excluded[BEATS][REGION_ROWS];
    int unsigned eg_cycle[BEATS];
    int unsigned jet_cycle[BEATS];
    estimate_e estimate_when;
    tag_t estimate_tag;
    pileup_t estimate;
    int unsigned estimate_cycle;
    int unsigned pair_cycle;
    eg_object_t [EG_OBJECTS-1:0] eg_expected;
    jet_object_t [JET_OBJECTS-1:0] jet_expected;
    pileup_t pileup_expected;
    bit jet_dropped[JET_OBJECTS];

    function new(string label);
      name = label;
    endfunction
  endclass

  // plain sorting reference: higher key first, lower index first on equal keys
  typedef struct {
    int unsigned key;
    int unsigned index;
    int unsigned code;
    bit saturated;
    bit excluded;
  } candidate_t;

  function automatic bit ranks_above(candidate_t first, candidate_t second);
    return first.key > second.key || (first.key == second.key && first.index < second.index);
  endfunction

  function automatic void insertion_sort(ref candidate_t list[$]);
    candidate_t moving;
    for (int a = 1; a < list.size(); a++) begin
      for (int b = a; b > 0 && ranks_above(list[b], list[b-1]); b--) begin
        moving = list[b];
        list[b] = list[b-1];
        list[b-1] = moving;
      end
    end
  endfunction

  function automatic void reference(crossing_c x);
    candidate_t eg_list [$];
    candidate_t jet_list[$];
    candidate_t entry;
    bit subtract;
    int unsigned pileup_value;
    for (int unsigned c = 0; c < beats; c++) begin
      for (int unsigned r = 0; r < rows; r++) begin
        if (x.code[c][r] >= 1 && x.code[c][r] <= 6) begin
          entry.key = x.cluster_et[c][r];
          entry.index = REGION_ROWS * r + c;
          entry.code = x.code[c][r];
          entry.saturated = x.region_saturated[c][r];
          entry.excluded = 0;
          eg_list.push_back(entry);
        end
        if (x.is_jet[c][r]) begin
          entry.key = x.jet_et[c][r];
          entry.index = REGION_ROWS * r + c;
          entry.code = 0;
          entry.saturated = x.jet_saturated[c][r];
          entry.excluded = x.jet_excluded[c][r];
          jet_list.push_back(entry);
        end
      end
    end
    insertion_sort(eg_list);
    insertion_sort(jet_list);
    x.eg_expected  = '0;
    x.jet_expected = '0;
    for (int unsigned k = 0; k < eg_objects && k < eg_list.size(); k++) begin
      x.eg_expected[k].valid = 1'b1;
      x.eg_expected[k].code = REGION_CODE_W'(eg_list[k].code);
      x.eg_expected[k].region = REGION_INDEX_W'(eg_list[k].index);
      x.eg_expected[k].saturated = eg_list[k].saturated;
      x.eg_expected[k].et = CLUSTER_ET_W'(eg_list[k].key);
    end
    // the estimate counts when it arrives before the pair under the crossing's own slot index,
    // and an all-zero estimate is that of subtraction disabled
    subtract = x.estimate != '0 && x.estimate_tag.slot == x.tag.slot &&
        (x.estimate_when == ESTIMATE_CHIP || x.estimate_when == ESTIMATE_EARLY);
    pileup_value = subtract ? int'(x.estimate.pileup) : 0;
    x.pileup_expected = subtract ? x.estimate : '0;
    for (int unsigned k = 0; k < jet_objects && k < jet_list.size(); k++) begin
      x.jet_dropped[k] = subtract && jet_list[k].key <= pileup_value;
      if (!x.jet_dropped[k]) begin
        x.jet_expected[k].valid = 1'b1;
        x.jet_expected[k].excluded = jet_list[k].excluded;
        x.jet_expected[k].position = JET_INDEX_W'(jet_list[k].index);
        x.jet_expected[k].saturated = jet_list[k].saturated;
        x.jet_expected[k].et = WINDOW_ET_W'(jet_list[k].key - pileup_value);
      end
    end
  endfunction

  // crossings, and each stream's next free cycle
  crossing_c queued[$];
  crossing_c pending[$];
  int unsigned crossing_number = 0;
  int unsigned eg_next = 0;
  int unsigned jet_next = 0;
  int unsigned eg_last = 0;
  int unsigned jet_last = 0;
  int unsigned estimate_last = 0;
  int unsigned pair_last[2] = '{0, 0};

  function automatic crossing_c blank(string name);
    crossing_c x;
    x = new(name);
    for (int unsigned c = 0; c < beats; c++) begin
      for (int unsigned r = 0; r < rows; r++) begin
        // junk keys behind the non-candidates
        x.code[c][r] = pick(1) == 0 ? 0 : 7;
        x.cluster_et[c][r] = pick(MAX_CLUSTER_ET);
        x.region_saturated[c][r] = pick(1) == 1;
        x.is_jet[c][r] = 0;
        x.jet_et[c][r] = pick(MAX_JET_ET);
        x.jet_saturated[c][r] = pick(1) == 1;
        x.jet_excluded[c][r] = pick(1) == 1;
      end
    end
    x.estimate_when = ESTIMATE_EARLY;
    x.estimate = '0;
    return x;
  endfunction

  function automatic pileup_t random_estimate(int unsigned top);
    pileup_t estimate;
    estimate.pileup = PILEUP_W'(pick(top));
    estimate.quiet_count = QUIET_COUNT_W'(pick(MAX_QUIET_COUNT));
    estimate.fallback = pick(3) == 0;
    return estimate;
  endfunction

  function automatic void add_eg(crossing_c x, int unsigned c, int unsigned r, int unsigned et,
                                 bit hot = 0);
    x.code[c][r] = 1 + pick(5);
    x.cluster_et[c][r] = et;
    x.region_saturated[c][r] = hot;
  endfunction

  function automatic void add_jet(crossing_c x, int unsigned c, int unsigned r, int unsigned et,
                                  bit hot = 0, bit excluded = 0);
    x.is_jet[c][r] = 1;
    x.jet_et[c][r] = et;
    x.jet_saturated[c][r] = hot;
    x.jet_excluded[c][r] = excluded;
  endfunction

  // The estimate of a crossing must be taken before its pair and after the pair of the crossing
  // two slots earlier, whose place it takes in the hold. In the chip it arrives two cycles after
  // the later last beat (t + 42).
  function automatic void schedule_estimate(crossing_c x);
    int unsigned finish, earliest, latest;
    finish = x.eg_cycle[BEATS-1] > x.jet_cycle[BEATS-1] ? x.eg_cycle[BEATS-1] :
        x.jet_cycle[BEATS-1];
    x.pair_cycle = finish + OBJECTS_LATENCY - 1;
    earliest = x.eg_cycle[0] < x.jet_cycle[0] ? x.eg_cycle[0] : x.jet_cycle[0];
    if (earliest < pair_last[x.tag.slot[0]]) earliest = pair_last[x.tag.slot[0]];
    if (earliest <= estimate_last) earliest = estimate_last + 1;
    latest = x.pair_cycle - 1;
    if (x.estimate_when != ESTIMATE_LATE && x.estimate_when != ESTIMATE_NONE && earliest > latest)
    begin
      errors++;
      $display("error: %s: no cycle for the estimate between %0d and %0d", x.name, earliest,
               latest);
      earliest = latest;
    end
    case (x.estimate_when)
      ESTIMATE_CHIP: begin
        x.estimate_cycle = finish + 2;
        if (x.estimate_cycle < earliest) x.estimate_cycle = earliest;
        if (x.estimate_cycle > latest) x.estimate_cycle = latest;
      end
      ESTIMATE_LATE: x.estimate_cycle = x.pair_cycle;
      default: x.estimate_cycle = earliest + pick(latest - earliest);
    endcase
    if (x.estimate_when != ESTIMATE_NONE) estimate_last = x.estimate_cycle;
    pair_last[x.tag.slot[0]] = x.pair_cycle;
  endfunction

  // beat cycles: each stream in order, both lists of a crossing done before either stream
  // finishes its next crossing
  typedef enum {
    CHIP_PACE,
    FULL_RATE,
    SCATTERED
  } pace_e;

  function automatic void schedule(crossing_c x, pace_e pace, int skew);
    int unsigned eg_start, jet_start, gap;
    case (pace)
      CHIP_PACE: begin
        eg_start = eg_next + PHASES - BEATS;
        jet_start = eg_start + 32'(skew);
        gap = 0;
      end
      FULL_RATE: begin
        eg_start = eg_next;
        jet_start = eg_start + 32'(skew);
        gap = 0;
      end
      default: begin
        eg_start = eg_next + pick(3);
        jet_start = jet_next + pick(3);
        gap = 2;
      end
    endcase
    if (jet_start < jet_next) jet_start = jet_next;
    if (eg_start < eg_next) eg_start = eg_next;
    for (int unsigned c = 0; c < beats; c++) begin
      x.eg_cycle[c]  = eg_start;
      x.jet_cycle[c] = jet_start;
      eg_start += 1 + (gap == 0 ? 0 : (pick(3) == 0 ? pick(gap) : 0));
      jet_start += 1 + (gap == 0 ? 0 : (pick(3) == 0 ? pick(gap) : 0));
    end
    if (crossing_number > 0) begin
      if (x.eg_cycle[BEATS-1] <= jet_last) begin
        x.eg_cycle[BEATS-1] = jet_last + 1;
      end
      if (x.jet_cycle[BEATS-1] <= eg_last) begin
        x.jet_cycle[BEATS-1] = eg_last + 1;
      end
    end
    eg_last  = x.eg_cycle[BEATS-1];
    jet_last = x.jet_cycle[BEATS-1];
    eg_next  = eg_last + 1;
    jet_next = jet_last + 1;
    schedule_estimate(x);
  endfunction

  function automatic void queue(crossing_c x, pace_e pace = FULL_RATE, int skew = 0);
    x.tag.valid = 1'b1;
    x.tag.bcid  = BCID_W'(crossing_number * 3);
    x.tag.slot  = SLOT_INDEX_W'(crossing_number);
    x.tag.epoch = crossing_number[2];
    if (pace == CHIP_PACE && x.estimate_when == ESTIMATE_EARLY) x.estimate_when = ESTIMATE_CHIP;
    x.estimate_tag = x.tag;
    if (x.estimate_when == ESTIMATE_FOREIGN) x.estimate_tag.slot ^= SLOT_INDEX_W'(1 << 15);
    schedule(x, pace, skew);
    crossing_number++;
    reference(x);
    queued.push_back(x);
  endfunction

  // drive every queued crossing, both streams at once
  task automatic drive_region(crossing_c list[$]);
    foreach (list[k]) begin
      for (int unsigned c = 0; c < beats; c++) begin
        while (cycle < list[k].eg_cycle[c]) begin
          region.valid = 1'b0;
          region.region_col = REGION_INDEX_W'(next_random());
          @(negedge clk);
        end
        if (c == 0) pending.push_back(list[k]);
        region.valid = 1'b1;
        region.tag = list[k].tag;
        region.region_col = REGION_INDEX_W'(c);
        for (int unsigned r = 0; r < rows; r++) begin
          region.code[r] = REGION_CODE_W'(list[k].code[c][r]);
          region.cluster_et[r] = CLUSTER_ET_W'(list[k].cluster_et[c][r]);
          region.saturated[r] = list[k].region_saturated[c][r];
          region.quiet[r] = list[k].code[c][r] == 0;
        end
        region.plane_flag = (PLANES * REGION_ROWS)'(next_random());
        @(negedge clk);
      end
    end
    region.valid = 1'b0;
  endtask

  task automatic drive_jet(crossing_c list[$]);
    foreach (list[k]) begin
      for (int unsigned c = 0; c < beats; c++) begin
        while (cycle < list[k].jet_cycle[c]) begin
          jet.valid   = 1'b0;
          jet.jet_col = JET_INDEX_W'(next_random());
          @(negedge clk);
        end
        jet.valid = 1'b1;
        jet.tag = list[k].tag;
        jet.jet_col = JET_INDEX_W'(c);
        for (int unsigned r = 0; r < rows; r++) begin
          jet.is_jet[r] = list[k].is_jet[c][r];
          jet.et[r] = WINDOW_ET_W'(list[k].jet_et[c][r]);
          jet.saturated[r] = list[k].jet_saturated[c][r];
          jet.excluded[r] = list[k].jet_excluded[c][r];
        end
        @(negedge clk);
      end
    end
    jet.valid = 1'b0;
  endtask

  task automatic drive_pileup(crossing_c list[$]);
    foreach (list[k]) begin
      if (list[k].estimate_when != ESTIMATE_NONE) begin
        while (cycle < list[k].estimate_cycle) begin
          pileup.valid = 1'b0;
          pileup.tag = tag_t'(next_random());
          pileup.estimate = pileup_t'(next_random());
          @(negedge clk);
        end
        pileup.valid = 1'b1;
        pileup.tag = list[k].estimate_tag;
        pileup.estimate = list[k].estimate;
        @(negedge clk);
      end
    end
    pileup.valid = 1'b0;
  endtask

  task automatic run_queued();
    crossing_c list[$];
    list = queued;
    queued.delete();
    fork
      drive_region(list);
      drive_jet(list);
      drive_pileup(list);
    join
  endtask

  task automatic drain();
    run_queued();
    while (pending.size() != 0) @(negedge clk);
    eg_next  = cycle + 1;
    jet_next = cycle + 1;
  endtask

  // objects monitor
  int latency = -1;

  always @(negedge clk) begin
    if (!rst && pending.size() != 0) begin
      crossing_c   x;
      int unsigned finish;
      x = pending[0];
      finish = x.eg_cycle[BEATS-1] > x.jet_cycle[BEATS-1] ? x.eg_cycle[BEATS-1] :
          x.jet_cycle[BEATS-1];
      if (objects.valid) begin
        if (objects.tag !== x.tag) begin
          errors++;
          $display("error: %s: objects tag %h, expected %h", x.name, objects.tag, x.tag);
        end
        for (int unsigned k = 0; k < eg_objects; k++) begin
          if (objects.eg[k] !== x.eg_expected[k]) begin
            errors++;
            $display("error: %s: e/gamma %0d is %h, expected %h", x.name, k, objects.eg[k],
                     x.eg_expected[k]);
          end
          eg_seen += 32'(x.eg_expected[k].valid);
        end
        for (int unsigned k = 0; k < jet_objects; k++) begin
          if (objects.jet[k] !== x.jet_expected[k]) begin
            errors++;
            $display("error: %s: jet %0d is %h, expected %h", x.name, k, objects.jet[k],
                     x.jet_expected[k]);
          end
          jets_seen += 32'(x.jet_expected[k].valid);
        end
        if (objects.pileup !== x.pileup_expected) begin
          errors++;
          $display("error: %s: pile-up %h, expected %h", x.name, objects.pileup,
                   x.pileup_expected);
        end
        pileup_seen += 32'(x.pileup_expected != '0);
        for (int unsigned k = 0; k < jet_objects; k++) begin
          jets_dropped += 32'(x.jet_dropped[k]);
        end
        if (cycle - finish != OBJECTS_LATENCY) begin
          errors++;
          $display("error: %s: objects %0d cycles after the last beat, not %0d", x.name,
                   cycle - finish, OBJECTS_LATENCY);
        end
        // the last beats are due by t + 40 and the objects by t + 49
        if (cycle > finish + OBJECTS_OFFSET - LAST_BEAT_OFFSET) begin
          errors++;
          $display("error: %s: objects %0d cycles after the last beat", x.name, cycle - finish);
        end
        if (latency < 0) begin
          latency = int'(cycle - finish);
        end else if (int'(cycle - finish) != latency) begin
          errors++;
          $display("error: %s: objects %0d cycles after the last beat, earlier %0d", x.name,
                   cycle - finish, latency);
        end
        crossings_checked++;
        void'(pending.pop_front());
      end else if (cycle > finish + OBJECTS_OFFSET - LAST_BEAT_OFFSET) begin
        errors++;
        $display("error: %s: no objects %0d cycles after the last beat", x.name, cycle - finish);
        void'(pending.pop_front());
      end
    end else if (!rst && objects.valid) begin
      errors++;
      $display("error: objects beat with no crossing in flight at cycle %0d", cycle);
    end
  end

  // random candidates
  function automatic crossing_c random_crossing(string name, int unsigned eg_share,
                                                int unsigned jet_share, int unsigned eg_top,
                                                int unsigned jet_top);
    crossing_c x;
    x = blank(name);
    for (int unsigned c = 0; c < beats; c++) begin
      for (int unsigned r = 0; r < rows; r++) begin
        if (pick(99) < eg_share) add_eg(x, c, r, pick(eg_top), pick(7) == 0);
        if (pick(99) < jet_share) add_jet(x, c, r, pick(jet_top), pick(7) == 0);
      end
    end
    return x;
  endfunction

  // exactly the given numbers of candidates, at random positions
  function automatic crossing_c counted_crossing(string name, int unsigned eg_count,
                                                 int unsigned jet_count);
    crossing_c x;
    int unsigned c, r;
    x = blank(name);
    for (int unsigned k = 0; k < eg_count && k < beats * rows; k++) begin
      do begin
        c = pick(beats - 1);
        r = pick(rows - 1);
      end while (x.code[c][r] >= 1 && x.code[c][r] <= 6);
      add_eg(x, c, r, pick(3000));
    end
    for (int unsigned k = 0; k < jet_count && k < beats * rows; k++) begin
      do begin
        c = pick(beats - 1);
        r = pick(rows - 1);
      end while (x.is_jet[c][r]);
      add_jet(x, c, r, pick(300000));
    end
    return x;
  endfunction

  task automatic directed();
    crossing_c x;

    // all equal keys: the order is the index order
    x = blank("all equal keys");
    for (int unsigned c = 0; c < beats; c++) begin
      for (int unsigned r = 0; r < rows; r++) begin
        add_eg(x, c, r, 777);
        add_jet(x, c, r, 4242);
      end
    end
    queue(x);

    x = blank("equal keys in alternate columns");
    for (int unsigned c = 0; c < beats; c++) begin
      for (int unsigned r = 0; r < rows; r++) begin
        add_eg(x, c, r, 100 + (r + c) % 2);
        add_jet(x, c, r, 5000 + (r * 3 + c) % 3);
      end
    end
    queue(x);

    // fewer candidates than objects, none included
    queue(counted_crossing("no candidates", 0, 0));
    queue(counted_crossing("one candidate", 1, 1));
    queue(counted_crossing("few candidates", 5, 3));
    queue(counted_crossing("one short", EG_OBJECTS - 1, JET_OBJECTS - 1));
    queue(counted_crossing("exactly full", EG_OBJECTS, JET_OBJECTS));
    queue(counted_crossing("one over", EG_OBJECTS + 1, JET_OBJECTS + 1));
    queue(counted_crossing("no e/gamma", 0, 20));
    queue(counted_crossing("no jets", 20, 0));

    // saturated keys
    x = blank("saturated keys");
    for (int unsigned c = 0; c < beats; c++) begin
      for (int unsigned r = 0; r < rows; r++) begin
        case (pick(
            3
        ))
          0: add_eg(x, c, r, 16380, 1);
          1: add_eg(x, c, r, MAX_CLUSTER_ET, 1);
          2: add_eg(x, c, r, 16380 - pick(2));
          default: ;
        endcase
        case (pick(
            3
        ))
          0: add_jet(x, c, r, MAX_JET_ET, 1);
          1: add_jet(x, c, r, MAX_JET_ET - 1, 1);
          2: add_jet(x, c, r, MAX_JET_ET - pick(4));
          default: ;
        endcase
      end
    end
    queue(x);

    // one candidate at every group position and every column
    for (int unsigned c = 0; c < beats; c++) begin
      for (int unsigned r = 0; r < rows; r++) begin
        x = blank($sformatf("single candidate at row %0d column %0d", r, c));
        add_eg(x, c, r, 1 + pick(MAX_CLUSTER_ET - 1));
        add_jet(x, c, (r + 3) % rows, 1 + pick(MAX_JET_ET - 1));
        queue(x);
      end
    end

    // the winners come from every group position of every column
    x = blank("rank crosses every position");
    for (int unsigned c = 0; c < beats; c++) begin
      for (int unsigned r = 0; r < rows; r++) begin
        add_eg(x, c, r, 1000 + 8 * ((r * 5 + c * 3) % 64));
        add_jet(x, c, r, 1000 + 8 * ((r * 3 + c * 5) % 64));
      end
    end
    queue(x);

    x = blank("keys one apart");
    for (int unsigned c = 0; c < beats; c++) begin
      for (int unsigned r = 0; r < rows; r++) begin
        add_eg(x, c, r, 2000 + ((r * 7 + c) % 16));
        add_jet(x, c, r, 70000 + ((r + c * 7) % 16));
      end
    end
    queue(x);
    drain();
  endtask

  // eight jets, W from top down in steps, at scattered positions
  function automatic crossing_c ladder(string name, int unsigned top, int unsigned step,
                                       int unsigned count, pileup_t estimate);
    crossing_c x;
    int unsigned c, r;
    x = blank(name);
    for (int unsigned k = 0; k < count && k < beats * rows; k++) begin
      do begin
        c = pick(beats - 1);
        r = pick(rows - 1);
      end while (x.is_jet[c][r]);
      add_jet(x, c, r, top - step * k, pick(3) == 0, pick(1) == 1);
    end
    x.estimate = estimate;
    return x;
  endfunction

  function automatic pileup_t estimate_of(int unsigned value, int unsigned count, bit fallback);
    pileup_t estimate;
    estimate.pileup = PILEUP_W'(value);
    estimate.quiet_count = QUIET_COUNT_W'(count);
    estimate.fallback = fallback;
    return estimate;
  endfunction

  task automatic pileup_directed();
    crossing_c x;

    // P of 0 with quiet super-towers: only a jet of W 0 goes
    x = ladder("pile-up 0", 35, 5, 8, estimate_of(0, 30, 0));
    queue(x);
    x = ladder("pile-up 0, fallback", 7, 1, 8, estimate_of(0, 0, 1));
    queue(x);

    // P above every W, equal to one W, one below the last
    queue(ladder("pile-up above every jet", 3000, 100, 12, estimate_of(3001, 144, 0)));
    queue(ladder("pile-up at the top jet", 3000, 100, 12, estimate_of(3000, 12, 0)));
    queue(ladder("pile-up at the fourth jet", 3000, 100, 12, estimate_of(2700, 200, 1)));
    queue(ladder("pile-up at the last jet", 3000, 100, 12, estimate_of(2300, 1, 0)));
    queue(ladder("pile-up one below the last jet", 3000, 100, 12, estimate_of(2299, 255, 0)));
    queue(ladder("pile-up at the largest value", MAX_JET_ET, 60000, 8,
                 estimate_of(MAX_PILEUP, 9, 1)));

    // plateaus: equal W stay ordered by position after the subtraction
    queue(ladder("plateau", 5000, 0, 20, estimate_of(1234, 40, 0)));
    x = blank("two plateaus");
    for (int unsigned c = 0; c < beats; c++) begin
      for (int unsigned r = 0; r < rows; r++) begin
        add_jet(x, c, r, (r + c) % 2 == 0 ? 900 : 800, 0, pick(1) == 1);
      end
    end
    x.estimate = estimate_of(800, 3, 0);
    queue(x);

    // the excluded flag through the sort, with subtraction disabled and enabled
    x = random_crossing("excluded flags, subtraction disabled", 20, 60, 4000, 4000);
    queue(x);
    x = random_crossing("excluded flags, subtraction enabled", 20, 60, 4000, 4000);
    x.estimate = estimate_of(1500, 77, 0);
    queue(x);
    drain();

    // estimates at the chip's offset and crossings at the chip's pace
    for (int unsigned k = 0; k < 20; k++) begin
      x = random_crossing("pile-up at the chip's pace", 20, 40, 4000, 30000);
      x.estimate = random_estimate(k % 2 == 0 ? 30000 : 3000);
      queue(x, CHIP_PACE, -3);
    end
    drain();

    // closer than in the chip: every crossing at full rate, estimates anywhere the hold allows
    for (int unsigned k = 0; k < 30; k++) begin
      x = random_crossing("pile-up at full rate", 20, 40, 4000, 30000);
      x.estimate = random_estimate(k % 3 == 0 ? 0 : 30000);
      queue(x, FULL_RATE, k % 2 == 0 ? 0 : int'(pick(4)) - 2);
    end
    drain();

    // no estimate, and an estimate one cycle too late: no subtraction
    x = ladder("no estimate", 3000, 100, 10, estimate_of(2500, 10, 0));
    x.estimate_when = ESTIMATE_NONE;
    queue(x);
    drain();
    x = ladder("estimate at the pair", 3000, 100, 10, estimate_of(2500, 10, 0));
    x.estimate_when = ESTIMATE_LATE;
    queue(x);
    drain();
    for (int unsigned k = 0; k < 4; k++) begin
      queue(ladder("after a late estimate", 3000, 100, 10, estimate_of(2550 + k, 10 + k, 0)));
    end
    drain();

    // An estimate under another slot index of the same parity is held at the pair and not
    // used. The checker flags it, so assertions are off for this crossing (in both builds,
    // because the simulator turns them off everywhere).
    if (foreign_case) begin
      $assertoff;
      x = ladder("estimate of another slot index", 3000, 100, 10, estimate_of(2500, 10, 0));
      x.estimate_when = ESTIMATE_FOREIGN;
      queue(x);
      drain();
      for (int unsigned k = 0; k < 2; k++) begin
        queue(ladder("after a foreign estimate", 3000, 100, 10, estimate_of(2600 + k, 5, 1)));
      end
      run_queued();
      $asserton;
      while (pending.size() != 0) @(negedge clk);
    end
  endtask

  // reset while both streams are in flight
  task automatic reset_case(int unsigned beats_before);
    crossing_c list[$];
    for (int unsigned k = 0; k < 3; k++) begin
      queue(random_crossing("before reset", 50, 50, 4000, 100000));
    end
    list = queued;
    queued.delete();
    fork
      drive_region(list);
      drive_jet(list);
      drive_pileup(list);
      begin
        while (cycle < list[2].eg_cycle[0] + beats_before) @(negedge clk);
        rst = 1'b1;
      end
    join_any
    disable fork;
    rst = 1'b1;
    pending.delete();
    region.valid = 1'b0;
    jet.valid = 1'b0;
    pileup.valid = 1'b0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
    eg_next  = cycle + 1 + pick(4);
    jet_next = eg_next;
    eg_last  = 0;
    jet_last = 0;
    estimate_last = 0;
    pair_last = '{0, 0};
    for (int unsigned k = 0; k < 3; k++) begin
      queue(random_crossing("after reset", 50, 50, 4000, 100000));
    end
    drain();
  endtask

`ifdef ACTIVITY_COUNT
  // entry, list, object and tag flip-flops with their load enable high, full build only
  localparam int unsigned TAG_W = $bits(tag_t);
  localparam int unsigned EG_ENTRY_W = 2 + CLUSTER_ET_W + REGION_INDEX_W + REGION_CODE_W;
  localparam int unsigned JET_ENTRY_W = 3 + WINDOW_ET_W + JET_INDEX_W;
  localparam int unsigned PILEUP_HELD_W = SLOT_INDEX_W + $bits(pileup_t);

  logic            activity_on = 1'b0;
  longint unsigned activity_sum = 0;
  int unsigned     activity_cycles = 0;

  `define LIST_LOADS(list, width) ( \
      ($countones(dut.list.g_sort[0].load) + $countones(dut.list.g_sort[1].load) + \
       $countones(dut.list.g_sort[2].load) + $countones(dut.list.run_load) + \
       $countones(dut.list.running_load) + $countones(dut.list.partial_load) + \
       $countones(dut.list.out_load)) * (width) + TAG_W * ( \
       32'(dut.list.sort_valid[0] && dut.list.sort_column[0] == BEATS - 1) + \
       32'(dut.list.sort_valid[1] && dut.list.sort_column[1] == BEATS - 1) + \
       32'(dut.list.sort_valid[2] && dut.list.sort_column[2] == BEATS - 1) + \
       32'(dut.list.sort_valid[3] && dut.list.sort_column[3] == BEATS - 1) + \
       32'(dut.list.run_valid && dut.list.run_last) + 32'(dut.list.final_valid) + \
       32'(dut.list.result_load)))

  if (REGION_ROWS == 8) begin : g_activity
    always @(posedge clk) begin
      if (activity_on) begin
        activity_sum += 64'(`LIST_LOADS(u_eg_list, EG_ENTRY_W) + `LIST_LOADS(u_jet_list, JET_ENTRY_W) +
            TAG_W * 32'(dut.pair) + $countones(dut.eg_load) * $bits(eg_object_t) +
            $countones(dut.jet_load) * $bits(jet_object_t) +
            PILEUP_HELD_W * 32'(dut.arrival_live) + $bits(pileup_t) * 32'(dut.pileup_load));
        activity_cycles++;
      end
    end
  end
`endif

  initial begin
    done = 1'b0;
    errors = 0;
    rst = 1'b1;
    region.valid = 1'b0;
    jet.valid = 1'b0;
    pileup.valid = 1'b0;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);
    eg_next  = cycle + 2;
    jet_next = eg_next;

`ifdef ACTIVITY_COUNT
    // about 5% of the regions and jet positions hold a candidate, at the chip's pace
    activity_on = 1'b1;
    for (int unsigned k = 0; k < 200; k++) begin
      queue(random_crossing("low occupancy", 5, 5, 4000, 100000), CHIP_PACE, -3);
    end
    drain();
    activity_on = 1'b0;
    if (activity_cycles != 0) begin
      $display("activity: %0d cycles, %0.1f flip-flops loaded per cycle", activity_cycles,
               real'(activity_sum) / real'(activity_cycles));
    end
`else
    directed();

    // random keys at the chip's pace, at full rate aligned and skewed, and scattered
    for (int unsigned k = 0; k < RANDOM_CROSSINGS; k++) begin
      pace_e pace;
      int skew;
      crossing_c x;
      int unsigned jet_top;
      case (k / 50 % 4)
        0: pace = CHIP_PACE;
        1: pace = FULL_RATE;
        2: pace = FULL_RATE;
        default: pace = SCATTERED;
      endcase
      skew = pace == CHIP_PACE ? -3 : 0;
      if (k / 50 % 4 == 2) skew = int'(pick(2 * (BEATS - 1))) - int'(BEATS - 1);
      case (k % 3)
        0: begin
          x = random_crossing("random keys", 70, 50, MAX_CLUSTER_ET, MAX_JET_ET);
          jet_top = MAX_PILEUP;
        end
        1: begin
          x = random_crossing("random small keys", 80, 80, 15, 15);
          jet_top = 20;
        end
        default: begin
          x = random_crossing("random sparse", 10, 10, 5000, 300000);
          jet_top = MAX_PILEUP;
        end
      endcase
      // a quarter of the crossings run with subtraction disabled
      if (k % 4 != 1) x.estimate = random_estimate(jet_top);
      queue(x, pace, skew);
      if (k % 50 == 49) drain();
    end
    drain();

    pileup_directed();

    reset_case(0);
    reset_case(BEATS / 2);
    reset_case(BEATS + 2);
    repeat (20) @(negedge clk);

`endif

    if (crossings_checked == 0 || eg_seen == 0 || jets_seen == 0) begin
      errors++;
      $display("error: no crossing checked");
    end
    $display(
        "obj_sort %0d rows: %0d crossings, %0d e/gamma objects, %0d jets, objects %0d cycles after the last beat",
        REGION_ROWS, crossings_checked, eg_seen, jets_seen, latency);
    $display("obj_sort %0d rows: %0d crossings with pile-up subtracted, %0d jets dropped",
             REGION_ROWS, pileup_seen, jets_dropped);
`ifndef ACTIVITY_COUNT
    if (pileup_seen == 0 || jets_dropped == 0) begin
      errors++;
      $display("error: no crossing with pile-up subtracted or no jet dropped");
    end
`endif
    done = 1'b1;
  end

endmodule
