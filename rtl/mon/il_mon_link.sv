module il_mon_link
  import il_pkg::*;
#(
    parameter  int unsigned LINKS   = FULL_LINKS,
    localparam int unsigned INDEX_W = 8
) (
    input  logic                                        clk,
    input  logic                                        rst,
    input  logic                                        column_valid,
    input  logic         [WORD_INDEX_W-1:0]             column_group,
    input  link_status_e [       LINKS-1:0]             column_status,
    input  logic         [       LINKS-1:0][SKEW_W-1:0] column_skew,
    input  logic                                        write,
    input  logic         [     INDEX_W-1:0]             word,
    output logic         [  APB_DATA_W-1:0]             read_data,
    output logic                                        link_error
);

  localparam int unsigned FIELD_W = 2;
  localparam logic [FIELD_W-1:0] FIELD_CRC = 2'd0;
  localparam logic [FIELD_W-1:0] FIELD_BCID = 2'd1;
  localparam logic [FIELD_W-1:0] FIELD_DOWN = 2'd2;
  localparam int unsigned STATUS_LSB = 0;
  localparam int unsigned SKEW_LSB = 8;

  logic                                                released;
  link_status_e [          LINKS-1:0]                  status;
  logic         [          LINKS-1:0][     SKEW_W-1:0] skew;
  logic         [          LINKS-1:0]                  crc_step;
  logic         [          LINKS-1:0]                  bcid_step;
  logic         [          LINKS-1:0]                  down_step;
  logic         [          LINKS-1:0]                  link_write;
  logic         [          LINKS-1:0][MON_COUNT_W-1:0] crc_count;
  logic         [          LINKS-1:0][MON_COUNT_W-1:0] bcid_count;
  logic         [          LINKS-1:0][MON_COUNT_W-1:0] down_count;
  logic         [INDEX_W-FIELD_W-1:0]                  word_link;
  logic         [        FIELD_W-1:0]                  word_field;

  // released statuses of the last crossing
  always_ff @(posedge clk) begin
    if (rst) begin
      released <= 1'b0;
      status   <= {LINKS{LINK_DOWN}};
      skew     <= {LINKS{SKEW_NONE}};
    end else begin
      released <= column_valid && column_group == '0;
      if (column_valid && column_group == '0) begin
        status <= column_status;
        skew   <= column_skew;
      end
    end
  end

  // counters
  // They step only in the cycle after a release, so they take their clock from
  // a gate of their own that opens only then, for a reset or for a write.
  logic counter_clock_enable;
  logic counter_clk;

  assign counter_clock_enable = rst || write || released;

  il_clock_gate u_counter_gate (
      .clk        (clk),
      .enable     (counter_clock_enable),
      .test_enable(1'b0),
      .gated_clk  (counter_clk)
  );

  assign word_link  = word[INDEX_W-1:FIELD_W];
  assign word_field = word[FIELD_W-1:0];

  for (genvar link = 0; link < LINKS; link++) begin : g_link
    assign crc_step[link]   = released && status[link] == LINK_CRC_ERR;
    assign bcid_step[link]  = released && status[link] == LINK_BCID_ERR;
    assign down_step[link]  = released && status[link] == LINK_DOWN;
    assign link_write[link] = write && word_link == (INDEX_W - FIELD_W)'(link);

    il_mon_counter u_crc_count (
        .clk  (counter_clk),
        .rst  (rst),
        .clear(link_write[link] && word_field == FIELD_CRC),
        .step (crc_step[link]),
        .count(crc_count[link])
    );

    il_mon_counter u_bcid_count (
        .clk  (counter_clk),
        .rst  (rst),
        .clear(link_write[link] && word_field == FIELD_BCID),
        .step (bcid_step[link]),
        .count(bcid_count[link])
    );

    il_mon_counter u_down_count (
        .clk  (counter_clk),
        .rst  (rst),
        .clear(link_write[link] && word_field == FIELD_DOWN),
        .step (down_step[link]),
        .count(down_count[link])
    );
  end

  assign link_error = |(crc_step | bcid_step);

  // register read
  always_comb begin
    read_data = '0;
    for (int link = 0; link < LINKS; link++) begin
      if (word_link == (INDEX_W - FIELD_W)'(link)) begin
        unique case (word_field)
          FIELD_CRC:  read_data = crc_count[link];
          FIELD_BCID: read_data = bcid_count[link];
          FIELD_DOWN: read_data = down_count[link];
          default: begin
            read_data[STATUS_LSB+:$bits(link_status_e)] = status[link];
            read_data[SKEW_LSB+:SKEW_W] = skew[link];
          end
        endcase
      end
    end
  end

endmodule
