// amp_gather: source-gather translator between one read requester and the read DMA
//   (doc/units/gather.rst).
// Function: for a job without the gather flag the two amp_rd_if ports are connected straight
//   through. For a gather job the requester's ranges are logical (offsets from the list's
//   address): the walker (amp_gather_walk) reads the list and cuts each range into one read
//   per element piece, the re-packer (amp_gather_pack) joins the returned pieces into the
//   beats of a contiguous source. One downstream request register takes list reads first,
//   then pieces; the order FIFO keeps one record per downstream range or error marker, in
//   issue order, for the response side. A bad list raises gather_err_o.
// Latency: pass-through 0 cycles. Gather: requester range to downstream request 5 cycles or
//   more (amp_gather_walk, plus the request register); downstream beat to rsp_valid 1 cycle.
// Handshakes: up and dn per amp_rd_if. cfg_load_i only while up.idle (the requester's earlier
//   ranges have all returned); abort passes to the DMA in the same cycle, empties the
//   translator in the next, and holds req_ready low until the DMA's idle.
module amp_gather #(
    parameter int unsigned DataW      = 256,
    parameter int unsigned EntBeats   = 8,
    parameter int unsigned ChunkBeats = 4,
    parameter int unsigned OrdDepth   = 16
) (
    // Clock and synchronous active-low reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Job information (one cycle, while idle)
    input  logic                            cfg_load_i,
    input  amp_gather_pkg::amp_gather_cfg_t cfg_i,
    // Requester side: logical ranges of a gather job
           amp_rd_if.dma                    up,
    // Read-DMA side
           amp_rd_if.requester              dn,
    // A bad list was found in this job (level until the next load)
    output logic                            gather_err_o
);

  import amp_gather_pkg::*;

  localparam int unsigned DataBytes = DataW / 8;
  localparam int unsigned BytesW = $clog2(DataBytes + 1);
  localparam int unsigned Epb = DataBytes / amp_pkg::GatherEntryBytes;
  localparam int unsigned CntW = $clog2(Epb + 1);
  localparam int unsigned OrdW = $bits(amp_gather_ord_t);

  if (OrdDepth < 2) begin : gen_check_ord
    $fatal(1, "amp_gather: order FIFO depth %0d below 2", OrdDepth);
  end

  logic                                          gather_q;
  logic                                          gen_q;
  logic                                          abort_hold_q;
  logic                                          core_rst_n;
  logic                                          core_empty;
  logic                                          bypass;
  // Walker
  logic                                          walk_req_valid;
  logic                                          walk_req_ready;
  logic                                          list_valid;
  logic              [amp_gather_pkg::AddrW-1:0] list_addr;
  logic              [                     31:0] list_len;
  logic                                          list_grant;
  logic                                          issue_valid;
  logic                                          issue_err;
  logic              [                      1:0] issue_code;
  logic              [amp_gather_pkg::AddrW-1:0] issue_addr;
  logic              [                     31:0] issue_len;
  logic                                          issue_last;
  logic                                          issue_grant;
  logic                                          list_used;
  logic                                          walk_busy;
  logic                                          ent_wr;
  logic              [                 CntW-1:0] ent_wr_cnt;
  amp_gather_entry_t [                  Epb-1:0] ent_wr_data;
  logic                                          lerr;
  logic              [                      1:0] lerr_code;
  // Downstream request register
  logic                                          rq_valid_q;
  logic              [amp_gather_pkg::AddrW-1:0] rq_addr_q;
  logic              [                     31:0] rq_len_q;
  logic                                          rq_free;
  logic                                          rq_load;
  // Order FIFO
  logic                                          ord_wr_valid;
  logic                                          ord_wr_ready;
  amp_gather_ord_t                               ord_wr_data;
  logic                                          ord_valid;
  logic                                          ord_pop;
  logic              [                 OrdW-1:0] ord_rd_data;
  amp_gather_ord_t                               ord_head;
  logic              [   $clog2(OrdDepth+1)-1:0] ord_level;
  // Response side
  logic                                          pk_dn_ready;
  logic                                          pk_valid;
  logic              [                DataW-1:0] pk_data;
  logic              [               BytesW-1:0] pk_bytes;
  logic                                          pk_last;
  logic              [                      1:0] pk_err;
  logic                                          pk_busy;

  // ------------------------------------------------------------------------------------------
  // Job mode, walk generation, abort hold
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gather_q <= 1'b0;
    end else if (cfg_load_i) begin
      gather_q <= cfg_i.gather;
    end
  end

  // A job load moves to the other generation when the job that ends issued list reads: list
  // beats of that job still in flight are then dropped. Only the job that ends can have list
  // reads in flight at a load (every earlier one's came back before that job's data), so one
  // bit tells them apart.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_q <= 1'b0;
    end else if (cfg_load_i && list_used) begin
      gen_q <= !gen_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      abort_hold_q <= 1'b0;
    end else if (up.abort) begin
      abort_hold_q <= 1'b1;
    end else if (dn.idle) begin
      abort_hold_q <= 1'b0;
    end
  end

  // The translator's FIFOs empty at an abort (the DMA returns no beat of a cancelled range).
  assign core_rst_n = rst_ni && !up.abort;

  // Pass-through once a non-gather job's translator holds nothing of an earlier gather job.
  assign core_empty = !rq_valid_q && (ord_level == '0) && !walk_busy && !pk_busy;
  assign bypass = !gather_q && core_empty;

  // ------------------------------------------------------------------------------------------
  // Walker
  // ------------------------------------------------------------------------------------------
  assign walk_req_valid = up.req_valid && gather_q && !abort_hold_q;

  amp_gather_walk #(
      .DataW     (DataW),
      .EntBeats  (EntBeats),
      .ChunkBeats(ChunkBeats)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (cfg_load_i),
      .cfg_i        (cfg_i),
      .abort_i      (up.abort),
      .req_valid_i  (walk_req_valid),
      .req_ready_o  (walk_req_ready),
      .req_addr_i   (up.req_addr),
      .req_len_i    (up.req_len),
      .list_valid_o (list_valid),
      .list_addr_o  (list_addr),
      .list_len_o   (list_len),
      .list_grant_i (list_grant),
      .issue_valid_o(issue_valid),
      .issue_err_o  (issue_err),
      .issue_code_o (issue_code),
      .issue_addr_o (issue_addr),
      .issue_len_o  (issue_len),
      .issue_last_o (issue_last),
      .issue_grant_i(issue_grant),
      .ent_wr_i     (ent_wr),
      .ent_wr_cnt_i (ent_wr_cnt),
      .ent_wr_data_i(ent_wr_data),
      .lerr_i       (lerr),
      .lerr_code_i  (lerr_code),
      .gather_err_o (gather_err_o),
      .list_used_o  (list_used),
      .busy_o       (walk_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Issue: list reads first, then pieces and error markers; one order record each
  // ------------------------------------------------------------------------------------------
  always_comb begin
    rq_free = !rq_valid_q || dn.req_ready;
    list_grant = list_valid && rq_free && ord_wr_ready && !up.abort;
    issue_grant = issue_valid && !list_valid && ord_wr_ready && (issue_err || rq_free) && !up.abort;
    rq_load = list_grant || (issue_grant && !issue_err);

    ord_wr_valid = list_grant || issue_grant;
    ord_wr_data.kind = list_grant ? OrdList : (issue_err ? OrdErr : OrdData);
    ord_wr_data.last = !list_grant && issue_last;
    ord_wr_data.err = issue_code;
    ord_wr_data.gen = gen_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || up.abort) begin
      rq_valid_q <= 1'b0;
    end else if (rq_load) begin
      rq_valid_q <= 1'b1;
    end else if (dn.req_ready) begin
      rq_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rq_load) begin
      rq_addr_q <= list_grant ? list_addr : issue_addr;
      rq_len_q  <= list_grant ? list_len : issue_len;
    end
  end

  amp_fifo_sync #(
      .Width(OrdW),
      .Depth(OrdDepth)
  ) u_ord_fifo (
      .clk_i     (clk_i),
      .rst_ni    (core_rst_n),
      .wr_valid_i(ord_wr_valid),
      .wr_ready_o(ord_wr_ready),
      .wr_data_i (ord_wr_data),
      .rd_valid_o(ord_valid),
      .rd_ready_i(ord_pop),
      .rd_data_o (ord_rd_data),
      .level_o   (ord_level)
  );

  assign ord_head = amp_gather_ord_t'(ord_rd_data);

  // ------------------------------------------------------------------------------------------
  // Response side
  // ------------------------------------------------------------------------------------------
  amp_gather_pack #(
      .DataW(DataW)
  ) u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (up.abort),
      .load_i        (cfg_load_i),
      .gen_i         (gen_q),
      .ord_valid_i   (ord_valid),
      .ord_i         (ord_head),
      .ord_pop_o     (ord_pop),
      .dn_rsp_valid_i(dn.rsp_valid && !bypass),
      .dn_rsp_ready_o(pk_dn_ready),
      .dn_rsp_data_i (dn.rsp_data),
      .dn_rsp_bytes_i(dn.rsp_bytes),
      .dn_rsp_last_i (dn.rsp_last),
      .dn_rsp_err_i  (dn.rsp_err),
      .ent_wr_o      (ent_wr),
      .ent_wr_cnt_o  (ent_wr_cnt),
      .ent_wr_data_o (ent_wr_data),
      .lerr_o        (lerr),
      .lerr_code_o   (lerr_code),
      .rsp_valid_o   (pk_valid),
      .rsp_ready_i   (up.rsp_ready && !bypass),
      .rsp_data_o    (pk_data),
      .rsp_bytes_o   (pk_bytes),
      .rsp_last_o    (pk_last),
      .rsp_err_o     (pk_err),
      .busy_o        (pk_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Port multiplexers: straight through, or the translator
  // ------------------------------------------------------------------------------------------
  always_comb begin
    if (bypass) begin
      dn.req_valid = up.req_valid;
      dn.req_addr  = up.req_addr;
      dn.req_len   = up.req_len;
      up.req_ready = dn.req_ready;
      up.rsp_valid = dn.rsp_valid;
      up.rsp_data  = dn.rsp_data;
      up.rsp_bytes = dn.rsp_bytes;
      up.rsp_last  = dn.rsp_last;
      up.rsp_err   = dn.rsp_err;
      dn.rsp_ready = up.rsp_ready;
      up.idle      = dn.idle;
    end else begin
      dn.req_valid = rq_valid_q;
      dn.req_addr  = rq_addr_q;
      dn.req_len   = rq_len_q;
      up.req_ready = walk_req_ready && gather_q && !abort_hold_q;
      up.rsp_valid = pk_valid;
      up.rsp_data  = pk_data;
      up.rsp_bytes = pk_bytes;
      up.rsp_last  = pk_last;
      up.rsp_err   = pk_err;
      dn.rsp_ready = pk_dn_ready;
      up.idle      = dn.idle && core_empty;
    end
    dn.abort = up.abort;
  end

endmodule
