// amp_seg_job_place: segment slots, checksum combine and output placement of one job-table
//   entry (amp_seg_job; doc/units/segment_scheduler.rst, "Job layer" and "Output placement").
// Function: keeps a slot per segment from its dispatch until it is final and combined (staged
//   or in place, released, staging address, capacity, length, bytes, CRC-32, Adler-32, index);
//   combines the slots' checksums in segment order (amp_cksum_comb); walks the ended segments
//   in order (plc_idx, final end F = dst + plc_off), issuing a staged segment's move to the
//   shared mover (mv_*) and releasing a held one at F once every segment before it is final
//   (rel_*); counts final segments (fin_idx) and the bytes the job produced, and reports the
//   errors of segment ends and failed moves (err_new_*).
// Latency: a placement step every other cycle at most (F is a register loaded in the cycle
//   after plc_off changes); a move's result steps fin_idx in the cycle it is taken; 33 cycles a
//   combine.
// Handshakes: rel_*, mv_cmd_*, mv_done_* are AXI-style (rel_valid_o falls without a take when
//   the held segment ends, spilled); fin_valid_i and seg_fire_i are taken always; lane inputs
//   are levels.
module amp_seg_job_place #(
    parameter  int unsigned NumLanes = 4,
    localparam int unsigned SlotW    = (NumLanes > 1) ? $clog2(NumLanes) : 1,
    localparam int unsigned IdxW     = 14,
    localparam int unsigned LanesW   = $clog2(NumLanes + 1),
    localparam int unsigned AddrW    = amp_cfg_pkg::AxiAddrW
) (
    // Clock and synchronous active-low reset
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Job state and fields: Run, its first cycle, the stop level, an error already seen
    input  logic                                        run_i,
    input  logic                                        run_start_i,
    input  logic                                        stop_i,
    input  logic                                        err_seen_i,
    input  logic              [   AddrW-1:0]            dst_i,
    input  logic              [    IdxW-1:0]            count_i,
    // Dispatch of segment disp_idx: in place or held, size, registered command's destination
    input  logic                                        seg_fire_i,
    input  logic              [    IdxW-1:0]            disp_idx_i,
    input  logic                                        disp_in_place_i,
    input  logic              [        31:0]            disp_size_i,
    input  logic              [   AddrW-1:0]            seg_dst_addr_i,
    input  logic              [        31:0]            seg_dst_cap_i,
    // Lane status: lane runs a segment of the job (its feeder took the command), slot, feeder
    input  logic              [NumLanes-1:0]            lane_job_i,
    input  logic              [NumLanes-1:0][SlotW-1:0] lane_slot_i,
    input  logic              [NumLanes-1:0]            fd_done_i,
    input  logic              [NumLanes-1:0][     31:0] fd_crc_i,
    input  logic              [NumLanes-1:0][     31:0] fd_adler_i,
    // Segment end: slot, the segment's own error, bytes written
    input  logic                                        fin_valid_i,
    input  logic              [   SlotW-1:0]            fin_slot_i,
    input  amp_pkg::amp_err_e                           fin_err_i,
    input  logic              [        31:0]            fin_bytes_i,
    // Release of a held segment: its slot, final address and capacity
    output logic                                        rel_valid_o,
    input  logic                                        rel_ready_i,
    output logic              [   SlotW-1:0]            rel_slot_o,
    output logic              [   AddrW-1:0]            rel_addr_o,
    output logic              [        31:0]            rel_cap_o,
    // Moves to the shared output mover: command, and its result in this entry's command order
    output logic                                        mv_cmd_valid_o,
    input  logic                                        mv_cmd_ready_i,
    output logic              [   AddrW-1:0]            mv_cmd_src_o,
    output logic              [   AddrW-1:0]            mv_cmd_dst_o,
    output logic              [        31:0]            mv_cmd_len_o,
    input  logic                                        mv_done_valid_i,
    output logic                                        mv_done_ready_o,
    input  amp_pkg::amp_err_e                           mv_done_err_i,
    input  logic              [        31:0]            mv_done_bytes_i,
    // Walk state for the dispatch: final and combined indices, placement offset and steps, a
    // final step waiting for a move's result
    output logic              [    IdxW-1:0]            fin_idx_o,
    output logic              [    IdxW-1:0]            comb_idx_o,
    output logic              [        31:0]            plc_off_o,
    output logic                                        plc_step_o,
    output logic                                        fin_step_o,
    output logic                                        fin_wait_mv_o,
    // Error of a segment end or a failed move, with its segment index
    output logic                                        err_new_o,
    output amp_pkg::amp_err_e                           err_new_code_o,
    output logic              [    IdxW-1:0]            err_new_idx_o,
    // Result side: all segments combined, running checksums, produced bytes, moves in flight
    output logic                                        comb_all_o,
    output logic              [        31:0]            run_crc_o,
    output logic              [        31:0]            run_adler_o,
    output logic              [        31:0]            produced_o,
    output logic                                        mv_busy_o
);

  import amp_pkg::*;

  if ((NumLanes & (NumLanes - 1)) != 0 || NumLanes < 2) begin : gen_check_lanes
    $fatal(1, "amp_seg_job_place: the lane count must be a power of two, at least 2");
  end

  logic [ IdxW-1:0] fin_idx_q;
  logic [ IdxW-1:0] plc_idx_q;
  logic [     31:0] plc_off_q;
  logic [ IdxW-1:0] comb_idx_q;
  logic             plc_step;
  logic             fin_step;
  logic             fin_wait_mv;
  logic [SlotW-1:0] disp_slot;

  assign disp_slot = disp_idx_i[SlotW-1:0];

  // ---------------------------------------------------------------------------------------------
  // Segment slots: segment i uses slot i mod NumLanes from its dispatch until it is final and
  // its checksum combined (the dispatch's retire index passes it)
  // ---------------------------------------------------------------------------------------------
  logic [NumLanes-1:0]            sl_staged_q;
  logic [NumLanes-1:0]            sl_rel_q;
  logic [NumLanes-1:0][AddrW-1:0] sl_saddr_q;
  logic [NumLanes-1:0][     31:0] sl_cap_q;
  logic [NumLanes-1:0][     31:0] sl_len_q;
  logic [NumLanes-1:0]            sl_done_q;
  logic [NumLanes-1:0][     31:0] sl_bytes_q;
  logic [NumLanes-1:0]            sl_ck_q;
  logic [NumLanes-1:0][     31:0] sl_crc_q;
  logic [NumLanes-1:0][     31:0] sl_adler_q;
  logic [NumLanes-1:0][ IdxW-1:0] sl_idx_q;
  logic [NumLanes-1:0]            sl_ck_take;
  logic [NumLanes-1:0][     31:0] sl_ck_crc;
  logic [NumLanes-1:0][     31:0] sl_ck_adler;

  // Checksum capture: the lane running the slot's segment has its feeder done level.
  always_comb begin
    for (int unsigned s = 0; s < NumLanes; s++) begin
      sl_ck_take[s]  = 1'b0;
      sl_ck_crc[s]   = '0;
      sl_ck_adler[s] = '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (lane_job_i[l] && (lane_slot_i[l] == SlotW'(s)) && fd_done_i[l]) begin
          sl_ck_take[s]  = !sl_ck_q[s];
          sl_ck_crc[s]   = fd_crc_i[l];
          sl_ck_adler[s] = fd_adler_i[l];
        end
      end
    end
  end

  for (genvar s = 0; s < NumLanes; s++) begin : gen_slot
    logic disp_here;
    logic fin_here;
    logic rel_here;

    assign disp_here = seg_fire_i && (disp_slot == SlotW'(s));
    assign rel_here  = rel_valid_o && rel_ready_i && (rel_slot_o == SlotW'(s));
    assign fin_here  = fin_valid_i && (fin_slot_i == SlotW'(s));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        sl_done_q[s] <= 1'b0;
        sl_ck_q[s]   <= 1'b0;
        sl_rel_q[s]  <= 1'b0;
      end else if (disp_here) begin
        sl_done_q[s] <= 1'b0;
        sl_ck_q[s]   <= 1'b0;
        sl_rel_q[s]  <= 1'b0;
      end else begin
        if (fin_here) sl_done_q[s] <= 1'b1;
        if (rel_here) sl_rel_q[s] <= 1'b1;
        if (sl_ck_take[s]) sl_ck_q[s] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (disp_here) begin
        sl_staged_q[s] <= !disp_in_place_i;
        sl_saddr_q[s]  <= seg_dst_addr_i;
        sl_cap_q[s]    <= seg_dst_cap_i;
        sl_len_q[s]    <= disp_size_i;
        sl_idx_q[s]    <= disp_idx_i;
      end
      if (fin_here) sl_bytes_q[s] <= fin_bytes_i;
      if (sl_ck_take[s]) begin
        sl_crc_q[s]   <= sl_ck_crc[s];
        sl_adler_q[s] <= sl_ck_adler[s];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Checksum combine in segment order
  // ---------------------------------------------------------------------------------------------
  logic [SlotW-1:0] comb_slot;
  logic             comb_req_valid;
  logic             comb_req_ready;
  logic             comb_res_valid;
  logic [     31:0] comb_res_crc;
  logic [     31:0] comb_res_adler;
  logic [     31:0] run_crc_q;
  logic [     31:0] run_adler_q;

  always_comb begin
    comb_slot      = comb_idx_q[SlotW-1:0];
    comb_req_valid = run_i && (comb_idx_q < disp_idx_i) && sl_ck_q[comb_slot];
    comb_all_o     = (comb_idx_q == count_i);
  end

  amp_cksum_comb u_comb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (run_start_i),
      .req_valid_i  (comb_req_valid),
      .req_ready_o  (comb_req_ready),
      .req_crc_a_i  (run_crc_q),
      .req_adler_a_i(run_adler_q),
      .req_crc_b_i  (sl_crc_q[comb_slot]),
      .req_adler_b_i(sl_adler_q[comb_slot]),
      .req_len_b_i  (sl_len_q[comb_slot]),
      .res_valid_o  (comb_res_valid),
      .res_ready_i  (1'b1),
      .res_crc_o    (comb_res_crc),
      .res_adler_o  (comb_res_adler)
  );

  always_ff @(posedge clk_i) begin
    if (run_start_i) begin
      comb_idx_q  <= '0;
      run_crc_q   <= 32'h0000_0000;
      run_adler_q <= 32'h0000_0001;
    end else if (comb_res_valid) begin
      comb_idx_q  <= comb_idx_q + 1'b1;
      run_crc_q   <= comb_res_crc;
      run_adler_q <= comb_res_adler;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Placement and final state. plc_idx walks the segments in order as they end: its final end
  // F (plc_off) is known once every earlier segment has ended, so a staged segment's move is
  // issued then, without waiting for the moves before it; the mover keeps several moves in
  // flight. fin_idx follows: a segment is final when it ended in place (or empty), or when its
  // move is done (moves finish in order, so the mover's next result is fin_idx's).
  // ---------------------------------------------------------------------------------------------
  logic [SlotW-1:0] plc_slot;
  logic             plc_ready;
  logic             plc_direct;
  logic [SlotW-1:0] fin_slot;
  logic             fin_direct;
  logic             mv_cmd_fire;
  logic             mv_done_fire;
  logic [ LanesW:0] mv_out_q;
  logic             plc_cur_q;
  logic [AddrW-1:0] plc_addr_q;
  logic [     31:0] fin_off_q;
  logic             mv_fail_q;
  logic             mv_fail_now;
  logic             mv_fail_first;
  logic             mv_wr_err;
  logic             wr_fail_here;
  logic [     31:0] wr_fail_bytes_q;

  // The final address F = dst + plc_off is a register of its own (plc_addr), loaded in the
  // cycle after plc_off changes: the mover's command and the release take it, and a staged
  // segment's staging address (sl_saddr, from its registered command) through a 4:1 slot
  // choice only, with no 48-bit add behind the choice. A placement step waits for a current
  // plc_addr, so the walk takes at most one segment every other cycle.
  always_comb begin
    plc_slot = plc_idx_q[SlotW-1:0];
    plc_ready = run_i && !stop_i && (plc_idx_q < disp_idx_i) && sl_done_q[plc_slot] && plc_cur_q;
    plc_direct = !sl_staged_q[plc_slot] || sl_rel_q[plc_slot] || (sl_bytes_q[plc_slot] == '0);
    mv_cmd_valid_o = plc_ready && !plc_direct;
    mv_cmd_src_o = sl_saddr_q[plc_slot];
    mv_cmd_dst_o = plc_addr_q;
    mv_cmd_len_o = sl_bytes_q[plc_slot];
    mv_cmd_fire = mv_cmd_valid_o && mv_cmd_ready_i;
    plc_step = plc_ready && (plc_direct || mv_cmd_ready_i);
    fin_slot = fin_idx_q[SlotW-1:0];
    fin_direct = !sl_staged_q[fin_slot] || sl_rel_q[fin_slot] || (sl_bytes_q[fin_slot] == '0);
    fin_wait_mv = (fin_idx_q < plc_idx_q) && !fin_direct;
    // After a stop the results of the moves still in flight are drained, whatever fin_idx.
    mv_done_ready_o = stop_i || fin_wait_mv;
    mv_done_fire = mv_done_valid_i && mv_done_ready_o;
    fin_step      = ((fin_idx_q < plc_idx_q) && fin_direct && !stop_i) ||
                    (mv_done_fire && (mv_done_err_i == ErrNone));
    mv_busy_o = (mv_out_q != '0);
  end

  // Moves of this job in the shared mover (taken, result not yet taken).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mv_out_q <= '0;
    end else begin
      mv_out_q <= mv_out_q + (LanesW + 1)'(mv_cmd_fire) - (LanesW + 1)'(mv_done_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      plc_cur_q <= 1'b0;
    end else begin
      plc_cur_q <= !(run_start_i || plc_step);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!plc_cur_q) plc_addr_q <= dst_i + AddrW'(plc_off_q);
  end

  // Release: once every segment before fin_idx is final (their sizes known and every move
  // done, so no staged byte below is still unread), a held segment fin_idx that has not ended
  // writes at F = plc_addr with the capacity of its staging slot, B_{i+1} - B_i (F <= B_i, so
  // it stays below B_{i+1}, and it overflows exactly when it would staged, whatever the
  // timing); a segment that ends unreleased spilled and is moved as staged.
  always_comb begin
    rel_valid_o = run_i && !stop_i && (fin_idx_q < disp_idx_i) && (plc_idx_q == fin_idx_q) &&
                  sl_staged_q[fin_slot] && !sl_rel_q[fin_slot] && !sl_done_q[fin_slot] &&
                  plc_cur_q;
    rel_slot_o = fin_slot;
    rel_addr_o = plc_addr_q;
    rel_cap_o = sl_cap_q[fin_slot];
  end

  always_ff @(posedge clk_i) begin
    if (run_start_i) begin
      plc_idx_q <= '0;
      plc_off_q <= '0;
    end else if (plc_step) begin
      plc_idx_q <= plc_idx_q + 1'b1;
      plc_off_q <= plc_off_q + sl_bytes_q[plc_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_start_i) begin
      fin_idx_q <= '0;
    end else if (fin_step) begin
      fin_idx_q <= fin_idx_q + 1'b1;
    end
  end

  // A failed move of segment fin_idx leaves its segment not final, while plc_off already counts
  // it (and the segments placed after it): the job's produced is then based on fin_off, the
  // moved segment's final offset F. Results come in command order, so every earlier move's
  // result was taken before this one and fin_off is F. fin_off stops at the failure (moves
  // still in flight are drained after the stop and may still finish, behind the gap).
  always_ff @(posedge clk_i) begin
    if (run_start_i) begin
      fin_off_q <= '0;
    end else if (fin_step && !mv_fail_q) begin
      fin_off_q <= fin_off_q + sl_bytes_q[fin_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mv_fail_q <= 1'b0;
    end else if (run_start_i) begin
      mv_fail_q <= 1'b0;
    end else if (mv_fail_now) begin
      mv_fail_q <= 1'b1;
    end
  end

  always_comb begin
    mv_fail_now   = mv_done_fire && (mv_done_err_i != ErrNone);
    mv_fail_first = mv_fail_now && !mv_fail_q;
    mv_wr_err     = (mv_done_err_i == ErrWrSlverr) || (mv_done_err_i == ErrWrDecerr);
  end

  // Bytes in place past the base of produced (plc_off, or fin_off after a failed move) before
  // a destination write error: a segment written at its final address (the first, or a
  // released one: every segment before it is placed) that ends with a write error as the
  // job's first error holds its bytes before the failed burst (fin_bytes) there; a failed
  // move's write (the mover's done_bytes, counted from F) holds its bytes before the failed
  // burst, which its earlier bursts wrote. A staged segment's bytes are not in place, and a
  // move that failed by a read error adds none (its segment is not final). The first failed
  // move sets the value whatever came before it: it lies lowest in stream order (every
  // segment before it is final, and no segment after it is in place while it is in flight).
  always_comb begin
    wr_fail_here = fin_valid_i && !err_seen_i && (fin_err_i == ErrWrSlverr ||
                   fin_err_i == ErrWrDecerr) && !mv_fail_now &&
                   (!sl_staged_q[fin_slot_i] || sl_rel_q[fin_slot_i]) &&
                   (sl_idx_q[fin_slot_i] == plc_idx_q);
  end

  always_ff @(posedge clk_i) begin
    if (run_start_i) begin
      wr_fail_bytes_q <= '0;
    end else if (mv_fail_first) begin
      wr_fail_bytes_q <= mv_wr_err ? mv_done_bytes_i : '0;
    end else if (wr_fail_here) begin
      wr_fail_bytes_q <= fin_bytes_i;
    end
  end

  // Errors: a segment's own error at its end, or a failed move of segment fin_idx.
  always_comb begin
    err_new_o      = 1'b0;
    err_new_code_o = ErrNone;
    err_new_idx_o  = '0;
    if (mv_fail_now) begin
      err_new_o      = 1'b1;
      err_new_code_o = mv_done_err_i;
      err_new_idx_o  = fin_idx_q;
    end else if (fin_valid_i && (fin_err_i != ErrNone)) begin
      err_new_o      = 1'b1;
      err_new_code_o = fin_err_i;
      err_new_idx_o  = sl_idx_q[fin_slot_i];
    end
  end

  always_comb begin
    fin_idx_o     = fin_idx_q;
    comb_idx_o    = comb_idx_q;
    plc_off_o     = plc_off_q;
    plc_step_o    = plc_step;
    fin_step_o    = fin_step;
    fin_wait_mv_o = fin_wait_mv;
    run_crc_o     = run_crc_q;
    run_adler_o   = run_adler_q;
    produced_o    = (mv_fail_q ? fin_off_q : plc_off_q) + wr_fail_bytes_q;
  end

  logic unused_place;
  assign unused_place = comb_req_ready;

endmodule
