// amp_wdma_stage: the write DMA's staging RAM, shared by all requesters.
// Function: one amp_ram_2p of NumReq regions of RegionBeats beats, each region a FIFO of one
//   requester's packed beats (data and WSTRB). A round-robin arbiter writes at most one beat a
//   cycle, from the requesters whose region has room; the W engine reads at most one beat a
//   cycle from the region it names, through a three-entry output buffer refilled ahead of use.
//   The AXI W channel takes at most one beat a cycle, so one write and one read port carry the
//   whole write DMA.
// Latency: a beat granted in cycle n is written in cycle n+1 (registered write), can be read
//   from cycle n+2 and is on out_* from cycle n+3.
// Handshakes: in_valid_i[r] && in_ready_o[r] takes requester r's beat (in_ready_o is the
//   grant: at most one bit set; in_valid_i must not depend on in_ready_o). rd_valid_i names a
//   region in rd_req_i; rd_take_o is high in the cycle a read of that region starts (the region
//   holds a written beat and the buffer, counting reads in flight, has room), with rd_last_i
//   stored beside the beat. rd_take_o does not depend on out_ready_i, so no path runs from the
//   W channel's WREADY back into the W engine and the AW arbiter.
//   out_valid_o && out_ready_i takes the buffer's head.
// Ordering: a region is read only at beats written in earlier cycles, never at the beat being
//   written, so the RAM's read-during-write behaviour does not matter.
module amp_wdma_stage #(
    parameter  int unsigned Config      = amp_cfg_pkg::ConfigServer,
    parameter  int unsigned NumReq      = amp_cfg_pkg::num_wr_requesters(Config),
    parameter  int unsigned RegionBeats = 2 * amp_cfg_pkg::AxiMaxBurstBeats,
    localparam int unsigned DataW       = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned DataBytes   = DataW / 8,
    localparam int unsigned ReqIdxW     = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    // Clock and synchronous active-low reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Packed beats of each requester
    input  logic [   NumReq-1:0] in_valid_i,
    output logic [   NumReq-1:0] in_ready_o,
    input  logic [    DataW-1:0] in_data_i  [NumReq],
    input  logic [DataBytes-1:0] in_strb_i  [NumReq],
    // Read requests of the W engine: region rd_req_i, last beat of its burst
    input  logic                 rd_valid_i,
    input  logic [  ReqIdxW-1:0] rd_req_i,
    input  logic                 rd_last_i,
    output logic                 rd_take_o,
    // Beats read, in read order
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output logic [    DataW-1:0] out_data_o,
    output logic [DataBytes-1:0] out_strb_o,
    output logic                 out_last_o
);

  localparam int unsigned PtrW = $clog2(RegionBeats);
  localparam int unsigned CntW = $clog2(RegionBeats + 1);
  localparam int unsigned Words = NumReq * RegionBeats;
  localparam int unsigned RamAddrW = ReqIdxW + PtrW;
  localparam int unsigned BeatW = DataW + DataBytes;
  localparam int unsigned BufDepth = 3;
  localparam int unsigned BufW = BeatW + 1;
  localparam int unsigned BufLevelW = $clog2(BufDepth + 1);
  localparam logic [CntW-1:0] FullCnt = CntW'(RegionBeats);

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_wdma_stage: unknown Config");
  end
  if (NumReq < 1) begin : gen_check_req
    $fatal(1, "amp_wdma_stage: NumReq must be at least 1");
  end
  if (RegionBeats < 2 || (RegionBeats & (RegionBeats - 1)) != 0) begin : gen_check_region
    $fatal(1, "amp_wdma_stage: RegionBeats must be a power of two of at least 2");
  end

  // Per-region pointers and counts. used counts granted beats not yet read (room); ready
  // counts beats written into the RAM and not yet read (what the reader may take).
  logic [     PtrW-1:0] wr_ptr_q            [NumReq];
  logic [     PtrW-1:0] rd_ptr_q            [NumReq];
  logic [     CntW-1:0] used_q              [NumReq];
  logic [     CntW-1:0] ready_q             [NumReq];
  logic [   NumReq-1:0] room;
  logic [   NumReq-1:0] wr_req;
  logic [   NumReq-1:0] wr_gnt;
  logic [  ReqIdxW-1:0] wr_gnt_idx;
  logic                 wr_gnt_valid;
  logic [   NumReq-1:0] rd_sel;

  // Registered RAM write
  logic                 ram_wr_en_q;
  logic [ RamAddrW-1:0] ram_wr_addr_q;
  logic [    BeatW-1:0] ram_wr_data_q;

  // Read side
  logic                 ram_rd_en;
  logic [ RamAddrW-1:0] ram_rd_addr;
  logic [    BeatW-1:0] ram_rd_data;
  logic                 rd_inflight_q;
  logic                 rd_last_q;
  logic [BufLevelW-1:0] buf_level;
  logic [  BufLevelW:0] buf_used;
  logic                 unused_buf_wr_ready;
  logic [     BufW-1:0] buf_out;

  // ---------------------------------------------------------------------------------------------
  // Write arbitration: requesters with a beat and room in their region
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      room[r]   = (used_q[r] != FullCnt);
      wr_req[r] = in_valid_i[r] && room[r];
    end
  end

  amp_arb_rr #(
      .N(NumReq)
  ) u_wr_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wr_req),
      .grant_o      (wr_gnt),
      .grant_idx_o  (wr_gnt_idx),
      .grant_valid_o(wr_gnt_valid),
      .accept_i     (wr_gnt_valid)
  );

  assign in_ready_o = wr_gnt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ram_wr_en_q <= 1'b0;
    end else begin
      ram_wr_en_q <= wr_gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_gnt_valid) begin
      ram_wr_addr_q <= {wr_gnt_idx, wr_ptr_q[wr_gnt_idx]};
      ram_wr_data_q <= {in_data_i[wr_gnt_idx], in_strb_i[wr_gnt_idx]};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read start: the named region holds a written beat, and the buffer, counting the read in
  // flight, has room for it now. Three entries sustain one beat a cycle under this rule (two
  // held while one is in flight).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    buf_used = (BufLevelW + 1)'(buf_level) + (BufLevelW + 1)'(rd_inflight_q);
    rd_take_o = rd_valid_i && (ready_q[rd_req_i] != '0) && (buf_used < (BufLevelW + 1)'(BufDepth));
    ram_rd_en = rd_take_o;
    ram_rd_addr = {rd_req_i, rd_ptr_q[rd_req_i]};
    for (int unsigned r = 0; r < NumReq; r++) begin
      rd_sel[r] = rd_take_o && (rd_req_i == ReqIdxW'(r));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Region pointers and counts
  // ---------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NumReq; r++) begin : gen_region
    logic landed;

    // The region of the beat being written is the upper part of its RAM address.
    assign landed = ram_wr_en_q && (ram_wr_addr_q[RamAddrW-1-:ReqIdxW] == ReqIdxW'(r));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wr_ptr_q[r] <= '0;
      end else if (wr_gnt[r]) begin
        wr_ptr_q[r] <= wr_ptr_q[r] + PtrW'(1);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rd_ptr_q[r] <= '0;
      end else if (rd_sel[r]) begin
        rd_ptr_q[r] <= rd_ptr_q[r] + PtrW'(1);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        used_q[r] <= '0;
      end else if (wr_gnt[r] && !rd_sel[r]) begin
        used_q[r] <= used_q[r] + CntW'(1);
      end else if (rd_sel[r] && !wr_gnt[r]) begin
        used_q[r] <= used_q[r] - CntW'(1);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        ready_q[r] <= '0;
      end else if (landed && !rd_sel[r]) begin
        ready_q[r] <= ready_q[r] + CntW'(1);
      end else if (rd_sel[r] && !landed) begin
        ready_q[r] <= ready_q[r] - CntW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // RAM and output buffer
  // ---------------------------------------------------------------------------------------------
  amp_ram_2p #(
      .Words(Words),
      .DataW(BeatW)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en_q),
      .wr_addr_i(ram_wr_addr_q),
      .wr_data_i(ram_wr_data_q)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_inflight_q <= 1'b0;
    end else begin
      rd_inflight_q <= ram_rd_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_rd_en) rd_last_q <= rd_last_i;
  end

  // The read-start rule guarantees room for each arriving beat, so the buffer's write ready is
  // not needed (the bound checker of the buffer flags a dropped beat).
  amp_fifo_sync #(
      .Width(BufW),
      .Depth(BufDepth)
  ) u_out_buf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(rd_inflight_q),
      .wr_ready_o(unused_buf_wr_ready),
      .wr_data_i ({ram_rd_data, rd_last_q}),
      .rd_valid_o(out_valid_o),
      .rd_ready_i(out_ready_i),
      .rd_data_o (buf_out),
      .level_o   (buf_level)
  );

  // WLAST is qualified by the buffer's valid: the head entry of an empty buffer is never
  // written after reset, and a control output of the AXI port is known from reset on.
  always_comb begin
    out_data_o = buf_out[BufW-1-:DataW];
    out_strb_o = buf_out[DataBytes:1];
    out_last_o = out_valid_o && buf_out[0];
  end

endmodule
