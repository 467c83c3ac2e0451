// amp_dbg_ring: job trace ring of the debug and performance unit.
// Function: keeps the opcode and dispatch cycle of the job in each descriptor-cache slot
//   (written at each engine's request handshake), builds a 32-byte trace record
//   (doc/units/debug_perf.rst) for each completion the queue manager takes for its record,
//   queues it in a RecDepth-entry FIFO and writes it through its write requester to
//   base + 32 * head, head wrapping at 2**log2_entries. A record that finds the FIFO full is
//   dropped and counted; completions are never stalled.
// Latency: completion event to cmd_valid: 2 cycles with the FIFO empty; one command of 32
//   bytes (one beat of 256 bits or two of 128) per record.
// Handshakes: ring_wr AXI-style (command, then its data beats); done reports always taken.
//   restart_i (one cycle, RING_EN set from 0) zeroes head, sequence and drop count.
module amp_dbg_ring #(
    parameter int unsigned DataW = 256
) (
    // Clock and synchronous active-low reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Cycle counter
    input  logic                 [63:0] cycle_i,
    // Control: ring enable, restart pulse, base address (64-byte aligned), log2 of entries
    input  logic                        enable_i,
    input  logic                        restart_i,
    input  logic                 [47:6] base_i,
    input  logic                 [ 4:0] log2_entries_i,
    // Queue manager events (registered)
    input  amp_pkg::amp_qm_evt_t        qm_evt_i,
    // Status: next record index, records dropped (saturating)
    output logic                 [15:0] head_o,
    output logic                 [15:0] drops_o,
    // Write requester
           amp_wr_if.requester          ring_wr
);

  localparam int unsigned Slots = amp_cfg_pkg::DescCacheEntries;
  localparam int unsigned RecW = 256;
  localparam int unsigned RecBytes = RecW / 8;
  localparam int unsigned RecDepth = 4;
  localparam int unsigned RecBeats = RecW / DataW;
  localparam int unsigned BeatW = (RecBeats > 1) ? $clog2(RecBeats) : 1;
  localparam int unsigned BytesW = $clog2(DataW / 8 + 1);
  localparam int unsigned HeadW = 16;
  localparam logic [7:0] OpcodeUndispatched = 8'hff;

  if (DataW != 128 && DataW != 256) begin : gen_check_dataw
    $fatal(1, "amp_dbg_ring: DataW must be 128 or 256");
  end

  // Record layout: the first field in memory is the last member (little-endian).
  typedef struct packed {
    logic [31:0] seq;
    logic [31:0] produced;
    logic [31:0] consumed;
    logic [31:0] end_stamp;
    logic [31:0] disp_stamp;
    logic [31:0] start_stamp;
    logic [31:0] job_id;
    logic [7:0]  err_code;
    logic [7:0]  status;
    logic [7:0]  opcode;
    logic [7:0]  queue_idx;
  } ring_rec_t;

  // -------------------------------------------------------------------------------------------
  // Per-slot dispatch table: both paths may take a job in one cycle (different slots).
  // -------------------------------------------------------------------------------------------
  logic [Slots-1:0][ 7:0] slot_opcode_q;
  logic [Slots-1:0][31:0] slot_stamp_q;

  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    logic take_cmp;
    logic take_inf;

    assign take_cmp = qm_evt_i.disp_cmp.valid &&
        (qm_evt_i.disp_cmp.tag.slot == amp_pkg::CacheSlotW'(s));
    assign take_inf = qm_evt_i.disp_inf.valid &&
        (qm_evt_i.disp_inf.tag.slot == amp_pkg::CacheSlotW'(s));

    always_ff @(posedge clk_i) begin
      if (take_cmp || take_inf) begin
        slot_opcode_q[s] <= take_cmp ? 8'(qm_evt_i.disp_cmp.opcode) : 8'(qm_evt_i.disp_inf.opcode);
        slot_stamp_q[s]  <= cycle_i[31:0];
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Record build and FIFO
  // -------------------------------------------------------------------------------------------
  ring_rec_t                          rec;
  logic                               offer;
  logic                               push;
  logic                               push_ready;
  logic                               fifo_valid;
  logic                               fifo_pop;
  logic      [              RecW-1:0] fifo_data;
  logic      [                  31:0] seq_q;
  logic      [             HeadW-1:0] drops_q;
  logic                               dispatched;
  logic                               ended_local;
  logic      [$clog2(RecDepth+1)-1:0] unused_level;

  assign offer       = enable_i && qm_evt_i.cmpl_valid;
  // The completion is a one-cycle event that cannot wait: the FIFO is offered it only when it
  // can take it (valid/ready, valid never withdrawn), else the record is dropped and counted
  assign push        = offer && push_ready;
  assign dispatched  = !qm_evt_i.cmpl_nop && !qm_evt_i.cmpl_local;
  // Ended in the queue manager with an error (descriptor checks or abort), a nop included: the
  // opcode 0xFF. A nop that passes the checks also ends there, with no error (opcode 0); every
  // other job that ends there carries its error code.
  assign ended_local = qm_evt_i.cmpl_local && (qm_evt_i.cmpl_err != amp_pkg::ErrNone);

  always_comb begin
    rec = '0;
    rec.queue_idx = 8'(qm_evt_i.cmpl_queue);
    rec.opcode      = ended_local ? OpcodeUndispatched :
                      (qm_evt_i.cmpl_nop ? 8'(amp_pkg::OpNop) :
                       slot_opcode_q[qm_evt_i.cmpl_slot]);
    rec.status      = (qm_evt_i.cmpl_err == amp_pkg::ErrNone) ? 8'(amp_pkg::CmplOk) :
                      8'(amp_pkg::CmplError);
    rec.err_code = 8'(qm_evt_i.cmpl_err);
    rec.job_id = qm_evt_i.cmpl_job_id;
    rec.start_stamp = qm_evt_i.cmpl_start;
    rec.disp_stamp = dispatched ? slot_stamp_q[qm_evt_i.cmpl_slot] : '0;
    rec.end_stamp = cycle_i[31:0];
    rec.consumed = qm_evt_i.cmpl_consumed;
    rec.produced = qm_evt_i.cmpl_produced;
    rec.seq = seq_q + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart_i) begin
      seq_q   <= '0;
      drops_q <= '0;
    end else if (offer) begin
      seq_q <= seq_q + 1'b1;
      if (!push_ready && drops_q != '1) drops_q <= drops_q + 1'b1;
    end
  end

  amp_fifo_sync #(
      .Width(RecW),
      .Depth(RecDepth)
  ) u_rec_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(push),
      .wr_ready_o(push_ready),
      .wr_data_i (rec),
      .rd_valid_o(fifo_valid),
      .rd_ready_i(fifo_pop),
      .rd_data_o (fifo_data),
      .level_o   (unused_level)
  );

  // -------------------------------------------------------------------------------------------
  // Write requester: command, then the record's beats; the record leaves the FIFO with its
  // last beat.
  // -------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    StIdle,
    StCmd,
    StData
  } ring_state_e;

  ring_state_e             state_q;
  ring_state_e             state_d;
  logic        [BeatW-1:0] beat_q;
  logic        [HeadW-1:0] head_q;
  logic        [HeadW-1:0] head_mask;
  logic                    cmd_fire;
  logic                    dat_fire;
  logic                    dat_last;

  always_comb begin
    head_mask = HeadW'((32'd1 << log2_entries_i) - 1);
    cmd_fire  = (state_q == StCmd) && ring_wr.cmd_ready;
    dat_fire  = (state_q == StData) && ring_wr.dat_ready;
    dat_last  = (beat_q == BeatW'(RecBeats - 1));
    fifo_pop  = dat_fire && dat_last;
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      // No record in flight: start the next one
      StIdle:  if (fifo_valid) state_d = StCmd;
      // Command of 32 bytes at the head slot
      StCmd:   if (cmd_fire) state_d = StData;
      // The record's beats
      StData:  if (dat_fire && dat_last) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      beat_q  <= '0;
    end else begin
      state_q <= state_d;
      if (dat_fire) beat_q <= dat_last ? '0 : beat_q + 1'b1;
    end
  end

  // The head moves at each command; a restart puts it back to 0 for the next command.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart_i) begin
      head_q <= '0;
    end else if (cmd_fire) begin
      head_q <= (head_q + 1'b1) & head_mask;
    end
  end

  always_comb begin
    ring_wr.cmd_valid  = (state_q == StCmd);
    ring_wr.cmd_addr   = {base_i, 6'b0} + {27'b0, head_q & head_mask, 5'b0};
    ring_wr.cmd_cap    = 32'(RecBytes);
    ring_wr.dat_valid  = (state_q == StData);
    ring_wr.dat_data   = fifo_data[beat_q*DataW+:DataW];
    ring_wr.dat_bytes  = BytesW'(DataW / 8);
    ring_wr.dat_last   = dat_last;
    ring_wr.done_ready = 1'b1;
  end

  assign head_o  = head_q;
  assign drops_o = drops_q;

  // Write results are not reported: a failed record write is not retried.
  logic unused_done;
  logic unused_evt;
  assign unused_done = ^{ring_wr.done_valid, ring_wr.done_err, ring_wr.done_bytes, cycle_i[63:32],
                         unused_level};
  assign unused_evt  = ^{qm_evt_i.db_valid, qm_evt_i.db_queue, qm_evt_i.db_tail,
                         qm_evt_i.disp_cmp.tag.queue, qm_evt_i.disp_cmp.job_id,
                         qm_evt_i.disp_inf.tag.queue, qm_evt_i.disp_inf.job_id,
                         qm_evt_i.cache_full, qm_evt_i.disp_idle};

endmodule
