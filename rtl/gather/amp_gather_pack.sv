// amp_gather_pack: response side of a source-gather translator (doc/units/gather.rst, "Order
//   FIFO and response side").
// Function: takes the order records of the downstream ranges in issue order. A list read's
//   beats become entry-buffer writes (dropped when issued by an earlier walk generation or
//   after a list read error, which it records). A data piece's beats enter the re-packer, which
//   joins the pieces of one requester range into full beats (the range's last beat holds the
//   rest), so the requester sees the beats of a contiguous source. An error marker becomes one
//   error beat. A data error beat is passed on and the rest of its range dropped.
// Latency: a downstream beat reaches rsp_valid_o one cycle after it is taken; the rest of a
//   range whose last beat spills leaves one cycle later, while no input is taken.
// Handshakes: dn_rsp_* and rsp_* AXI-style; ord_pop_o pops the order FIFO head (ord_valid_i).
//   flush_i (abort) empties the re-packer and the response register in the next cycle.
module amp_gather_pack #(
    parameter  int unsigned DataW     = 256,
    localparam int unsigned DataBytes = DataW / 8,
    localparam int unsigned BytesW    = $clog2(DataBytes + 1),
    localparam int unsigned FillW     = $clog2(DataBytes),
    localparam int unsigned Epb       = DataBytes / amp_pkg::GatherEntryBytes,
    localparam int unsigned CntW      = $clog2(Epb + 1)
) (
    // Clock and synchronous active-low reset
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Abort: empty the re-packer and the response register; job load: forget a list error
    input  logic                                           flush_i,
    input  logic                                           load_i,
    // Current walk generation
    input  logic                                           gen_i,
    // Order FIFO head
    input  logic                                           ord_valid_i,
    input  amp_gather_pkg::amp_gather_ord_t                ord_i,
    output logic                                           ord_pop_o,
    // Downstream responses (read DMA)
    input  logic                                           dn_rsp_valid_i,
    output logic                                           dn_rsp_ready_o,
    input  logic                              [ DataW-1:0] dn_rsp_data_i,
    input  logic                              [BytesW-1:0] dn_rsp_bytes_i,
    input  logic                                           dn_rsp_last_i,
    input  logic                              [       1:0] dn_rsp_err_i,
    // Entry-buffer writes
    output logic                                           ent_wr_o,
    output logic                              [  CntW-1:0] ent_wr_cnt_o,
    output amp_gather_pkg::amp_gather_entry_t [   Epb-1:0] ent_wr_data_o,
    // List read error (level until the next load or abort), with its response code
    output logic                                           lerr_o,
    output logic                              [       1:0] lerr_code_o,
    // Responses to the requester
    output logic                                           rsp_valid_o,
    input  logic                                           rsp_ready_i,
    output logic                              [ DataW-1:0] rsp_data_o,
    output logic                              [BytesW-1:0] rsp_bytes_o,
    output logic                                           rsp_last_o,
    output logic                              [       1:0] rsp_err_o,
    // Holds bytes, a pending rest or a response
    output logic                                           busy_o
);

  import amp_gather_pkg::*;

  localparam int unsigned EntryBits = amp_pkg::GatherEntryBytes * 8;
  localparam int unsigned SumW = BytesW + 1;

  // Re-packer state
  logic [ DataW-1:0] hold_q;
  logic [ DataW-1:0] hold_d;
  logic              hold_en;
  logic [ FillW-1:0] fill_q;
  logic [ FillW-1:0] fill_d;
  logic              rest_q;
  logic              rest_d;
  logic              drop_q;
  logic              drop_d;
  logic              lerr_q;
  logic [       1:0] lerr_code_q;
  // Response register
  logic              out_valid_q;
  logic [ DataW-1:0] out_data_q;
  logic [BytesW-1:0] out_bytes_q;
  logic              out_last_q;
  logic [       1:0] out_err_q;
  logic              out_load;
  logic [ DataW-1:0] out_data_d;
  logic [BytesW-1:0] out_bytes_d;
  logic              out_last_d;
  logic [       1:0] out_err_d;
  // Per-cycle
  logic              out_free;
  logic              dn_fire;
  logic              is_list;
  logic              is_data;
  logic              is_mark;
  logic              list_keep;
  logic              range_end;
  logic [ DataW-1:0] rot;
  logic [ DataW-1:0] merged;
  logic [  SumW-1:0] total;

  always_comb begin
    out_free  = !out_valid_q || rsp_ready_i;
    is_list   = ord_valid_i && (ord_i.kind == OrdList);
    is_data   = ord_valid_i && (ord_i.kind == OrdData);
    is_mark   = ord_valid_i && (ord_i.kind == OrdErr);
    list_keep = (ord_i.gen == gen_i) && !lerr_q;
  end

  // A list beat is always taken (its buffer space is reserved); a data beat when the response
  // register is free and no rest is pending, or at once while its range is dropped.
  always_comb begin
    dn_rsp_ready_o = 1'b0;
    if (is_list) begin
      dn_rsp_ready_o = 1'b1;
    end else if (is_data && !rest_q) begin
      dn_rsp_ready_o = drop_q || out_free;
    end
    dn_fire = dn_rsp_valid_i && dn_rsp_ready_o;
  end

  always_comb begin
    ord_pop_o = 1'b0;
    if ((is_list || is_data) && dn_fire && dn_rsp_last_i) ord_pop_o = 1'b1;
    if (is_mark && !rest_q && out_free) ord_pop_o = 1'b1;
  end

  // Entry-buffer write: entry j of a list beat is bytes 16 j .. 16 j + 15.
  always_comb begin
    ent_wr_o     = is_list && dn_fire && list_keep && (dn_rsp_err_i == amp_pkg::RespOkay);
    ent_wr_cnt_o = CntW'(dn_rsp_bytes_i >> $clog2(amp_pkg::GatherEntryBytes));
    for (int unsigned j = 0; j < Epb; j++) begin
      ent_wr_data_o[j].addr_bad = (dn_rsp_data_i[j*EntryBits+48+:16] != '0);
      ent_wr_data_o[j].addr     = dn_rsp_data_i[j*EntryBits+:AddrW];
      ent_wr_data_o[j].len      = dn_rsp_data_i[j*EntryBits+64+:EntryLenW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i || load_i) begin
      lerr_q      <= 1'b0;
      lerr_code_q <= amp_pkg::RespOkay;
    end else if (is_list && dn_fire && list_keep && (dn_rsp_err_i != amp_pkg::RespOkay)) begin
      lerr_q      <= 1'b1;
      lerr_code_q <= dn_rsp_err_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Re-packer: rotate the input beat left by the held count, merge below the held bytes.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    rot = (dn_rsp_data_i << (8 * fill_q)) | (dn_rsp_data_i >> (DataW - 8 * fill_q));
    for (int unsigned i = 0; i < DataBytes; i++) begin
      merged[i*8+:8] = (FillW'(i) < fill_q) ? hold_q[i*8+:8] : rot[i*8+:8];
    end
    total     = SumW'(fill_q) + SumW'(dn_rsp_bytes_i);
    range_end = ord_i.last && dn_rsp_last_i;
  end

  always_comb begin
    hold_d      = hold_q;
    hold_en     = 1'b0;
    fill_d      = fill_q;
    rest_d      = rest_q;
    drop_d      = drop_q;
    out_load    = 1'b0;
    out_data_d  = merged;
    out_bytes_d = BytesW'(DataBytes);
    out_last_d  = 1'b0;
    out_err_d   = amp_pkg::RespOkay;
    if (rest_q) begin
      // The rest of a range whose last beat spilled
      if (out_free) begin
        out_load    = 1'b1;
        out_data_d  = hold_q;
        out_bytes_d = BytesW'(fill_q);
        out_last_d  = 1'b1;
        fill_d      = '0;
        rest_d      = 1'b0;
      end
    end else if (is_mark) begin
      if (out_free) begin
        out_load    = 1'b1;
        out_data_d  = '0;
        out_bytes_d = '0;
        out_last_d  = 1'b1;
        out_err_d   = ord_i.err;
        fill_d      = '0;
      end
    end else if (is_data && dn_fire) begin
      if (drop_q) begin
        // Rest of a range that ended in an error beat
        if (range_end) drop_d = 1'b0;
      end else if (dn_rsp_err_i != amp_pkg::RespOkay) begin
        out_load    = 1'b1;
        out_data_d  = '0;
        out_bytes_d = '0;
        out_last_d  = 1'b1;
        out_err_d   = dn_rsp_err_i;
        fill_d      = '0;
        drop_d      = !range_end;
      end else if (total >= SumW'(DataBytes)) begin
        out_load = 1'b1;
        hold_d   = rot;
        hold_en  = 1'b1;
        fill_d   = FillW'(total - SumW'(DataBytes));
        if (range_end) begin
          rest_d     = (total != SumW'(DataBytes));
          out_last_d = (total == SumW'(DataBytes));
        end
      end else if (range_end) begin
        out_load    = 1'b1;
        out_bytes_d = BytesW'(total);
        out_last_d  = 1'b1;
        fill_d      = '0;
      end else begin
        hold_d  = merged;
        hold_en = 1'b1;
        fill_d  = FillW'(total);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      fill_q <= '0;
      rest_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      fill_q <= fill_d;
      rest_q <= rest_d;
      drop_q <= drop_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_en) hold_q <= hold_d;
  end

  // ------------------------------------------------------------------------------------------
  // Response register
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q  <= out_data_d;
      out_bytes_q <= out_bytes_d;
      out_last_q  <= out_last_d;
      out_err_q   <= out_err_d;
    end
  end

  always_comb begin
    rsp_valid_o = out_valid_q;
    rsp_data_o  = out_data_q;
    rsp_bytes_o = out_bytes_q;
    rsp_last_o  = out_last_q;
    rsp_err_o   = out_err_q;
    lerr_o      = lerr_q;
    lerr_code_o = lerr_code_q;
    busy_o      = out_valid_q || rest_q || (fill_q != '0) || drop_q;
  end

endmodule
