interface il_reg_if;
  import il_pkg::*;

  logic                      request;
  logic                      write;
  logic [APB_ADDR_W-1:0]     address;
  logic [APB_DATA_W-1:0]     write_data;
  logic [APB_DATA_W/8-1:0]   strobe;
  logic                      ready;
  logic [APB_DATA_W-1:0]     read_data;
  logic                      error;
  // interrupt causes raised by the target, one cycle each
  logic [IRQ_W-1:0]          irq_event;

  modport host(
      output request,
      output write,
      output address,
      output write_data,
      output strobe,
      input  ready,
      input  read_data,
      input  error,
      input  irq_event
  );

  modport target(
      input  request,
      input  write,
      input  address,
      input  write_data,
      input  strobe,
      output ready,
      output read_data,
      output error,
      output irq_event
  );
endinterface
