// amp_enc_win: code-table window of the encoder (doc/units/encoder.rst, "Code-table window").
// Function: answers debug-window reads of the table set loaded last: word a < 286 is
//   literal/length symbol a, word 286 + d distance symbol d, each {length, bit-reversed code};
//   a higher address answers rsp_err. Literals come from literal RAM copy 0 through the table
//   block's window read, in a cycle when the code look-up neither reads the copies nor holds
//   their output; bins 256..285 and the distance bins from the flop tables.
// Latency: rsp_valid 2 cycles after the request is taken.
// Handshakes: win per amp_dbg_win_if (one read outstanding; req_ready low while a read is
//   outstanding or the look-up needs the literal RAM).
module amp_enc_win (
    // Clock and synchronous active-low reset
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Window reads
           amp_dbg_win_if.tgt                                       win,
    // Look-up's use of the literal RAM copies: read this cycle, output held for stage 1
    input  logic                                                    lit_rd_en_i,
    input  logic                                                    lit_row_used_i,
    // Literal copy 0: window read and its row (1 cycle later)
    output logic                                                    rd_en_o,
    output logic              [ 6:0]                                rd_addr_o,
    input  logic              [63:0]                                rd_row_i,
    // Flop tables of both sets, and the set loaded next
    input  logic              [ 1:0][amp_enc_pkg::HiSyms-1:0][15:0] hi_tab_i,
    input  logic              [ 1:0][amp_enc_pkg::HiSyms-1:0][15:0] dist_tab_i,
    input  logic                                                    ld_set_i
);

  import amp_enc_pkg::*;

  localparam int unsigned LitSyms = 256;
  localparam int unsigned LitLenSyms = 286;
  localparam int unsigned Words = LitLenSyms + HiSyms;

  // Where a word comes from
  typedef enum logic [1:0] {
    WordLit  = 2'd0,  // literal RAM row, entry addr[1:0]
    WordHi   = 2'd1,  // flop table of bins 256..285
    WordDist = 2'd2,  // flop table of the distance bins
    WordNone = 2'd3   // past the end
  } amp_word_src_e;

  logic                         take;
  logic                         set;
  logic          [         8:0] sym;
  amp_word_src_e                src_d;
  logic          [  HiIdxW-1:0] idx_d;
  logic                         s1_valid_q;
  amp_word_src_e                s1_src_q;
  logic          [  HiIdxW-1:0] s1_idx_q;
  logic                         s1_set_q;
  logic                         s2_valid_q;
  logic                         s2_err_q;
  logic          [        31:0] s2_data_q;
  logic          [  EntryW-1:0] entry;
  logic          [CodeLenW-1:0] entry_l;

  assign set = !ld_set_i;
  assign sym = win.req_addr[8:0];
  assign take = win.req_valid && win.req_ready;

  // The look-up's read has priority; a held output of the copies belongs to its stage 1.
  assign win.req_ready = !s1_valid_q && !s2_valid_q && !lit_rd_en_i && !lit_row_used_i;

  always_comb begin
    src_d = WordNone;
    idx_d = '0;
    if (win.req_addr < amp_pkg::DbgWinAddrW'(LitSyms)) begin
      src_d = WordLit;
      idx_d = HiIdxW'(sym[1:0]);
    end else if (win.req_addr < amp_pkg::DbgWinAddrW'(LitLenSyms)) begin
      src_d = WordHi;
      idx_d = HiIdxW'(sym - 9'(LitSyms));
    end else if (win.req_addr < amp_pkg::DbgWinAddrW'(Words)) begin
      src_d = WordDist;
      idx_d = HiIdxW'(sym - 9'(LitLenSyms));
    end
  end

  assign rd_en_o   = take && (src_d == WordLit);
  assign rd_addr_o = {set, sym[7:2]};

  // Stage 1: the request taken (the RAM row arrives); stage 2: the answer.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_src_q <= src_d;
      s1_idx_q <= idx_d;
      s1_set_q <= set;
    end
  end

  always_comb begin
    unique case (s1_src_q)
      WordLit:  entry = rd_row_i[s1_idx_q[1:0]*EntryW+:EntryW];
      WordHi:   entry = hi_tab_i[s1_set_q][s1_idx_q];
      WordDist: entry = dist_tab_i[s1_set_q][s1_idx_q];
      default:  entry = '0;
    endcase
    entry_l = entry_len(entry);
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_err_q  <= (s1_src_q == WordNone);
      s2_data_q <= {12'b0, entry_l, 1'b0, entry_code(entry, entry_l)};
    end
  end

  assign win.rsp_valid = s2_valid_q;
  assign win.rsp_err   = s2_err_q;
  assign win.rsp_data  = s2_err_q ? '0 : s2_data_q;

endmodule
