// amp_dbg_events: event fan-in of the debug and performance unit.
// Function: registers the units' event structures and the AXI4 manager channels, measures the
//   latency from AR to the first R beat of each burst (stamp RAM indexed by ID), and lays every
//   event out as one vector of per-cycle increments, the counter sources of
//   doc/units/debug_perf.rst (index map below, also used by amp_dbg_cnt's select).
// Latency: unit event register to src_inc_o: 1 cycle (read-latency bins: 3 cycles from the
//   first R beat); the registered AXI4 taps and the unit events are also given to the trace.
//   A latency of 65,536 cycles or more (past the 16-bit stamp) saturates into the last bin.
// Handshakes: none; every input is sampled every cycle, nothing is ever stalled.
// Assumption: the read DMA never has two bursts of one ID outstanding (one stamp per ID).
module amp_dbg_events #(
    parameter  int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumSrc = amp_dbg_pkg::NumSrc,
    localparam int unsigned IncW   = amp_pkg::EvtBytesW,
    localparam int unsigned AxiIdW = amp_cfg_pkg::AxiIdW
) (
    // Clock and synchronous active-low reset
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Cycle counter
    input  logic                  [      63:0]           cycle_i,
    // Unit events, registered at their source
    input  amp_pkg::amp_qm_evt_t                         qm_evt_i,
    input  amp_pkg::amp_cmp_evt_t                        cmp_evt_i,
    input  amp_pkg::amp_inf_evt_t                        inf_evt_i,
    // AXI4 manager channels (observed)
           amp_axi_rd_if.monitor                         axi_rd,
           amp_axi_wr_if.monitor                         axi_wr,
    // Counter sources: increment of each source in this cycle
    output logic                  [NumSrc-1:0][IncW-1:0] src_inc_o,
    // Registered unit events and AXI4 error responses, for the trace and the trace ring
    output amp_pkg::amp_qm_evt_t                         qm_evt_o,
    output logic                                         rd_err_o,
    output logic                                         wr_err_o,
    output logic                  [AxiIdW-1:0]           rd_err_id_o,
    output logic                  [AxiIdW-1:0]           wr_err_id_o,
    output logic                  [       1:0]           rd_err_resp_o,
    output logic                  [       1:0]           wr_err_resp_o
);

  localparam int unsigned LatStampW = 16;
  localparam int unsigned NumIds = 1 << AxiIdW;
  localparam int unsigned LatBins = amp_pkg::EvtLenBins;
  // Stamp epochs: a pulse every 2**(LatStampW - 1) cycles; an ID that has seen two of them
  // since its AR is at least that old, one that has seen fewer is younger than 2**LatStampW.
  localparam int unsigned EpochW = LatStampW - 1;

  import amp_dbg_pkg::*;

  if (SrcInfBase + SrcInfStride * amp_pkg::EvtInfLanes != NumSrc) begin : gen_check_map
    $fatal(1, "amp_dbg_events: the source map does not fill NumSrc");
  end
  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_config
    $fatal(1, "amp_dbg_events: unknown Config");
  end

  // -------------------------------------------------------------------------------------------
  // AXI4 taps, registered
  // -------------------------------------------------------------------------------------------
  logic              ar_fire_q;
  logic [AxiIdW-1:0] ar_id_q;
  logic              r_fire_q;
  logic              r_last_q;
  logic [AxiIdW-1:0] r_id_q;
  logic [       1:0] r_resp_q;
  logic              w_fire_q;
  logic              b_fire_q;
  logic [AxiIdW-1:0] b_id_q;
  logic [       1:0] b_resp_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_fire_q <= 1'b0;
      r_fire_q  <= 1'b0;
      w_fire_q  <= 1'b0;
      b_fire_q  <= 1'b0;
    end else begin
      ar_fire_q <= axi_rd.arvalid && axi_rd.arready;
      r_fire_q  <= axi_rd.rvalid && axi_rd.rready;
      w_fire_q  <= axi_wr.wvalid && axi_wr.wready;
      b_fire_q  <= axi_wr.bvalid && axi_wr.bready;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_id_q  <= axi_rd.arid;
    r_id_q   <= axi_rd.rid;
    r_last_q <= axi_rd.rlast;
    r_resp_q <= axi_rd.rresp;
    b_id_q   <= axi_wr.bid;
    b_resp_q <= axi_wr.bresp;
  end

  // -------------------------------------------------------------------------------------------
  // Read latency: AR writes the stamp of its ID; the first R beat of the ID reads it. A burst's
  // first beat is the first beat of its ID after that ID's last RLAST (in_burst_q clear).
  // -------------------------------------------------------------------------------------------
  logic [   NumIds-1:0] in_burst_q;
  logic [   NumIds-1:0] in_burst_d;
  logic                 first_beat;
  logic                 lat_rd_q;
  logic [LatStampW-1:0] lat_now_q;
  logic [LatStampW-1:0] lat_stamp;
  logic [LatStampW-1:0] lat_cycles;
  logic [  LatBins-1:0] lat_bin_q;
  logic [  LatBins-1:0] lat_bin_d;
  logic                 epoch;
  logic [          1:0] lat_age_q  [NumIds];
  logic                 lat_old_q;

  always_comb begin
    first_beat = r_fire_q && !in_burst_q[r_id_q];
    in_burst_d = in_burst_q;
    if (r_fire_q) in_burst_d[r_id_q] = !r_last_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_burst_q <= '0;
      lat_rd_q   <= 1'b0;
      lat_bin_q  <= '0;
    end else begin
      in_burst_q <= in_burst_d;
      lat_rd_q   <= first_beat;
      lat_bin_q  <= lat_bin_d;
    end
  end

  // The stamp is the cycle of the registered AR tap; the first beat's cycle is taken at the
  // same tap depth, so the difference is the latency on the bus.
  always_ff @(posedge clk_i) begin
    if (first_beat) lat_now_q <= cycle_i[LatStampW-1:0];
  end

  // Age of each ID's stamp in epochs, 0 to 2 (saturating): cleared at the ID's AR.
  assign epoch = (cycle_i[EpochW-1:0] == '0);

  for (genvar i = 0; i < NumIds; i++) begin : gen_lat_age
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        lat_age_q[i] <= '0;
      end else if (ar_fire_q && (ar_id_q == AxiIdW'(i))) begin
        lat_age_q[i] <= '0;
      end else if (epoch && (lat_age_q[i] != 2'd2)) begin
        lat_age_q[i] <= lat_age_q[i] + 2'd1;
      end
    end
  end

  // Read with the stamp RAM: the age of the first beat's ID.
  always_ff @(posedge clk_i) begin
    if (first_beat) lat_old_q <= (lat_age_q[r_id_q] == 2'd2);
  end

  amp_ram_2p #(
      .Words(NumIds),
      .DataW(LatStampW)
  ) u_lat_stamps (
      .clk_i    (clk_i),
      .rd_en_i  (first_beat),
      .rd_addr_i(r_id_q),
      .rd_data_o(lat_stamp),
      .wr_en_i  (ar_fire_q),
      .wr_addr_i(ar_id_q),
      .wr_data_i(cycle_i[LatStampW-1:0])
  );

  // Bin 0 below 64 cycles, bin k (1 to 6) from 2**(k+5) to 2**(k+6)-1, bin 7 4096 or more
  // (and every latency the 16-bit difference cannot hold).
  always_comb begin
    logic [$clog2(LatBins)-1:0] bin;
    lat_cycles = lat_now_q - lat_stamp;
    bin        = '0;
    for (int unsigned k = 1; k < LatBins; k++) begin
      if (lat_cycles >= LatStampW'(32 << k)) bin = $clog2(LatBins)'(k);
    end
    if (lat_old_q) bin = $clog2(LatBins)'(LatBins - 1);
    lat_bin_d = '0;
    if (lat_rd_q) lat_bin_d[bin] = 1'b1;
  end

  // -------------------------------------------------------------------------------------------
  // Source vector
  // -------------------------------------------------------------------------------------------
  logic                        rd_err;
  logic                        wr_err;
  logic [NumSrc-1:0][IncW-1:0] src_d;
  logic [NumSrc-1:0][IncW-1:0] src_q;

  assign rd_err = r_fire_q && r_resp_q[1];
  assign wr_err = b_fire_q && b_resp_q[1];

  always_comb begin
    src_d               = '0;
    src_d[SrcCycles]    = IncW'(1);
    src_d[SrcDoorbells] = IncW'(qm_evt_i.db_valid);
    src_d[SrcJobsDone]  = IncW'(qm_evt_i.cmpl_valid);
    src_d[SrcJobErrors] = IncW'(qm_evt_i.cmpl_valid && qm_evt_i.cmpl_err != amp_pkg::ErrNone);
    src_d[SrcCacheFull] = IncW'(qm_evt_i.cache_full);
    src_d[SrcRdBeats]   = IncW'(r_fire_q);
    src_d[SrcWrBeats]   = IncW'(w_fire_q);
    for (int unsigned b = 0; b < LatBins; b++) begin
      src_d[SrcRdLatBin+b] = IncW'(lat_bin_q[b]);
    end
    src_d[SrcRdErrors] = IncW'(rd_err);
    src_d[SrcWrErrors] = IncW'(wr_err);
    for (int unsigned l = 0; l < amp_pkg::EvtCmpLanes; l++) begin
      src_d[SrcCmpBase+SrcCmpStride*l+CmpBytesIn]  = cmp_evt_i[l].bytes_in;
      src_d[SrcCmpBase+SrcCmpStride*l+CmpBytesOut] = cmp_evt_i[l].bytes_out;
      src_d[SrcCmpBase+SrcCmpStride*l+CmpTokLit]   = IncW'(cmp_evt_i[l].tok_lit);
      src_d[SrcCmpBase+SrcCmpStride*l+CmpTokMatch] = IncW'(cmp_evt_i[l].tok_match);
      for (int unsigned b = 0; b < amp_pkg::EvtLenBins; b++) begin
        src_d[SrcCmpBase+SrcCmpStride*l+CmpLenBin+b] = IncW'(cmp_evt_i[l].len_bin[b]);
      end
      src_d[SrcCmpBase+SrcCmpStride*l+CmpBankDrop]   = IncW'(cmp_evt_i[l].bank_drops);
      src_d[SrcCmpBase+SrcCmpStride*l+CmpBlkStored]  = IncW'(cmp_evt_i[l].blk_stored);
      src_d[SrcCmpBase+SrcCmpStride*l+CmpBlkFixed]   = IncW'(cmp_evt_i[l].blk_fixed);
      src_d[SrcCmpBase+SrcCmpStride*l+CmpBlkDynamic] = IncW'(cmp_evt_i[l].blk_dynamic);
      for (int unsigned s = 0; s < amp_pkg::EvtCmpStalls; s++) begin
        src_d[SrcCmpBase+SrcCmpStride*l+CmpStall+s] = IncW'(cmp_evt_i[l].stall[s]);
      end
    end
    for (int unsigned i = 0; i < amp_pkg::EvtInfLanes; i++) begin
      src_d[SrcInfBase+SrcInfStride*i+InfBytesIn]     = inf_evt_i[i].bytes_in;
      src_d[SrcInfBase+SrcInfStride*i+InfBytesOut]    = inf_evt_i[i].bytes_out;
      src_d[SrcInfBase+SrcInfStride*i+InfSymbols]     = IncW'(inf_evt_i[i].symbols);
      src_d[SrcInfBase+SrcInfStride*i+InfBlocks]      = IncW'(inf_evt_i[i].block_end);
      src_d[SrcInfBase+SrcInfStride*i+InfStallDecode] = IncW'(inf_evt_i[i].stall_decode);
      src_d[SrcInfBase+SrcInfStride*i+InfStallCopy]   = IncW'(inf_evt_i[i].stall_copy);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      src_q    <= '0;
      qm_evt_o <= '0;
      rd_err_o <= 1'b0;
      wr_err_o <= 1'b0;
    end else begin
      src_q    <= src_d;
      qm_evt_o <= qm_evt_i;
      rd_err_o <= rd_err;
      wr_err_o <= wr_err;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_err_id_o   <= r_id_q;
    rd_err_resp_o <= r_resp_q;
    wr_err_id_o   <= b_id_q;
    wr_err_resp_o <= b_resp_q;
  end

  assign src_inc_o = src_q;

  logic unused_cycle;
  assign unused_cycle = ^cycle_i[63:LatStampW];

endmodule
