module il_out_fmt_chk
  import il_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic obj_valid,
    input logic obj_sof
);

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

endmodule

bind il_out_fmt il_out_fmt_chk u_il_out_fmt_chk (
    .clk      (clk),
    .rst      (rst),
    .obj_valid(obj_valid),
    .obj_sof  (obj_sof)
);
