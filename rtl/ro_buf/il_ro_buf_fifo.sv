module il_ro_buf_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 2)
) (
    input  logic               clk,
    input  logic               rst,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic               valid,
    output logic [  WIDTH-1:0] data,
    output logic [COUNT_W-1:0] count,
    output logic               full
);

  localparam logic [COUNT_W-1:0] LIMIT = COUNT_W'(DEPTH);

  logic [ ADDR_W-1:0] write_pointer;
  logic [ ADDR_W-1:0] read_pointer;
  logic [COUNT_W-1:0] stored;
  logic               load;
  logic               update;
  logic [ ADDR_W-1:0] write_pointer_next;
  logic [ ADDR_W-1:0] read_pointer_next;

  // the output word is the read data of the array, which holds until the next read
  assign load  = stored != '0 && (!valid || pop);
  assign full  = stored == LIMIT;
  assign count = stored + COUNT_W'(valid);

  // The output word is read behind valid into comparators and the pipeline
  // address, so it is reset.
  il_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .RESET_READ(1'b1)
  ) u_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (push),
      .write_address(write_pointer),
      .write_data   (push_data),
      .read_enable  (load),
      .read_address (read_pointer),
      .read_data    (data)
  );

  // Pointers, count and valid share one enable, so that the idle queue is
  // clock gated. Their next values hold without a mux back from the register,
  // because synthesis would split such a register off into a group of its own.
  assign update = push || load || pop;
  assign write_pointer_next = (push && write_pointer == ADDR_W'(DEPTH - 1)) ? '0
      : write_pointer + ADDR_W'(push);
  assign read_pointer_next = (load && read_pointer == ADDR_W'(DEPTH - 1)) ? '0
      : read_pointer + ADDR_W'(load);

  always_ff @(posedge clk) begin
    if (rst) begin
      write_pointer <= '0;
      read_pointer <= '0;
      stored <= '0;
      valid <= 1'b0;
    end else if (update) begin
      write_pointer <= write_pointer_next;
      read_pointer <= read_pointer_next;
      stored <= stored + COUNT_W'(push) - COUNT_W'(load);
      valid <= load || (valid && !pop);
    end
  end

endmodule
