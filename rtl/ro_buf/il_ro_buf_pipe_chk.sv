module il_ro_buf_pipe_chk #(
    parameter int unsigned CODE_WORDS  = 4,
    parameter int unsigned CODE_WORD_W = 256
) (
    input logic                              clk,
    input logic                              rst,
    input logic                              write_active,
    input logic [            CODE_WORDS-1:0] write_zero,
    input logic [CODE_WORDS*CODE_WORD_W-1:0] write_codes,
    input logic                              read_valid,
    input logic [            CODE_WORDS-1:0] read_zero,
    input logic [CODE_WORDS*CODE_WORD_W-1:0] read_codes
);

  logic [CODE_WORDS-1:0] write_flag_wrong;
  logic [CODE_WORDS-1:0] read_flagged_nonzero;

  always_comb begin
    for (int word = 0; word < CODE_WORDS; word++) begin
      write_flag_wrong[word] = write_zero[word] != (write_codes[CODE_WORD_W*word+:CODE_WORD_W] == '0);
      read_flagged_nonzero[word] = read_zero[word] && read_codes[CODE_WORD_W*word+:CODE_WORD_W] != '0;
    end
  end

  // zero flags
  property flag_marks_zero_word;
    @(posedge clk) disable iff (rst) write_active |-> write_flag_wrong == '0;
  endproperty
  assert property (flag_marks_zero_word)
  else $error("zero flags %b wrong in words %b", write_zero, write_flag_wrong);

  property flagged_word_reads_zero;
    @(posedge clk) disable iff (rst) read_valid |-> read_flagged_nonzero == '0;
  endproperty
  assert property (flagged_word_reads_zero)
  else $error("flagged pipeline words %b read as nonzero", read_flagged_nonzero);

endmodule

bind il_ro_buf_pipe il_ro_buf_pipe_chk #(
    .CODE_WORDS (CODE_WORDS),
    .CODE_WORD_W(CODE_WORD_W)
) u_il_ro_buf_pipe_chk (
    .clk         (clk),
    .rst         (rst),
    .write_active(write_active),
    .write_zero  (write_zero),
    .write_codes (write_codes),
    .read_valid  (read_valid),
    .read_zero   (read_zero),
    .read_codes  (read_codes)
);
