// AXI4 read address and read data channels of the manager port (AMBA AXI4 names).
interface amp_axi_rd_if #(
    parameter int unsigned AddrW = 48,
    parameter int unsigned DataW = 256,
    parameter int unsigned IdW   = 6
) (
    input logic clk_i,
    input logic rst_ni
);
  logic [  IdW-1:0] arid;
  logic [AddrW-1:0] araddr;
  logic [      7:0] arlen;
  logic [      2:0] arsize;
  logic [      1:0] arburst;
  logic [      3:0] arcache;
  logic [      2:0] arprot;
  logic             arvalid;
  logic             arready;

  logic [  IdW-1:0] rid;
  logic [DataW-1:0] rdata;
  logic [      1:0] rresp;
  logic             rlast;
  logic             rvalid;
  logic             rready;

  modport manager(
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arcache,
      output arprot,
      output arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      output rready
  );

  modport subordinate(
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arcache,
      input arprot,
      input arvalid,
      output arready,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      output rvalid,
      input rready
  );

  modport monitor(
      input clk_i,
      input rst_ni,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arcache,
      input arprot,
      input arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      input rready
  );
endinterface
