// amp_gather_walk: request side of a source-gather translator (doc/units/gather.rst, "Walk").
// Function: reads the job's gather list ahead into an entry buffer (list reads of up to
//   ChunkBeats beats, issued while the buffer has room for them), and cuts each requester
//   range of the logical source into one piece per element: it walks forward from the current
//   element, passing over elements that end before the range (zero-length ones included),
//   and issues each piece's physical address and length. Bad lists and list read errors give
//   an error marker instead of a piece, and every later range of the job gets one too.
// Latency: range intake to the first piece 4 cycles (I, E, CMP, ADDR) when the range starts in
//   the current element; 2 more (LOAD) per element loaded, 2 per element passed over.
// Handshakes: req_* valid/ready; list_valid_o and issue_valid_o are held with their payload
//   until list_grant_i or issue_grant_i. load_i (a job's information) and abort_i restart the
//   walk from entry 0 in the next cycle.
module amp_gather_walk #(
    parameter  int unsigned DataW      = 256,
    parameter  int unsigned EntBeats   = 8,
    parameter  int unsigned ChunkBeats = 4,
    localparam int unsigned DataBytes  = DataW / 8,
    localparam int unsigned Epb        = DataBytes / amp_pkg::GatherEntryBytes,
    localparam int unsigned CntW       = $clog2(Epb + 1),
    localparam int unsigned EntW       = $bits(amp_gather_pkg::amp_gather_entry_t),
    localparam int unsigned AddrW      = amp_gather_pkg::AddrW
) (
    // Clock and synchronous active-low reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Job information (load_i one cycle, while idle) and abort (one cycle)
    input  logic                                          load_i,
    input  amp_gather_pkg::amp_gather_cfg_t               cfg_i,
    input  logic                                          abort_i,
    // Requester ranges (logical addresses)
    input  logic                                          req_valid_i,
    output logic                                          req_ready_o,
    input  logic                              [AddrW-1:0] req_addr_i,
    input  logic                              [     31:0] req_len_i,
    // List read request
    output logic                                          list_valid_o,
    output logic                              [AddrW-1:0] list_addr_o,
    output logic                              [     31:0] list_len_o,
    input  logic                                          list_grant_i,
    // Piece or error marker
    output logic                                          issue_valid_o,
    output logic                                          issue_err_o,
    output logic                              [      1:0] issue_code_o,
    output logic                              [AddrW-1:0] issue_addr_o,
    output logic                              [     31:0] issue_len_o,
    output logic                                          issue_last_o,
    input  logic                                          issue_grant_i,
    // List beats from the response side (current walk generation only)
    input  logic                                          ent_wr_i,
    input  logic                              [ CntW-1:0] ent_wr_cnt_i,
    input  amp_gather_pkg::amp_gather_entry_t [  Epb-1:0] ent_wr_data_i,
    // List read error seen by the response side (level), with its response code
    input  logic                                          lerr_i,
    input  logic                              [      1:0] lerr_code_i,
    // Status
    output logic                                          gather_err_o,
    output logic                                          list_used_o,
    output logic                                          busy_o
);

  import amp_gather_pkg::*;

  localparam int unsigned ChunkEntries = ChunkBeats * Epb;
  localparam int unsigned BeatCntW = $clog2(EntBeats + 1) + 1;
  localparam int unsigned SubW = (Epb > 1) ? $clog2(Epb) : 1;
  localparam int unsigned EntFifoW = CntW + Epb * EntW;
  localparam int unsigned EntryShift = $clog2(amp_pkg::GatherEntryBytes);
  localparam int unsigned EpbShift = $clog2(Epb);

  if (DataBytes % amp_pkg::GatherEntryBytes != 0 || Epb < 1 || (Epb & (Epb - 1)) != 0) begin
    : gen_check_width
    $fatal(1, "amp_gather_walk: data width %0d holds no whole number of entries", DataW);
  end
  if (ChunkBeats < 1 || EntBeats < ChunkBeats) begin : gen_check_depth
    $fatal(1, "amp_gather_walk: entry buffer smaller than one list read");
  end

  typedef enum logic [2:0] {
    StIdle,
    StEnd,
    StRewalk,
    StLoad,
    StCmp,
    StAddr,
    StIssue,
    StErr
  } walk_state_e;

  walk_state_e                                state_q;
  walk_state_e                                state_d;

  // Job information
  logic              [             AddrW-1:0] base_q;
  logic              [       EntryCountW-1:0] count_q;
  logic                                       pass_pend;
  logic              [                  31:0] pass_left_q;
  // List fetch
  logic                                       fetch_on_q;
  logic              [       EntryCountW-1:0] fetch_left_q;
  logic              [             AddrW-1:0] list_addr_q;
  logic              [          BeatCntW-1:0] committed_q;
  logic              [          BeatCntW-1:0] lbeats_out_q;
  logic                                       list_used_q;
  // Walk
  logic                                       have_q;
  logic              [              PosW-1:0] e_start_q;
  logic              [              PosW-1:0] e_end_q;
  logic              [             AddrW-1:0] e_addr_q;
  logic              [             AddrW-1:0] off_q;
  logic              [                  31:0] len_q;
  logic              [              PosW-1:0] pos_q;
  logic              [              PosW-1:0] rend_q;
  logic              [                  31:0] d_q;
  logic              [              PosW-1:0] rem_e_q;
  logic              [              PosW-1:0] rem_r_q;
  logic              [             AddrW-1:0] pa_q;
  logic              [                  31:0] plen_q;
  logic                                       plast_q;
  logic                                       pedone_q;
  logic                                       pass_q;
  logic                                       err_q;
  logic              [                   1:0] code_q;
  logic                                       gerr_q;
  logic              [              SubW-1:0] sub_q;

  // Per-cycle decisions
  logic                                       init;
  logic                                       req_fire;
  logic                                       rewalk_go;
  logic                                       load_take;
  logic                                       load_bad;
  logic                                       exhausted;
  logic                                       set_err;
  logic                                       set_gerr;
  logic              [                   1:0] set_code;
  logic                                       pass_over;
  logic                                       piece_done;
  logic              [       EntryCountW-1:0] chunk_entries;
  logic              [          BeatCntW-1:0] chunk_beats;
  logic                                       ent_clear;
  logic                                       ent_rst_n;
  logic                                       ent_valid;
  logic                                       ent_wr_ready;
  logic                                       ent_pop;
  logic              [          EntFifoW-1:0] ent_rd_data;
  logic              [              CntW-1:0] ent_cnt;
  amp_gather_entry_t [               Epb-1:0] ent_beat;
  amp_gather_entry_t                          ent_head;
  logic              [$clog2(EntBeats+1)-1:0] ent_level;

  // ------------------------------------------------------------------------------------------
  // Entry buffer: list beats in order, one to Epb entries each. Space for every list beat in
  // flight is reserved at issue (committed_q), so a write never finds it full.
  // ------------------------------------------------------------------------------------------
  assign ent_rst_n = rst_ni && !ent_clear;

  amp_fifo_sync #(
      .Width(EntFifoW),
      .Depth(EntBeats)
  ) u_ent_fifo (
      .clk_i     (clk_i),
      .rst_ni    (ent_rst_n),
      .wr_valid_i(ent_wr_i),
      .wr_ready_o(ent_wr_ready),
      .wr_data_i ({ent_wr_cnt_i, ent_wr_data_i}),
      .rd_valid_o(ent_valid),
      .rd_ready_i(ent_pop),
      .rd_data_o (ent_rd_data),
      .level_o   (ent_level)
  );

  always_comb begin
    {ent_cnt, ent_beat} = ent_rd_data;
    ent_head = ent_beat[0];
    for (int unsigned j = 1; j < Epb; j++) begin
      if (SubW'(j) == sub_q) ent_head = ent_beat[j];
    end
    ent_pop = load_take && (32'(sub_q) + 1 >= 32'(ent_cnt));
  end

  // ------------------------------------------------------------------------------------------
  // List reads: the next min(ChunkEntries, left) entries while the buffer has room for a whole
  // chunk; none during a re-walk's wait or after a list error.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    chunk_entries = (fetch_left_q < EntryCountW'(ChunkEntries)) ? fetch_left_q :
                                                                 EntryCountW'(ChunkEntries);
    chunk_beats = BeatCntW'((32'(chunk_entries) + Epb - 1) >> EpbShift);
    list_valid_o = fetch_on_q && (fetch_left_q != '0) && !lerr_i && !err_q &&
                   (state_q != StRewalk) &&
                   (committed_q <= BeatCntW'(EntBeats - ChunkBeats));
    list_addr_o = list_addr_q;
    list_len_o = 32'(chunk_entries) << EntryShift;
  end

  // ------------------------------------------------------------------------------------------
  // Walk decisions
  // ------------------------------------------------------------------------------------------
  always_comb begin
    init        = load_i || abort_i;
    req_ready_o = (state_q == StIdle) && !init;
    req_fire    = req_valid_i && req_ready_o;
    rewalk_go   = (state_q == StRewalk) && !lerr_i && (lbeats_out_q == '0);
    load_take   = (state_q == StLoad) && ent_valid;
    load_bad    = ent_head.addr_bad;
    exhausted   = (state_q == StLoad) && !ent_valid && (fetch_left_q == '0) && (lbeats_out_q == '0);
    pass_over   = (state_q == StCmp) && (e_end_q <= pos_q);
    piece_done  = (state_q == StIssue) && issue_grant_i;
    ent_clear   = init || rewalk_go;
  end

  // Errors: a bad list (gather error) or a list read error, found where an entry is needed.
  always_comb begin
    set_err  = 1'b0;
    set_gerr = 1'b0;
    set_code = amp_pkg::RespSlverr;
    unique case (state_q)
      StEnd: begin
        if (off_q[AddrW-1:32] != '0) begin
          set_err  = 1'b1;
          set_gerr = 1'b1;
        end
      end
      StRewalk: begin
        if (lerr_i) begin
          set_err  = 1'b1;
          set_code = lerr_code_i;
        end
      end
      StLoad: begin
        if (load_take && load_bad) begin
          set_err  = 1'b1;
          set_gerr = 1'b1;
        end else if (!ent_valid && lerr_i) begin
          set_err  = 1'b1;
          set_code = lerr_code_i;
        end else if (exhausted) begin
          set_err  = 1'b1;
          set_gerr = 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      // Waiting for a range: the context record's ranges pass untranslated
      StIdle: begin
        if (req_fire) begin
          if (err_q) state_d = StErr;
          else if (pass_pend) state_d = StIssue;
          else state_d = StEnd;
        end
      end
      // Range end; a range before the current element walks again from entry 0
      StEnd: begin
        if (set_err) state_d = StErr;
        else if (PosW'(off_q[31:0]) < e_start_q) state_d = StRewalk;
        else if (have_q) state_d = StCmp;
        else state_d = StLoad;
      end
      // Wait for the list reads in flight, then restart the list from its first entry
      StRewalk: begin
        if (set_err) state_d = StErr;
        else if (rewalk_go) state_d = StLoad;
      end
      // Take the next entry
      StLoad: begin
        if (set_err) state_d = StErr;
        else if (load_take) state_d = StCmp;
      end
      // Pass over an element before the position, or compute the piece's remainders
      StCmp: begin
        state_d = pass_over ? StLoad : StAddr;
      end
      // Piece address and length
      StAddr: begin
        state_d = StIssue;
      end
      // Piece issued: the range is done, or the element is
      StIssue: begin
        if (issue_grant_i) state_d = (plast_q || pass_q) ? StIdle : StLoad;
      end
      // Error marker for the current range
      StErr: begin
        if (issue_grant_i) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
    if (init) state_d = StIdle;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Job information and list fetch state
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      base_q  <= '0;
      count_q <= '0;
    end else if (load_i) begin
      base_q  <= cfg_i.list_addr;
      count_q <= cfg_i.gather ? cfg_i.count : '0;
    end
  end

  // The context record of a middle or last job comes first, in as many ranges as the inflate
  // lane cuts it into (its read chunks): ranges pass untranslated until the record's bytes
  // have been asked for.
  localparam logic [31:0] RecordBytes = 32'(amp_inf_pkg::CtxRecordBytes);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_left_q <= '0;
    end else if (load_i) begin
      pass_left_q <= (cfg_i.gather && cfg_i.pass_record) ? RecordBytes : '0;
    end else if (abort_i) begin
      pass_left_q <= '0;
    end else if (req_fire && pass_pend) begin
      pass_left_q <= (req_len_i >= pass_left_q) ? '0 : pass_left_q - req_len_i;
    end
  end

  assign pass_pend = (pass_left_q != '0);

  // Reads of the list start with the job's first source range (a job that reads nothing
  // issues no list read, so no list read outlives two job loads: see the generation rule).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_on_q   <= 1'b0;
      fetch_left_q <= '0;
      list_addr_q  <= '0;
    end else if (load_i) begin
      fetch_on_q   <= 1'b0;
      fetch_left_q <= cfg_i.gather ? cfg_i.count : '0;
      list_addr_q  <= cfg_i.list_addr;
    end else if (abort_i || rewalk_go) begin
      fetch_on_q   <= rewalk_go;
      fetch_left_q <= count_q;
      list_addr_q  <= base_q;
    end else begin
      if (req_fire && !pass_pend) fetch_on_q <= 1'b1;
      if (list_grant_i) begin
        fetch_left_q <= fetch_left_q - chunk_entries;
        list_addr_q  <= list_addr_q + AddrW'({chunk_entries, EntryShift'(0)});
      end
    end
  end

  // Beats reserved in the entry buffer (held or in flight), and beats in flight.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ent_clear) begin
      committed_q  <= '0;
      lbeats_out_q <= '0;
    end else begin
      committed_q  <= committed_q + (list_grant_i ? chunk_beats : '0) - BeatCntW'(ent_pop);
      lbeats_out_q <= lbeats_out_q + (list_grant_i ? chunk_beats : '0) - BeatCntW'(ent_wr_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || load_i) begin
      list_used_q <= 1'b0;
    end else if (list_grant_i) begin
      list_used_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ent_clear) begin
      sub_q <= '0;
    end else if (load_take) begin
      sub_q <= ent_pop ? '0 : sub_q + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Walk registers
  // ------------------------------------------------------------------------------------------
  // Current element: loaded in StLoad, dropped when passed over or used up.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ent_clear) begin
      have_q    <= 1'b0;
      e_start_q <= '0;
    end else if (load_take) begin
      have_q <= 1'b1;
    end else if (pass_over || (piece_done && pedone_q && !pass_q)) begin
      have_q    <= 1'b0;
      e_start_q <= e_end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_take) begin
      e_addr_q <= ent_head.addr;
      e_end_q  <= e_start_q + PosW'(ent_head.len);
    end
  end

  // Range intake: logical offset; for a range that passes, its own address and length.
  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      off_q <= req_addr_i - base_q;
      len_q <= req_len_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StEnd) begin
      rend_q <= PosW'(off_q[31:0]) + PosW'(len_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StEnd) begin
      pos_q <= PosW'(off_q[31:0]);
    end else if (piece_done && !pass_q) begin
      pos_q <= pos_q + PosW'(plen_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StCmp) begin
      d_q     <= 32'(pos_q - e_start_q);
      rem_e_q <= e_end_q - pos_q;
      rem_r_q <= rend_q - pos_q;
    end
  end

  // Piece: element address plus offset, the smaller remainder; or the passing range itself.
  always_ff @(posedge clk_i) begin
    if (req_fire && pass_pend) begin
      pa_q     <= req_addr_i;
      plen_q   <= req_len_i;
      plast_q  <= 1'b1;
      pedone_q <= 1'b0;
    end else if (state_q == StAddr) begin
      pa_q     <= e_addr_q + AddrW'(d_q);
      plast_q  <= (rem_r_q <= rem_e_q);
      pedone_q <= (rem_e_q <= rem_r_q);
      plen_q   <= (rem_r_q <= rem_e_q) ? 32'(rem_r_q) : 32'(rem_e_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
    end else if (req_fire) begin
      pass_q <= pass_pend;
    end
  end

  // Errors: sticky for the job (every later range gets a marker) until a load or an abort;
  // the gather-error level stays until the next load, so that the path sees it after the
  // requester's abort.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || init) begin
      err_q  <= 1'b0;
      code_q <= amp_pkg::RespSlverr;
    end else if (set_err) begin
      err_q  <= 1'b1;
      code_q <= set_code;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || load_i) begin
      gerr_q <= 1'b0;
    end else if (set_gerr) begin
      gerr_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  always_comb begin
    issue_valid_o = (state_q == StIssue) || (state_q == StErr);
    issue_err_o   = (state_q == StErr);
    issue_code_o  = code_q;
    issue_addr_o  = pa_q;
    issue_len_o   = plen_q;
    issue_last_o  = plast_q || (state_q == StErr);
    gather_err_o  = gerr_q;
    list_used_o   = list_used_q;
    busy_o        = (state_q != StIdle);
  end

  // The buffer's level and write-ready are for the bound checker (a write never finds it full).
  logic unused_level;
  assign unused_level = ^{ent_level, ent_wr_ready};

endmodule
