// amp_zstd_seq_walk: the sequences section of a Zstandard compressed block ("Zstandard
//   Compression Format", section "Sequences_Section_Header"); doc/units/zstd_decoder.rst,
//   "Compressed blocks", block walk steps 4 and 5.
// Function: from start_i at the section's first byte (pos_i): the sequence count and the
//   modes byte on the forward window, then the literal length, offset and match length tables
//   in that order through amp_zstd_fse_tab (predefined, RLE with its symbol byte, FSE
//   description, or the frame's repeated table), then the sequence bitstream on backward
//   window 0 (amp_zstd_seq) and the executor (amp_zstd_exec). Holds the table unit's request
//   (also taken for the tree description's FSE-coded weights, huf_build_i) and the frame's
//   sequence-table state (which kinds are built, their accuracy logs).
// Latency: a header field a cycle on a valid window; a table's request registered, so
//   amp_zstd_fse_tab starts the cycle after it (also for huf_build_i) and the build takes as
//   long as the unit takes; then the execution to its end.
// Handshakes: start_i (one cycle, unit idle); done_o or fail_o (fail_code_o, fail_at_o: a
//   byte of the block, or fail_hdr_o: the block header's offset) is one cycle and ends the
//   walk. block_start_i at each block start and frame_start_i at each frame header.
module amp_zstd_seq_walk
  import amp_zstd_pkg::*;
  import amp_zstd_blk_pkg::*;
(
    // Clock, synchronous active-low reset, block and frame start
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             block_start_i,
    input  logic                             frame_start_i,
    input  logic              [BlkByteW-1:0] bsz_i,
    // Section start (from the literals section's end)
    input  logic                             start_i,
    input  logic              [ BlkPosW-1:0] pos_i,
    // Forward window
    input  logic                             fwd_valid_i,
    input  logic              [        63:0] fwd_view_i,
    input  logic              [ BlkBitW-1:0] fwd_pos_i,
    output logic                             fwd_seek_o,
    output logic              [BlkByteW-1:0] fwd_seek_byte_o,
    output logic                             fwd_adv_o,
    // FSE table unit: request (this walk's tables, or the weights' table on huf_build_i)
    input  logic                             huf_build_i,
    input  logic              [ BlkBitW-1:0] huf_lim_i,
    output logic                             ft_start_o,
    output fse_kind_e                        ft_kind_o,
    output fse_mode_e                        ft_mode_o,
    output logic              [ FseSymW-1:0] ft_rle_o,
    output fse_kind_e                        ft_kind_q_o,
    output logic              [         5:0] ft_avail_o,
    input  logic              [         5:0] ft_adv_i,
    input  logic                             ft_done_i,
    input  logic              [ FseLogW-1:0] ft_log_i,
    input  logic              [         7:0] ft_bytes_i,
    input  logic                             ft_err_i,
    // Sequence decoder on backward window 0
    output logic                             busy_o,
    output logic                             bw_load_o,
    output logic              [BlkByteW-1:0] bw_start_o,
    output logic              [BlkByteW-1:0] bw_end_o,
    output logic                             sq_start_o,
    output logic              [        16:0] nseq_o,
    output logic              [ FseLogW-1:0] log_o           [3],
    output logic                             in_seq_o,
    // Executor
    output logic                             ex_start_o,
    output logic                             ex_end_tok_o,
    input  logic                             ex_done_i,
    input  logic                             ex_fail_i,
    input  amp_pkg::amp_err_e                ex_fail_code_i,
    input  logic                             ex_fail_stream_i,
    // End of the section
    output logic                             done_o,
    output logic                             fail_o,
    output amp_pkg::amp_err_e                fail_code_o,
    output logic              [ BlkPosW-1:0] fail_at_o,
    output logic                             fail_hdr_o
);

  localparam int unsigned PosW = BlkPosW;

  typedef enum logic [2:0] {
    SwIdle,
    SwSeqHdr,
    SwTabNext,
    SwTabGo,
    SwTabWait,
    SwSeqGo,
    SwExec
  } sw_state_e;

  sw_state_e               state_q;
  sw_state_e               state_d;
  logic      [   PosW-1:0] pos_q;
  logic      [   PosW-1:0] pos_d;
  logic                    pos_en;
  logic      [       16:0] nseq_q;
  logic      [       16:0] nseq_d;
  logic      [        1:0] mode_q       [3];
  logic      [        1:0] mode_d       [3];
  logic      [        1:0] kidx_q;
  logic      [        1:0] kidx_d;
  logic                    seq_en;
  logic      [        2:0] tab_ok_q;
  logic      [FseLogW-1:0] log_q        [3];
  logic                    tab_done_en;
  logic                    ex_start_q;
  logic                    in_seq_q;
  // Table unit request
  logic                    ft_en;
  fse_kind_e               ft_kind_q;
  fse_kind_e               ft_kind_d;
  fse_mode_e               ft_mode_q;
  fse_mode_e               ft_mode_d;
  logic      [FseSymW-1:0] ft_rle_q;
  logic      [FseSymW-1:0] ft_rle_d;
  logic      [BlkBitW-1:0] ft_lim_q;
  logic      [BlkBitW-1:0] ft_lim_d;
  logic                    own_ft_start;
  logic                    own_ft_en;
  // Header bytes at the view
  logic      [        7:0] v_b0;
  logic      [        7:0] b1;
  logic      [        7:0] b2;

  assign v_b0 = fwd_view_i[7:0];
  assign b1   = fwd_view_i[15:8];
  assign b2   = fwd_view_i[23:16];

  // The walk
  always_comb begin
    logic [PosW-1:0] cnt_bytes;
    state_d         = state_q;
    fail_o          = 1'b0;
    fail_code_o     = amp_pkg::ErrZstdLiterals;
    fail_at_o       = '0;
    fail_hdr_o      = 1'b0;
    fwd_seek_o      = 1'b0;
    fwd_seek_byte_o = BlkByteW'(pos_q);
    fwd_adv_o       = 1'b0;
    pos_en          = 1'b0;
    pos_d           = pos_q;
    seq_en          = 1'b0;
    nseq_d          = nseq_q;
    mode_d          = mode_q;
    kidx_d          = kidx_q;
    own_ft_start    = 1'b0;
    own_ft_en       = 1'b0;
    ft_kind_d       = ft_kind_q;
    ft_mode_d       = ft_mode_q;
    ft_rle_d        = ft_rle_q;
    ft_lim_d        = ft_lim_q;
    bw_load_o       = 1'b0;
    sq_start_o      = 1'b0;
    ex_start_o      = 1'b0;
    ex_end_tok_o    = 1'b0;
    tab_done_en     = 1'b0;
    done_o          = 1'b0;
    cnt_bytes       = '0;
    unique case (state_q)
      // start_i is taken by the registers (no path from it to this walk's outputs)
      SwIdle:  ;
      // Sequences_Section_Header: the count, the modes
      SwSeqHdr: begin
        fail_code_o = amp_pkg::ErrZstdBlockSize;
        fail_hdr_o  = 1'b1;
        if (pos_q >= PosW'(bsz_i)) begin
          fail_o = 1'b1;
        end else if (fwd_valid_i) begin
          if (!v_b0[7]) begin
            cnt_bytes = PosW'(1);
            nseq_d    = 17'(v_b0);
          end else if (v_b0 != 8'hFF) begin
            cnt_bytes = PosW'(2);
            nseq_d    = {2'b00, v_b0[6:0], b1};
          end else begin
            cnt_bytes = PosW'(3);
            nseq_d    = 17'({b2, b1}) + 17'h7F00;
          end
          seq_en = 1'b1;
          mode_d[0] = fwd_view_i[6'({cnt_bytes[1:0], 3'b110})+:2];
          mode_d[1] = fwd_view_i[6'({cnt_bytes[1:0], 3'b100})+:2];
          mode_d[2] = fwd_view_i[6'({cnt_bytes[1:0], 3'b010})+:2];
          if (pos_q + cnt_bytes > PosW'(bsz_i)) begin
            fail_o = 1'b1;
          end else if (nseq_d == '0) begin
            ex_start_o = 1'b1;
            state_d    = SwExec;
          end else if (pos_q + cnt_bytes >= PosW'(bsz_i)) begin
            fail_o = 1'b1;
          end else if (fwd_view_i[6'({cnt_bytes[1:0], 3'b000})+:2] != 2'b00 ||
                       (mode_d[0] == 2'd3 && !tab_ok_q[0]) ||
                       (mode_d[1] == 2'd3 && !tab_ok_q[1]) ||
                       (mode_d[2] == 2'd3 && !tab_ok_q[2])) begin
            fail_code_o = amp_pkg::ErrZstdSeqHeader;
            fail_hdr_o  = 1'b0;
            fail_at_o   = pos_q;
            fail_o      = 1'b1;
          end else begin
            pos_en  = 1'b1;
            pos_d   = pos_q + cnt_bytes + PosW'(1);
            kidx_d  = '0;
            state_d = SwTabNext;
          end
        end
      end
      // The next table: literal lengths, offsets, match lengths
      SwTabNext: begin
        if (kidx_q == 2'd3) begin
          state_d = SwSeqGo;
        end else if (mode_q[kidx_q] == 2'd3) begin
          kidx_d = kidx_q + 2'd1;
        end else begin
          fwd_seek_o = 1'b1;
          fwd_seek_byte_o = BlkByteW'(pos_q);
          own_ft_en = 1'b1;
          ft_kind_d = (kidx_q == 2'd0) ? FSE_LL : ((kidx_q == 2'd1) ? FSE_OF : FSE_ML);
          ft_mode_d       = (mode_q[kidx_q] == 2'd0) ? FSE_PREDEF :
                            ((mode_q[kidx_q] == 2'd1) ? FSE_RLE : FSE_COMPRESSED);
          ft_lim_d = BlkBitW'({bsz_i, 3'b000});
          state_d = SwTabGo;
        end
      end
      // Its description: predefined, RLE (the symbol byte) or FSE
      SwTabGo: begin
        fail_code_o = amp_pkg::ErrZstdFseTable;
        fail_at_o   = pos_q;
        if (ft_mode_q == FSE_PREDEF) begin
          own_ft_start = 1'b1;
          state_d      = SwTabWait;
        end else if (ft_mode_q == FSE_RLE && pos_q >= PosW'(bsz_i)) begin
          fail_o = 1'b1;
        end else if (fwd_valid_i) begin
          if (ft_mode_q == FSE_RLE) begin
            own_ft_en = 1'b1;
            ft_rle_d  = FseSymW'(v_b0);
            if (v_b0 > ((ft_kind_q == FSE_LL) ? 8'(FseLlMaxSym) :
                        ((ft_kind_q == FSE_OF) ? 8'(FseOfMaxSym) : 8'(FseMlMaxSym)))) begin
              fail_o = 1'b1;
            end else begin
              pos_en       = 1'b1;
              pos_d        = pos_q + PosW'(1);
              own_ft_start = 1'b1;
              state_d      = SwTabWait;
            end
          end else begin
            own_ft_start = 1'b1;
            state_d      = SwTabWait;
          end
        end
      end
      SwTabWait: begin
        fail_code_o = amp_pkg::ErrZstdFseTable;
        fail_at_o   = pos_q;
        fwd_adv_o   = (ft_adv_i != '0);
        if (ft_err_i) begin
          fail_o = 1'b1;
        end else if (ft_done_i) begin
          tab_done_en = 1'b1;
          pos_en      = 1'b1;
          pos_d       = pos_q + PosW'(ft_bytes_i);
          kidx_d      = kidx_q + 2'd1;
          state_d     = SwTabNext;
        end
      end
      // The sequence bitstream and the execution
      SwSeqGo: begin
        bw_load_o  = 1'b1;
        sq_start_o = 1'b1;
        ex_start_o = 1'b1;
        state_d    = SwExec;
      end
      SwExec: begin
        ex_end_tok_o = ex_start_q;
        if (ex_fail_i) begin
          fail_o      = 1'b1;
          fail_code_o = ex_fail_code_i;
          fail_at_o   = ex_fail_stream_i ? pos_q : '0;
          fail_hdr_o  = !ex_fail_stream_i;
        end else if (ex_done_i) begin
          done_o  = 1'b1;
          state_d = SwIdle;
        end
      end
      default: state_d = SwIdle;
    endcase
    if (fail_o) state_d = SwIdle;
    // The tree description's weights table (this walk is idle then)
    if (huf_build_i) begin
      ft_kind_d = FSE_HUF;
      ft_mode_d = FSE_COMPRESSED;
      ft_lim_d  = huf_lim_i;
    end
  end

  // The sequence bitstream: from the walk position to the block's end
  assign bw_start_o = BlkByteW'(pos_q);
  assign bw_end_o   = bsz_i;
  assign busy_o     = (state_q != SwIdle);

  // The table unit's request: the weights' table of the tree description, or this walk's.
  // Both are decided from the forward window's view of their cycle, so the request is
  // registered: the unit starts the cycle after, with the kind, mode and symbol from
  // registers (no path from the window through this walk into the table unit's start).
  logic ft_start_q;

  assign ft_en      = own_ft_en || huf_build_i;
  assign ft_start_o = ft_start_q;
  assign ft_kind_o  = ft_kind_q;
  assign ft_mode_o  = ft_mode_q;
  assign ft_rle_o   = ft_rle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ft_start_q <= 1'b0;
    end else begin
      ft_start_q <= own_ft_start || huf_build_i;
    end
  end

  always_comb begin
    logic [BlkBitW-1:0] left;
    left       = ft_lim_q - fwd_pos_i;
    ft_avail_o = (ft_lim_q <= fwd_pos_i) ? 6'd0 : ((left >= BlkBitW'(32)) ? 6'd32 : 6'(left));
  end

  assign ft_kind_q_o = ft_kind_q;
  assign nseq_o      = nseq_q;
  assign log_o       = log_q;
  assign in_seq_o    = in_seq_q;

  // Registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni || block_start_i) begin
      state_q <= SwIdle;
    end else if (start_i) begin
      state_q <= SwSeqHdr;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      pos_q <= pos_i;
    end else if (pos_en) begin
      pos_q <= pos_d;
    end
    if (seq_en) begin
      nseq_q <= nseq_d;
      mode_q <= mode_d;
    end
    kidx_q <= kidx_d;
    if (ft_en) begin
      ft_kind_q <= ft_kind_d;
      ft_mode_q <= ft_mode_d;
      ft_rle_q  <= ft_rle_d;
      ft_lim_q  <= ft_lim_d;
    end
  end

  // A block without sequences: its end token one cycle after the executor's start
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ex_start_q <= 1'b0;
    end else begin
      ex_start_q <= ex_start_o && (state_q == SwSeqHdr);
    end
  end

  // Window 0's user: the sequence decoder from its start to the block's end
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_seq_q <= 1'b0;
    end else begin
      if (sq_start_o) in_seq_q <= 1'b1;
      if (done_o || fail_o || block_start_i) in_seq_q <= 1'b0;
    end
  end

  // Frame state: the sequence tables kept for the frame's later blocks
  always_ff @(posedge clk_i) begin
    if (!rst_ni || frame_start_i) begin
      tab_ok_q <= '0;
    end else if (tab_done_en) begin
      tab_ok_q[kidx_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tab_done_en) log_q[kidx_q] <= ft_log_i;
  end

endmodule
