// amp_inf_rdreq: read requests of an inflate lane, capped to what the lane needs.
// Function: takes the controller's byte ranges (the context record, then the source) one at a
//   time and requests each as chunks of ChunkBeats beats (whole 8-beat bursts) from the
//   range's start. A chunk is requested only while fewer than Chunks chunks are outstanding
//   and its AXI bursts fit under BurstCap: credits are taken at the request and returned at
//   the chunk's last beat taken (a FIFO keeps each chunk's burst count). The source's last
//   beat ends the lane's input (in_last_o). Lengths and burst counts are selects of registers
//   loaded when a range becomes current. Far reads (Zstandard history from the destination):
//   far_mode_i holds the source requests and drops the source beats that arrive; far reads go
//   once no source chunk is outstanding (FarMax in flight), so their beats (rsp_far_o) come
//   next; after far mode a source with dropped beats is requested again from the first byte
//   the bit buffer did not take. doc/units/inflate_lane.rst, "Source reads and their cap".
// Latency: a range waits in a one-entry queue behind the current one (the record's range, then
//   the source's) and becomes current when that one is fully requested; then one chunk per
//   request handshake while credits last. A far read: address registered, then its request.
// Handshakes: rng_valid_i/rng_ready_o, far_valid_i/far_ready_o and req_valid_o/req_ready_i
//   AXI-style; run_i low stops new requests (job ended, failed or aborted), a request already
//   raised stays until taken; clear_i (job start) empties the unit. far_valid_i may fall
//   untaken at the executor's block end: only a far_valid_i/far_ready_o handshake loads it.
module amp_inf_rdreq #(
    parameter int unsigned DataW      = 256,
    parameter int unsigned Chunks     = 4,
    parameter int unsigned ChunkBeats = 8
) (
    // Clock and synchronous active-low reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Job start (clears the ranges and credits), requests allowed
    input  logic                        clear_i,
    input  logic                        run_i,
    // Ranges from the lane controller: record (rec) or source
    input  logic                        rng_valid_i,
    output logic                        rng_ready_o,
    input  logic                        rng_rec_i,
    input  logic [                47:0] rng_addr_i,
    input  logic [                31:0] rng_len_i,
    // Chunk requests to the read DMA (amp_rd_if request signals)
    output logic                        req_valid_o,
    input  logic                        req_ready_i,
    output logic [                47:0] req_addr_o,
    output logic [                31:0] req_len_o,
    // Beats taken by the lane; end of the source
    input  logic                        rsp_take_i,
    input  logic                        rsp_last_i,
    output logic                        in_last_o,
    // Credits in use (chunks requested whose last beat is not taken)
    output logic [$clog2(Chunks+1)-1:0] credits_o,
    // Far reads: mode (level), one request at a time (offset from far_base_i)
    input  logic                        far_mode_i,
    input  logic                        far_valid_i,
    output logic                        far_ready_o,
    input  logic [                47:0] far_base_i,
    input  logic [                31:0] far_off_i,
    input  logic [                31:0] far_len_i,
    // The beat at the stream's head is far data, or a source beat to drop
    output logic                        rsp_far_o,
    output logic                        rsp_drop_o
);

  localparam int unsigned ChunkBytes = ChunkBeats * DataW / 8;
  localparam int unsigned CntW = $clog2(Chunks + 1);
  // AXI bursts: the read DMA cuts a request at 8-beat aligned blocks of DataW bytes (4 KiB is
  // a whole number of blocks). A chunk touches at most ChunkBeats / 8 + 1 blocks; the cap is
  // the bursts of Chunks + 1 aligned chunks, so unaligned sources keep the lane's IDs in flight
  // near those of aligned ones (server: 17 of the read DMA's 64).
  localparam int unsigned BlockShift = $clog2(DataW);
  localparam int unsigned ChunkBursts = ChunkBeats / 8;
  localparam int unsigned BurstCap = (Chunks + 1) * ChunkBursts;
  localparam int unsigned NbW = $clog2(ChunkBursts + 2);
  localparam int unsigned BcntW = $clog2(BurstCap + 1);
  localparam int unsigned OffW = $clog2(ChunkBytes) + 1;
  localparam int unsigned ChunkShift = $clog2(ChunkBytes);
  localparam int unsigned WholeW = 32 - ChunkShift;
  // Far reads of at most 256 bytes touch at most FarBursts aligned blocks; FarMax of them in
  // flight stay within the burst cap (server 8 of 2 bursts, bring-up 4 of 3)
  localparam int unsigned FarBursts = 256 / DataW + 1;
  localparam int unsigned FarMax = BurstCap / FarBursts;
  localparam int unsigned FarCntW = $clog2(FarMax + 1);

  if (Chunks < 1 || Chunks > 64) begin : gen_check_chunks
    $fatal(1, "amp_inf_rdreq: Chunks must be 1 to 64");
  end
  if (ChunkBeats < 8 || ChunkBeats > 64 || ChunkBeats % 8 != 0) begin : gen_check_beats
    $fatal(1, "amp_inf_rdreq: ChunkBeats must be a multiple of 8 from 8 to 64");
  end
  if (DataW != 128 && DataW != 256) begin : gen_check_data
    $fatal(1, "amp_inf_rdreq: DataW must be 128 or 256");
  end

  logic [                47:0] addr_q;
  logic [          WholeW-1:0] whole_q;
  logic [      ChunkShift-1:0] part_q;
  logic                        left_nz;
  logic                        src_q;
  logic [            CntW-1:0] cnt_q;
  logic                        issue;
  logic                        chunk_ret;
  logic                        rng_take;
  logic                        pend_q;
  // Queued range
  logic                        nvld_q;
  logic                        nrec_q;
  logic [                47:0] naddr_q;
  logic [                31:0] nlen_q;
  logic                        advance;
  // Burst credits
  logic [           BcntW-1:0] bcnt_q;
  logic [             NbW-1:0] nb;
  logic [             NbW-1:0] nb_ret;
  logic [             NbW-1:0] nb_whole_q;
  logic [             NbW-1:0] nb_part_q;
  logic                        burst_ok;
  logic                        nbq_valid;
  logic                        unused_nbq;
  logic [$clog2(Chunks+1)-1:0] unused_nb_level;
  // Far reads and the source's rewind
  logic                        far_req_q;
  logic [                47:0] far_addr_q;
  logic [                31:0] far_len_q;
  logic [         FarCntW-1:0] far_cnt_q;
  logic                        far_busy;
  logic                        pend_far_q;
  logic                        far_sel;
  logic                        src_sel;
  logic                        issue_far;
  logic                        far_take;
  logic                        src_take;
  logic                        dropped_q;
  logic                        rewind;
  logic [                47:0] next_q;
  logic [                47:0] end_q;

  // Bursts of a chunk of n bytes at an address with block offset off: 1 + the blocks crossed
  // from its first to its last byte. Every chunk of a range has its range's block offset
  // (ChunkBytes is a whole number of blocks).
  function automatic logic [NbW-1:0] chunk_bursts(input logic [BlockShift-1:0] off,
                                                  input logic [OffW-1:0] n);
    logic [OffW-1:0] blk_end;
    blk_end = OffW'(off) + n - OffW'(1);
    return NbW'(1) + NbW'(blk_end >> BlockShift);
  endfunction

  // The next chunk: a whole one while any is left, else the range's partial last chunk
  always_comb begin
    left_nz  = (whole_q != '0) || (part_q != '0);
    nb       = (whole_q != '0) ? nb_whole_q : nb_part_q;
    burst_ok = (32'(bcnt_q) + 32'(nb)) <= BurstCap;
  end

  always_comb begin
    // A request once raised is held until taken, even when run_i falls (the controller
    // cancels with abort only after it is taken). None in the cycle of clear_i: the range
    // and credits are still the ended job's (a job that ended early leaves bytes unrequested).
    // A far read goes once no source chunk is outstanding (its beats are then the next in the
    // stream); no source chunk is requested in far mode or while a far read is pending.
    far_busy = (far_cnt_q != '0);
    far_sel = far_req_q && (cnt_q == '0) &&
        (pend_far_q || (!pend_q && run_i && !clear_i && (far_cnt_q < FarCntW'(FarMax))));
    src_sel = (pend_q && !pend_far_q) ||
        (run_i && !clear_i && !far_mode_i && !far_req_q && !far_busy && !dropped_q &&
         left_nz && (cnt_q < CntW'(Chunks)) && burst_ok);
    req_valid_o = far_sel || src_sel;
    req_addr_o = far_sel ? far_addr_q : addr_q;
    req_len_o = far_sel ? far_len_q : ((whole_q != '0) ? 32'(ChunkBytes) : 32'(part_q));
    issue = src_sel && req_ready_i;
    issue_far = far_sel && req_ready_i;
    // Head of the response stream: far data while a far read is outstanding, else a source
    // beat, dropped from far mode until the source is requested again
    rsp_far_o = far_busy;
    rsp_drop_o = (far_mode_i || dropped_q) && !far_busy;
    far_take = rsp_take_i && far_busy;
    src_take = rsp_take_i && !far_busy && !rsp_drop_o;
    chunk_ret = rsp_take_i && rsp_last_i && !far_busy;
    // The far request is registered whole at its handshake and nothing is kept of one that
    // falls before it (the executor withdraws a request at its block's end)
    far_ready_o = !far_req_q;
    rng_ready_o = !nvld_q && !dropped_q;
    rng_take = rng_valid_i && rng_ready_o;
    // The queued range becomes current once the current one is fully requested
    advance = nvld_q && !left_nz && !pend_q;
    // Only the source's last chunk is outstanding: its last beat ends the input (not when it
    // is dropped: it is requested again)
    in_last_o = rsp_last_i && src_q && !left_nz && !nvld_q && (cnt_q == CntW'(1)) && !far_busy &&
        !rsp_drop_o;
    // Far mode over, every dropped chunk returned: the source again from the first byte the
    // bit buffer did not take, as a new range
    rewind = dropped_q && !far_mode_i && !far_req_q && !far_busy && (cnt_q == '0) && !pend_q &&
        !nvld_q;
  end

  // Far reads: the request register (address formed when it is taken from the executor),
  // then up to FarMax reads in flight, counted until their last beats are taken
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      far_req_q  <= 1'b0;
      far_cnt_q  <= '0;
      pend_far_q <= 1'b0;
    end else begin
      if (far_valid_i && far_ready_o) begin
        far_req_q <= 1'b1;
      end else if (issue_far) begin
        far_req_q <= 1'b0;
      end
      if (issue_far && !(far_take && rsp_last_i)) begin
        far_cnt_q <= far_cnt_q + FarCntW'(1);
      end else if (!issue_far && far_take && rsp_last_i) begin
        far_cnt_q <= far_cnt_q - FarCntW'(1);
      end
      pend_far_q <= far_sel && !req_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (far_valid_i && far_ready_o) begin
      far_addr_q <= far_base_i + 48'(far_off_i);
      far_len_q  <= far_len_i;
    end
  end

  // Source beats dropped in far mode, until the rewind
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      dropped_q <= 1'b0;
    end else if (rsp_take_i && rsp_drop_o) begin
      dropped_q <= 1'b1;
    end else if (rewind) begin
      dropped_q <= 1'b0;
    end
  end

  // The next source byte the bit buffer takes (every beat but a range's last is whole) and
  // the source's end
  always_ff @(posedge clk_i) begin
    if (advance) begin
      next_q <= naddr_q;
      end_q  <= naddr_q + 48'(nlen_q);
    end else if (src_take) begin
      next_q <= next_q + 48'(DataW / 8);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      pend_q <= 1'b0;
    end else begin
      pend_q <= req_valid_o && !req_ready_i;
    end
  end

  // Queued range
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      nvld_q <= 1'b0;
    end else if (rng_take || rewind) begin
      nvld_q <= 1'b1;
    end else if (advance) begin
      nvld_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rewind) begin
      nrec_q  <= 1'b0;
      naddr_q <= next_q;
      nlen_q  <= 32'(end_q - next_q);
    end else if (rng_take) begin
      nrec_q  <= rng_rec_i;
      naddr_q <= rng_addr_i;
      nlen_q  <= rng_len_i;
    end
  end

  // Range being requested: whole chunks and partial bytes left, source or record
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      whole_q <= '0;
      part_q  <= '0;
      src_q   <= 1'b0;
    end else if (rewind) begin
      whole_q <= '0;
      part_q  <= '0;
    end else if (advance) begin
      whole_q <= nlen_q[31:ChunkShift];
      part_q  <= nlen_q[ChunkShift-1:0];
      src_q   <= !nrec_q;
    end else if (issue) begin
      if (whole_q != '0) begin
        whole_q <= whole_q - WholeW'(1);
      end else begin
        part_q <= '0;
      end
    end
  end

  // Bursts of the range's whole chunks and of its partial last chunk
  always_ff @(posedge clk_i) begin
    if (advance) begin
      nb_whole_q <= chunk_bursts(naddr_q[BlockShift-1:0], OffW'(ChunkBytes));
      nb_part_q  <= chunk_bursts(naddr_q[BlockShift-1:0], OffW'(nlen_q[ChunkShift-1:0]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      addr_q <= naddr_q;
    end else if (issue) begin
      addr_q <= addr_q + 48'(ChunkBytes);
    end
  end

  // Credits: taken at the request, returned at the chunk's last beat
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      cnt_q <= '0;
    end else if (issue && !chunk_ret) begin
      cnt_q <= cnt_q + CntW'(1);
    end else if (chunk_ret && !issue) begin
      cnt_q <= cnt_q - CntW'(1);
    end
  end

  // Burst credits: each outstanding chunk's count waits in order for its last beat.
  amp_fifo_sync #(
      .Width(NbW),
      .Depth(Chunks)
  ) u_nb_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni && !clear_i),
      .wr_valid_i(issue),
      .wr_ready_o(unused_nbq),
      .wr_data_i (nb),
      .rd_valid_o(nbq_valid),
      .rd_ready_i(chunk_ret),
      .rd_data_o (nb_ret),
      .level_o   (unused_nb_level)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      bcnt_q <= '0;
    end else begin
      bcnt_q <= bcnt_q + BcntW'(issue ? nb : '0) - BcntW'((chunk_ret && nbq_valid) ? nb_ret : '0);
    end
  end

  assign credits_o = cnt_q;

endmodule
