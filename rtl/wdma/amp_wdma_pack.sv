// amp_wdma_pack: command queue, capacity clip, packer and burst builder of one write requester.
// Function: takes commands (FIFO of 2) and their packed byte streams; clips each stream at the
//   command's capacity (overflow when bytes are offered past it) or at a reported write error;
//   rotates each beat left to the destination's byte offset, merges it with the previous beat
//   and computes WSTRB; offers the beats to the shared staging RAM (amp_wdma_stage) and cuts
//   them into bursts of one 8-beat aligned block at most (never across 4 KiB). Each burst
//   record, and an end-of-command record, enters the burst FIFO in the cycle its last beat is
//   taken; the kept bytes, the destination's byte offset in its beat and the overflow flag of
//   each command enter the result FIFO at dat_last.
// Latency: data input slice 1, clip 1, packer 1: a beat is offered on sg_* 3 cycles after its
//   dat handshake; the spill beat of a stream's end one cycle later.
// Handshakes: cmd_*, dat_*, bf_*, res_*, sg_* are valid/ready (AXI-style); sg_valid_o comes
//   from registers and does not depend on sg_ready_i; cmd_room_i gates cmd_ready_o (commands in
//   flight); err_drop_i is a pulse with the errored command's number.
module amp_wdma_pack #(
    parameter int unsigned Config = amp_cfg_pkg::ConfigServer,
    localparam int unsigned DataW = amp_cfg_pkg::axi_data_w(Config),
    localparam int unsigned DataBytes = DataW / 8,
    localparam int unsigned OffW = $clog2(DataBytes),
    localparam int unsigned BytesW = $clog2(DataBytes + 1),
    localparam int unsigned AddrW = amp_cfg_pkg::AxiAddrW,
    localparam int unsigned LenW = 32,
    localparam int unsigned BeatAddrW = AddrW - OffW,
    localparam int unsigned BurstLenW = $clog2(amp_cfg_pkg::AxiMaxBurstBeats),
    localparam int unsigned SeqW = 3
) (
    // Clock and synchronous active-low reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Commands
    input  logic                 cmd_valid_i,
    output logic                 cmd_ready_o,
    input  logic [    AddrW-1:0] cmd_addr_i,
    input  logic [     LenW-1:0] cmd_cap_i,
    input  logic                 cmd_room_i,
    // Data stream
    input  logic                 dat_valid_i,
    output logic                 dat_ready_o,
    input  logic [    DataW-1:0] dat_data_i,
    input  logic [   BytesW-1:0] dat_bytes_i,
    input  logic                 dat_last_i,
    // Write error reported for command number err_seq_i
    input  logic                 err_drop_i,
    input  logic [     SeqW-1:0] err_seq_i,
    // Burst records
    output logic                 bf_valid_o,
    input  logic                 bf_ready_i,
    output logic [BeatAddrW-1:0] bf_addr_o,
    output logic [BurstLenW-1:0] bf_nbm1_o,
    output logic                 bf_has_o,
    output logic                 bf_end_o,
    // Command results, in command order
    output logic                 res_valid_o,
    input  logic                 res_ready_i,
    output logic [     LenW-1:0] res_bytes_o,
    output logic [     OffW-1:0] res_off_o,
    output logic                 res_ovf_o,
    // Staged beats
    output logic                 sg_valid_o,
    input  logic                 sg_ready_i,
    output logic [    DataW-1:0] sg_data_o,
    output logic [DataBytes-1:0] sg_strb_o
);

  localparam int unsigned CmdDepth = 2;
  localparam int unsigned CmdW = AddrW + LenW;
  localparam int unsigned InW = DataW + BytesW + 1;
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned BfW = BeatAddrW + BurstLenW + 2;
  localparam int unsigned BfLevelW = $clog2(BurstDepth + 1);
  localparam int unsigned ResDepth = 4;
  localparam int unsigned ResW = LenW + OffW + 1;

  if (!amp_cfg_pkg::config_valid(Config)) begin : gen_check_cfg
    $fatal(1, "amp_wdma_pack: unknown Config");
  end

  // Command FIFO and data input slice
  logic                          cf_valid;
  logic                          cf_ready;
  logic [              CmdW-1:0] cf_data;
  logic                          in_valid;
  logic                          in_ready;
  logic [               InW-1:0] in_data;
  logic [             DataW-1:0] in_beat;
  logic [            BytesW-1:0] in_bytes;
  logic                          in_last;
  logic [$clog2(CmdDepth+1)-1:0] unused_cf_level;

  // Stage C: the open command and the clip
  logic                          c_open_q;
  logic                          c_open_d;
  logic                          c_load;
  logic                          c_mem_q;
  logic                          c_mem_d;
  logic                          c_drop_q;
  logic                          c_drop_d;
  logic                          c_first_q;
  logic [         BeatAddrW-1:0] c_baddr_q;
  logic [              OffW-1:0] c_off_q;
  logic [              LenW-1:0] c_cap_q;
  logic [              LenW-1:0] c_kept_q;
  logic                          c_ovf_q;
  logic [              SeqW-1:0] c_seq_q;
  logic                          c_fire;
  logic                          c_to_p;
  logic                          cap_big;
  logic [            BytesW-1:0] keep;
  logic                          over;
  logic                          cap_hit;
  logic                          final_beat;
  logic                          res_wr_ready;
  logic [$clog2(ResDepth+1)-1:0] unused_res_level;

  // Stage P register (clipped beat)
  logic                          p_valid_q;
  logic                          p_valid_d;
  logic [             DataW-1:0] p_data_q;
  logic [            BytesW-1:0] p_keep_q;
  logic                          p_first_q;
  logic                          p_final_q;
  logic [              OffW-1:0] p_off_q;
  logic [         BeatAddrW-1:0] p_baddr_q;
  logic                          p_take;

  // Packer state and output register
  logic [             DataW-1:0] rot;
  logic [             DataW-1:0] held_q;
  logic [         DataBytes-1:0] hi_bytes;
  logic [             DataW-1:0] hi_bits;
  logic [              BytesW:0] end_pos;
  logic [         DataBytes-1:0] upto_end;
  logic [         DataBytes-1:0] main_strb;
  logic                          spill;
  logic                          spill_q;
  logic                          spill_d;
  logic [         DataBytes-1:0] spill_strb_q;
  logic [         DataBytes-1:0] spill_strb;
  logic [         BeatAddrW-1:0] next_baddr_q;
  logic [         BeatAddrW-1:0] main_baddr;
  logic                          pk_en;
  logic                          o_free;
  logic                          o_load;
  logic                          o_valid_q;
  logic                          o_valid_d;
  logic [             DataW-1:0] o_data_d;
  logic [             DataW-1:0] o_data_q;
  logic [         DataBytes-1:0] o_strb_d;
  logic [         DataBytes-1:0] o_strb_q;
  logic [         BeatAddrW-1:0] o_baddr_d;
  logic [         BeatAddrW-1:0] o_baddr_q;
  logic                          o_end_d;
  logic                          o_end_q;
  logic                          o_beat_q;
  logic                          o_beat_d;

  // Burst builder
  logic                          bb_open_q;
  logic                          bb_open_d;
  logic [         BeatAddrW-1:0] bb_start_q;
  logic [         BurstLenW-1:0] bb_cnt_q;
  logic [         BurstLenW-1:0] bb_cnt_d;
  logic                          bb_start_en;
  logic                          bb_close;
  logic                          o_adv;
  logic                          bf_room;
  logic                          unused_bf_wr_ready;
  logic [               BfW-1:0] bf_wr_data;
  logic [               BfW-1:0] bf_rd_data;
  logic [          BfLevelW-1:0] bf_level;

  // ---------------------------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------------------------
  amp_fifo_sync #(
      .Width(CmdW),
      .Depth(CmdDepth)
  ) u_cmd_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(cmd_valid_i && cmd_room_i),
      .wr_ready_o(cf_ready),
      .wr_data_i ({cmd_addr_i, cmd_cap_i}),
      .rd_valid_o(cf_valid),
      .rd_ready_i(c_load),
      .rd_data_o (cf_data),
      .level_o   (unused_cf_level)
  );

  assign cmd_ready_o = cf_ready && cmd_room_i;

  amp_reg_slice #(
      .Width(InW)
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dat_valid_i),
      .in_ready_o (dat_ready_o),
      .in_data_i  ({dat_data_i, dat_bytes_i, dat_last_i}),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_data)
  );

  always_comb begin
    in_beat  = in_data[InW-1-:DataW];
    in_bytes = in_data[BytesW:1];
    in_last  = in_data[0];
  end

  // ---------------------------------------------------------------------------------------------
  // Stage C: capacity clip. keep = min(bytes, capacity left); the beat is the stream's final
  // memory beat at dat_last, when the capacity runs out, or after a write error (keep = 0).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    c_load  = !c_open_q && cf_valid;
    cap_big = (c_cap_q[LenW-1:OffW] != '0);
    keep    = '0;
    over    = 1'b0;
    if (c_mem_q && !c_drop_q) begin
      if (cap_big || (in_bytes <= BytesW'(c_cap_q))) begin
        keep = in_bytes;
      end else begin
        keep = BytesW'(c_cap_q);
      end
    end
    if (!cap_big && (in_bytes > BytesW'(c_cap_q)) && !c_drop_q) begin
      over = 1'b1;
    end
    cap_hit    = (c_cap_q[LenW-1:BytesW] == '0) && (c_cap_q[BytesW-1:0] == keep);
    final_beat = c_mem_q && (in_last || cap_hit || c_drop_q);
    c_to_p     = c_mem_q;
    in_ready   = c_open_q && (!c_to_p || !p_valid_q || p_take) && (!in_last || res_wr_ready);
    c_fire     = in_valid && in_ready;
  end

  always_comb begin
    c_open_d = c_open_q;
    if (c_load) begin
      c_open_d = 1'b1;
    end else if (c_fire && in_last) begin
      c_open_d = 1'b0;
    end
    c_mem_d = c_mem_q;
    if (c_load) begin
      c_mem_d = 1'b1;
    end else if (c_fire && final_beat) begin
      c_mem_d = 1'b0;
    end
    c_drop_d = c_drop_q;
    if (c_load) begin
      c_drop_d = 1'b0;
    end else if (err_drop_i && c_open_q && (err_seq_i == c_seq_q)) begin
      c_drop_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_open_q <= 1'b0;
      c_mem_q  <= 1'b0;
      c_drop_q <= 1'b0;
    end else begin
      c_open_q <= c_open_d;
      c_mem_q  <= c_mem_d;
      c_drop_q <= c_drop_d;
    end
  end

  // Command numbers count loaded commands, as the response side counts reported ones.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_seq_q <= '0;
    end else if (c_fire && in_last) begin
      c_seq_q <= c_seq_q + SeqW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load) begin
      c_baddr_q <= cf_data[CmdW-1:LenW+OffW];
      c_off_q   <= cf_data[LenW+OffW-1:LenW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load || c_fire) c_first_q <= c_load;
  end

  always_ff @(posedge clk_i) begin
    if (c_load) begin
      c_cap_q <= cf_data[LenW-1:0];
    end else if (c_fire) begin
      c_cap_q <= c_cap_q - LenW'(keep);
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_load) begin
      c_kept_q <= '0;
      c_ovf_q  <= 1'b0;
    end else if (c_fire) begin
      c_kept_q <= c_kept_q + LenW'(keep);
      c_ovf_q  <= c_ovf_q || over;
    end
  end

  amp_fifo_sync #(
      .Width(ResW),
      .Depth(ResDepth)
  ) u_res_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(c_fire && in_last),
      .wr_ready_o(res_wr_ready),
      .wr_data_i ({c_kept_q + LenW'(keep), c_off_q, c_ovf_q || over}),
      .rd_valid_o(res_valid_o),
      .rd_ready_i(res_ready_i),
      .rd_data_o ({res_bytes_o, res_off_o, res_ovf_o}),
      .level_o   (unused_res_level)
  );

  // Stage P register
  always_comb begin
    p_valid_d = p_valid_q;
    if (c_fire && c_to_p) begin
      p_valid_d = 1'b1;
    end else if (p_take) begin
      p_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= p_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_fire && c_to_p) begin
      p_data_q  <= in_beat;
      p_keep_q  <= keep;
      p_first_q <= c_first_q;
      p_final_q <= final_beat;
      p_off_q   <= c_off_q;
      p_baddr_q <= c_baddr_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Packer: rotation left by the offset; bytes 0 .. off-1 of an output beat come from the
  // previous input beat. end_pos = off + keep is where this beat's bytes end; past DB they
  // spill into one more output beat at the stream's end.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rot = p_data_q;
    for (int unsigned k = 0; k < OffW; k++) begin
      if (p_off_q[k]) begin
        rot = (rot << (8 * (1 << k))) | (rot >> (DataW - 8 * (1 << k)));
      end
    end
    hi_bytes = {DataBytes{1'b1}} << p_off_q;
    for (int unsigned b = 0; b < DataBytes; b++) begin
      hi_bits[8*b+:8] = {8{hi_bytes[b]}};
    end
    end_pos = (BytesW + 1)'(p_off_q) + (BytesW + 1)'(p_keep_q);
    for (int unsigned b = 0; b < DataBytes; b++) begin
      upto_end[b]   = ((BytesW + 1)'(b) < end_pos);
      spill_strb[b] = ((BytesW + 1)'(b + DataBytes) < end_pos);
    end
    main_strb  = (p_first_q ? '0 : ~hi_bytes) | (hi_bytes & upto_end);
    spill      = p_final_q && (end_pos > (BytesW + 1)'(DataBytes));
    main_baddr = p_first_q ? p_baddr_q : next_baddr_q;
  end

  always_comb begin
    o_free    = !o_valid_q || o_adv;
    o_load    = 1'b0;
    p_take    = 1'b0;
    pk_en     = 1'b0;
    spill_d   = spill_q;
    o_data_d  = (held_q & ~hi_bits) | (rot & hi_bits);
    o_strb_d  = main_strb;
    o_baddr_d = main_baddr;
    o_end_d   = p_final_q && !spill;
    o_beat_d  = (main_strb != '0);
    if (spill_q) begin
      // Spill beat of the stream's end: bytes 0 .. off-1 of the held beat
      if (o_free) begin
        o_load    = 1'b1;
        o_data_d  = held_q;
        o_strb_d  = spill_strb_q;
        o_baddr_d = next_baddr_q;
        o_end_d   = 1'b1;
        o_beat_d  = 1'b1;
        spill_d   = 1'b0;
      end
    end else if (p_valid_q && o_free) begin
      o_load  = 1'b1;
      p_take  = 1'b1;
      pk_en   = 1'b1;
      spill_d = spill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      spill_q <= 1'b0;
    end else begin
      spill_q <= spill_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pk_en) begin
      held_q       <= rot;
      spill_strb_q <= spill_strb;
      next_baddr_q <= main_baddr + BeatAddrW'(1);
    end
  end

  always_comb begin
    o_valid_d = o_valid_q;
    if (o_load) begin
      o_valid_d = 1'b1;
    end else if (o_adv) begin
      o_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      o_valid_q <= 1'b0;
    end else begin
      o_valid_q <= o_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (o_load) begin
      o_data_q  <= o_data_d;
      o_strb_q  <= o_strb_d;
      o_baddr_q <= o_baddr_d;
      o_end_q   <= o_end_d;
      o_beat_q  <= o_beat_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Burst builder: a burst closes at the last beat of an 8-beat aligned block or at the end of
  // the command; an end with no beat closes the open burst, or records the end alone. A beat is
  // offered to the staging RAM only when the burst FIFO has room for the record it closes, so a
  // taken beat always advances the output register. The room is the FIFO's registered level,
  // not its write ready, which depends on a read in the same cycle and through it on the AW
  // arbiter and the W channel: the offer thus comes from registers alone, and it stays up until
  // taken (the level falls only by reads while the beat waits).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    bb_close = o_beat_q ? ((&o_baddr_q[BurstLenW-1:0]) || o_end_q) : o_end_q;
    bf_room  = !bb_close || (bf_level != BfLevelW'(BurstDepth));
    o_adv    = o_valid_q && bf_room && (!o_beat_q || sg_ready_i);
    bb_start_en = o_adv && o_beat_q && !bb_open_q;
    bb_cnt_d = bb_open_q ? bb_cnt_q + BurstLenW'(1) : '0;
    bb_open_d = bb_open_q;
    if (o_adv && bb_close) begin
      bb_open_d = 1'b0;
    end else if (o_adv && o_beat_q) begin
      bb_open_d = 1'b1;
    end
  end

  always_comb begin
    if (o_beat_q) begin
      bf_wr_data = {bb_open_q ? bb_start_q : o_baddr_q, bb_open_q ? bb_cnt_d : '0, 1'b1, o_end_q};
    end else begin
      bf_wr_data = {bb_start_q, bb_cnt_q, bb_open_q, 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bb_open_q <= 1'b0;
    end else begin
      bb_open_q <= bb_open_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bb_start_en) bb_start_q <= o_baddr_q;
  end

  always_ff @(posedge clk_i) begin
    if (o_adv && o_beat_q) bb_cnt_q <= bb_cnt_d;
  end

  always_comb begin
    sg_valid_o = o_valid_q && o_beat_q && bf_room;
    sg_data_o  = o_data_q;
    sg_strb_o  = o_strb_q;
  end

  amp_fifo_sync #(
      .Width(BfW),
      .Depth(BurstDepth)
  ) u_bf_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(o_adv && bb_close),
      .wr_ready_o(unused_bf_wr_ready),
      .wr_data_i (bf_wr_data),
      .rd_valid_o(bf_valid_o),
      .rd_ready_i(bf_ready_i),
      .rd_data_o (bf_rd_data),
      .level_o   (bf_level)
  );

  always_comb begin
    bf_addr_o = bf_rd_data[BfW-1-:BeatAddrW];
    bf_nbm1_o = bf_rd_data[BurstLenW+1:2];
    bf_has_o  = bf_rd_data[1];
    bf_end_o  = bf_rd_data[0];
  end

endmodule
