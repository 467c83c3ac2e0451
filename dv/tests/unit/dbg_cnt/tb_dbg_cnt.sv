// tb_dbg_cnt: unit-test harness of amp_dbg_cnt with flat ports.
// Function: instantiates the performance counters with the counter count of configuration
//   Config and the debug unit's source count and increment width; the per-source increments
//   are one flat vector (source s owns bits [s*IncW +: IncW]).
// Latency: none added (wires only). Handshakes: none (those of amp_dbg_cnt).
module tb_dbg_cnt #(
    parameter  int unsigned Config  = amp_cfg_pkg::ConfigServer,
    localparam int unsigned NumCnt  = amp_cfg_pkg::num_perf_counters(Config),
    localparam int unsigned NumSrc  = amp_dbg_pkg::NumSrc,
    localparam int unsigned IncW    = amp_pkg::EvtBytesW,
    localparam int unsigned SrcIdxW = $clog2(NumSrc),
    localparam int unsigned CntIdxW = (NumCnt > 1) ? $clog2(NumCnt) : 1
) (
    // Clock and synchronous active-low reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Sources (flat) and counting control
    input  logic [NumSrc*IncW-1:0] src_inc_i,
    input  logic                   count_en_i,
    input  logic                   clear_i,
    input  logic                   snapshot_i,
    // Select write
    input  logic                   sel_wr_i,
    input  logic [    CntIdxW-1:0] sel_idx_i,
    input  logic [    SrcIdxW-1:0] sel_src_i,
    // Preload of one half of one live counter
    input  logic                   load_i,
    input  logic [    CntIdxW-1:0] load_idx_i,
    input  logic                   load_hi_i,
    input  logic [           31:0] load_data_i,
    // Snapshot read port
    input  logic                   rd_en_i,
    input  logic [    CntIdxW-1:0] rd_idx_i,
    output logic [           31:0] rd_lo_o,
    output logic [           31:0] rd_hi_o,
    // Overflow flags and their clear
    input  logic [     NumCnt-1:0] ovf_clr_i,
    output logic [     NumCnt-1:0] ovf_o
);
  logic [NumSrc-1:0][IncW-1:0] src_inc;

  assign src_inc = src_inc_i;

  amp_dbg_cnt #(
      .NumCnt(NumCnt),
      .NumSrc(NumSrc),
      .IncW  (IncW)
  ) u_cnt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .src_inc_i  (src_inc),
      .count_en_i (count_en_i),
      .clear_i    (clear_i),
      .snapshot_i (snapshot_i),
      .sel_wr_i   (sel_wr_i),
      .sel_idx_i  (sel_idx_i),
      .sel_src_i  (sel_src_i),
      .load_i     (load_i),
      .load_idx_i (load_idx_i),
      .load_hi_i  (load_hi_i),
      .load_data_i(load_data_i),
      .rd_en_i    (rd_en_i),
      .rd_idx_i   (rd_idx_i),
      .rd_lo_o    (rd_lo_o),
      .rd_hi_o    (rd_hi_o),
      .ovf_clr_i  (ovf_clr_i),
      .ovf_o      (ovf_o)
  );
endmodule
