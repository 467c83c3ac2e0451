// amp_copy_engine: history, copies and output stream of one inflate lane.
// Function: takes literal, copy and end commands in order. C0 cuts a copy into chunks of up
//   to 16 bytes (one a cycle), reads the two history words that hold the chunk's source and
//   computes, for every byte C1 produces, where it comes from. C1 builds the chunk, the next
//   assembly word and the next tail (the last 32 output bytes) from the RAM words, rotated by
//   amounts C0 computed, and the tail register, which covers the bytes not yet visible in the
//   RAM (the assembly register and the word written in the read's cycle) and replicates copies
//   with a distance below 16. C1 writes whole aligned 16-byte words to two history banks (even
//   and odd words, 32 KiB in all), feeds XXH64 (amp_zstd_xxh64) and the chunk FIFO, whose
//   chunks amp_copy_cksum cuts at the write's burst boundaries for the packer (amp_copy_pack)
//   and the checksums (CRC-32, Adler-32, that before the first failed burst). Modes: OUT
//   (history and output), HIST (history only: a context restore), RAW (output only: the
//   writes of a context save, a RAW copy reads the history back). wopen_i opens a further
//   write (the record's) after the previous done; ck_load_i loads the checksum state.
// Latency: command to chunk FIFO 2 cycles; one command or one copy chunk per cycle.
// Handshakes: cmd_valid_i/cmd_ready_o AXI-style (first-word fall-through FIFO in front);
//   C0 issues only while the chunk FIFO has room for the chunk in C1 and its own, so C1 never
//   stalls. done_valid_o is a one-cycle pulse after the end command's write has completed.
//   wr is an amp_wr_if requester. win (amp_dbg_win_if target, debug window): a request is
//   taken in a cycle with win_en_i and no C0 history read, answered one cycle later.
module amp_copy_engine
  import amp_inf_pkg::*;
#(
    parameter int unsigned DataW    = 256,
    // Write bursts the write DMA keeps awaiting their response (the checksum snapshots)
    parameter int unsigned MaxWrOut = amp_cfg_pkg::max_wr_outstanding(amp_cfg_pkg::ConfigServer)
) (
    // Clock and synchronous active-low reset
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Job start: output position 0, checksum cleared, destination for the write
    input  logic                      start_i,
    input  logic               [47:0] dst_addr_i,
    input  logic               [31:0] dst_cap_i,
    // Further write on the same requester (history, position and checksum kept)
    input  logic                      wopen_i,
    input  logic               [47:0] wopen_addr_i,
    input  logic               [31:0] wopen_cap_i,
    // Checksum state load (continued stream), with no chunk in flight
    input  logic                      ck_load_i,
    input  logic               [31:0] ck_load_crc_i,
    input  logic               [31:0] ck_load_adler_i,
    // Checksum of the job's format: Adler-32 (zlib), else CRC-32, for ck_snap_o
    input  logic                      ck_adler_i,
    // Commands
    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    input  amp_copy_cmd_t             cmd_i,
    // Status and output checksum
    output logic                      idle_o,
    output logic               [31:0] crc_o,
    output logic               [31:0] adler_o,
    output logic                      ck_busy_o,
    // Checksum of the output before the write's first burst not answered OKAY (after an error
    // response, of the bytes before the first failed burst), once ck_busy_o is low
    output logic               [31:0] ck_snap_o,
    // XXH64 of the output (a Zstandard frame's content): clear at a frame start, final at its
    // end once the engine is idle; done pulses with the value
    input  logic                      xxh_clear_i,
    input  logic                      xxh_final_i,
    output logic                      xxh_done_o,
    output logic               [63:0] xxh_value_o,
    // End of the job's write
    output logic                      done_valid_o,
    output amp_pkg::amp_err_e         done_err_o,
    output logic               [31:0] done_bytes_o,
    // The open write's command accepted (wr.ack_* are then its own); an error response to one
    // of its bursts (level)
    output logic                      wr_open_o,
    output logic                      wr_err_o,
    // Destination writes (write-DMA requester)
           amp_wr_if.requester        wr,
    // Debug window into the history, served while the lane allows it (win_en_i: idle or held
    // at a block boundary)
    input  logic                      win_en_i,
           amp_dbg_win_if.tgt         win
);

  localparam int unsigned HistBytes = amp_cfg_pkg::InflateHistBytes;
  localparam int unsigned PosW = $clog2(HistBytes);
  localparam int unsigned WordBytes = CopyBytes;
  localparam int unsigned BankWords = HistBytes / (2 * WordBytes);
  localparam int unsigned BankAddrW = $clog2(BankWords);
  localparam int unsigned TailBytes = 32;
  localparam int unsigned ChunkW = CopyBytes * 8 + CopyCntW + 2;
  localparam int unsigned ChunkDepth = 4;
  // Debug window: 32-bit words of the history
  localparam int unsigned WinWords = HistBytes / 4;
  localparam int unsigned WinIdxW = $clog2(WinWords);

  if (HistBytes != 32768 || CopyBytes != 16) begin : gen_check_sizes
    $fatal(1, "amp_copy_engine: built for a 32 KiB history and 16-byte chunks");
  end

  if (wr.DataW != DataW) begin : gen_check_wr_width
    $fatal(1, "amp_copy_engine: the write interface's DataW differs from DataW");
  end

  // C0 state
  logic                                      active_q;
  amp_copy_mode_e                            mode_q;
  amp_copy_mode_e                            c0_mode;
  logic           [                     8:0] rem_q;
  logic           [                    15:0] dist_q;
  logic           [                PosW-1:0] pos_q;
  logic           [                     8:0] c0_len;
  logic           [                    15:0] c0_dist;
  logic           [            CopyCntW-1:0] c0_n;
  logic                                      c0_copy;
  logic                                      c0_have;
  logic                                      c0_room;
  logic                                      c0_issue;
  logic                                      c0_last;
  logic           [                PosW-1:0] c0_src;
  logic           [                PosW-5:0] c0_word;
  logic           [           BankAddrW-1:0] rd_addr_even;
  logic           [           BankAddrW-1:0] rd_addr_odd;
  logic           [           CopyBytes-1:0] c0_use_tail;
  logic           [                     4:0] c0_tidx           [  CopyBytes];
  logic           [                     4:0] c0_base;
  logic           [         2*CopyBytes-1:0] c0_m_tail;
  logic           [                     4:0] c0_m_tidx         [2*CopyBytes];
  logic           [           CopyBytes-1:0] c0_m_keep;
  logic           [           TailBytes-1:0] c0_t_tail;
  logic           [                     4:0] c0_t_tidx         [  TailBytes];
  logic                                      c0_word_done;

  // C1 registers
  logic                                      c1_vld_q;
  amp_copy_op_e                              c1_op_q;
  logic           [            CopyCntW-1:0] c1_n_q;
  logic           [         CopyBytes*8-1:0] c1_lit_q;
  amp_copy_mode_e                            c1_mode_q;
  logic                                      c1_hist;
  logic                                      c1_out;
  logic           [           CopyBytes-1:0] c1_use_tail_q;
  logic           [                     4:0] c1_tidx_q         [  CopyBytes];
  logic           [                     4:0] c1_rot_chunk_q;
  logic           [                     4:0] c1_rot_merge_q;
  logic           [                     4:0] c1_rot_tail_q;
  logic           [         2*CopyBytes-1:0] c1_m_tail_q;
  logic           [                     4:0] c1_m_tidx_q       [2*CopyBytes];
  logic           [           CopyBytes-1:0] c1_m_keep_q;
  logic           [           TailBytes-1:0] c1_t_tail_q;
  logic           [                     4:0] c1_t_tidx_q       [  TailBytes];
  logic                                      c1_word_done_q;
  logic           [                PosW-1:4] c1_pos_q;
  logic           [         CopyBytes*8-1:0] rd_even;
  logic           [         CopyBytes*8-1:0] rd_odd;
  logic           [       2*CopyBytes*8-1:0] src;
  logic           [       2*CopyBytes*8-1:0] rot_chunk;
  logic           [       2*CopyBytes*8-1:0] rot_merge;
  logic           [       2*CopyBytes*8-1:0] rot_tail;
  logic           [         CopyBytes*8-1:0] chunk;
  logic           [         TailBytes*8-1:0] tail_q;
  logic           [         TailBytes*8-1:0] tail_d;
  logic           [         CopyBytes*8-1:0] asm_q;
  logic           [         CopyBytes*8-1:0] asm_d;
  logic           [       2*CopyBytes*8-1:0] merged;
  logic                                      word_done;
  logic                                      wr_even;
  logic                                      wr_odd;
  logic           [           BankAddrW-1:0] wr_addr;
  logic                                      c1_data;

  // Chunk FIFO
  logic                                      chf_push;
  logic           [              ChunkW-1:0] chf_wdata;
  logic                                      chf_valid;
  logic                                      chf_ready;
  logic           [              ChunkW-1:0] chf_rdata;
  logic           [$clog2(ChunkDepth+1)-1:0] chf_level;
  logic                                      unused_chf_wready;
  logic                                      pc_valid;
  logic                                      pack_open;
  logic                                      pc_ready;
  logic                                      pc_end;
  logic           [            CopyCntW-1:0] pc_bytes;
  logic           [         CopyBytes*8-1:0] pc_data;
  logic                                      pack_idle;
  logic                                      pack_start;
  logic           [                    47:0] waddr_q;
  logic           [                    31:0] wcap_q;
  // Debug window
  logic                                      hist_rd;
  logic                                      win_take;
  logic                                      win_hit;
  logic           [             WinIdxW-1:0] win_idx;
  logic           [                     3:0] win_keep;
  logic                                      win_vld_q;
  logic                                      win_err_q;
  logic                                      win_bank_q;
  logic           [                     1:0] win_lane_q;
  logic           [                     3:0] win_keep_q;

  // ---------------------------------------------------------------------------------------
  // C0: command, chunk length, source words, bypass selection
  // ---------------------------------------------------------------------------------------
  always_comb begin
    c0_copy  = active_q || (cmd_i.op == CmdCopy);
    c0_mode  = active_q ? mode_q : cmd_i.mode;
    c0_len   = active_q ? rem_q : cmd_i.data[8:0];
    c0_dist  = active_q ? dist_q : cmd_i.data[31:16];
    c0_have  = active_q || cmd_valid_i;
    c0_room  = (chf_level <= 2);
    c0_issue = c0_have && c0_room;
    if (c0_copy) begin
      c0_n    = (c0_len > 9'd16) ? CopyCntW'(16) : CopyCntW'(c0_len);
      c0_last = (c0_len <= 9'd16);
    end else begin
      c0_n    = (cmd_i.op == CmdLit) ? cmd_i.bytes : '0;
      c0_last = 1'b1;
    end
    cmd_ready_o = c0_issue && c0_last && !(active_q && !c0_copy);
  end

  // Source: a RAW copy reads from the position without moving it (one chunk a command). The
  // distance is taken modulo the history size (32768 is position 0 back)
  always_comb begin
    c0_src       = pos_q - c0_dist[PosW-1:0];
    c0_word      = c0_src[PosW-1:4];
    rd_addr_odd  = c0_word[PosW-5:1];
    rd_addr_even = c0_word[PosW-5:1] + BankAddrW'(c0_word[0]);
    // A window read uses a cycle without a copy read: both banks at the word's row
    if (win_take) begin
      rd_addr_odd  = win_idx[WinIdxW-1:3];
      rd_addr_even = win_idx[WinIdxW-1:3];
    end
    hist_rd = (c0_issue && c0_copy) || (win_take && win_hit);
  end

  // ---------------------------------------------------------------------------------------
  // Debug window: word k = history bytes 4k .. 4k + 3 at ring positions (row 0 of the even
  // bank first). The bytes of the partial word below P are still in the assembly register.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    win.req_ready = win_en_i && !(c0_issue && c0_copy);
    win_take      = win.req_valid && win.req_ready;
    win_hit       = (win.req_addr < amp_pkg::DbgWinAddrW'(WinWords));
    win_idx       = win.req_addr[WinIdxW-1:0];
    for (int unsigned b = 0; b < 4; b++) begin
      win_keep[b] = (win_idx[WinIdxW-1:2] == pos_q[PosW-1:4]) &&
                    ({win_idx[1:0], 2'(b)} < pos_q[3:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      win_vld_q <= 1'b0;
    end else begin
      win_vld_q <= win_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_take) begin
      win_err_q  <= !win_hit;
      win_bank_q <= win_idx[2];
      win_lane_q <= win_idx[1:0];
      win_keep_q <= win_keep;
    end
  end

  always_comb begin
    logic [CopyBytes*8-1:0] word;
    word = win_bank_q ? rd_odd : rd_even;
    for (int unsigned b = 0; b < 4; b++) begin
      win.rsp_data[b*8+:8] = win_keep_q[b] ? asm_q[(4*win_lane_q+b)*8+:8] :
                                               word[(4*win_lane_q+b)*8+:8];
    end
    if (win_err_q) win.rsp_data = '0;
    win.rsp_valid = win_vld_q;
    win.rsp_err   = win_vld_q && win_err_q;
  end

  // Bypass: lane k takes the tail byte when its source is at most 32 bytes back; a distance
  // below 16 repeats the last d bytes (lane k takes the byte d - (k mod d) back).
  for (genvar k = 0; k < CopyBytes; k++) begin : gen_bypass
    logic [15:0] back;
    always_comb begin
      back = 16'd0;
      if (c0_dist < 16'd16) begin
        for (int unsigned d = 1; d < 16; d++) begin
          if (c0_dist == 16'(d)) back = 16'(d - (k % d));
        end
      end else begin
        back = c0_dist - 16'(k);
      end
      c0_use_tail[k] = (back <= 16'(TailBytes));
      c0_tidx[k]     = 5'(TailBytes - 32'(back));
    end
  end

  // Per-byte sources of C1, from the chunk's lanes: the RAM pair (or the literal, lane k at
  // byte k) is rotated by base = S mod 32 for the chunk in lane order, by base - P mod 16 for
  // the merged assembly word (lane k at byte P mod 16 + k) and by base + n for the next tail
  // (lane k at byte k + 32 - n); the bypass selects move with the lanes. A literal chunk has
  // base 0 and no bypass.
  always_comb begin
    logic [4:0] pos4;
    logic [4:0] n5;
    pos4         = 5'(pos_q[3:0]);
    n5           = 5'(c0_n);
    c0_base      = c0_copy ? c0_src[4:0] : 5'd0;
    c0_word_done = (pos4 + n5) >= 5'd16;
    for (int unsigned j = 0; j < 2 * CopyBytes; j++) begin
      logic [4:0] k;
      k            = 5'(j) - pos4;
      c0_m_tail[j] = c0_copy && (k < 5'(CopyBytes)) && c0_use_tail[k[3:0]];
      c0_m_tidx[j] = c0_tidx[k[3:0]];
    end
    for (int unsigned j = 0; j < CopyBytes; j++) c0_m_keep[j] = (5'(j) < pos4);
    for (int unsigned i = 0; i < TailBytes; i++) begin
      logic [5:0] at;
      logic [3:0] k;
      at = 6'(i) + 6'(n5);
      k  = 4'(at - 6'd32);
      if (at < 6'd32) begin
        // Old tail byte, shifted by the chunk's length
        c0_t_tail[i] = 1'b1;
        c0_t_tidx[i] = at[4:0];
      end else begin
        c0_t_tail[i] = c0_copy && c0_use_tail[k];
        c0_t_tidx[i] = c0_tidx[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      active_q <= 1'b0;
    end else if (c0_issue && c0_copy) begin
      active_q <= !c0_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c0_issue && c0_copy) begin
      rem_q  <= c0_len - 9'(c0_n);
      dist_q <= c0_dist;
      mode_q <= c0_mode;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      pos_q <= '0;
    end else if (c0_issue && c0_mode != ModeRaw) begin
      pos_q <= pos_q + PosW'(c0_n);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      c1_vld_q <= 1'b0;
    end else begin
      c1_vld_q <= c0_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c0_issue) begin
      c1_op_q        <= c0_copy ? CmdCopy : cmd_i.op;
      c1_mode_q      <= c0_mode;
      c1_n_q         <= c0_n;
      c1_lit_q       <= cmd_i.data;
      c1_use_tail_q  <= c0_copy ? c0_use_tail : '0;
      c1_tidx_q      <= c0_tidx;
      c1_rot_chunk_q <= c0_base;
      c1_rot_merge_q <= c0_base - 5'(pos_q[3:0]);
      c1_rot_tail_q  <= c0_base + 5'(c0_n);
      c1_m_tail_q    <= c0_m_tail;
      c1_m_tidx_q    <= c0_m_tidx;
      c1_m_keep_q    <= c0_m_keep;
      c1_t_tail_q    <= c0_t_tail;
      c1_t_tidx_q    <= c0_t_tidx;
      c1_word_done_q <= c0_word_done;
      c1_pos_q       <= pos_q[PosW-1:4];
    end
  end

  // ---------------------------------------------------------------------------------------
  // History banks: word w in bank w mod 2 at address w / 2
  // ---------------------------------------------------------------------------------------
  amp_ram_2p #(
      .Words(BankWords),
      .DataW(CopyBytes * 8)
  ) u_hist_even (
      .clk_i    (clk_i),
      .rd_en_i  (hist_rd),
      .rd_addr_i(rd_addr_even),
      .rd_data_o(rd_even),
      .wr_en_i  (wr_even),
      .wr_addr_i(wr_addr),
      .wr_data_i(merged[CopyBytes*8-1:0])
  );

  amp_ram_2p #(
      .Words(BankWords),
      .DataW(CopyBytes * 8)
  ) u_hist_odd (
      .clk_i    (clk_i),
      .rd_en_i  (hist_rd),
      .rd_addr_i(rd_addr_odd),
      .rd_data_o(rd_odd),
      .wr_en_i  (wr_odd),
      .wr_addr_i(wr_addr),
      .wr_data_i(merged[CopyBytes*8-1:0])
  );

  // ---------------------------------------------------------------------------------------
  // C1: three rotations of the RAM pair (or the literal) and one select per byte
  // ---------------------------------------------------------------------------------------
  function automatic logic [2*CopyBytes*8-1:0] rot_bytes(input logic [2*CopyBytes*8-1:0] v,
                                                         input logic [4:0] amount);
    logic [2*CopyBytes*8-1:0] r;
    r = v;
    for (int unsigned b = 0; b < 5; b++) begin
      if (amount[b]) r = (r >> (8 << b)) | (r << (2 * CopyBytes * 8 - (8 << b)));
    end
    return r;
  endfunction

  always_comb begin
    // Raw pair: byte r of the even word is r, of the odd word 16 + r; the rotation by
    // S mod 32 brings the source's first byte to byte 0 whichever bank holds it
    src       = (c1_op_q == CmdCopy) ? {rd_odd, rd_even} : (2 * CopyBytes * 8)'(c1_lit_q);
    rot_chunk = rot_bytes(src, c1_rot_chunk_q);
    rot_merge = rot_bytes(src, c1_rot_merge_q);
    rot_tail  = rot_bytes(src, c1_rot_tail_q);
    for (int unsigned k = 0; k < CopyBytes; k++) begin
      chunk[k*8+:8] = c1_use_tail_q[k] ? tail_q[c1_tidx_q[k]*8+:8] : rot_chunk[k*8+:8];
    end
    c1_data = c1_vld_q && (c1_op_q != CmdEnd) && (c1_n_q != '0);
    // HIST: history, assembly and tail only; RAW: chunk FIFO only
    c1_hist = c1_data && (c1_mode_q != ModeRaw);
    c1_out  = c1_data && (c1_mode_q != ModeHist);
  end

  // Tail: the old tail shifted by the chunk's length, then the chunk
  always_comb begin
    for (int unsigned i = 0; i < TailBytes; i++) begin
      tail_d[i*8+:8] = c1_t_tail_q[i] ? tail_q[c1_t_tidx_q[i]*8+:8] : rot_tail[i*8+:8];
    end
  end

  // Assembly: bytes of the current word below the position, then the chunk
  always_comb begin
    for (int unsigned j = 0; j < 2 * CopyBytes; j++) begin
      if (j < CopyBytes && c1_m_keep_q[j]) begin
        merged[j*8+:8] = asm_q[j*8+:8];
      end else if (c1_m_tail_q[j]) begin
        merged[j*8+:8] = tail_q[c1_m_tidx_q[j]*8+:8];
      end else begin
        merged[j*8+:8] = rot_merge[j*8+:8];
      end
    end
    word_done = c1_hist && c1_word_done_q;
    asm_d     = c1_word_done_q ? merged[2*CopyBytes*8-1:CopyBytes*8] : merged[CopyBytes*8-1:0];
    wr_even   = word_done && !c1_pos_q[4];
    wr_odd    = word_done && c1_pos_q[4];
    wr_addr   = c1_pos_q[PosW-1:5];
  end

  always_ff @(posedge clk_i) begin
    if (c1_hist) begin
      tail_q <= tail_d;
      asm_q  <= asm_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Chunk FIFO, packer and checksum
  // ---------------------------------------------------------------------------------------
  always_comb begin
    chf_push  = c1_vld_q && (c1_out || c1_op_q == CmdEnd);
    chf_wdata = {(c1_op_q == CmdEnd), (c1_mode_q == ModeOut), c1_n_q, chunk};
  end

  amp_fifo_sync #(
      .Width(ChunkW),
      .Depth(ChunkDepth)
  ) u_chunk_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni && !start_i),
      .wr_valid_i(chf_push),
      .wr_ready_o(unused_chf_wready),
      .wr_data_i (chf_wdata),
      .rd_valid_o(chf_valid),
      .rd_ready_i(chf_ready),
      .rd_data_o (chf_rdata),
      .level_o   (chf_level)
  );

  // Write address and capacity: the destination at the job's start, the record's at a further
  // write (held for the packer's command)
  assign pack_start = start_i || wopen_i;

  always_ff @(posedge clk_i) begin
    if (pack_start) begin
      waddr_q <= start_i ? dst_addr_i : wopen_addr_i;
      wcap_q  <= start_i ? dst_cap_i : wopen_cap_i;
    end
  end

  amp_copy_pack #(
      .DataW(DataW)
  ) u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (pack_start),
      .dst_addr_i   (waddr_q),
      .dst_cap_i    (wcap_q),
      .chunk_valid_i(pc_valid),
      .chunk_ready_o(pc_ready),
      .chunk_end_i  (pc_end),
      .chunk_bytes_i(pc_bytes),
      .chunk_data_i (pc_data),
      .idle_o       (pack_idle),
      .done_valid_o (done_valid_o),
      .done_err_o   (done_err_o),
      .done_bytes_o (done_bytes_o),
      .wr_open_o    (pack_open),
      .wr_err_o     (wr_err_o),
      .wr           (wr)
  );

  // Checksums at the packer's input, output chunks cut at the write's burst boundaries, with
  // the checksum at the start of the first burst not answered OKAY
  amp_copy_cksum #(
      .DataW   (DataW),
      .MaxWrOut(MaxWrOut)
  ) u_cksum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .dst_off_i   (dst_addr_i[$clog2(amp_cfg_pkg::AxiMaxBurstBeats*DataW/8)-1:0]),
      .wopen_i     (wopen_i),
      .adler_sel_i (ck_adler_i),
      .load_i      (ck_load_i),
      .load_crc_i  (ck_load_crc_i),
      .load_adler_i(ck_load_adler_i),
      .in_valid_i  (chf_valid),
      .in_ready_o  (chf_ready),
      .in_end_i    (chf_rdata[ChunkW-1]),
      .in_sum_i    (chf_rdata[ChunkW-2]),
      .in_bytes_i  (chf_rdata[ChunkW-3-:CopyCntW]),
      .in_data_i   (chf_rdata[CopyBytes*8-1:0]),
      .out_valid_o (pc_valid),
      .out_ready_i (pc_ready),
      .out_end_o   (pc_end),
      .out_bytes_o (pc_bytes),
      .out_data_o  (pc_data),
      .wr_open_i   (pack_open),
      .ack_beats_i (wr.ack_beats),
      .crc_o       (crc_o),
      .adler_o     (adler_o),
      .snap_o      (ck_snap_o),
      .busy_o      (ck_busy_o)
  );

  amp_zstd_xxh64 u_xxh64 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (xxh_clear_i || start_i),
      .in_valid_i(c1_data && c1_mode_q == ModeOut),
      .in_data_i (chunk),
      .in_bytes_i(c1_n_q),
      .final_i   (xxh_final_i),
      .done_o    (xxh_done_o),
      .value_o   (xxh_value_o)
  );

  // Idle: no command being cut, no chunk in C1 (the packer may still hold bytes)
  assign idle_o = !active_q && !c1_vld_q;

  logic unused_pack_idle;
  assign unused_pack_idle = pack_idle;
  assign wr_open_o        = pack_open;

endmodule
