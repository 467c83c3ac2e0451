// amp_inf_bitbuf: input bit buffer of an inflate lane.
// Function: a ring of two beat slots (2 * DataW bits) filled from the read-DMA response
//   stream, and a look-ahead window register of up to 256 bits from the bit pointer p, which
//   takes up to 128 ring bits a cycle. win_o is the 64 bits from p (source bits in Deflate
//   order, the next bit in bit 0), bytes_o the 16 bytes from byte p / 8 (byte-aligned stored
//   data), avail_o the valid window bits from p. adv_i (at most avail_o, at most 128) moves p:
//   the window is refilled at its registered level first and then shifted once by adv_i, so
//   the advance passes one shifter and one subtractor. abs_o is the absolute source bit
//   offset of p, {wraps, low bits}, with the carry into the wrap count registered.
//   in_end_o: the range's last beat is in and every source bit left is in the window (avail_o
//   is every bit left); src_end_o: the last beat or an error beat has been taken.
//   rd_err_o: the response code of a failing beat (held until clear_i); its data is dropped.
// Latency: a beat accepted in cycle n is in the ring in cycle n+1 and in win_o and avail_o
//   in cycle n+2.
// Handshakes: in_valid_i/in_ready_o AXI-style; in_ready_o is a function of registers only.
module amp_inf_bitbuf #(
    parameter int unsigned DataW = 256
) (
    // Clock and synchronous active-low reset
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Job control: empty the ring and the window for a new source range
    input  logic                         clear_i,
    // Beats from the read DMA
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  logic [            DataW-1:0] in_data_i,
    input  logic [$clog2(DataW/8+1)-1:0] in_bytes_i,
    input  logic                         in_last_i,
    input  logic [                  1:0] in_err_i,
    // Window and consumption
    output logic [amp_inf_pkg::WinW-1:0] win_o,
    output logic [                127:0] bytes_o,
    output logic [$clog2(2*DataW+1)-1:0] avail_o,
    output logic                         in_end_o,
    output logic                         src_end_o,
    output logic [                 31:0] abs_o,
    output logic [                  1:0] rd_err_o,
    input  logic [                  7:0] adv_i
);

  localparam int unsigned RingBits = 2 * DataW;
  localparam int unsigned RingPtrW = $clog2(RingBits);
  localparam int unsigned RingBytePtrW = RingPtrW - 3;
  localparam int unsigned AvailW = $clog2(RingBits + 1);
  localparam int unsigned BeatBytesW = $clog2(DataW / 8 + 1);
  // Window register: WinCap bits from p, and the Below bits before p for the byte view
  localparam int unsigned WinCap = 256;
  localparam int unsigned LevelW = $clog2(WinCap + 1);
  localparam int unsigned Below = 7;
  localparam int unsigned RegW = Below + WinCap;
  // Ring bits moved into the window per cycle: the 16 bytes a cycle of stored data
  localparam int unsigned FillBits = 128;
  localparam int unsigned FillW = $clog2(FillBits + 1);
  // Position: low bits advanced by adv_i (at most one carry a cycle), wraps above them
  localparam int unsigned PosW = 8;
  localparam int unsigned WrapW = 32 - PosW;
  localparam int unsigned ViewBytes = 16;

  if (DataW != 128 && DataW != 256) begin : gen_check_width
    $fatal(1, "amp_inf_bitbuf: DataW must be 128 or 256");
  end

  // Ring
  logic [            DataW-1:0] slot_q      [             2];
  logic                         wr_slot_q;
  logic [                  1:0] used_q;
  logic [                  1:0] used_d;
  logic [         RingPtrW-1:0] rd_ptr_q;
  logic [         RingPtrW-1:0] rd_ptr_d;
  logic [           AvailW-1:0] ring_bits_q;
  logic [           AvailW-1:0] ring_bits_d;
  logic                         slot_leave;
  logic                         end_q;
  logic [                  1:0] err_q;
  logic                         beat_fire;
  logic                         beat_store;
  logic [       BeatBytesW+2:0] beat_bits;
  logic [         RingBits-1:0] rot         [RingBytePtrW+1];
  // Window
  logic [             RegW-1:0] win_q;
  logic [             RegW-1:0] win_ext;
  logic [           LevelW-1:0] level_q;
  logic [           LevelW-1:0] level_fill;
  logic [           LevelW-1:0] room;
  logic [            FillW-1:0] fill_n;
  logic [         FillBits-1:0] fill_raw;
  logic [         FillBits-1:0] fill_bits;
  // Position
  logic [             PosW-1:0] pos_q;
  logic [             PosW-1:0] pos_d;
  logic                         pos_carry;
  logic                         carry_q;
  logic [            WrapW-1:0] wraps_q;
  logic [            WrapW-1:0] wraps_inc_q;
  logic [            WrapW-1:0] wraps_now;
  logic [ViewBytes*8+Below-1:0] view_low;

  // A beat is taken while a slot is free; error beats carry no data
  always_comb begin
    in_ready_o = (used_q != 2'd2) && !end_q;
    beat_fire  = in_valid_i && in_ready_o;
    beat_store = beat_fire && (in_err_i == 2'b00);
    beat_bits  = {in_bytes_i, 3'b000};
  end

  // Refill from registers: the ring bits not yet in the window, up to 128 and up to the
  // window's free room (a level past the capacity, left by an advance beyond the bits held at
  // input end, takes none)
  always_comb begin
    room   = (level_q >= LevelW'(WinCap)) ? '0 : LevelW'(WinCap) - level_q;
    fill_n = (ring_bits_q < AvailW'(FillBits)) ? FillW'(ring_bits_q) : FillW'(FillBits);
    if (LevelW'(fill_n) > room) fill_n = FillW'(room);
    level_fill = level_q + LevelW'(fill_n);
  end

  // Ring read position: a logarithmic rotation of the ring by its byte pointer (one 2:1
  // multiplexer level per pointer bit), then a bit shift by the pointer mod 8
  assign rot[0] = {slot_q[1], slot_q[0]};

  for (genvar s = 0; s < RingBytePtrW; s++) begin : gen_rot
    localparam int unsigned ShiftBits = 8 << s;
    assign rot[s+1] = rd_ptr_q[3+s] ?
        {rot[s][ShiftBits-1:0], rot[s][RingBits-1:ShiftBits]} : rot[s];
  end

  always_comb begin
    logic [FillBits+7:0] low;
    low       = rot[RingBytePtrW][FillBits+7:0];
    fill_raw  = FillBits'(low >> rd_ptr_q[2:0]);
    fill_bits = fill_raw & ~({FillBits{1'b1}} << fill_n);
  end

  // The window bits at and above the level are zero, so the refill is ORed in at the level;
  // then the one shift by the advance
  always_comb begin
    logic [LevelW:0] fill_at;
    fill_at = (LevelW + 1)'(level_q) + (LevelW + 1)'(Below);
    win_ext = win_q | (RegW'(fill_bits) << fill_at);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      win_q   <= '0;
      level_q <= '0;
    end else begin
      win_q   <= win_ext >> adv_i;
      level_q <= level_fill - LevelW'(adv_i);
    end
  end

  // Ring bookkeeping (independent of the advance). A slot is free once the window has taken
  // its last bit; at most one slot boundary is passed a cycle (FillBits <= DataW).
  always_comb begin
    rd_ptr_d    = rd_ptr_q + RingPtrW'(fill_n);
    slot_leave  = (rd_ptr_d[RingPtrW-1] != rd_ptr_q[RingPtrW-1]);
    ring_bits_d = ring_bits_q - AvailW'(fill_n) + (beat_store ? AvailW'(beat_bits) : '0);
    used_d      = used_q;
    if (beat_store && !slot_leave) begin
      used_d = used_q + 2'd1;
    end else if (!beat_store && slot_leave) begin
      used_d = used_q - 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      rd_ptr_q    <= '0;
      ring_bits_q <= '0;
      used_q      <= '0;
    end else begin
      rd_ptr_q    <= rd_ptr_d;
      ring_bits_q <= ring_bits_d;
      used_q      <= used_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      wr_slot_q <= 1'b0;
    end else if (beat_store) begin
      wr_slot_q <= !wr_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      end_q <= 1'b0;
      err_q <= 2'b00;
    end else if (beat_fire) begin
      end_q <= in_last_i || (in_err_i != 2'b00);
      err_q <= in_err_i;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : gen_slot
    logic slot_we;
    assign slot_we = beat_store && (wr_slot_q == 1'(s));
    always_ff @(posedge clk_i) begin
      if (slot_we) slot_q[s] <= in_data_i;
    end
  end

  // Position: the low bits take the advance; their carry is registered and folded into the
  // wrap count in the next cycle, whose incremented value is kept ready in a register
  always_comb begin
    {pos_carry, pos_d} = {1'b0, pos_q} + (PosW + 1)'(adv_i);
    wraps_now          = carry_q ? wraps_inc_q : wraps_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      pos_q       <= '0;
      carry_q     <= 1'b0;
      wraps_q     <= '0;
      wraps_inc_q <= WrapW'(1);
    end else begin
      pos_q       <= pos_d;
      carry_q     <= pos_carry;
      wraps_q     <= wraps_now;
      wraps_inc_q <= wraps_now + WrapW'(1);
    end
  end

  // Byte view: the window from bit p - (p mod 8), which is Below - (p mod 8) bits into the
  // register
  always_comb begin
    view_low = win_q[ViewBytes*8+Below-1:0];
    bytes_o  = (ViewBytes * 8)'(view_low >> (3'(Below) - pos_q[2:0]));
  end

  assign win_o     = win_q[Below+:amp_inf_pkg::WinW];
  assign avail_o   = AvailW'(level_q);
  assign in_end_o  = end_q && (ring_bits_q == '0);
  assign src_end_o = end_q;
  assign abs_o     = {wraps_now, pos_q};
  assign rd_err_o  = err_q;

endmodule
