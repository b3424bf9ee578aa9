// Internal register bus, one window per unit

interface afa_reg_if;
  import afa_pkg::*;

  // A request is held until ack, a unit answers in any number of cycles
  logic                  req;
  logic                  write;
  logic [REG_ADDR_W-1:0] addr;  // 32-bit word address inside the window
  logic [REG_DATA_W-1:0] wdata;
  logic                  ack;
  logic [REG_DATA_W-1:0] rdata;

  modport host(output req, output write, output addr, output wdata, input ack, input rdata);
  modport unit(input req, input write, input addr, input wdata, output ack, output rdata);
endinterface
