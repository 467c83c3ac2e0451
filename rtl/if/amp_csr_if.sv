// Register bus in the core clock domain, from the register block to one unit's registers.
//
// The register block holds req_valid with a stable req until the unit answers with a one-cycle
// rsp_valid; one access is outstanding at a time. A unit answers every address that the
// register block routes to it, with rsp.error set for an address it does not implement.
interface amp_csr_if (
    input logic clk_i,
    input logic rst_ni
);
  logic                  req_valid;
  amp_pkg::amp_csr_req_t req;
  logic                  rsp_valid;
  amp_pkg::amp_csr_rsp_t rsp;

  modport host(output req_valid, output req, input rsp_valid, input rsp);

  modport unit(input req_valid, input req, output rsp_valid, output rsp);

  modport monitor(
      input clk_i,
      input rst_ni,
      input req_valid,
      input req,
      input rsp_valid,
      input rsp
  );
endinterface
