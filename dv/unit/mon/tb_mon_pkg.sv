// the crossing class and the reference rules live in the testbench package
// verilator lint_off DECLFILENAME
package tb_mon_pkg;
  import il_pkg::*;

  localparam int unsigned FULL_REGION_ROWS = FULL_CORE / 2;
  localparam int unsigned SLOT_CYCLES = 9;
  localparam int unsigned MAX_SKEW_CODE = 8;

  // schedule of one crossing in cycles after its slot start S, which is t(N) + 1
  localparam int READ_AT = 17;
  localparam int COLUMN_AT = 19;
  localparam int SELECT_AT = 18;
  localparam int SELECT_FIRST = 17;
  localparam int SELECT_LAST = 25;
  localparam int JET_AT = 28;
  localparam int REGION_AT = 30;
  localparam int COMMIT_AT = 40;
  localparam int LAST_AT = 42;

  // one crossing as the testbench sends it to the unit
  class crossing_record;
    int number;
    int start;
    int slot;
    bit test_pulse;
    bit epoch;
    bit selfcheck;
    bit [BCID_W-1:0] bcid;
    link_status_e status[FULL_LINKS];
    bit [SKEW_W-1:0] skew[FULL_LINKS];
    bit nonzero[FULL_COLS][FULL_ROWS];
    bit [FULL_PLANES-1:0][FULL_REGION_ROWS-1:0] flag[FULL_REGION_ROWS];
    bit [FULL_REGION_ROWS-1:0] is_jet[FULL_REGION_ROWS];
    bit injected;
    bit [FULL_LINKS-1:0] select;
  endclass

  // register history, so that a value can be taken as it stood in a given cycle
  class register_history;
    int effective[$];
    bit [APB_DATA_W-1:0] value[$];
    bit [APB_DATA_W-1:0] reset_value;

    function new(bit [APB_DATA_W-1:0] initial_value);
      reset_value = initial_value;
    endfunction

    function void clear();
      effective.delete();
      value.delete();
    endfunction

    // a write completing in cycle c holds from cycle c on
    function void add(int cycle, bit [APB_DATA_W-1:0] data);
      effective.push_back(cycle);
      value.push_back(data);
    endfunction

    function bit [APB_DATA_W-1:0] at(int cycle);
      bit [APB_DATA_W-1:0] result = reset_value;
      /* verilator unroll_disable */
      foreach (effective[index]) begin
        if (effective[index] <= cycle) begin
          result = value[index];
        end
      end
      return result;
    endfunction
  endclass

  function automatic int count_bits(bit [63:0] value);
    int total = 0;
    /* verilator unroll_disable */
    for (int index = 0; index < 64; index++) begin
      total += int'(value[index]);
    end
    return total;
  endfunction

endpackage
// verilator lint_on DECLFILENAME
