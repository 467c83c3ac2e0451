// amp_zstd_wdec: FSE-coded Huffman weights ("Zstandard Compression Format", section "Huffman
//   Tree Description", FSE compression of the weights); doc/units/zstd_decoder.rst.
// Function: keeps the FSE_HUF decoding table written by amp_zstd_fse_tab (64 cells, flops);
//   from the backward window: two initial states of log_i bits, then one weight a cycle from
//   the two interleaved states, each followed by its state's update (bits past the stream's
//   start read as 0). Once the bits are used up, the other state's weight is the last one.
//   Fails on too few bits for the initial states, or more than 255 weights.
// Latency: one cycle for the states, then one weight a cycle while w_ready_i.
// Handshakes: start_i (one cycle, the window loaded with it); weights on w_valid_o/w_ready_i
//   with w_last_o on the last; done_o or err_o held from the end to the next start_i.
module amp_zstd_wdec
  import amp_zstd_pkg::*;
  import amp_zstd_blk_pkg::*;
(
    // Clock and synchronous active-low reset
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // FSE_HUF table cells and accuracy log
    input  logic                         tab_we_i,
    input  logic        [           5:0] tab_addr_i,
    input  fse_entry_t                   tab_entry_i,
    input  logic        [   FseLogW-1:0] log_i,
    // Start
    input  logic                         start_i,
    // Backward window
    input  logic                         bwd_ready_i,
    input  logic                         bwd_nopad_i,
    input  logic                         win_valid_i,
    input  logic        [          63:0] win_i,
    input  logic signed [  BwdLeftW-1:0] left_i,
    output logic                         take_o,
    output logic        [           6:0] take_n_o,
    // Weights to amp_zstd_huf_tab
    output logic                         w_valid_o,
    input  logic                         w_ready_i,
    output logic        [HufWeightW-1:0] w_o,
    output logic                         w_last_o,
    // Result
    output logic                         done_o,
    output logic                         err_o
);

  localparam int unsigned Cells = 64;
  localparam logic [8:0] MaxWeights = 9'd255;

  typedef enum logic [2:0] {
    WdIdle,
    WdWait,
    WdInit,
    WdStep,
    WdLast,
    WdDone,
    WdErr
  } wd_state_e;

  wd_state_e        state_q;
  wd_state_e        state_d;
  fse_entry_t       tab_q   [Cells];
  logic       [5:0] st_q    [    2];
  logic       [5:0] st_d    [    2];
  logic             turn_q;
  logic             turn_d;
  logic       [8:0] cnt_q;
  logic       [8:0] cnt_d;
  fse_entry_t       cur;
  logic       [5:0] upd;

  always_ff @(posedge clk_i) begin
    if (tab_we_i) tab_q[tab_addr_i] <= tab_entry_i;
  end

  assign cur = tab_q[st_q[turn_q]];

  // The state update: the next nb_bits bits (0 once none is left; the window is 0 then)
  always_comb begin
    logic [8:0] win_sh;
    win_sh = 9'(win_i >> (7'd64 - 7'(cur.nb_bits)));
    upd    = 6'(cur.base + 9'(win_sh));
  end

  always_comb begin
    logic [5:0] s0;
    logic [5:0] s1;
    state_d   = state_q;
    st_d      = st_q;
    turn_d    = turn_q;
    cnt_d     = cnt_q;
    take_o    = 1'b0;
    take_n_o  = 7'(cur.nb_bits);
    w_valid_o = 1'b0;
    w_o       = HufWeightW'(cur.sym);
    w_last_o  = 1'b0;
    s0        = 6'(win_i >> (7'd64 - 7'(log_i)));
    s1        = 6'((win_i << log_i) >> (7'd64 - 7'(log_i)));
    unique case (state_q)
      WdIdle:        ;
      WdWait: begin
        if (bwd_nopad_i) begin
          state_d = WdErr;
        end else if (bwd_ready_i) begin
          state_d = WdInit;
        end
      end
      // The two initial states
      WdInit: begin
        if (win_valid_i) begin
          if ($signed(BwdLeftW'({log_i, 1'b0})) > left_i) begin
            state_d = WdErr;
          end else begin
            st_d[0]  = s0;
            st_d[1]  = s1;
            take_o   = 1'b1;
            take_n_o = 7'({log_i, 1'b0});
            turn_d   = 1'b0;
            cnt_d    = '0;
            state_d  = WdStep;
          end
        end
      end
      // One weight and its state's update
      WdStep: begin
        if (win_valid_i && w_ready_i) begin
          w_valid_o    = 1'b1;
          take_o       = 1'b1;
          st_d[turn_q] = upd;
          turn_d       = !turn_q;
          cnt_d        = cnt_q + 9'd1;
          if (left_i < $signed(BwdLeftW'(cur.nb_bits))) begin
            state_d = (cnt_q + 9'd1 >= MaxWeights) ? WdErr : WdLast;
          end else if (cnt_q + 9'd1 > MaxWeights) begin
            state_d = WdErr;
          end
        end
      end
      // The other state's weight is the last
      WdLast: begin
        if (w_ready_i) begin
          w_valid_o = 1'b1;
          w_last_o  = 1'b1;
          state_d   = WdDone;
        end
      end
      WdDone, WdErr: ;
      default:       state_d = WdIdle;
    endcase
    if (start_i) state_d = WdWait;
  end

  assign done_o = (state_q == WdDone);
  assign err_o  = (state_q == WdErr);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= WdIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    st_q   <= st_d;
    turn_q <= turn_d;
    cnt_q  <= cnt_d;
  end

endmodule
