module il_ctl_apb
  import il_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic          [  APB_ADDR_W-1:0] paddr,
    input  logic          [  APB_DATA_W-1:0] pwdata,
    input  logic          [APB_DATA_W/8-1:0] pstrb,
    output logic                             pready,
    output logic          [  APB_DATA_W-1:0] prdata,
    output logic                             pslverr,
    input  logic          [  APB_DATA_W-1:0] local_read_data,
    input  logic                             local_error,
    input  logic                             local_refused,
    output logic                             write_enable,
    output logic                             refuse,
           il_reg_if.host                    mon_bus,
           il_reg_if.host                    readout_bus
);

  logic                  mon_range;
  logic                  readout_range;
  logic                  local_decode;
  logic                  mon_done;
  logic                  readout_done;
  logic                  ready_q;
  logic [APB_DATA_W-1:0] read_data_q;
  logic                  error_q;
  logic                  write_allowed_q;
  logic                  refused_q;
  logic                  complete;
  logic                  answer_load;

  assign mon_range = paddr >= REG_MON_BASE && paddr <= REG_MON_LIMIT;
  assign readout_range = paddr >= REG_RO_BASE && paddr <= REG_RO_LIMIT;

  // Local registers are decoded in the setup phase and answer in the first
  // access cycle. An access phase that finds no decoded access, as after a
  // reset in mid-access, is decoded then and answers one cycle later.
  assign local_decode = psel && !ready_q && !mon_range && !readout_range;

  // register targets
  assign mon_bus.request = psel && penable && !ready_q && mon_range && !rst;
  assign mon_bus.write = pwrite;
  assign mon_bus.address = paddr;
  assign mon_bus.write_data = pwdata;
  assign mon_bus.strobe = pstrb;
  assign mon_done = mon_bus.request && mon_bus.ready;

  assign readout_bus.request = psel && penable && !ready_q && readout_range && !rst;
  assign readout_bus.write = pwrite;
  assign readout_bus.address = paddr;
  assign readout_bus.write_data = pwdata;
  assign readout_bus.strobe = pstrb;
  assign readout_done = readout_bus.request && readout_bus.ready;

  // the answer registers are nonzero only while ready_q is set, so they load
  // only on a decode or to clear an answer, and their clock can be gated
  assign answer_load = local_decode || mon_done || readout_done || ready_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      ready_q <= 1'b0;
      read_data_q <= '0;
      error_q <= 1'b0;
      write_allowed_q <= 1'b0;
      refused_q <= 1'b0;
    end else if (answer_load) begin
      ready_q <= local_decode || mon_done || readout_done;
      read_data_q <= '0;
      error_q <= 1'b0;
      write_allowed_q <= 1'b0;
      refused_q <= 1'b0;
      if (local_decode) begin
        error_q <= local_error;
        write_allowed_q <= pwrite && !local_error;
        refused_q <= local_refused;
        if (!pwrite && !local_error) begin
          read_data_q <= local_read_data;
        end
      end else if (mon_done) begin
        error_q <= mon_bus.error;
        if (!pwrite && !mon_bus.error) begin
          read_data_q <= mon_bus.read_data;
        end
      end else if (readout_done) begin
        error_q <= readout_bus.error;
        if (!pwrite && !readout_bus.error) begin
          read_data_q <= readout_bus.read_data;
        end
      end
    end
  end

  // Only pready is masked in a reset cycle, so that no access completes while
  // the registers are being reset. Read data and error come straight from
  // their registers to keep the reset net off those output paths.
  assign pready = ready_q && !rst;
  assign prdata = read_data_q;
  assign pslverr = error_q;

  assign complete = psel && penable && pready;
  assign write_enable = complete && write_allowed_q;
  assign refuse = complete && refused_q;

endmodule
