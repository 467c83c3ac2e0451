// amp_seg_job_prep: split and prepared segments of one job-table entry (amp_seg_job;
//   doc/units/segment_scheduler.rst, "Segment split", "Job layer" and "Output placement").
// Function: splits the entry's job (amp_seg_split: the segment count), then computes segment
//   1, 2, .. n - 1 in order: its start, its priming P = min(p, start), its first source byte
//   src + start - P and its staging base (offset from dst), and pushes the four values into a
//   FIFO of NumLanes - 1 prepared segments, read by the entry's dispatch (prep_*). A stopped
//   job's leftovers are drained outside Run, before the next job's first push.
// Latency: split_start_i to split_done_o 4 cycles; run_start_i to the first prepared segment
//   38 + 65 cycles plus the FIFO's 1 (start, staging base); each later segment 105 cycles after
//   the push before it, while the FIFO has room.
// Handshakes: split_start_i is a pulse (split results held until the next start); prep_* is
//   valid/ready (AXI-style), the FIFO's read side.
module amp_seg_job_prep #(
    parameter  int unsigned NumLanes = 4,
    localparam int unsigned IdxW     = 14,
    localparam int unsigned LanesW   = $clog2(NumLanes + 1),
    localparam int unsigned AddrW    = amp_cfg_pkg::AxiAddrW
) (
    // Clock and synchronous active-low reset
    input  logic              clk_i,
    input  logic              rst_ni,
    // Job state and fields (registered at the entry's intake)
    input  logic              run_i,
    input  logic              run_start_i,
    input  logic [      31:0] len_i,
    input  logic [LanesW-1:0] lanes_i,
    input  logic [      15:0] prime_i,
    input  logic [ AddrW-1:0] src_i,
    input  logic [      31:0] cap_i,
    // Split: start pulse, busy and done, segment count
    input  logic              split_start_i,
    output logic              split_busy_o,
    output logic              split_done_o,
    output logic [  IdxW-1:0] count_o,
    // Prepared segments in order from segment 1: start, priming, first source byte, staging
    // base (offset from dst)
    output logic              prep_valid_o,
    input  logic              prep_ready_i,
    output logic [      31:0] prep_start_o,
    output logic [      15:0] prep_prime_o,
    output logic [ AddrW-1:0] prep_src_o,
    output logic [      31:0] prep_base_o
);

  if ((NumLanes & (NumLanes - 1)) != 0 || NumLanes < 2) begin : gen_check_lanes
    $fatal(1, "amp_seg_job_prep: the lane count must be a power of two, at least 2");
  end

  logic        st_pend_q;
  logic        st_wait_q;
  logic [13:0] pr_idx_q;
  logic        start_req_ready;
  logic        start_valid;
  logic [31:0] start_value;
  logic        place_req_valid;
  logic        place_req_ready;
  logic [31:0] place_start;
  logic        place_valid;
  logic [31:0] place_offset;
  logic        st_capture;
  logic        place_capture;
  logic        place_pend_q;
  logic        place_wait_q;
  logic [31:0] pr_start_q;

  amp_seg_split #(
      .MaxLanes(NumLanes)
  ) u_split (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .split_start_i    (split_start_i),
      .split_len_i      (len_i),
      .split_lanes_i    (lanes_i),
      .split_prime_i    (prime_i),
      .split_busy_o     (split_busy_o),
      .split_done_o     (split_done_o),
      .split_count_o    (count_o),
      .start_req_valid_i(st_pend_q),
      .start_req_ready_o(start_req_ready),
      .start_idx_i      (pr_idx_q),
      .start_valid_o    (start_valid),
      .start_o          (start_value),
      .place_req_valid_i(place_req_valid),
      .place_req_ready_o(place_req_ready),
      .place_start_i    (place_start),
      .place_cap_i      (cap_i),
      .place_len_i      (len_i),
      .place_valid_o    (place_valid),
      .place_offset_o   (place_offset)
  );

  always_comb begin
    place_req_valid = place_pend_q;
    place_start = pr_start_q;
    st_capture = st_wait_q && !st_pend_q && start_valid;
    place_capture = place_wait_q && !st_wait_q && !place_pend_q && place_valid;
  end

  // Prepared segments: pr_idx's start (amp_seg_split), then its priming P = min(p, start) and
  // first source byte src + start - P in two stages (a 32-bit compare and subtract, then a
  // 48-bit add), beside its staging base; the four values enter the FIFO together, and the
  // next segment's computation starts once they have. The FIFO holds NumLanes - 1 segments
  // beyond the dispatch's next one, so every segment of a side-by-side job is prepared while
  // the job waits for lanes. Whatever a stopped job left in it is drained outside Run, before
  // the next job's first push (the split alone takes longer than the FIFO's depth).
  localparam int unsigned PrepDepth = NumLanes - 1;
  localparam int unsigned PrepW = 32 + 16 + AddrW + 32;

  logic                           pr_full_q;
  logic                           pr_push;
  logic [                   15:0] pr_prime_q;
  logic [                   31:0] pr_off_q;
  logic [              AddrW-1:0] pr_src_q;
  logic [                   31:0] pr_base_q;
  logic                           pr_off_en_q;
  logic                           pr_src_en_q;
  logic                           pf_wr_ready;
  logic                           pf_rd_valid;
  logic                           pf_pop;
  logic [              PrepW-1:0] pf_rd_data;
  logic [$clog2(PrepDepth+1)-1:0] pf_level;

  always_comb begin
    pr_push = run_i && pr_full_q && pf_wr_ready;
    pf_pop  = (prep_ready_i || !run_i) && pf_rd_valid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_pend_q    <= 1'b0;
      st_wait_q    <= 1'b0;
      place_pend_q <= 1'b0;
      place_wait_q <= 1'b0;
      pr_full_q    <= 1'b0;
    end else if (run_start_i) begin
      // Segment 0's limit is the staging base of segment 1, at segment 1's start.
      st_pend_q    <= 1'b1;
      st_wait_q    <= 1'b1;
      place_pend_q <= 1'b0;
      place_wait_q <= 1'b1;
      pr_full_q    <= 1'b0;
    end else begin
      if (st_pend_q && start_req_ready) st_pend_q <= 1'b0;
      if (st_capture) begin
        st_wait_q    <= 1'b0;
        place_pend_q <= 1'b1;
      end
      if (place_req_valid && place_req_ready) place_pend_q <= 1'b0;
      if (place_capture) begin
        place_wait_q <= 1'b0;
        pr_full_q    <= 1'b1;
      end
      if (pr_push) begin
        pr_full_q <= 1'b0;
        if (pr_idx_q + IdxW'(1) < count_o) begin
          st_pend_q    <= 1'b1;
          st_wait_q    <= 1'b1;
          place_wait_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_start_i) begin
      pr_idx_q <= 14'd1;
    end else if (pr_push) begin
      pr_idx_q <= pr_idx_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_capture) pr_start_q <= start_value;
    if (place_capture) pr_base_q <= place_offset;
  end

  // The base is ready at least 65 cycles after the start, so the two stages of the priming
  // and source address are done by then.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pr_off_en_q <= 1'b0;
      pr_src_en_q <= 1'b0;
    end else begin
      pr_off_en_q <= st_capture;
      pr_src_en_q <= pr_off_en_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pr_off_en_q) begin
      pr_prime_q <= (32'(prime_i) < pr_start_q) ? prime_i : pr_start_q[15:0];
      pr_off_q   <= pr_start_q - ((32'(prime_i) < pr_start_q) ? 32'(prime_i) : pr_start_q);
    end
    if (pr_src_en_q) pr_src_q <= src_i + AddrW'(pr_off_q);
  end

  amp_fifo_sync #(
      .Width(PrepW),
      .Depth(PrepDepth)
  ) u_prep_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(pr_push),
      .wr_ready_o(pf_wr_ready),
      .wr_data_i ({pr_start_q, pr_prime_q, pr_src_q, pr_base_q}),
      .rd_valid_o(pf_rd_valid),
      .rd_ready_i(pf_pop),
      .rd_data_o (pf_rd_data),
      .level_o   (pf_level)
  );

  always_comb begin
    prep_valid_o = pf_rd_valid;
    {prep_start_o, prep_prime_o, prep_src_o, prep_base_o} = pf_rd_data;
  end

  logic unused_prep;
  assign unused_prep = ^pf_level;

endmodule
