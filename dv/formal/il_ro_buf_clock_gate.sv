// Proof stand-in for il_clock_gate. The RAM wrappers and the gated register
// banks of il_mon act only with their enable high, so an ungated clock gives
// the same state and keeps the proof free of derived clocks.
module il_clock_gate (
    input  logic clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic enable,
    input  logic test_enable,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic gated_clk
);

  assign gated_clk = clk;

endmodule
