module il_ro_buf_cover_guide
  import il_pkg::*;
(
    input logic              clk,
    input logic              rst,
    input logic              slot_start,
    input tag_t              tag,
    input logic              accept,
    input cfg_t        [1:0] bank
);

  // These assumptions only narrow the RECORDS environment, so a cover reached
  // with them is reached without them. They steer the solver to the first
  // event with records: crossings in slots 0 to 3, one accept of W = 1 at the
  // slot start of slot 4, which carries no crossing so that the window row is
  // not rewritten.
  logic [2:0] slots;

  always_ff @(posedge clk) begin
    if (rst) begin
      slots <= '0;
    end else if (slot_start && slots != 3'd7) begin
      slots <= slots + 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      assume (accept == (slot_start && slots == 3'd4));
      if (slot_start) begin
        assume (tag.valid == (slots < 3'd4));
      end
    end
    for (int epoch = 0; epoch < 2; epoch++) begin
      assume (bank[epoch].readout_window == WINDOW_W'(1));
    end
  end

endmodule
