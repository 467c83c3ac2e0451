// Debug window read port: the debug and performance unit reads one 32-bit word of a unit's
// storage (hash table, histograms, code tables, inflate history) while the block is halted
// (doc/units/debug_perf.rst, "Debug window"). One read is outstanding at a time: the requester
// raises req_valid with req_addr until req_ready; the target answers later with exactly one
// rsp_valid pulse carrying rsp_data, or rsp_err for an address past the end of its storage.
// The target serves reads only while its owner is idle or held at a boundary; it may hold
// req_ready low for as long as its own traffic needs the storage, never forever while halted.
interface amp_dbg_win_if (
    input logic clk_i,
    input logic rst_ni
);
  logic                            req_valid;
  logic                            req_ready;
  logic [amp_pkg::DbgWinAddrW-1:0] req_addr;  // 32-bit word address inside the target
  logic                            rsp_valid;
  logic                            rsp_err;  // address past the end of the target
  logic [                    31:0] rsp_data;

  modport req(
      output req_valid,
      input req_ready,
      output req_addr,
      input rsp_valid,
      input rsp_err,
      input rsp_data
  );

  modport tgt(
      input req_valid,
      output req_ready,
      input req_addr,
      output rsp_valid,
      output rsp_err,
      output rsp_data
  );

  modport monitor(
      input clk_i,
      input rst_ni,
      input req_valid,
      input req_ready,
      input req_addr,
      input rsp_valid,
      input rsp_err,
      input rsp_data
  );
endinterface
