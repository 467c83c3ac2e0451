// AXI4 write address, write data and write response channels of the manager port (AMBA AXI4
// names).
interface amp_axi_wr_if #(
    parameter int unsigned AddrW = 48,
    parameter int unsigned DataW = 256,
    parameter int unsigned IdW   = 6
) (
    input logic clk_i,
    input logic rst_ni
);
  logic [    IdW-1:0] awid;
  logic [  AddrW-1:0] awaddr;
  logic [        7:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic [        3:0] awcache;
  logic [        2:0] awprot;
  logic               awvalid;
  logic               awready;

  logic [  DataW-1:0] wdata;
  logic [DataW/8-1:0] wstrb;
  logic               wlast;
  logic               wvalid;
  logic               wready;

  logic [    IdW-1:0] bid;
  logic [        1:0] bresp;
  logic               bvalid;
  logic               bready;

  modport manager(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awcache,
      output awprot,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready
  );

  modport subordinate(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awcache,
      input awprot,
      input awvalid,
      output awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      output wready,
      output bid,
      output bresp,
      output bvalid,
      input bready
  );

  modport monitor(
      input clk_i,
      input rst_ni,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awcache,
      input awprot,
      input awvalid,
      input awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      input bready
  );
endinterface
