// amp_inf_lane: one inflate lane with its copy engine.
// Function: the lane controller, input bit buffer, header parser, dynamic block header parser,
//   table fills (litlen, distance), decode loop, an 8-entry command FIFO, the copy engine, the
//   context record unit (stateful jobs), the Zstandard frame walk (format 3) and the LZ4 block
//   decoder (format 4). One job at a time; doc/units/inflate_lane.rst,
//   doc/units/zstd_decoder.rst, doc/units/lz4_decoder.rst.
// Latency: see the units: block header 1 cycle, one symbol (with its distance) per cycle in
//   Huffman blocks, 16 bytes per cycle in stored blocks.
// Handshakes: job_valid_i/job_ready_o and done_valid_o/done_ready_i AXI-style; abort_i is a
//   one-cycle pulse already matched against the lane's job (by the dispatcher). rd and wr are
//   amp_rd_if and amp_wr_if requesters, blk the amp_dbg_blk_if lane side, win_hist the
//   amp_dbg_win_if target of the history; amp_inf_lane_flat gives them flat ports for unit
//   synthesis.
module amp_inf_lane
  import amp_inf_pkg::*;
#(
    parameter int unsigned DataW    = 256,
    parameter int unsigned RdChunks = 4,
    parameter int unsigned RdChunkBeats = 8,
    // Write bursts the write DMA keeps awaiting their response
    parameter int unsigned MaxWrOut = amp_cfg_pkg::max_wr_outstanding(amp_cfg_pkg::ConfigServer)
) (
    // Clock and synchronous active-low reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Job from the dispatcher
    input  logic                            job_valid_i,
    output logic                            job_ready_o,
    input  amp_pkg::amp_desc_t              job_desc_i,
    input  amp_pkg::amp_job_tag_t           job_tag_i,
    input  logic                            abort_i,
    // Result
    output logic                            done_valid_o,
    input  logic                            done_ready_i,
    output amp_pkg::amp_job_tag_t           done_tag_o,
    output amp_pkg::amp_job_result_t        done_result_o,
    // Status; the context record of the stateful job the lane holds (job order of a stream)
    output logic                            busy_o,
    output logic                            ctx_busy_o,
    output logic                     [47:0] ctx_addr_o,
    // Source reads (read-DMA requester)
           amp_rd_if.requester              rd,
    // Destination writes (write-DMA requester)
           amp_wr_if.requester              wr,
    // Block-boundary hold and step
           amp_dbg_blk_if.lane              blk,
    // Debug window into the copy engine's history
           amp_dbg_win_if.tgt               win_hist,
    // Debug events: literal/length symbols, block end, decode held by the copy engine
    output logic                     [ 1:0] evt_symbols_o,
    output logic                            evt_block_end_o,
    output logic                            evt_stall_decode_o
);

  localparam int unsigned AvailW = $clog2(2 * DataW + 1);
  // Byte offset in an 8-beat burst block (the write DMA's burst boundaries)
  localparam int unsigned BlkW = $clog2(amp_cfg_pkg::AxiMaxBurstBeats * DataW / 8);
  localparam int unsigned CmdDepth = 8;
  localparam int unsigned CmdLevelW = $clog2(CmdDepth + 1);
  // Room for the tokens that can still be in the decode loop's T1 and T2 stages
  localparam logic [CmdLevelW-1:0] CmdRoomLevel = CmdLevelW'(CmdDepth - 4);

  if (rd.DataW != DataW || wr.DataW != DataW) begin : gen_check_if_width
    $fatal(1, "amp_inf_lane: the read or write interface's DataW differs from DataW");
  end

  // Bit buffer
  logic                                           bb_clear;
  logic                  [              WinW-1:0] win;
  logic                  [                 127:0] bb_bytes;
  logic                  [            AvailW-1:0] avail;
  logic                                           in_end;
  logic                                           src_end;
  logic                  [                  31:0] abs_pos;
  logic                  [                   1:0] rd_err;
  logic                  [                   7:0] adv;
  logic                  [                   7:0] ctrl_adv;
  logic                  [                   7:0] hdr_adv;
  logic                  [                   7:0] dec_adv;
  logic                  [                   7:0] dyn_adv;
  logic                  [         AdvOwners-1:0] adv_owner;
  // Header parser
  logic                                           hdr_start;
  logic                                           hdr_done;
  logic                                           hdr_err;
  amp_pkg::amp_err_e                              hdr_err_code;
  logic                  [                  31:0] hdr_err_off;
  // Dynamic header
  logic                                           dyn_start;
  logic                                           dyn_done;
  logic                                           dyn_err;
  amp_pkg::amp_err_e                              dyn_err_code;
  logic                  [                  31:0] dyn_err_off;
  logic                  [           LenIdxW-1:0] dyn_nlen;
  logic                  [           LenIdxW-1:0] dyn_ndist;
  amp_inf_next_t                                  dyn_lit_next;
  amp_inf_next_t                                  dyn_dist_next;
  logic                                           dyn_lit_single;
  logic                  [                   3:0] dyn_lit_len;
  logic                  [                   3:0] dyn_dist_len;
  // Table fill
  logic                                           fill_start;
  logic                                           fill_fixed;
  logic                                           fill_clear;
  logic                                           fill_done;
  logic                                           fill_fixed_q;
  logic                                           lit_fill_busy;
  logic                                           lit_fill_done;
  logic                                           lit_fill_done_q;
  logic                  [           LenIdxW-1:0] lit_fill_sym;
  logic                  [           LenGrpW-1:0] lit_fill_grp;
  logic                  [        LenGrpSyms-1:0] lit_fill_nz;
  logic                  [        LenGrpSyms-1:0] dyn_lit_nz;
  logic                  [           LenGrpW-1:0] dist_fill_grp;
  logic                  [                   3:0] lit_fill_len;
  logic                                           lit_root_we;
  logic                  [       LitRootBits-1:0] lit_root_idx;
  logic                  [                   3:0] lit_root_len;
  logic                                           lit_sub_we;
  logic                  [          LitAddrW-1:0] lit_sub_addr;
  amp_inf_entry_t                                 lit_data;
  logic                                           dist_fill_busy;
  logic                                           dist_fill_done;
  logic                                           dist_fill_done_q;
  logic                  [           LenIdxW-1:0] dist_fill_sym;
  logic                  [                   3:0] dist_fill_len;
  logic                                           dist_root_we;
  logic                  [      DistRootBits-1:0] dist_root_idx;
  logic                  [                   3:0] dist_root_len;
  logic                                           dist_sub_we;
  logic                  [         DistAddrW-1:0] dist_sub_addr;
  amp_inf_entry_t                                 dist_data;
  // Decode
  logic                                           dec_job_start;
  logic                                           dec_start;
  logic                                           dec_stop;
  logic                                           dec_busy;
  logic                                           dec_eob;
  logic                                           dec_err;
  amp_pkg::amp_err_e                              dec_err_code;
  logic                  [                  31:0] dec_err_off;
  logic                  [                  31:0] produced;
  logic                  [                  31:0] room;
  logic                                           chunk_valid;
  amp_copy_op_e                                   chunk_op;
  amp_copy_mode_e                                 chunk_mode;
  logic                  [          CopyCntW-1:0] chunk_bytes;
  logic                  [       CopyBytes*8-1:0] chunk_data;
  logic                                           end_push;
  logic                                           cmd_push;
  amp_copy_cmd_t                                  cmd_wdata;
  logic                                           cmd_room;
  logic                                           cmdq_empty;
  logic                                           cmdq_valid;
  logic                                           cmdq_ready;
  amp_copy_cmd_t                                  cmdq_rdata;
  logic                  [         CmdLevelW-1:0] cmdq_level;
  logic                                           unused_cmdq_wready;
  // Copy engine
  logic                                           copy_start;
  logic                                           copy_idle;
  logic                  [                  31:0] out_crc;
  logic                  [                  31:0] out_adler;
  logic                  [                  31:0] out_snap;
  logic                                           ck_busy;
  logic                                           copy_done;
  amp_pkg::amp_err_e                              copy_done_err;
  logic                  [                  31:0] copy_done_bytes;
  logic                                           copy_wr_err;
  logic                                           copy_wr_open;
  logic                                           zs_ck_upd;
  logic                  [                  31:0] zs_wr_ck;
  logic                                           zs_ck_busy;
  // Job
  amp_pkg::amp_desc_t                             desc_q;
  amp_pkg::amp_job_tag_t                          tag_q;
  logic                                           job_take;
  // Stateful jobs
  logic                                           rd_rec;
  logic                                           rng_valid;
  logic                                           rng_ready;
  logic                  [                  47:0] rng_addr;
  logic                  [                  31:0] rng_len;
  logic                                           rd_run;
  logic                                           rd_sink;
  logic                                           bb_in_ready;
  logic                  [$clog2(RdChunks+1)-1:0] rd_credits;
  logic                                           bb_in_last;
  logic                                           beat_take;
  logic                                           ctrl_chunk_valid;
  amp_copy_mode_e                                 ctrl_chunk_mode;
  logic                  [          CopyCntW-1:0] ctrl_chunk_bytes;
  logic                  [       CopyBytes*8-1:0] ctrl_chunk_data;
  logic                                           ctrl_end;
  logic                                           ctx_cmd_valid;
  amp_copy_op_e                                   ctx_cmd_op;
  logic                  [          CopyCntW-1:0] ctx_cmd_bytes;
  logic                  [       CopyBytes*8-1:0] ctx_cmd_data;
  logic                                           ctx_end;
  logic                                           ck_load;
  logic                  [                  16:0] dec_hist;
  logic                                           fld_we;
  logic                                           rec_ok;
  logic                  [                   2:0] rec_resume;
  logic                                           rec_bfinal;
  logic                  [                  15:0] rec_tail_bytes;
  logic                  [                   7:0] rec_tail_lead;
  logic                  [                  15:0] rec_srem;
  logic                  [                   7:0] rec_replay_lead;
  logic                  [                  16:0] rec_hist;
  logic                  [                  31:0] rec_total;
  logic                  [                  31:0] rec_cksum;
  logic                                           dyn_begin;
  logic                  [                  31:0] dyn_begin_abs;
  logic                                           dyn_end;
  logic                                           save_start;
  logic                                           save_open;
  logic                  [                   2:0] sv_resume;
  logic                                           sv_bfinal;
  logic                  [                  15:0] sv_srem;
  logic                  [                  31:0] sv_rp;
  logic                  [                  31:0] sv_end_bytes;
  logic                  [                  31:0] sv_total;
  logic                                           tail_fits;
  logic                  [                  31:0] sv_cksum;
  logic                                           save_busy;
  logic                                           save_done;
  amp_pkg::amp_err_e                              save_err;
  logic                                           wopen;
  logic                  [                  47:0] wopen_addr;
  logic                  [                  31:0] wopen_cap;
  // Zstandard frame walk and its content checksum
  logic                                           zs_start;
  logic                                           zs_run;
  logic                  [                   7:0] zs_adv;
  logic                                           zs_chunk_valid;
  amp_copy_op_e                                   zs_chunk_op;
  logic                  [          CopyCntW-1:0] zs_chunk_bytes;
  logic                  [       CopyBytes*8-1:0] zs_chunk_data;
  logic                                           zs_done;
  logic                                           zs_fail;
  amp_pkg::amp_err_e                              zs_fail_code;
  logic                  [                  31:0] zs_fail_off;
  logic                  [                  31:0] zs_checksum;
  logic                                           xxh_clear;
  logic                                           xxh_final;
  logic                                           xxh_done;
  logic                  [                  63:0] xxh_value;
  // Zstandard history read back from the destination: the executor's far reads, the beats
  // of the response stream that are far data or dropped source beats, acknowledged bytes
  logic                                           zs_far_mode;
  logic                                           zs_far_valid;
  logic                                           zs_far_ready;
  logic                  [                  31:0] zs_far_off;
  logic                  [                  31:0] zs_far_len;
  logic                                           zs_far_dready;
  logic                                           rsp_far;
  logic                                           rsp_drop;
  // The LZ4 block decoder (format 4): it takes the walk's start, enable, advance and end, the
  // command path and the far reads in place of the Zstandard frame walk
  logic                                           is_lz4;
  logic                                           lz_start;
  logic                                           lz_run;
  logic                  [                   7:0] lz_adv;
  logic                                           lz_chunk_valid;
  amp_copy_op_e                                   lz_chunk_op;
  logic                  [          CopyCntW-1:0] lz_chunk_bytes;
  logic                  [       CopyBytes*8-1:0] lz_chunk_data;
  logic                                           lz_done;
  logic                                           lz_fail;
  amp_pkg::amp_err_e                              lz_fail_code;
  logic                  [                  31:0] lz_fail_off;
  logic                                           lz_far_mode;
  logic                                           lz_far_valid;
  logic                  [                  31:0] lz_far_off;
  logic                  [                  31:0] lz_far_len;
  logic                                           lz_far_dready;
  // The walk of the job's format: its start, enable and end as the controller sees them
  logic                                           zs_go;
  logic                                           zs_go_run;
  logic                                           walk_done;
  logic                                           walk_fail;
  amp_pkg::amp_err_e                              walk_fail_code;
  logic                  [                  31:0] walk_fail_off;
  logic                                           far_mode;
  logic                                           far_valid;
  logic                  [                  31:0] far_off;
  logic                  [                  31:0] far_len;
  logic                                           bb_in_valid;
  logic                  [                  31:0] acked_q;
  logic                                           wr_cmd_open_q;
  // Debug: stored block end, end-of-block code
  logic                                           stored_end;
  logic                                           dec_evt_eob;

  always_comb begin
    job_take   = job_valid_i && job_ready_o;
    cmd_room   = (cmdq_level <= CmdRoomLevel);
    cmdq_empty = (cmdq_level == '0);
  end

  // The advance of the unit that owns the bit buffer this cycle (the controller's registered
  // one-hot select, amp_inf_adv_chk)
  assign adv = ({8{adv_owner[AdvByCtrl]}} & ctrl_adv) | ({8{adv_owner[AdvByHdr]}} & hdr_adv) |
      ({8{adv_owner[AdvByDyn]}} & dyn_adv) | ({8{adv_owner[AdvByDec]}} & dec_adv) |
      ({8{adv_owner[AdvByZstd]}} & (is_lz4 ? lz_adv : zs_adv));

  // The job's format is LZ4 (registered with the descriptor: the select of the walk's advance
  // and commands is a flop)
  always_ff @(posedge clk_i) begin
    if (job_take) begin
      desc_q <= job_desc_i;
      tag_q  <= job_tag_i;
      is_lz4 <= (job_desc_i.format == amp_pkg::FmtLz4);
    end
  end

  assign done_tag_o = tag_q;
  // Source range, or the context record's range in front of it (a middle or last job),
  // requested in chunks under the lane's read cap. Only the source's last chunk ends the
  // bit stream.
  always_comb begin
    rng_addr = rd_rec ? desc_q.ctx_addr[47:0] : desc_q.src_addr[47:0];
    rng_len  = rd_rec ? 32'(CtxRecordBytes) : desc_q.src_len;
  end

  // Beats go to the bit buffer, to the Zstandard executor (far data), or are dropped: while
  // the job's reads drain, and the source beats that arrive in far mode (requested again)
  always_comb begin
    rd.rsp_ready = rd_sink || (rsp_far ? (is_lz4 ? lz_far_dready : zs_far_dready) :
                                         (rsp_drop || bb_in_ready));
    bb_in_valid = rd.rsp_valid && !rsp_far && !rsp_drop;
  end

  // This job's write command accepted. The copy engine opens the command with its first data,
  // and until then ack_beats still counts the previous job's command; a far match in a job's
  // first block is resolved before any of its output is pushed, so that count must not reach
  // the far reads' acknowledge check.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || bb_clear) begin
      wr_cmd_open_q <= 1'b0;
    end else if (wr.cmd_valid && wr.cmd_ready) begin
      wr_cmd_open_q <= 1'b1;
    end
  end

  // Destination bytes acknowledged by the write DMA: its beats from the aligned start, less the
  // bytes before dst_addr in the first beat (registered; 0 until this job's command is
  // accepted, then it only grows during the command)
  always_ff @(posedge clk_i) begin
    if (!rst_ni || bb_clear || !wr_cmd_open_q || wr.ack_beats == '0) begin
      acked_q <= '0;
    end else begin
      acked_q <= (wr.ack_beats << $clog2(DataW / 8)) - 32'(desc_q.dst_addr[$clog2(DataW/8)-1:0]);
    end
  end

  amp_inf_rdreq #(
      .DataW(DataW),
      .Chunks(RdChunks),
      .ChunkBeats(RdChunkBeats)
  ) u_rdreq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (bb_clear),
      .run_i      (rd_run),
      .rng_valid_i(rng_valid),
      .rng_ready_o(rng_ready),
      .rng_rec_i  (rd_rec),
      .rng_addr_i (rng_addr),
      .rng_len_i  (rng_len),
      .req_valid_o(rd.req_valid),
      .req_ready_i(rd.req_ready),
      .req_addr_o (rd.req_addr),
      .req_len_o  (rd.req_len),
      .rsp_take_i (rd.rsp_valid && rd.rsp_ready),
      .rsp_last_i (rd.rsp_last),
      .in_last_o  (bb_in_last),
      .credits_o  (rd_credits),
      .far_mode_i (far_mode),
      .far_valid_i(far_valid),
      .far_ready_o(zs_far_ready),
      .far_base_i (desc_q.dst_addr[47:0]),
      .far_off_i  (far_off),
      .far_len_i  (far_len),
      .rsp_far_o  (rsp_far),
      .rsp_drop_o (rsp_drop)
  );
  assign sv_cksum = (desc_q.format == amp_pkg::FmtZlib) ? out_adler : out_crc;
  assign beat_take = bb_in_valid && rd.rsp_ready && (rd.rsp_err == 2'b00);

  // A stateful job on this lane: a middle or last job of the same record waits for its end
  // The lane has a job from its intake to its result (block-boundary step target).
  assign blk.busy = busy_o;

  assign ctx_busy_o = busy_o && (desc_q.flags[amp_pkg::FlagFirstBit] !=
                                 desc_q.flags[amp_pkg::FlagLastBit] ||
                                 desc_q.flags[amp_pkg::FlagMiddleBit]);
  assign ctx_addr_o = desc_q.ctx_addr[47:0];

  // Commands: the controller's stored data and history, the Zstandard frame walk's block data,
  // the LZ4 decoder's, or the record unit's save writes (one source at a time)
  always_comb begin
    chunk_valid = ctrl_chunk_valid || ctx_cmd_valid || zs_chunk_valid || lz_chunk_valid;
    chunk_op = ctx_cmd_valid ? ctx_cmd_op : (zs_chunk_valid ? zs_chunk_op :
                                             (lz_chunk_valid ? lz_chunk_op : CmdLit));
    chunk_mode = (ctx_cmd_valid ? ModeRaw :
                  ((zs_chunk_valid || lz_chunk_valid) ? ModeOut : ctrl_chunk_mode));
    chunk_bytes = ctx_cmd_valid ? ctx_cmd_bytes : (zs_chunk_valid ? zs_chunk_bytes :
                                                   (lz_chunk_valid ? lz_chunk_bytes :
                                                    ctrl_chunk_bytes));
    chunk_data = ctx_cmd_valid ? ctx_cmd_data : (zs_chunk_valid ? zs_chunk_data :
                                                 (lz_chunk_valid ? lz_chunk_data :
                                                  ctrl_chunk_data));
    end_push = ctrl_end || ctx_end;
  end

  // The walk of the job's format: the controller's walk state starts and runs the Zstandard
  // frame walk or the LZ4 decoder, and sees that unit's end; the far reads of the one that
  // runs go to the read requester
  always_comb begin
    zs_go          = zs_start && !is_lz4;
    zs_go_run      = zs_run && !is_lz4;
    lz_start       = zs_start && is_lz4;
    lz_run         = zs_run && is_lz4;
    walk_done      = is_lz4 ? lz_done : zs_done;
    walk_fail      = is_lz4 ? lz_fail : zs_fail;
    walk_fail_code = is_lz4 ? lz_fail_code : zs_fail_code;
    walk_fail_off  = is_lz4 ? lz_fail_off : zs_fail_off;
    far_mode       = is_lz4 ? lz_far_mode : zs_far_mode;
    far_valid      = is_lz4 ? lz_far_valid : zs_far_valid;
    far_off        = is_lz4 ? lz_far_off : zs_far_off;
    far_len        = is_lz4 ? lz_far_len : zs_far_len;
  end

  // Far reads go out on the lane's read requester, which passes its gather translator: in a
  // gather job (the descriptor's flag, which the path's gather table passes on) the
  // translator would take a destination range for a source range, so far reads are off and a
  // match past the history ends the job (ZSTD_HISTORY).
  amp_zstd_frame #(
      .AvailW  (AvailW),
      .FarDataW(DataW)
  ) u_zstd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (bb_clear),
      .start_i      (zs_go),
      .run_i        (zs_go_run),
      .bytes_i      (bb_bytes),
      .avail_i      (avail),
      .in_end_i     (in_end),
      .abs_i        (abs_pos),
      .adv_o        (zs_adv),
      .chunk_valid_o(zs_chunk_valid),
      .chunk_op_o   (zs_chunk_op),
      .chunk_bytes_o(zs_chunk_bytes),
      .chunk_data_o (zs_chunk_data),
      .cmd_room_i   (cmd_room),
      .room_i       (room),
      .drained_i    (cmdq_empty && copy_idle),
      .far_ok_i     (!desc_q.flags[amp_pkg::FlagGatherBit]),
      .produced_i   (produced),
      .acked_i      (acked_q),
      .far_mode_o   (zs_far_mode),
      .far_valid_o  (zs_far_valid),
      .far_ready_i  (zs_far_ready),
      .far_off_o    (zs_far_off),
      .far_len_o    (zs_far_len),
      .far_dvalid_i (rd.rsp_valid && rsp_far && !is_lz4),
      .far_dready_o (zs_far_dready),
      .far_data_i   (rd.rsp_data),
      .far_bytes_i  (rd.rsp_bytes),
      .far_last_i   (rd.rsp_last),
      .far_err_i    (rd.rsp_err),
      .xxh_clear_o  (xxh_clear),
      .xxh_final_o  (xxh_final),
      .xxh_done_i   (xxh_done),
      .xxh_value_i  (xxh_value[31:0]),
      .done_o       (zs_done),
      .fail_o       (zs_fail),
      .fail_code_o  (zs_fail_code),
      .fail_off_o   (zs_fail_off),
      .checksum_o   (zs_checksum),
      .ck_upd_o     (zs_ck_upd)
  );

  // The Zstandard record checksum of the frames that end within the bytes the write DMA has
  // acknowledged OKAY (the job's checksum after a destination write error), kept per write
  // burst of the destination
  amp_zstd_wr_ck #(
      .DataW   (DataW),
      .MaxWrOut(MaxWrOut)
  ) u_zstd_wr_ck (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (copy_start),
      .dst_off_i (desc_q.dst_addr[BlkW-1:0]),
      .upd_i     (zs_ck_upd),
      .end_i     (produced),
      .value_i   (xxh_value[31:0]),
      .open_i    (copy_wr_open),
      .acked_i   (acked_q),
      .checksum_o(zs_wr_ck),
      .busy_o    (zs_ck_busy)
  );

  // The LZ4 block decoder: as the frame walk, on the bit buffer's view and the command path;
  // its far reads (matches past 32 KiB) are off in a gather job (LZ4_HISTORY)
  amp_lz4_dec #(
      .AvailW  (AvailW),
      .FarDataW(DataW)
  ) u_lz4 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (bb_clear),
      .start_i      (lz_start),
      .run_i        (lz_run),
      .src_len_i    (desc_q.src_len),
      .dst_cap_i    (desc_q.dst_cap),
      .far_ok_i     (!desc_q.flags[amp_pkg::FlagGatherBit]),
      .bytes_i      (bb_bytes),
      .avail_i      (avail),
      .in_end_i     (in_end),
      .abs_i        (abs_pos),
      .adv_o        (lz_adv),
      .chunk_valid_o(lz_chunk_valid),
      .chunk_op_o   (lz_chunk_op),
      .chunk_bytes_o(lz_chunk_bytes),
      .chunk_data_o (lz_chunk_data),
      .cmd_room_i   (cmd_room),
      .acked_i      (acked_q),
      .far_mode_o   (lz_far_mode),
      .far_valid_o  (lz_far_valid),
      .far_ready_i  (zs_far_ready),
      .far_off_o    (lz_far_off),
      .far_len_o    (lz_far_len),
      .far_dvalid_i (rd.rsp_valid && rsp_far && is_lz4),
      .far_dready_o (lz_far_dready),
      .far_data_i   (rd.rsp_data),
      .far_bytes_i  (rd.rsp_bytes),
      .far_last_i   (rd.rsp_last),
      .far_err_i    (rd.rsp_err),
      .done_o       (lz_done),
      .fail_o       (lz_fail),
      .fail_code_o  (lz_fail_code),
      .fail_off_o   (lz_fail_off)
  );

  amp_inf_ctrl #(
      .AvailW(AvailW)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (job_valid_i),
      .job_ready_o      (job_ready_o),
      .job_desc_i       (job_desc_i),
      .abort_i          (abort_i),
      .done_valid_o     (done_valid_o),
      .done_ready_i     (done_ready_i),
      .result_o         (done_result_o),
      .busy_o           (busy_o),
      .rd_req_valid_o   (rng_valid),
      .rd_req_rec_o     (rd_rec),
      .rd_req_ready_i   (rng_ready),
      .rd_run_o         (rd_run),
      .rd_sink_o        (rd_sink),
      .rd_req_pend_i    (rd.req_valid),
      .rd_abort_o       (rd.abort),
      .rd_idle_i        (rd.idle),
      .bb_clear_o       (bb_clear),
      .win_i            (win),
      .bytes_i          (bb_bytes),
      .avail_i          (avail),
      .in_end_i         (in_end),
      .src_end_i        (src_end),
      .abs_i            (abs_pos),
      .rd_err_i         (rd_err),
      .adv_o            (ctrl_adv),
      .adv_owner_o      (adv_owner),
      .hdr_start_o      (hdr_start),
      .hdr_done_i       (hdr_done),
      .hdr_err_i        (hdr_err),
      .hdr_err_code_i   (hdr_err_code),
      .hdr_err_off_i    (hdr_err_off),
      .dyn_start_o      (dyn_start),
      .dyn_done_i       (dyn_done),
      .dyn_err_i        (dyn_err),
      .dyn_err_code_i   (dyn_err_code),
      .dyn_err_off_i    (dyn_err_off),
      .fill_start_o     (fill_start),
      .fill_fixed_o     (fill_fixed),
      .fill_clear_o     (fill_clear),
      .fill_done_i      (fill_done),
      .dec_job_start_o  (dec_job_start),
      .dec_start_o      (dec_start),
      .dec_stop_o       (dec_stop),
      .dec_busy_i       (dec_busy),
      .dec_eob_i        (dec_eob),
      .dec_err_i        (dec_err),
      .dec_err_code_i   (dec_err_code),
      .dec_err_off_i    (dec_err_off),
      .produced_i       (produced),
      .room_i           (room),
      .chunk_valid_o    (ctrl_chunk_valid),
      .chunk_mode_o     (ctrl_chunk_mode),
      .chunk_bytes_o    (ctrl_chunk_bytes),
      .chunk_data_o     (ctrl_chunk_data),
      .end_o            (ctrl_end),
      .cmd_room_i       (cmd_room),
      .cmdq_empty_i     (cmdq_empty),
      .copy_start_o     (copy_start),
      .copy_idle_i      (copy_idle),
      .crc_i            (out_crc),
      .adler_i          (out_adler),
      .snap_i           (out_snap),
      .ck_busy_i        (ck_busy || zs_ck_busy),
      .copy_done_i      (copy_done),
      .copy_done_err_i  (copy_done_err),
      .copy_done_bytes_i(copy_done_bytes),
      .wr_err_i         (copy_wr_err),
      .ck_load_o        (ck_load),
      .fld_we_o         (fld_we),
      .rec_ok_i         (rec_ok),
      .rec_resume_i     (rec_resume),
      .rec_bfinal_i     (rec_bfinal),
      .rec_tail_bytes_i (rec_tail_bytes),
      .rec_tail_lead_i  (rec_tail_lead),
      .rec_srem_i       (rec_srem),
      .rec_replay_lead_i(rec_replay_lead),
      .rec_hist_i       (rec_hist),
      .rec_total_i      (rec_total),
      .dyn_begin_o      (dyn_begin),
      .dyn_begin_abs_o  (dyn_begin_abs),
      .dyn_end_o        (dyn_end),
      .save_start_o     (save_start),
      .save_open_o      (save_open),
      .sv_resume_o      (sv_resume),
      .sv_bfinal_o      (sv_bfinal),
      .sv_srem_o        (sv_srem),
      .sv_rp_o          (sv_rp),
      .sv_end_bytes_o   (sv_end_bytes),
      .sv_total_o       (sv_total),
      .tail_fits_i      (tail_fits),
      .save_done_i      (save_done),
      .save_err_i       (save_err),
      .hold_i           (blk.hold),
      .step_i           (blk.step),
      .held_o           (blk.held),
      .stored_end_o     (stored_end),
      .zs_start_o       (zs_start),
      .zs_run_o         (zs_run),
      .zs_done_i        (walk_done),
      .zs_fail_i        (walk_fail),
      .zs_fail_code_i   (walk_fail_code),
      .zs_fail_off_i    (walk_fail_off),
      .zs_checksum_i    (zs_checksum),
      .zs_wr_ck_i       (zs_wr_ck)
  );

  amp_inf_ctx #(
      .DataW(DataW)
  ) u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_start_i      (bb_clear),
      .format_i         (8'(desc_q.format)),
      .queue_i          (8'(tag_q.queue)),
      .ctx_addr_i       (desc_q.ctx_addr[47:0]),
      .beat_valid_i     (beat_take),
      .beat_data_i      (rd.rsp_data),
      .dyn_begin_i      (dyn_begin),
      .dyn_begin_abs_i  (dyn_begin_abs),
      .dyn_end_i        (dyn_end),
      .dyn_end_abs_i    (abs_pos),
      .fld_we_i         (fld_we),
      .fld_word_i       (win[63:0]),
      .rec_ok_o         (rec_ok),
      .rec_resume_o     (rec_resume),
      .rec_bfinal_o     (rec_bfinal),
      .rec_tail_bytes_o (rec_tail_bytes),
      .rec_tail_lead_o  (rec_tail_lead),
      .rec_srem_o       (rec_srem),
      .rec_replay_lead_o(rec_replay_lead),
      .rec_hist_o       (rec_hist),
      .rec_total_o      (rec_total),
      .rec_cksum_o      (rec_cksum),
      .save_start_i     (save_start),
      .save_open_i      (save_open),
      .sv_resume_i      (sv_resume),
      .sv_bfinal_i      (sv_bfinal),
      .sv_srem_i        (sv_srem),
      .sv_rp_i          (sv_rp),
      .sv_end_bytes_i   (sv_end_bytes),
      .sv_hist_i        (dec_hist),
      .sv_total_i       (sv_total),
      .sv_cksum_i       (sv_cksum),
      .tail_fits_o      (tail_fits),
      .save_busy_o      (save_busy),
      .save_done_o      (save_done),
      .save_err_o       (save_err),
      .cmd_valid_o      (ctx_cmd_valid),
      .cmd_op_o         (ctx_cmd_op),
      .cmd_bytes_o      (ctx_cmd_bytes),
      .cmd_data_o       (ctx_cmd_data),
      .end_o            (ctx_end),
      .cmd_room_i       (cmd_room),
      .wopen_o          (wopen),
      .wopen_addr_o     (wopen_addr),
      .wopen_cap_o      (wopen_cap),
      .copy_done_i      (copy_done),
      .copy_done_err_i  (copy_done_err)
  );

  amp_inf_bitbuf #(
      .DataW(DataW)
  ) u_bitbuf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (bb_clear),
      .in_valid_i(bb_in_valid),
      .in_ready_o(bb_in_ready),
      .in_data_i (rd.rsp_data),
      .in_bytes_i(rd.rsp_bytes),
      .in_last_i (bb_in_last),
      .in_err_i  (rd.rsp_err),
      .win_o     (win),
      .bytes_o   (bb_bytes),
      .avail_o   (avail),
      .in_end_o  (in_end),
      .src_end_o (src_end),
      .abs_o     (abs_pos),
      .rd_err_o  (rd_err),
      .adv_i     (adv)
  );

  amp_inf_hdr #(
      .AvailW(AvailW)
  ) u_hdr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (hdr_start),
      .format_i  (desc_q.format),
      .done_o    (hdr_done),
      .err_o     (hdr_err),
      .err_code_o(hdr_err_code),
      .err_off_o (hdr_err_off),
      .win_i     (win),
      .avail_i   (avail),
      .in_end_i  (in_end),
      .abs_i     (abs_pos),
      .adv_o     (hdr_adv)
  );

  amp_inf_dyn_hdr #(
      .AvailW(AvailW)
  ) u_dyn_hdr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (dyn_start),
      .clear_i     (fill_clear),
      .hdr_off_i   (abs_pos),
      .done_o      (dyn_done),
      .err_o       (dyn_err),
      .err_code_o  (dyn_err_code),
      .err_off_o   (dyn_err_off),
      .win_i       (win),
      .avail_i     (avail),
      .in_end_i    (in_end),
      .abs_i       (abs_pos),
      .adv_o       (dyn_adv),
      .nlen_o      (dyn_nlen),
      .ndist_o     (dyn_ndist),
      .lit_next_o  (dyn_lit_next),
      .dist_next_o (dyn_dist_next),
      .lit_single_o(dyn_lit_single),
      .lit_idx_i   (lit_fill_sym),
      .lit_grp_i   (lit_fill_grp),
      .lit_nz_o    (dyn_lit_nz),
      .lit_len_o   (dyn_lit_len),
      .dist_idx_i  (dyn_nlen + dist_fill_sym),
      .dist_len_o  (dyn_dist_len)
  );

  // Fill sources: the fixed code's lengths, or the dynamic header's
  always_ff @(posedge clk_i) begin
    if (fill_start) fill_fixed_q <= fill_fixed;
  end

  always_comb begin
    // Every length of the fixed code is non-zero
    lit_fill_nz   = fill_fixed_q ? '1 : dyn_lit_nz;
    lit_fill_len  = fill_fixed_q ? fixed_lit_len(lit_fill_sym) : dyn_lit_len;
    dist_fill_len = fill_fixed_q ? 4'd5 : dyn_dist_len;
  end

  amp_inf_fill #(
      .RootBits(LitRootBits),
      .SubAddrW(LitAddrW),
      .IsDist  (1'b0),
      .Banked  (1'b1)
  ) u_lit_fill (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (fill_start),
      .clear_i   (fill_clear),
      .nsym_i    (fill_fixed ? LenIdxW'(FixedLitSyms) : dyn_nlen),
      .next_i    (fill_fixed ? fixed_lit_next() : dyn_lit_next),
      .single_i  (!fill_fixed && dyn_lit_single),
      .busy_o    (lit_fill_busy),
      .done_o    (lit_fill_done),
      .sym_o     (lit_fill_sym),
      .len_i     (lit_fill_len),
      .grp_o     (lit_fill_grp),
      .nz_i      (lit_fill_nz),
      .root_we_o (lit_root_we),
      .root_idx_o(lit_root_idx),
      .root_len_o(lit_root_len),
      .sub_we_o  (lit_sub_we),
      .sub_addr_o(lit_sub_addr),
      .data_o    (lit_data)
  );

  amp_inf_fill #(
      .RootBits(DistRootBits),
      .SubAddrW(DistAddrW),
      .IsDist  (1'b1),
      .Banked  (1'b0)
  ) u_dist_fill (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (fill_start),
      .clear_i   (fill_clear),
      .nsym_i    (fill_fixed ? LenIdxW'(FixedDistSyms) : dyn_ndist),
      .next_i    (fill_fixed ? fixed_dist_next() : dyn_dist_next),
      .single_i  (1'b0),
      .busy_o    (dist_fill_busy),
      .done_o    (dist_fill_done),
      .sym_o     (dist_fill_sym),
      .len_i     (dist_fill_len),
      .grp_o     (dist_fill_grp),
      .nz_i      ('1),
      .root_we_o (dist_root_we),
      .root_idx_o(dist_root_idx),
      .root_len_o(dist_root_len),
      .sub_we_o  (dist_sub_we),
      .sub_addr_o(dist_sub_addr),
      .data_o    (dist_data)
  );

  // Both fills done (in either order)
  always_ff @(posedge clk_i) begin
    if (!rst_ni || fill_start || fill_clear) begin
      lit_fill_done_q  <= 1'b0;
      dist_fill_done_q <= 1'b0;
    end else begin
      if (lit_fill_done) lit_fill_done_q <= 1'b1;
      if (dist_fill_done) dist_fill_done_q <= 1'b1;
    end
  end

  assign fill_done = (lit_fill_done || lit_fill_done_q) && (dist_fill_done || dist_fill_done_q) &&
      !(lit_fill_done_q && dist_fill_done_q);

  amp_inf_decode #(
      .AvailW(AvailW)
  ) u_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (dec_job_start),
      .dst_cap_i      (desc_q.dst_cap),
      .start_i        (dec_start),
      .stop_i         (dec_stop),
      .busy_o         (dec_busy),
      .eob_o          (dec_eob),
      .lit_root_we_i  (lit_root_we),
      .lit_root_idx_i (lit_root_idx),
      .lit_root_len_i (lit_root_len),
      .lit_sub_we_i   (lit_sub_we),
      .lit_sub_addr_i (lit_sub_addr),
      .lit_data_i     (lit_data),
      .tbl_clear_i    (fill_start),
      .dist_root_we_i (dist_root_we),
      .dist_root_idx_i(dist_root_idx),
      .dist_root_len_i(dist_root_len),
      .dist_sub_we_i  (dist_sub_we),
      .dist_sub_addr_i(dist_sub_addr),
      .dist_data_i    (dist_data),
      .win_i          (win),
      .avail_i        (avail),
      .in_end_i       (in_end),
      .abs_i          (abs_pos),
      .adv_o          (dec_adv),
      .chunk_valid_i  (chunk_valid),
      .chunk_op_i     (chunk_op),
      .chunk_mode_i   (chunk_mode),
      .chunk_bytes_i  (chunk_bytes),
      .chunk_data_i   (chunk_data),
      .end_i          (end_push),
      .cmd_valid_o    (cmd_push),
      .cmd_o          (cmd_wdata),
      .cmd_room_i     (cmd_room),
      .produced_o     (produced),
      .room_o         (room),
      .hist_o         (dec_hist),
      .err_valid_o    (dec_err),
      .err_code_o     (dec_err_code),
      .err_off_o      (dec_err_off),
      .evt_symbols_o  (evt_symbols_o),
      .evt_eob_o      (dec_evt_eob),
      .evt_stall_o    (evt_stall_decode_o)
  );

  assign evt_block_end_o = dec_evt_eob || stored_end;

  amp_fifo_sync #(
      .Width(CopyCmdW),
      .Depth(CmdDepth)
  ) u_cmd_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni && !copy_start),
      .wr_valid_i(cmd_push),
      .wr_ready_o(unused_cmdq_wready),
      .wr_data_i (cmd_wdata),
      .rd_valid_o(cmdq_valid),
      .rd_ready_i(cmdq_ready),
      .rd_data_o (cmdq_rdata),
      .level_o   (cmdq_level)
  );

  amp_copy_engine #(
      .DataW   (DataW),
      .MaxWrOut(MaxWrOut)
  ) u_copy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (copy_start),
      .dst_addr_i     (desc_q.dst_addr[47:0]),
      .dst_cap_i      (desc_q.dst_cap),
      .wopen_i        (wopen),
      .wopen_addr_i   (wopen_addr),
      .wopen_cap_i    (wopen_cap),
      .ck_load_i      (ck_load),
      .ck_load_crc_i  (rec_cksum),
      .ck_load_adler_i(rec_cksum),
      .ck_adler_i     (desc_q.format == amp_pkg::FmtZlib),
      .cmd_valid_i    (cmdq_valid),
      .cmd_ready_o    (cmdq_ready),
      .cmd_i          (cmdq_rdata),
      .idle_o         (copy_idle),
      .crc_o          (out_crc),
      .adler_o        (out_adler),
      .ck_busy_o      (ck_busy),
      .ck_snap_o      (out_snap),
      .xxh_clear_i    (xxh_clear),
      .xxh_final_i    (xxh_final),
      .xxh_done_o     (xxh_done),
      .xxh_value_o    (xxh_value),
      .done_valid_o   (copy_done),
      .done_err_o     (copy_done_err),
      .done_bytes_o   (copy_done_bytes),
      .wr_open_o      (copy_wr_open),
      .wr_err_o       (copy_wr_err),
      .wr             (wr),
      .win_en_i       (blk.held),
      .win            (win_hist)
  );

  // Fill status (the controller waits for done) and descriptor fields the lane does not use
  logic unused_lane;
  assign unused_lane = ^{
      lit_fill_busy, dist_fill_busy, desc_q, save_busy, rd_credits, dist_fill_grp,
      xxh_value[63:32]
  };

endmodule
