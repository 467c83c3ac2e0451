// amp_gather_pkg: definitions of the source-gather translators (doc/units/gather.rst): the job
// information a translator loads, the gather-list entry as the translator keeps it, and the
// order record of each downstream range or error marker.
package amp_gather_pkg;

  localparam int unsigned AddrW = amp_cfg_pkg::AxiAddrW;
  localparam int unsigned EntryLenW = 32;
  localparam int unsigned EntryCountW = 16;
  // Logical offsets and element bounds: offsets below 2**32, element ends below 2**33.
  localparam int unsigned PosW = 33;

  // Job information loaded by a translator when its requester takes a job or segment.
  typedef struct packed {
    logic                   gather;       // the job's source is a gather list
    logic                   pass_record;  // the job's first ranges are its context record
    logic [AddrW-1:0]       list_addr;    // descriptor src_addr: the list, and the logical base
    logic [EntryCountW-1:0] count;        // gather_count
  } amp_gather_cfg_t;

  // One gather-list entry as kept in the entry buffer (the reserved word is not kept).
  typedef struct packed {
    logic                 addr_bad;  // address bits 63..48 not zero
    logic [AddrW-1:0]     addr;
    logic [EntryLenW-1:0] len;
  } amp_gather_entry_t;

  // Kind of an order record.
  typedef enum logic [1:0] {
    OrdList = 2'd0,  // a list read: its beats go to the entry buffer
    OrdData = 2'd1,  // a data piece: its beats go to the re-packer
    OrdErr  = 2'd2   // an error marker: one error beat, no downstream read
  } amp_gather_ord_e;

  typedef struct packed {
    amp_gather_ord_e kind;
    logic            last;  // data: last piece of its requester range
    logic [1:0]      err;   // error marker: the response code it reports
    logic            gen;   // list: walk generation that issued it
  } amp_gather_ord_t;

endpackage
