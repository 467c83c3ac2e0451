// amp_inf_bitbuf: input bit buffer of an inflate lane.
// Function: a ring of two beat slots (2 * DataW bits) filled from the read-DMA response stream.
//   win_o is the 64-bit window from the ring pointer p (source bits in Deflate order, the next
//   bit in bit 0); bytes_o the 16 bytes from byte p / 8 (for byte-aligned stored data).
//   avail_o counts the valid bits from p; adv_i (at most avail_o and at most 128) moves p.
//   abs_o is the absolute source bit offset of p: {ring wraps, p}, with no adder.
//   in_end_o: the range's last beat is in the ring, so avail_o is every source bit left.
//   rd_err_o: the response code of a failing beat (held until clear_i); its data is dropped.
// Latency: a beat accepted in cycle n is visible in win_o and avail_o in cycle n+1.
// Handshakes: in_valid_i/in_ready_o AXI-style; in_ready_o is a function of registers only.
module amp_inf_bitbuf #(
    parameter int unsigned DataW = 256
) (
    // Clock and synchronous active-low reset
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Job control: empty the ring for a new source range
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
    output logic [                 31:0] abs_o,
    output logic [                  1:0] rd_err_o,
    input  logic [                  7:0] adv_i
);

  localparam int unsigned RingBits = 2 * DataW;
  localparam int unsigned PtrW = $clog2(RingBits);
  localparam int unsigned BytePtrW = PtrW - 3;
  localparam int unsigned AvailW = $clog2(RingBits + 1);
  localparam int unsigned BeatBytesW = $clog2(DataW / 8 + 1);
  localparam int unsigned WrapW = 32 - PtrW;
  localparam int unsigned ViewBytes = 16;

  if (DataW != 128 && DataW != 256) begin : gen_check_width
    $fatal(1, "amp_inf_bitbuf: DataW must be 128 or 256");
  end

  logic [      DataW-1:0] slot_q     [         2];
  logic                   wr_slot_q;
  logic [            1:0] used_q;
  logic [            1:0] used_d;
  logic [       PtrW-1:0] ptr_q;
  logic [       PtrW-1:0] ptr_d;
  logic                   ptr_carry;
  logic [      WrapW-1:0] wraps_q;
  logic [      WrapW-1:0] wraps_inc;
  logic [     AvailW-1:0] avail_q;
  logic [     AvailW-1:0] avail_d;
  logic                   end_q;
  logic [            1:0] err_q;
  logic                   beat_fire;
  logic                   beat_store;
  logic                   slot_leave;
  logic [   RingBits-1:0] rot        [BytePtrW+1];
  logic [ViewBytes*8-1:0] view;
  logic [ BeatBytesW+2:0] beat_bits;

  // A beat is taken while a slot is free; error beats carry no data
  always_comb begin
    in_ready_o = (used_q != 2'd2) && !end_q;
    beat_fire  = in_valid_i && in_ready_o;
    beat_store = beat_fire && (in_err_i == 2'b00);
    beat_bits  = {in_bytes_i, 3'b000};
  end

  // Pointer: p + adv. Leaving a slot frees it; the carry out of the ring counts a wrap.
  always_comb begin
    {ptr_carry, ptr_d} = {1'b0, ptr_q} + (PtrW + 1)'(adv_i);
    slot_leave         = (ptr_d[PtrW-1] != ptr_q[PtrW-1]);
  end

  assign wraps_inc = wraps_q + WrapW'(1);

  always_comb begin
    used_d = used_q;
    if (beat_store && !slot_leave) begin
      used_d = used_q + 2'd1;
    end else if (!beat_store && slot_leave) begin
      used_d = used_q - 2'd1;
    end
  end

  // The beat's bits are added first: adv_i comes late (from the decode loop's table read), so
  // it passes one subtractor only
  always_comb begin
    logic [AvailW-1:0] avail_in;
    avail_in = beat_store ? (avail_q + AvailW'(beat_bits)) : avail_q;
    avail_d  = avail_in - AvailW'(adv_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      ptr_q   <= '0;
      wraps_q <= '0;
      avail_q <= '0;
      used_q  <= '0;
    end else begin
      ptr_q   <= ptr_d;
      // The carry comes late (from the advance): the incremented count is ready before it
      wraps_q <= ptr_carry ? wraps_inc : wraps_q;
      avail_q <= avail_d;
      used_q  <= used_d;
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

  // Window: a logarithmic rotation of the ring by p / 8 bytes (one 2:1 multiplexer level per
  // pointer bit, no index adders), then a bit shift by p mod 8
  assign rot[0] = {slot_q[1], slot_q[0]};

  for (genvar s = 0; s < BytePtrW; s++) begin : gen_rot
    localparam int unsigned ShiftBits = 8 << s;
    assign rot[s+1] = ptr_q[3+s] ? {rot[s][ShiftBits-1:0], rot[s][RingBits-1:ShiftBits]} : rot[s];
  end

  assign view = rot[BytePtrW][ViewBytes*8-1:0];

  always_comb begin
    logic [71:0] low9;
    low9  = view[71:0];
    win_o = 64'(low9 >> ptr_q[2:0]);
  end

  assign bytes_o  = view;
  assign avail_o  = avail_q;
  assign in_end_o = end_q;
  assign abs_o    = {wraps_q, ptr_q};
  assign rd_err_o = err_q;


endmodule
