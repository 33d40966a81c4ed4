module il_eg_find_plane
  import il_pkg::*;
#(
    parameter int unsigned CORE = FULL_CORE,
    localparam int unsigned SLOTS = COLUMNS_PER_WORD,
    localparam int unsigned WINDOW_COLS = 2 * COLUMNS_PER_WORD,
    localparam int unsigned WINDOW_ROWS = CORE + 4,
    localparam int unsigned TEMPLATE_ROWS = CORE + 1,
    localparam int unsigned COLUMNS = SLOTS + 1
) (
    input  logic                                                 clk,
    input  logic                                                 rst,
    input  logic                                                 advance,
    input  logic [WINDOW_COLS-1:0][WINDOW_ROWS-1:0][CLASS_W-1:0] class_code,
    input  logic [    CLASS_W-1:0]                               threshold,
    input  logic                                                 enable,
    input  logic [      SLOTS-1:0]                               load_slot,
    input  logic [      SLOTS-1:0]                               active_slot,
    output logic [    COLUMNS-1:0][         CORE:1]              assign_b1,
    output logic [    COLUMNS-1:0][       CORE-1:0]              assign_c1
);

  logic [WINDOW_COLS-1:0][WINDOW_ROWS-1:0] quiet;
  logic [WINDOW_COLS-2:1][WINDOW_ROWS-2:1] electron;

  logic [SLOTS-1:0][TEMPLATE_ROWS-1:0] fire;
  logic [SLOTS-1:0][TEMPLATE_ROWS-1:0] electron_b1;
  logic [SLOTS-1:0][CORE:1] next_b1;
  logic [SLOTS-1:0][CORE-1:0] next_c1;
  logic [SLOTS-1:0] next_live;

  logic [SLOTS-1:0][CORE:1] slot_b1;
  logic [SLOTS-1:0][CORE-1:0] slot_c1;
  logic [SLOTS-1:0] slot_live;
  logic [CORE:1] carry_b1;
  logic [CORE-1:0] carry_c1;
  logic carry_live;

  // q and e decode, e only where a template can have its inner 2x2
  always_comb begin
    for (int col = 0; col < WINDOW_COLS; col++) begin
      for (int row = 0; row < WINDOW_ROWS; row++) begin
        quiet[col][row] = class_code[col][row] < threshold;
      end
    end
    for (int col = 1; col < WINDOW_COLS - 1; col++) begin
      for (int row = 1; row < WINDOW_ROWS - 1; row++) begin
        electron[col][row] = class_code[col][row] == threshold;
      end
    end
  end

  // each slot evaluates a whole template column, one template row per bit
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [3:0][3:0][TEMPLATE_ROWS-1:0] template_quiet;
    logic [1:0][1:0][TEMPLATE_ROWS-1:0] template_electron;

    always_comb begin
      for (int a = 0; a < 4; a++) begin
        for (int b = 0; b < 4; b++) begin
          template_quiet[a][b] = quiet[slot+b][a+:TEMPLATE_ROWS];
        end
      end
      for (int a = 0; a < 2; a++) begin
        for (int b = 0; b < 2; b++) begin
          template_electron[a][b] = electron[slot+1+b][1+a+:TEMPLATE_ROWS];
        end
      end
    end

    il_eg_find_template #(
        .WIDTH(TEMPLATE_ROWS)
    ) u_template (
        .quiet      (template_quiet),
        .electron   (template_electron),
        .fire       (fire[slot]),
        .electron_b1(electron_b1[slot])
    );

    // b1 of the top template row and c1 of the bottom one lie in the halo
    assign next_b1[slot] = fire[slot][CORE:1] & electron_b1[slot][CORE:1];
    assign next_c1[slot] = fire[slot][CORE-1:0] & ~electron_b1[slot][CORE-1:0];
    assign next_live[slot] = load_slot[slot] & active_slot[slot] & enable &
        (|{next_b1[slot], next_c1[slot]});
  end

  // results, held while the plane is off, the columns are quiet or nothing fires
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_live  <= '0;
      carry_live <= 1'b0;
    end else if (advance) begin
      slot_live  <= next_live;
      carry_live <= slot_live[SLOTS-1];
    end
  end

  // held assignments are reset so that no start-up X reaches the template priority
  always_ff @(posedge clk) begin
    if (rst) begin
      slot_b1  <= '0;
      slot_c1  <= '0;
      carry_b1 <= '0;
      carry_c1 <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (advance && next_live[slot]) begin
          slot_b1[slot] <= next_b1[slot];
          slot_c1[slot] <= next_c1[slot];
        end
      end
      if (advance && slot_live[SLOTS-1]) begin
        carry_b1 <= slot_b1[SLOTS-1];
        carry_c1 <= slot_c1[SLOTS-1];
      end
    end
  end

  // column 0 is the last slot of the previous group
  always_comb begin
    assign_b1[0] = carry_live ? carry_b1 : '0;
    assign_c1[0] = carry_live ? carry_c1 : '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      assign_b1[slot+1] = slot_live[slot] ? slot_b1[slot] : '0;
      assign_c1[slot+1] = slot_live[slot] ? slot_c1[slot] : '0;
    end
  end

endmodule
