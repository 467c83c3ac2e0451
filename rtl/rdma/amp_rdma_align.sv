// amp_rdma_align: landing FIFO, realigner and response register of one read-DMA requester.
// Function: a beat granted by the reorder-buffer read arbiter lands here two cycles later
//   (RAM data already rotated right by the range's byte offset on the shared read path, with
//   the beat's record) in a LandDepth-entry FIFO covered by as many landing credits, taken at
//   the grant; with the FIFO empty the realigner takes the landing beat directly, and the
//   FIFO is written only when it does not. The realigner merges each rotated beat with the
//   previous one, so byte 0 of the range leaves at bit 0; a range without spill ends with one
//   beat from the held beat alone. An error beat leaves as one beat with rsp_err, rsp_last
//   and no bytes.
// Latency: grant cycle n, RAM read n+1, landing n+2, response register loaded at the end of
//   n+2 when the FIFO is empty (visible n+3). Credit take to reuse: 3 cycles (the credit of a
//   beat taken directly returns at n+2), so LandDepth = 3 keeps one beat a cycle.
// Handshakes: grant_i only while land_ok_o; rsp_* AXI-style from registers. flush_i clears the
//   response register and the held state and discards landing beats, returning their credits.
module amp_rdma_align #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned DataBytes = DataW / 8,
    localparam int unsigned OffW = $clog2(DataBytes),
    localparam int unsigned TailW = OffW + 1,
    localparam int unsigned BytesW = $clog2(DataBytes + 1)
) (
    // Clock and synchronous active-low reset
    input  logic              clk_i,
    input  logic              rst_ni,
    // Abort in progress
    input  logic              flush_i,
    // Reorder-buffer read granted for this requester (takes a landing credit)
    input  logic              grant_i,
    output logic              land_ok_o,
    // Landing beat: rotated reorder-buffer data with the beat's record, two cycles after the
    // grant
    input  logic              land_valid_i,
    input  logic              land_first_i,
    input  logic              land_last_i,
    input  logic [       1:0] land_err_i,
    input  logic [  OffW-1:0] land_off_i,
    input  logic [ TailW-1:0] land_tail_i,
    input  logic              land_spill_i,
    input  logic [ DataW-1:0] land_data_i,
    // Response to the requester
    output logic              rsp_valid_o,
    input  logic              rsp_ready_i,
    output logic [ DataW-1:0] rsp_data_o,
    output logic [BytesW-1:0] rsp_bytes_o,
    output logic              rsp_last_o,
    output logic [       1:0] rsp_err_o,
    // Nothing landing, held or waiting in the response register
    output logic              empty_o
);

  localparam int unsigned LandDepth = 3;
  localparam int unsigned MetaW = 2 + 2 + OffW + TailW + 1;
  localparam int unsigned LandW = DataW + MetaW;

  typedef struct packed {
    logic             first;
    logic             last;
    logic [1:0]       err;
    logic [OffW-1:0]  off;
    logic [TailW-1:0] tail;
    logic             spill;
  } beat_meta_t;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_rdma_align: unknown Config");
  end
  if ($bits(beat_meta_t) != MetaW) begin : gen_check_meta
    $fatal(1, "amp_rdma_align: record width mismatch");
  end

  beat_meta_t                           land_meta;
  logic                                 lf_rd_valid;
  logic                                 lf_rd_ready;
  logic       [              LandW-1:0] lf_rd_data;
  logic                                 unused_lf_wr_ready;
  logic       [$clog2(LandDepth+1)-1:0] unused_lf_level;
  logic       [$clog2(LandDepth+1)-1:0] crd_count;
  logic                                 lf_wr_valid;
  logic                                 in_valid;
  beat_meta_t                           in_meta;
  logic       [              DataW-1:0] in_data;

  logic       [              DataW-1:0] rot;
  logic       [          DataBytes-1:0] low_bytes;
  logic       [              DataW-1:0] low_bits;
  logic       [              DataW-1:0] merged;

  logic       [              DataW-1:0] held_q;
  logic                                 held_en;
  logic                                 tailbeat_q;
  logic                                 tailbeat_d;
  logic       [              TailW-1:0] tailbeat_bytes_q;
  logic                                 o_free;
  logic                                 pop;
  logic                                 o_load;
  logic                                 o_valid_q;
  logic                                 o_valid_d;
  logic       [              DataW-1:0] o_data_d;
  logic       [              DataW-1:0] o_data_q;
  logic       [             BytesW-1:0] o_bytes_d;
  logic       [             BytesW-1:0] o_bytes_q;
  logic                                 o_last_d;
  logic                                 o_last_q;
  logic       [                    1:0] o_err_d;
  logic       [                    1:0] o_err_q;

  always_comb begin
    land_meta.first = land_first_i;
    land_meta.last  = land_last_i;
    land_meta.err   = land_err_i;
    land_meta.off   = land_off_i;
    land_meta.tail  = land_tail_i;
    land_meta.spill = land_spill_i;
  end

  // Landing FIFO: credits equal its depth, so a landing beat always finds room.
  amp_fifo_sync #(
      .Width(LandW),
      .Depth(LandDepth)
  ) u_land_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(lf_wr_valid),
      .wr_ready_o(unused_lf_wr_ready),
      .wr_data_i ({land_meta, land_data_i}),
      .rd_valid_o(lf_rd_valid),
      .rd_ready_i(lf_rd_ready),
      .rd_data_o (lf_rd_data),
      .level_o   (unused_lf_level)
  );

  amp_credit_cnt #(
      .MaxCredits(LandDepth)
  ) u_land_crd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (grant_i),
      .give_i (pop),
      .avail_o(land_ok_o),
      .count_o(crd_count)
  );

  // Input of the realigner: the FIFO's head, or with the FIFO empty the landing beat itself,
  // which is then written into the FIFO only if it is not taken. The FIFO is never written
  // when full: the credits cover every beat held or on its way.
  always_comb begin
    in_valid    = lf_rd_valid || land_valid_i;
    in_meta     = lf_rd_valid ? beat_meta_t'(lf_rd_data[LandW-1:DataW]) : land_meta;
    in_data     = lf_rd_valid ? lf_rd_data[DataW-1:0] : land_data_i;
    lf_rd_ready = pop && lf_rd_valid;
    lf_wr_valid = land_valid_i && !(pop && !lf_rd_valid);
  end

  // Merge: bytes 0 .. DB-off-1 from the held rotated beat, the rest from this one (rotated on
  // the shared read path, amp_rdma).
  always_comb begin
    rot       = in_data;
    low_bytes = {DataBytes{1'b1}} >> in_meta.off;
    for (int unsigned b = 0; b < DataBytes; b++) begin
      low_bits[8*b+:8] = {8{low_bytes[b]}};
    end
    merged = (held_q & low_bits) | (rot & ~low_bits);
  end

  // Response register and the realigner's sequencing
  always_comb begin
    o_free     = !o_valid_q || rsp_ready_i;
    o_load     = 1'b0;
    pop        = 1'b0;
    held_en    = 1'b0;
    tailbeat_d = tailbeat_q;
    o_data_d   = rot;
    o_bytes_d  = BytesW'(DataBytes);
    o_last_d   = 1'b0;
    o_err_d    = amp_pkg::RespOkay;
    if (flush_i) begin
      pop        = in_valid;
      tailbeat_d = 1'b0;
    end else if (tailbeat_q) begin
      // Last beat of a range without spill: from the held beat alone; no input taken
      if (o_free) begin
        o_load     = 1'b1;
        o_data_d   = held_q;
        o_bytes_d  = BytesW'(tailbeat_bytes_q);
        o_last_d   = 1'b1;
        tailbeat_d = 1'b0;
      end
    end else if (in_valid) begin
      if (in_meta.err != amp_pkg::RespOkay) begin
        // Error beat: ends the range, no bytes
        if (o_free) begin
          o_load    = 1'b1;
          pop       = 1'b1;
          o_bytes_d = '0;
          o_last_d  = 1'b1;
          o_err_d   = in_meta.err;
        end
      end else if (in_meta.off == '0) begin
        // Aligned range: beats pass through
        if (o_free) begin
          o_load    = 1'b1;
          pop       = 1'b1;
          o_bytes_d = in_meta.last ? BytesW'(in_meta.tail) : BytesW'(DataBytes);
          o_last_d  = in_meta.last;
        end
      end else if (in_meta.first && !in_meta.last) begin
        // First beat of an unaligned range: held only
        pop     = 1'b1;
        held_en = 1'b1;
      end else if (in_meta.first) begin
        // Single-beat range
        if (o_free) begin
          o_load    = 1'b1;
          pop       = 1'b1;
          o_bytes_d = BytesW'(in_meta.tail);
          o_last_d  = 1'b1;
        end
      end else if (o_free) begin
        // Later beat: one merged output; the last beat may leave a tail beat to follow
        o_load     = 1'b1;
        pop        = 1'b1;
        held_en    = 1'b1;
        o_data_d   = merged;
        o_last_d   = in_meta.last && in_meta.spill;
        o_bytes_d  = o_last_d ? BytesW'(in_meta.tail) : BytesW'(DataBytes);
        tailbeat_d = in_meta.last && !in_meta.spill;
      end
    end
  end

  always_comb begin
    o_valid_d = o_valid_q;
    if (flush_i) begin
      o_valid_d = 1'b0;
    end else if (o_load) begin
      o_valid_d = 1'b1;
    end else if (rsp_ready_i) begin
      o_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tailbeat_q <= 1'b0;
      o_valid_q  <= 1'b0;
    end else begin
      tailbeat_q <= tailbeat_d;
      o_valid_q  <= o_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (held_en) held_q <= rot;
  end

  always_ff @(posedge clk_i) begin
    if (held_en) tailbeat_bytes_q <= in_meta.tail;
  end

  always_ff @(posedge clk_i) begin
    if (o_load) begin
      o_data_q  <= o_data_d;
      o_bytes_q <= o_bytes_d;
      o_last_q  <= o_last_d;
      o_err_q   <= o_err_d;
    end
  end

  assign rsp_valid_o = o_valid_q;
  assign rsp_data_o = o_data_q;
  assign rsp_bytes_o = o_bytes_q;
  assign rsp_last_o = o_last_q;
  assign rsp_err_o = o_err_q;
  assign empty_o = (crd_count == ($clog2(LandDepth + 1))'(LandDepth)) && !o_valid_q && !tailbeat_q;

endmodule
