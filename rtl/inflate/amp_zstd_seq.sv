// amp_zstd_seq: the sequence bitstream of a Zstandard compressed block ("Zstandard Compression
//   Format", sections "Sequences_Section", "Decoding a sequence"); doc/units/zstd_decoder.rst.
// Function: keeps the literal length, offset and match length FSE decoding tables (written
//   by amp_zstd_fse_tab); from the backward window: the three initial states (literal length,
//   offset, match length), then per sequence the offset, match length and literal length
//   extra bits on the three codes' baselines, and except after the last sequence the state
//   updates (literal length, match length, offset). Each sequence leaves as a TokSeq token;
//   the end of the stream as TokEnd (no bit left) or TokErr (too few bits, bits left, no
//   padding bit).
// Latency: two cycles a sequence (the entries read, then the extra bits; the state update
//   reads the next entries), one for the initial states.
// Handshakes: tab_we_i writes a table cell (between blocks). start_i (one cycle) begins a
//   stream (its window loaded with it); tok_valid_o/tok_ready_i; the last token ends the
//   stream (busy_o low).
module amp_zstd_seq
  import amp_zstd_pkg::*;
  import amp_zstd_blk_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Table cells and accuracy logs
    input  logic                       tab_we_i,
    input  fse_kind_e                  tab_kind_i,
    input  logic        [FseAddrW-1:0] tab_addr_i,
    input  fse_entry_t                 tab_entry_i,
    input  logic        [ FseLogW-1:0] ll_log_i,
    input  logic        [ FseLogW-1:0] of_log_i,
    input  logic        [ FseLogW-1:0] ml_log_i,
    // Stream start and its sequence count
    input  logic                       start_i,
    input  logic        [        16:0] count_i,
    // Backward window
    input  logic                       bwd_ready_i,
    input  logic                       bwd_nopad_i,
    input  logic                       win_valid_i,
    input  logic        [        63:0] win_i,
    input  logic signed [BwdLeftW-1:0] left_i,
    output logic                       take_o,
    output logic        [         6:0] take_n_o,
    // Tokens to amp_zstd_exec
    output logic                       tok_valid_o,
    input  logic                       tok_ready_i,
    output seq_tok_t                   tok_o,
    output logic                       busy_o
);

  localparam int unsigned EntryW = $bits(fse_entry_t);
  localparam int unsigned OfAddrW = FseOfMaxLog;

  typedef enum logic [2:0] {
    SqIdle,
    SqWait,
    SqInit,
    SqExtra,
    SqUpd,
    SqEnd,
    SqFail
  } sq_state_e;

  sq_state_e                 state_q;
  sq_state_e                 state_d;
  logic       [        16:0] cnt_q;
  logic       [        16:0] cnt_d;
  logic       [FseAddrW-1:0] ll_st;
  logic       [FseAddrW-1:0] ml_st;
  logic       [ OfAddrW-1:0] of_st;
  logic                      rd;
  logic       [  EntryW-1:0] ll_rdata;
  logic       [  EntryW-1:0] ml_rdata;
  logic       [  EntryW-1:0] of_rdata;
  fse_entry_t                ll_e;
  fse_entry_t                ml_e;
  fse_entry_t                of_e;
  logic       [         4:0] of_code;
  logic       [         4:0] ml_nb;
  logic       [         4:0] ll_nb;
  logic       [         6:0] extra_n;
  logic       [         5:0] upd_n;
  logic       [        31:0] x_of;
  logic       [        16:0] x_ml;
  logic       [        16:0] x_ll;
  logic       [FseAddrW-1:0] u_ll;
  logic       [FseAddrW-1:0] u_ml;
  logic       [FseAddrW-1:0] u_of;
  logic       [FseAddrW-1:0] i_ll;
  logic       [ OfAddrW-1:0] i_of;
  logic       [FseAddrW-1:0] i_ml;
  logic       [         5:0] init_n;

  assign ll_e = fse_entry_t'(ll_rdata);
  assign ml_e = fse_entry_t'(ml_rdata);
  assign of_e = fse_entry_t'(of_rdata);

  amp_ram_1p #(
      .Words(1 << FseLlMaxLog),
      .DataW(EntryW)
  ) u_ll_tab (
      .clk_i  (clk_i),
      .req_i  ((tab_we_i && tab_kind_i == FSE_LL) || rd),
      .we_i   (tab_we_i && tab_kind_i == FSE_LL),
      .addr_i (tab_we_i ? tab_addr_i : ll_st),
      .wdata_i(tab_entry_i),
      .rdata_o(ll_rdata)
  );

  amp_ram_1p #(
      .Words(1 << FseMlMaxLog),
      .DataW(EntryW)
  ) u_ml_tab (
      .clk_i  (clk_i),
      .req_i  ((tab_we_i && tab_kind_i == FSE_ML) || rd),
      .we_i   (tab_we_i && tab_kind_i == FSE_ML),
      .addr_i (tab_we_i ? tab_addr_i : ml_st),
      .wdata_i(tab_entry_i),
      .rdata_o(ml_rdata)
  );

  amp_ram_1p #(
      .Words(1 << OfAddrW),
      .DataW(EntryW)
  ) u_of_tab (
      .clk_i  (clk_i),
      .req_i  ((tab_we_i && tab_kind_i == FSE_OF) || rd),
      .we_i   (tab_we_i && tab_kind_i == FSE_OF),
      .addr_i (tab_we_i ? OfAddrW'(tab_addr_i) : of_st),
      .wdata_i(tab_entry_i),
      .rdata_o(of_rdata)
  );

  // Initial states: literal length, offset, match length, each of its table's log bits
  always_comb begin
    logic [63:0] w;
    init_n = 6'(ll_log_i) + 6'(of_log_i) + 6'(ml_log_i);
    i_ll   = FseAddrW'(win_i >> (7'd64 - 7'(ll_log_i)));
    w      = win_i << ll_log_i;
    i_of   = OfAddrW'(w >> (7'd64 - 7'(of_log_i)));
    w      = w << of_log_i;
    i_ml   = FseAddrW'(w >> (7'd64 - 7'(ml_log_i)));
  end

  // Extra bits: offset (of_code bits), match length, literal length, in that order; each
  // field taken from the window by one shift (its offset in the window added first)
  always_comb begin
    logic [6:0] ml_off;
    logic [6:0] ll_off;
    of_code = of_e.sym[4:0];
    ml_nb   = ml_bits(ml_e.sym);
    ll_nb   = ll_bits(ll_e.sym);
    ml_off  = 7'(of_code);
    ll_off  = 7'(of_code) + 7'(ml_nb);
    extra_n = ll_off + 7'(ll_nb);
    x_of    = 32'(win_i >> (7'd64 - 7'(of_code)));
    x_ml    = 17'((win_i << ml_off) >> (7'd64 - 7'(ml_nb)));
    x_ll    = 17'((win_i << ll_off) >> (7'd64 - 7'(ll_nb)));
  end

  // State updates (literal length, match length, offset): the entries' fields, registered
  // while the extra bits are read, so the update cycle starts from registers: each state's
  // bits are the window shifted right by (64 - the bits before and of the field), masked
  logic [         6:0] up_sh_ll_q;
  logic [         6:0] up_sh_ml_q;
  logic [         6:0] up_sh_of_q;
  logic [FseAddrW-1:0] up_mask_ll_q;
  logic [FseAddrW-1:0] up_mask_ml_q;
  logic [FseAddrW-1:0] up_mask_of_q;
  logic [FseAddrW-1:0] up_base_ll_q;
  logic [FseAddrW-1:0] up_base_ml_q;
  logic [FseAddrW-1:0] up_base_of_q;
  logic [         5:0] up_n_q;

  always_ff @(posedge clk_i) begin
    if (state_q == SqExtra) begin
      up_sh_ll_q   <= 7'd64 - 7'(ll_e.nb_bits);
      up_sh_ml_q   <= 7'd64 - 7'(ll_e.nb_bits) - 7'(ml_e.nb_bits);
      up_sh_of_q   <= 7'd64 - 7'(ll_e.nb_bits) - 7'(ml_e.nb_bits) - 7'(of_e.nb_bits);
      up_mask_ll_q <= ~(FseAddrW'('1) << ll_e.nb_bits);
      up_mask_ml_q <= ~(FseAddrW'('1) << ml_e.nb_bits);
      up_mask_of_q <= ~(FseAddrW'('1) << of_e.nb_bits);
      up_base_ll_q <= ll_e.base;
      up_base_ml_q <= ml_e.base;
      up_base_of_q <= of_e.base;
      up_n_q       <= 6'(ll_e.nb_bits) + 6'(ml_e.nb_bits) + 6'(of_e.nb_bits);
    end
  end

  always_comb begin
    upd_n = up_n_q;
    u_ll  = FseAddrW'(win_i >> up_sh_ll_q) & up_mask_ll_q;
    u_ml  = FseAddrW'(win_i >> up_sh_ml_q) & up_mask_ml_q;
    u_of  = FseAddrW'(win_i >> up_sh_of_q) & up_mask_of_q;
  end

  // Token register: a sequence's fields as read (codes and extra bits), the baseline adds
  // after the register; the end and error tokens follow the sequences through it
  logic                    out_v_q;
  tok_kind_e               out_kind_q;
  logic      [        4:0] out_of_code_q;
  logic      [       31:0] out_x_of_q;
  logic      [FseSymW-1:0] out_ml_sym_q;
  logic      [       16:0] out_x_ml_q;
  logic      [FseSymW-1:0] out_ll_sym_q;
  logic      [       16:0] out_x_ll_q;
  logic                    out_free;
  logic                    out_load;
  tok_kind_e               out_kind_d;

  assign out_free = !out_v_q || tok_ready_i;

  // The window is advanced whenever it is valid in a reading state, before the check that
  // enough bits are left (the take does not wait for the compare): a failing read leaves the
  // window past its start, and the stream ends there (SqFail) without another read.
  always_comb begin
    state_d    = state_q;
    cnt_d      = cnt_q;
    rd         = 1'b0;
    ll_st      = i_ll;
    of_st      = i_of;
    ml_st      = i_ml;
    take_o     = 1'b0;
    take_n_o   = 7'(init_n);
    out_load   = 1'b0;
    out_kind_d = TokSeq;
    unique case (state_q)
      SqIdle:  ;
      SqWait: begin
        if (bwd_nopad_i) begin
          state_d = SqFail;
        end else if (bwd_ready_i) begin
          state_d = SqInit;
        end
      end
      // The initial states, and their entries read
      SqInit: begin
        if (win_valid_i) begin
          take_o = 1'b1;
          if ($signed(BwdLeftW'(init_n)) > left_i) begin
            state_d = SqFail;
          end else begin
            rd      = 1'b1;
            state_d = SqExtra;
          end
        end
      end
      // A sequence: the extra bits into the token register
      SqExtra: begin
        take_n_o = extra_n;
        if (win_valid_i && out_free) begin
          take_o = 1'b1;
          if ($signed(BwdLeftW'(extra_n)) > left_i) begin
            state_d = SqFail;
          end else begin
            out_load = 1'b1;
            cnt_d    = cnt_q - 17'd1;
            state_d  = (cnt_q == 17'd1) ? SqEnd : SqUpd;
          end
        end
      end
      // The state updates, and the next entries read
      SqUpd: begin
        ll_st    = up_base_ll_q + u_ll;
        ml_st    = up_base_ml_q + u_ml;
        of_st    = OfAddrW'(up_base_of_q + u_of);
        take_n_o = 7'(upd_n);
        if (win_valid_i) begin
          take_o = 1'b1;
          if ($signed(BwdLeftW'(upd_n)) > left_i) begin
            state_d = SqFail;
          end else begin
            rd      = 1'b1;
            state_d = SqExtra;
          end
        end
      end
      // After the last sequence no bit may be left
      SqEnd: begin
        if (out_free) begin
          out_load   = 1'b1;
          out_kind_d = (left_i == '0) ? TokEnd : TokErr;
          state_d    = SqIdle;
        end
      end
      // The stream failed: the error token after the sequences before it
      SqFail: begin
        if (out_free) begin
          out_load   = 1'b1;
          out_kind_d = TokErr;
          state_d    = SqIdle;
        end
      end
      default: state_d = SqIdle;
    endcase
    if (start_i) begin
      state_d = SqWait;
      cnt_d   = count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SqIdle;
      out_v_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (out_load) out_v_q <= 1'b1;
      else if (tok_ready_i) out_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    cnt_q <= cnt_d;
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_kind_q    <= out_kind_d;
      out_of_code_q <= of_code;
      out_x_of_q    <= x_of;
      out_ml_sym_q  <= ml_e.sym;
      out_x_ml_q    <= x_ml;
      out_ll_sym_q  <= ll_e.sym;
      out_x_ll_q    <= x_ll;
    end
  end

  // The token: the offset's extra bits are below its leading 1, so the offset value is an OR
  always_comb begin
    tok_valid_o        = out_v_q;
    tok_o.kind         = out_kind_q;
    tok_o.offset_value = (32'd1 << out_of_code_q) | out_x_of_q;
    tok_o.match_len    = ml_base(out_ml_sym_q) + out_x_ml_q;
    tok_o.lit_len      = ll_base(out_ll_sym_q) + out_x_ll_q;
  end

  assign busy_o = (state_q != SqIdle) || out_v_q;

endmodule
