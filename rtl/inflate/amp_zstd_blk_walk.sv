// amp_zstd_blk_walk: the block walk of a Zstandard compressed block ("Zstandard Compression
//   Format", section "Compressed_Block"); doc/units/zstd_decoder.rst, "Compressed blocks",
//   block walk steps 1 to 3 and the block's end.
// Function: copies the block from the bit buffer into the block RAM, then walks the literals
//   section on the forward window: its header; the tree description (direct weights one a
//   cycle into amp_zstd_huf_tab, or the weights' FSE table then amp_zstd_wdec on backward
//   window 0) or the frame's last table; the jump table; the one or four Huffman streams.
//   Hands the sequences section to amp_zstd_seq_walk and ends the block with its end or error.
//   Holds the block's parameters, the literals section's fields, the stream bounds and the
//   frame's Huffman table state.
// Latency: the copy-in at 16 bytes a cycle; a header (literals, tree, jump table) the cycle
//   after the window is valid (read from a registered view), a direct weight a cycle on a
//   valid window; the table builds and streams as long as their units take.
// Handshakes: start_i (one cycle, idle unit) with the block's size, offsets and limits;
//   frame_start_i at each frame header. adv_o advances the bit buffer during the copy-in.
//   seq_start_o (one cycle, registered: the cycle after the literals section's end) starts
//   the sequences walk at seq_pos_o; its seq_done_i or seq_fail_i ends the block. The
//   streams' start (hd_start_o, bw_load_o) is registered too. done_o or fail_o (fail_code_o,
//   fail_off_o: a bit offset in the source) is one cycle; fail_o comes the cycle after the
//   failing check (registered).
module amp_zstd_blk_walk
  import amp_zstd_pkg::*;
  import amp_zstd_blk_pkg::*;
#(
    parameter int unsigned Streams = 4
) (
    // Clock, synchronous active-low reset
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Frame and block start
    input  logic                               frame_start_i,
    input  logic                               start_i,
    input  logic              [  BlkByteW-1:0] bsz_i,
    input  logic              [          31:0] hdr_abs_i,
    input  logic              [  BlkByteW-1:0] bmax_i,
    input  logic              [          23:0] window_i,
    input  logic              [          31:0] frame_bytes_i,
    input  logic              [          31:0] room_i,
    // Bit buffer (byte-aligned view at the pointer)
    input  logic              [           7:0] nb_i,
    input  logic                               in_end_i,
    input  logic              [          31:0] abs_i,
    output logic              [           7:0] adv_o,
    // Block RAM copy-in
    output logic                               copy_o,
    output logic                               cap_we_o,
    output logic              [  BlkWordW-1:0] cap_addr_o,
    // Forward window
    input  logic                               fwd_valid_i,
    input  logic              [          63:0] fwd_view_i,
    output logic                               fwd_seek_o,
    output logic              [  BlkByteW-1:0] fwd_seek_byte_o,
    output logic                               fwd_adv_o,
    output logic              [           6:0] fwd_adv_n_o,
    // The weights' FSE table (the request is held by amp_zstd_seq_walk)
    output logic                               huf_build_o,
    output logic              [   BlkBitW-1:0] huf_lim_o,
    input  logic              [           5:0] ft_adv_i,
    input  logic                               ft_done_i,
    input  logic              [           7:0] ft_bytes_i,
    input  logic                               ft_err_i,
    // Huffman table unit: direct weights, its end
    output logic                               ht_start_o,
    output logic                               dw_valid_o,
    output logic                               dw_last_o,
    output logic              [HufWeightW-1:0] dw_w_o,
    input  logic                               ht_w_ready_i,
    input  logic                               ht_done_i,
    input  logic              [           3:0] ht_maxb_i,
    input  logic                               ht_err_i,
    output logic              [           3:0] maxb_o,
    // Weights decoder on backward window 0
    output logic                               wd_start_o,
    output logic                               in_wdec_o,
    input  logic                               wd_err_i,
    // Backward windows and Huffman stream decoders
    output logic              [   Streams-1:0] bw_load_o,
    output logic              [  BlkByteW-1:0] bw_start_o     [Streams],
    output logic              [  BlkByteW-1:0] bw_end_o       [Streams],
    output logic                               hd_start_o,
    output logic              [  BlkByteW-1:0] hd_count_o     [Streams],
    input  logic              [   Streams-1:0] hd_done_i,
    input  logic              [   Streams-1:0] hd_err_i,
    // The block's parameters and literals section, to the sequences walk and the executor
    output logic              [  BlkByteW-1:0] bsz_o,
    output logic              [  BlkByteW-1:0] bmax_o,
    output logic              [          23:0] window_o,
    output logic              [          31:0] frame_bytes_o,
    output logic              [          31:0] room_o,
    output lit_src_e                           lit_src_o,
    output logic                               lit_four_o,
    output logic              [  BlkByteW-1:0] lit_total_o,
    output logic              [  BlkByteW-1:0] lit_base_o,
    output logic              [           7:0] rle_byte_o,
    // Sequences walk
    output logic                               seq_start_o,
    output logic              [   BlkPosW-1:0] seq_pos_o,
    input  logic                               seq_done_i,
    input  logic                               seq_fail_i,
    input  amp_pkg::amp_err_e                  seq_fail_code_i,
    input  logic              [   BlkPosW-1:0] seq_fail_at_i,
    input  logic                               seq_fail_hdr_i,
    // End of the block
    output logic                               done_o,
    output logic                               fail_o,
    output amp_pkg::amp_err_e                  fail_code_o,
    output logic              [          31:0] fail_off_o
);

  localparam int unsigned PosW = BlkPosW;

  // Parameters checked at elaboration: the stream logic is written for four streams
  if (Streams != 4) begin : gen_streams_check
    $error("amp_zstd_blk_walk: Streams must be 4");
  end

  typedef enum logic [3:0] {
    BkIdle,
    BkCopy,
    BkLitHdr,
    BkTree,
    BkDirect,
    BkFseW,
    BkHufWait,
    BkJump,
    BkStreams,
    BkSeq
  } bk_state_e;

  bk_state_e                        state_q;
  bk_state_e                        state_d;
  // Block
  logic              [BlkByteW-1:0] bsz_q;
  logic              [        31:0] hdr_abs_q;
  logic              [BlkByteW-1:0] bmax_q;
  logic              [        23:0] window_q;
  logic              [        31:0] fbytes_q;
  logic              [        31:0] room_q;
  logic              [BlkByteW-1:0] rem_q;
  logic              [BlkByteW-1:0] rem_d;
  logic              [BlkWordW-1:0] cap_q;
  // Literals section
  logic                             lit_en;
  lit_src_e                         lsrc_q;
  lit_src_e                         lsrc_d;
  logic                             four_q;
  logic                             four_d;
  logic              [BlkByteW-1:0] regen_q;
  logic              [BlkByteW-1:0] regen_d;
  logic              [BlkByteW-1:0] lbase_q;
  logic              [BlkByteW-1:0] lbase_d;
  logic              [         7:0] rle_q;
  logic              [         7:0] rle_d;
  logic              [    PosW-1:0] send_q;
  logic              [    PosW-1:0] send_d;
  // Walk position (bytes of the block), tree start, tree end
  logic              [    PosW-1:0] pos_q;
  logic              [    PosW-1:0] pos_d;
  logic              [    PosW-1:0] tree_q;
  logic              [    PosW-1:0] tree_d;
  logic              [    PosW-1:0] tend_q;
  logic              [    PosW-1:0] tend_d;
  logic                             pos_en;
  // Direct weights
  logic              [         7:0] wcnt_q;
  logic              [         7:0] wcnt_d;
  logic              [         7:0] widx_q;
  logic              [         7:0] widx_d;
  // Stream bounds
  logic              [BlkByteW-1:0] sb_q        [Streams+1];
  logic              [BlkByteW-1:0] sb_d        [Streams+1];
  logic                             sb_en;
  logic              [ Streams-1:0] sb_load_q;
  logic              [ Streams-1:0] sb_load_d;
  logic                             hd_start_q;
  logic                             hd_start_d;
  // Frame state: a Huffman table
  logic                             huf_ok_q;
  logic              [         3:0] maxb_q;
  logic                             huf_done_en;
  // Tree description
  logic                             in_wdec_q;
  // Forward window
  // Errors
  logic                             fail;
  amp_pkg::amp_err_e                fcode;
  logic              [    PosW-1:0] fat;
  logic                             fat_hdr;
  logic                             fat_src_end;
  // Header fields (forward view at the walk position). The headers are read from a registered
  // copy of the view (hv_q), valid (hv_ok_q) when the window was valid in the cycle before and
  // this walk made no request then: their checks start from registers, not from the window's
  // shift, at one cycle a header
  logic              [        63:0] hv_q;
  logic                             hv_ok_q;
  logic              [         7:0] v_b0;
  logic              [         1:0] l_type;
  logic              [         1:0] l_sf;
  logic              [    PosW-1:0] l_hb;
  logic              [    PosW-1:0] l_regen;
  logic              [    PosW-1:0] l_csize;
  logic              [    PosW-1:0] sum3;
  logic              [    PosW-1:0] first;

  // ---------------------------------------------------------------------------------------
  // Stream sizes: one stream of regen, or four of ceil(regen / 4) with the rest in the last
  always_comb begin
    logic [BlkByteW-1:0] each;
    each = BlkByteW'((PosW'(regen_q) + PosW'(3)) >> 2);
    if (four_q) begin
      hd_count_o[0] = each;
      hd_count_o[1] = each;
      hd_count_o[2] = each;
      hd_count_o[3] = regen_q - each - each - each;
    end else begin
      hd_count_o[0] = regen_q;
      hd_count_o[1] = '0;
      hd_count_o[2] = '0;
      hd_count_o[3] = '0;
    end
    for (int s = 0; s < Streams; s++) begin
      // The streams' loads come the cycle after their bounds are registered
      bw_start_o[s] = sb_q[s];
      bw_end_o[s]   = sb_q[s+1];
    end
    if (state_q == BkFseW) begin
      bw_start_o[0] = BlkByteW'(tree_q + PosW'(1) + PosW'(ft_bytes_i));
      bw_end_o[0]   = BlkByteW'(tend_q);
    end
  end

  // Literals section header fields and the jump table's sum at the view
  amp_zstd_lit_hdr u_lit_hdr (
      .view_i       (hv_q),
      .type_o       (l_type),
      .size_format_o(l_sf),
      .hdr_bytes_o  (l_hb),
      .regen_o      (l_regen),
      .csize_o      (l_csize),
      .jump_sum_o   (sum3)
  );

  assign v_b0  = hv_q[7:0];
  assign first = pos_q + PosW'(6);

  // ---------------------------------------------------------------------------------------
  // The block walk
  always_comb begin
    state_d         = state_q;
    adv_o           = 8'd0;
    cap_we_o        = 1'b0;
    rem_d           = rem_q;
    fail            = 1'b0;
    fcode           = amp_pkg::ErrZstdLiterals;
    fat             = '0;
    fat_hdr         = 1'b0;
    fat_src_end     = 1'b0;
    fwd_seek_o      = 1'b0;
    fwd_seek_byte_o = BlkByteW'(pos_q);
    fwd_adv_o       = 1'b0;
    fwd_adv_n_o     = 7'(ft_adv_i);
    lit_en          = 1'b0;
    lsrc_d          = lsrc_q;
    four_d          = four_q;
    regen_d         = regen_q;
    lbase_d         = lbase_q;
    rle_d           = rle_q;
    send_d          = send_q;
    pos_en          = 1'b0;
    pos_d           = pos_q;
    tree_d          = tree_q;
    tend_d          = tend_q;
    wcnt_d          = wcnt_q;
    widx_d          = widx_q;
    sb_en           = 1'b0;
    sb_d            = sb_q;
    huf_build_o     = 1'b0;
    huf_lim_o       = '0;
    ht_start_o      = 1'b0;
    dw_valid_o      = 1'b0;
    dw_last_o       = 1'b0;
    dw_w_o          = widx_q[0] ? fwd_view_i[3:0] : fwd_view_i[7:4];
    wd_start_o      = 1'b0;
    bw_load_o       = sb_load_q;
    sb_load_d       = '0;
    hd_start_d      = 1'b0;
    huf_done_en     = 1'b0;
    done_o          = 1'b0;
    unique case (state_q)
      BkIdle:  ;
      // The block's bytes into the block RAM, a word a cycle
      BkCopy: begin
        if (rem_q == '0) begin
          fwd_seek_o = 1'b1;
          fwd_seek_byte_o = '0;
          pos_en   = 1'b1;
          pos_d    = '0;
          state_d  = BkLitHdr;
        end else if (nb_i >= 8'((rem_q > BlkByteW'(16)) ? 16 : rem_q)) begin
          cap_we_o = 1'b1;
          adv_o = (rem_q > BlkByteW'(16)) ? 8'd128 : 8'({rem_q[4:0], 3'b000});
          rem_d = (rem_q > BlkByteW'(16)) ? rem_q - BlkByteW'(16) : '0;
        end else if (in_end_i) begin
          fail        = 1'b1;
          fcode       = amp_pkg::ErrInputEnd;
          fat_src_end = 1'b1;
        end
      end
      // Literals_Section_Header
      BkLitHdr: begin
        if (bsz_q == '0) begin
          fail = 1'b1;
        end else if (hv_ok_q) begin
          if (l_hb > PosW'(bsz_q) || l_regen > PosW'(bmax_q)) begin
            fail = 1'b1;
          end else if (l_type == 2'd0 && l_hb + l_regen > PosW'(bsz_q)) begin
            fail = 1'b1;
          end else if (l_type == 2'd1 && l_hb + PosW'(1) > PosW'(bsz_q)) begin
            fail = 1'b1;
          end else if (l_type[1] && l_hb + l_csize > PosW'(bsz_q)) begin
            fail = 1'b1;
          end else if (l_type[1] && l_sf != 2'd0 && l_regen < PosW'(6)) begin
            fail = 1'b1;
          end else if (l_type == 2'd3 && !huf_ok_q) begin
            fail  = 1'b1;
            fcode = amp_pkg::ErrZstdTreeless;
          end else begin
            lit_en  = 1'b1;
            regen_d = BlkByteW'(l_regen);
            lbase_d = BlkByteW'(l_hb);
            four_d  = l_type[1] && (l_sf != 2'd0);
            rle_d   = 8'(hv_q >> {l_hb[2:0], 3'b000});
            send_d  = l_hb + l_csize;
            pos_en  = 1'b1;
            unique case (l_type)
              2'd0: begin
                lsrc_d  = LitSrcBlk;
                pos_d   = l_hb + l_regen;
                state_d = BkSeq;
              end
              2'd1: begin
                lsrc_d  = LitSrcRle;
                pos_d   = l_hb + PosW'(1);
                state_d = BkSeq;
              end
              2'd2: begin
                lsrc_d  = LitSrcRam;
                pos_d   = l_hb;
                tree_d  = l_hb;
                state_d = BkTree;
              end
              default: begin
                lsrc_d  = LitSrcRam;
                pos_d   = l_hb;
                state_d = BkJump;
              end
            endcase
            fwd_seek_o      = 1'b1;
            fwd_seek_byte_o = BlkByteW'(pos_d);
          end
        end
      end
      // Huffman_Tree_Description header
      BkTree: begin
        fat   = tree_q;
        fcode = amp_pkg::ErrZstdHufTree;
        if (tree_q >= send_q) begin
          fail = 1'b1;
        end else if (hv_ok_q) begin
          if (v_b0[7]) begin
            // Direct: (header - 127) weights, two a byte
            wcnt_d = v_b0 - 8'd127;
            widx_d = '0;
            tend_d = tree_q + PosW'(1) + (PosW'(9'(v_b0 - 8'd127) + 9'd1) >> 1);
            if (tree_q + PosW'(1) + (PosW'(9'(v_b0 - 8'd127) + 9'd1) >> 1) > send_q) begin
              fail = 1'b1;
            end else begin
              fwd_adv_o = 1'b1;
              fwd_adv_n_o = 7'd8;
              ht_start_o = 1'b1;
              state_d = BkDirect;
            end
          end else begin
            tend_d = tree_q + PosW'(1) + PosW'(v_b0);
            if (tree_q + PosW'(1) + PosW'(v_b0) > send_q || v_b0 == 8'd0) begin
              fail = 1'b1;
            end else begin
              fwd_adv_o = 1'b1;
              fwd_adv_n_o = 7'd8;
              huf_build_o = 1'b1;
              huf_lim_o = BlkBitW'({tree_q + PosW'(1) + PosW'(v_b0), 3'b000});
              state_d = BkFseW;
            end
          end
        end
      end
      // Direct weights, one a cycle, high nibble first
      BkDirect: begin
        if (fwd_valid_i) begin
          dw_valid_o = 1'b1;
          dw_last_o  = (widx_q + 8'd1 == wcnt_q);
          if (ht_w_ready_i) begin
            widx_d = widx_q + 8'd1;
            if (widx_q[0]) begin
              fwd_adv_o   = 1'b1;
              fwd_adv_n_o = 7'd8;
            end
            if (dw_last_o) state_d = BkHufWait;
          end
        end
      end
      // The weights' FSE table, then their stream
      BkFseW: begin
        fwd_adv_o = (ft_adv_i != '0);
        fat       = tree_q + PosW'(1);
        fcode     = amp_pkg::ErrZstdFseTable;
        if (ft_err_i) begin
          fail = 1'b1;
        end else if (ft_done_i) begin
          bw_load_o[0] = 1'b1;
          wd_start_o   = 1'b1;
          ht_start_o   = 1'b1;
          state_d    = BkHufWait;
        end
      end
      // The Huffman table
      BkHufWait: begin
        fat   = tree_q;
        fcode = amp_pkg::ErrZstdHufTree;
        if (ht_err_i || (in_wdec_q && wd_err_i)) begin
          fail = 1'b1;
        end else if (ht_done_i) begin
          huf_done_en     = 1'b1;
          pos_en          = 1'b1;
          pos_d           = tend_q;
          fwd_seek_o      = 1'b1;
          fwd_seek_byte_o = BlkByteW'(tend_q);
          state_d         = BkJump;
        end
      end
      // The jump table of four streams, or the one stream's bounds
      BkJump: begin
        sb_d[0] = BlkByteW'(pos_q);
        sb_d[1] = BlkByteW'(send_q);
        if (!four_q) begin
          sb_en        = 1'b1;
          hd_start_d   = 1'b1;
          sb_load_d[0] = 1'b1;
          state_d      = BkStreams;
        end else if (first > send_q) begin
          fail = 1'b1;
        end else if (hv_ok_q) begin
          sb_d[0] = BlkByteW'(first);
          sb_d[1] = BlkByteW'(first + PosW'(hv_q[15:0]));
          sb_d[2] = BlkByteW'(first + PosW'(hv_q[15:0]) + PosW'(hv_q[31:16]));
          sb_d[3] = BlkByteW'(first + sum3);
          sb_d[4] = BlkByteW'(send_q);
          if (first + sum3 + PosW'(1) > send_q) begin
            fail = 1'b1;
          end else begin
            sb_en      = 1'b1;
            hd_start_d = 1'b1;
            sb_load_d  = '1;
            state_d    = BkStreams;
          end
        end
      end
      // The streams side by side; the lowest failing stream is reported
      BkStreams: begin
        fcode = amp_pkg::ErrZstdHufStream;
        if (((hd_done_i | hd_err_i) | (four_q ? 4'b0000 : 4'b1110)) == 4'b1111 && !hd_start_q) begin
          if (hd_err_i != '0) begin
            fail = 1'b1;
            for (int s = Streams - 1; s >= 0; s--) begin
              if (hd_err_i[s]) fat = PosW'(sb_q[s]);
            end
          end else begin
            pos_en          = 1'b1;
            pos_d           = send_q;
            fwd_seek_o      = 1'b1;
            fwd_seek_byte_o = BlkByteW'(send_q);
            state_d         = BkSeq;
          end
        end
      end
      // The sequences section (amp_zstd_seq_walk) to the block's end
      BkSeq: begin
        fail    = seq_fail_i;
        fcode   = seq_fail_code_i;
        fat     = seq_fail_at_i;
        fat_hdr = seq_fail_hdr_i;
        if (seq_done_i) begin
          done_o  = 1'b1;
          state_d = BkIdle;
        end
      end
      default: state_d = BkIdle;
    endcase
    if (fail) state_d = BkIdle;
  end

  // The sequences section starts at the walk position the literals section ends at. The
  // entry to BkSeq is decided from the forward window's view (the literals header's checks),
  // so the start is registered and the position taken from pos_q, which the entry loads: the
  // sequences walk starts the cycle after (it waits for the window's seek to that position
  // in any case)
  logic seq_start_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_start_q <= 1'b0;
    end else begin
      seq_start_q <= (state_q != BkSeq) && (state_d == BkSeq) && !start_i;
    end
  end

  assign seq_start_o = seq_start_q;
  assign seq_pos_o   = pos_q;

  // The streams' start and their windows' loads, decided from the view (the jump table), are
  // registered with the stream bounds (sb_q): the stream decoders and backward windows start
  // the cycle after the decision. BkStreams waits through the start cycle (the decoders' ends
  // are the last block's until then)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hd_start_q <= 1'b0;
      sb_load_q  <= '0;
    end else begin
      hd_start_q <= hd_start_d;
      sb_load_q  <= sb_load_d;
    end
  end

  assign hd_start_o = hd_start_q;

  // The failure is registered with the operands of its offset (the walk is idle from the
  // cycle after), so the offset's add starts from registers: fail_o is one cycle after the
  // failing check
  logic                         fail_q;
  amp_pkg::amp_err_e            fcode_q;
  logic              [     1:0] fat_kind_q;
  logic              [    31:0] fat_base_q;
  logic              [PosW-1:0] fat_q;
  logic              [     7:0] fat_nb_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) fail_q <= 1'b0;
    else fail_q <= fail;
  end

  always_ff @(posedge clk_i) begin
    if (fail) begin
      fcode_q    <= fcode;
      fat_kind_q <= {fat_src_end, fat_hdr};
      fat_base_q <= fat_src_end ? abs_i : hdr_abs_q;
      fat_q      <= fat;
      fat_nb_q   <= nb_i;
    end
  end

  assign fail_o      = fail_q;
  assign fail_code_o = fcode_q;
  always_comb begin
    if (fat_kind_q[1]) begin
      fail_off_o = fat_base_q + {21'b0, fat_nb_q, 3'b000};
    end else if (fat_kind_q[0]) begin
      fail_off_o = fat_base_q;
    end else begin
      fail_off_o = fat_base_q + 32'd24 + {9'b0, fat_q, 3'b000};
    end
  end

  // Outputs
  assign copy_o        = (state_q == BkCopy);
  assign cap_addr_o    = cap_q;
  assign maxb_o        = maxb_q;
  assign in_wdec_o     = in_wdec_q;
  assign bsz_o         = bsz_q;
  assign bmax_o        = bmax_q;
  assign window_o      = window_q;
  assign frame_bytes_o = fbytes_q;
  assign room_o        = room_q;
  assign lit_src_o     = lsrc_q;
  assign lit_four_o    = four_q;
  assign lit_total_o   = regen_q;
  assign lit_base_o    = lbase_q;
  assign rle_byte_o    = rle_q;

  // ---------------------------------------------------------------------------------------
  // Registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= BkIdle;
    end else if (start_i) begin
      state_q <= BkCopy;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      bsz_q     <= bsz_i;
      hdr_abs_q <= hdr_abs_i;
      bmax_q    <= bmax_i;
      window_q  <= window_i;
      fbytes_q  <= frame_bytes_i;
      room_q    <= room_i;
      rem_q     <= bsz_i;
    end else begin
      rem_q <= rem_d;
    end
    if (start_i) begin
      cap_q <= '0;
    end else if (cap_we_o) begin
      cap_q <= cap_q + BlkWordW'(1);
    end
    if (lit_en) begin
      lsrc_q  <= lsrc_d;
      four_q  <= four_d;
      regen_q <= regen_d;
      lbase_q <= lbase_d;
      rle_q   <= rle_d;
      send_q  <= send_d;
      tree_q  <= tree_d;
    end
    if (pos_en) pos_q <= pos_d;
    tend_q <= tend_d;
    wcnt_q <= wcnt_d;
    widx_q <= widx_d;
    if (sb_en) sb_q <= sb_d;
  end

  // The header view: the window's view and whether it stays at the walk position
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hv_ok_q <= 1'b0;
    end else begin
      hv_ok_q <= fwd_valid_i && !fwd_seek_o && !fwd_adv_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd_valid_i) hv_q <= fwd_view_i;
  end

  // Window 0's user: the weights decoder from its start to the Huffman table's end
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_wdec_q <= 1'b0;
    end else begin
      if (wd_start_o) in_wdec_q <= 1'b1;
      if (huf_done_en || fail) in_wdec_q <= 1'b0;
      if (state_q == BkTree && state_d == BkDirect) in_wdec_q <= 1'b0;
    end
  end

  // Frame state: the Huffman table kept for the frame's later blocks
  always_ff @(posedge clk_i) begin
    if (!rst_ni || frame_start_i) begin
      huf_ok_q <= 1'b0;
    end else if (huf_done_en) begin
      huf_ok_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (huf_done_en) maxb_q <= ht_maxb_i;
  end

endmodule
