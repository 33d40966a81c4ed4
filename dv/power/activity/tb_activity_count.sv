`ifdef IL_ACTIVITY
module tb_activity_count #(
    parameter string NAME = "unit"
) (
    input logic        clk,
    input logic        rst,
    input int unsigned loaded
);

  longint unsigned cycles = 0;
  longint unsigned total = 0;

  always_ff @(posedge clk) begin
    if (!rst) begin
      cycles <= cycles + 1;
      total  <= total + longint'(loaded);
    end
  end

  final begin
    $display("ACTIVITY %s %0d flip-flop loads in %0d cycles, %0.1f per cycle", NAME, total, cycles,
             cycles == 0 ? 0.0 : real'(total) / real'(cycles));
  end

endmodule
`endif
