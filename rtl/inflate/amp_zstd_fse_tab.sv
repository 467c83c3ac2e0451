// amp_zstd_fse_tab: FSE decoding table of one kind (literal lengths, match lengths, offsets or
//   Huffman weights) from a table description, the kind's predefined distribution or an RLE
//   symbol ("Zstandard Compression Format", sections "FSE Table Description", "From
//   normalized distribution to decoding tables", "Default Distributions").
// Function: FSE_COMPRESSED runs the description parser (amp_zstd_ncount) into the symbol
//   store and state pass (amp_zstd_fse_spread); FSE_PREDEF gives the store the kind's default
//   distribution, one symbol a cycle, from the constant tables below; FSE_RLE writes the one
//   cell {rle_sym_i, 0, 0}. Cells are written in ascending state order.
// Latency: FSE_COMPRESSED S + F + N + 8 cycles from start_i to done_o (S probabilities, F
//   repeat-flag cycles, N = 2**log states, the window valid throughout); FSE_PREDEF nsym + N + 8;
//   FSE_RLE 1. err_o comes the cycle after the failing field (1 cycle after start_i for a bad
//   mode or RLE symbol).
// Handshakes: start_i (one cycle, idle unit) begins a build; kind_i, mode_i and rle_sym_i are
//   held to done_o or err_o. adv_o is a function of win_i in its cycle, 0 unless win_valid_i.
//   wr_valid_o writes one cell; done_o comes with the last one; err_o ends a build instead of
//   done_o. log_o is valid from done_o to the next start_i; desc_bytes_o with done_o.
module amp_zstd_fse_tab
  import amp_zstd_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Build request
    input  logic                      start_i,
    input  fse_kind_e                 kind_i,
    input  fse_mode_e                 mode_i,
    input  logic       [ FseSymW-1:0] rle_sym_i,
    // Description bit window (bit 0 the next bit)
    input  logic       [        31:0] win_i,
    input  logic                      win_valid_i,
    input  logic       [         5:0] win_avail_i,
    output logic       [         5:0] adv_o,
    // Table cell writes
    output logic                      wr_valid_o,
    output logic       [FseAddrW-1:0] wr_addr_o,
    output fse_entry_t                wr_entry_o,
    // End of the build
    output logic                      done_o,
    output logic       [ FseLogW-1:0] log_o,
    output logic       [         7:0] desc_bytes_o,
    output logic                      err_o
);

  // ---------------------------------------------------------------------------------------
  // Default distributions ("Default Distributions"): probabilities by symbol, -1 for "less
  // than 1"; accuracy logs 6, 6 and 5
  // ---------------------------------------------------------------------------------------
  localparam int unsigned LlDefSyms = 36;
  localparam int unsigned MlDefSyms = 53;
  localparam int unsigned OfDefSyms = 29;
  localparam logic [FseLogW-1:0] LlDefLog = 4'd6;
  localparam logic [FseLogW-1:0] MlDefLog = 4'd6;
  localparam logic [FseLogW-1:0] OfDefLog = 4'd5;
  // verilog_format: off
  localparam int LlDefault[LlDefSyms] = '{
      4, 3, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 1, 1, 1,
      2, 2, 2, 2, 2, 2, 2, 2, 2, 3, 2, 1, 1, 1, 1, 1,
      -1, -1, -1, -1
  };
  localparam int MlDefault[MlDefSyms] = '{
      1, 4, 3, 2, 2, 2, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1,
      1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1,
      1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, -1, -1,
      -1, -1, -1, -1, -1
  };
  localparam int OfDefault[OfDefSyms] = '{
      1, 1, 1, 1, 1, 1, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1,
      1, 1, 1, 1, 1, 1, 1, 1, -1, -1, -1, -1, -1
  };
  // verilog_format: on

  // Probability of symbol idx in the default distribution of kind
  function automatic int def_prob(input fse_kind_e kind, input logic [FseSymW-1:0] idx);
    int prob;
    prob = 0;
    unique case (kind)
      FSE_LL:  if (int'(idx) < LlDefSyms) prob = LlDefault[idx];
      FSE_ML:  if (int'(idx) < MlDefSyms) prob = MlDefault[idx];
      FSE_OF:  if (int'(idx) < OfDefSyms) prob = OfDefault[idx[4:0]];
      default: prob = 0;
    endcase
    return prob;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Limits and default geometry of the kind (held from start_i)
  // ---------------------------------------------------------------------------------------
  logic [FseLogW-1:0] kind_max_log;
  logic [FseSymW-1:0] kind_max_sym;
  logic [FseLogW-1:0] def_log;
  logic [FseSymW-1:0] def_last;

  always_comb begin
    unique case (kind_i)
      FSE_LL: begin
        kind_max_log = FseLogW'(FseLlMaxLog);
        kind_max_sym = FseSymW'(FseLlMaxSym);
        def_log      = LlDefLog;
        def_last     = FseSymW'(LlDefSyms - 1);
      end
      FSE_ML: begin
        kind_max_log = FseLogW'(FseMlMaxLog);
        kind_max_sym = FseSymW'(FseMlMaxSym);
        def_log      = MlDefLog;
        def_last     = FseSymW'(MlDefSyms - 1);
      end
      FSE_OF: begin
        kind_max_log = FseLogW'(FseOfMaxLog);
        kind_max_sym = FseSymW'(FseOfMaxSym);
        def_log      = OfDefLog;
        def_last     = FseSymW'(OfDefSyms - 1);
      end
      default: begin
        kind_max_log = FseLogW'(FseHufMaxLog);
        kind_max_sym = FseSymW'(FseHufMaxSym);
        def_log      = OfDefLog;
        def_last     = '0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    TbIdle,
    TbDesc,
    TbPre,
    TbGo,
    TbPass
  } tb_state_e;

  tb_state_e st_q, st_d;
  logic [FseSymW-1:0] pre_idx_q;
  logic pre_valid_q;
  logic pre_lt1_q;
  logic [9:0] pre_cnt_q;
  logic pre_done_q;
  logic rle_wr_q;
  logic [FseSymW-1:0] rle_sym_q;
  logic bad_q;
  logic [FseLogW-1:0] log_q;
  logic [7:0] desc_q;

  logic can_start;
  logic start_desc;
  logic start_pre;
  logic start_rle;
  logic start_bad;
  logic pre_take;
  int pre_prob;

  // Parser and store signals
  logic [5:0] nc_adv;
  logic nc_al_valid;
  logic [FseLogW-1:0] nc_al;
  logic nc_sym_valid;
  logic [FseSymW-1:0] nc_sym_idx;
  logic nc_sym_lt1;
  logic [9:0] nc_sym_cnt;
  logic nc_done;
  logic [7:0] nc_desc_bytes;
  logic nc_err;
  logic sp_init;
  logic [FseLogW-1:0] sp_al;
  logic sp_sym_valid;
  logic [FseSymW-1:0] sp_sym_idx;
  logic sp_sym_lt1;
  logic [9:0] sp_sym_cnt;
  logic sp_pass;
  logic sp_wr_valid;
  logic [FseAddrW-1:0] sp_wr_addr;
  fse_entry_t sp_wr_entry;
  logic sp_done;

  // A start in a mode without a table of its kind (a predefined Huffman-weight table), or an
  // RLE symbol past the kind's alphabet, ends the build with err_o.
  // The unit takes a start in the cycle of its done_o or err_o too (the last cell leaves the
  // output register, the store and the parser are free).
  assign can_start = st_q == TbIdle || (st_q == TbPass && sp_done) || (st_q == TbDesc && nc_err);

  always_comb begin
    start_desc = 1'b0;
    start_pre  = 1'b0;
    start_rle  = 1'b0;
    start_bad  = 1'b0;
    if (start_i && can_start) begin
      unique case (mode_i)
        FSE_COMPRESSED: start_desc = 1'b1;
        FSE_PREDEF: begin
          start_pre = kind_i != FSE_HUF;
          start_bad = kind_i == FSE_HUF;
        end
        FSE_RLE: begin
          start_rle = rle_sym_i <= kind_max_sym;
          start_bad = rle_sym_i > kind_max_sym;
        end
        default: start_bad = 1'b1;
      endcase
    end
  end

  always_comb begin
    st_d     = st_q;
    pre_take = 1'b0;
    unique case (st_q)
      // Waiting for start_i
      TbIdle:  ;
      // Description parser running
      TbDesc: begin
        if (nc_err) st_d = TbIdle;
        else if (nc_done) st_d = TbGo;
      end
      // Default distribution, one symbol a cycle
      TbPre: begin
        pre_take = 1'b1;
        if (pre_idx_q == def_last) st_d = TbGo;
      end
      // Waits for the last symbol's store cycle (parser) or takes it (default): pass start
      TbGo: begin
        if (!pre_done_q && !pre_valid_q) st_d = TbPass;
      end
      // State pass running
      TbPass: begin
        if (sp_done) st_d = TbIdle;
      end
      default: st_d = TbIdle;
    endcase
    if (start_desc) st_d = TbDesc;
    if (start_pre) st_d = TbPre;
  end

  assign pre_prob = def_prob(kind_i, pre_idx_q);
  assign sp_pass  = st_q == TbGo && !pre_done_q && !pre_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_q        <= TbIdle;
      pre_valid_q <= 1'b0;
      pre_done_q  <= 1'b0;
      rle_wr_q    <= 1'b0;
      bad_q       <= 1'b0;
    end else begin
      st_q        <= st_d;
      pre_valid_q <= pre_take && pre_prob != 0;
      pre_done_q  <= pre_take && pre_idx_q == def_last;
      rle_wr_q    <= start_rle;
      bad_q       <= start_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_pre) begin
      pre_idx_q <= '0;
    end else if (pre_take) begin
      pre_idx_q <= pre_idx_q + FseSymW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_take) begin
      pre_lt1_q <= pre_prob < 0;
      pre_cnt_q <= 10'(pre_prob);
    end
  end

  // The symbol index of a default symbol trails pre_idx_q by one cycle
  logic [FseSymW-1:0] pre_sym_q;

  always_ff @(posedge clk_i) begin
    if (pre_take) pre_sym_q <= pre_idx_q;
  end

  always_ff @(posedge clk_i) begin
    if (start_rle) rle_sym_q <= rle_sym_i;
  end

  always_ff @(posedge clk_i) begin
    if (start_i && can_start) begin
      log_q <= start_pre ? def_log : '0;
    end else if (nc_al_valid) begin
      log_q <= nc_al;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && can_start) begin
      desc_q <= '0;
    end else if (nc_done) begin
      desc_q <= nc_desc_bytes;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Description parser
  // ---------------------------------------------------------------------------------------
  amp_zstd_ncount u_ncount (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_desc),
      .max_log_i   (kind_max_log),
      .max_sym_i   (kind_max_sym),
      .win_i       (win_i),
      .win_valid_i (win_valid_i),
      .win_avail_i (win_avail_i),
      .adv_o       (nc_adv),
      .al_valid_o  (nc_al_valid),
      .al_o        (nc_al),
      .sym_valid_o (nc_sym_valid),
      .sym_idx_o   (nc_sym_idx),
      .sym_lt1_o   (nc_sym_lt1),
      .sym_cnt_o   (nc_sym_cnt),
      .done_o      (nc_done),
      .desc_bytes_o(nc_desc_bytes),
      .err_o       (nc_err)
  );

  // ---------------------------------------------------------------------------------------
  // Symbol store and state pass
  // ---------------------------------------------------------------------------------------
  assign sp_init      = start_pre || nc_al_valid;
  assign sp_al        = (mode_i == FSE_COMPRESSED) ? nc_al : def_log;
  assign sp_sym_valid = nc_sym_valid || pre_valid_q;
  assign sp_sym_idx   = pre_valid_q ? pre_sym_q : nc_sym_idx;
  assign sp_sym_lt1   = pre_valid_q ? pre_lt1_q : nc_sym_lt1;
  assign sp_sym_cnt   = pre_valid_q ? pre_cnt_q : nc_sym_cnt;

  amp_zstd_fse_spread u_spread (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_i     (sp_init),
      .al_i       (sp_al),
      .sym_valid_i(sp_sym_valid),
      .sym_idx_i  (sp_sym_idx),
      .sym_lt1_i  (sp_sym_lt1),
      .sym_cnt_i  (sp_sym_cnt),
      .pass_i     (sp_pass),
      .wr_valid_o (sp_wr_valid),
      .wr_addr_o  (sp_wr_addr),
      .wr_entry_o (sp_wr_entry),
      .done_o     (sp_done)
  );

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    adv_o      = nc_adv;
    wr_valid_o = sp_wr_valid || rle_wr_q;
    wr_addr_o  = rle_wr_q ? '0 : sp_wr_addr;
    wr_entry_o = sp_wr_entry;
    if (rle_wr_q) begin
      wr_entry_o.sym     = rle_sym_q;
      wr_entry_o.nb_bits = '0;
      wr_entry_o.base    = '0;
    end
  end

  assign done_o       = sp_done || rle_wr_q;
  assign log_o        = log_q;
  assign desc_bytes_o = desc_q;
  assign err_o        = nc_err || bad_q;

endmodule
