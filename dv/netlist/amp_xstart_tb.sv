// amp_xstart_tb: X-start check of the synthesized bring-up netlist of amp_cde_top (Icarus).
// Function: every flop and RAM of the netlist starts unknown (the ASAP7 cell models and the
//   macro models give X until written); both resets are held for ResetCycles core cycles with
//   every input at a known idle value, then released. From SettleCycles core cycles after the
//   release, for CheckCycles cycles, every control output (the AXI valids and readies, the two
//   lasts, the interrupt) must be 0 or 1 on each rising core clock edge; the first unknown one
//   stops the run with $fatal. The run ends with one "xstart: PASS" line.
// Latency: none. Clocks: core 2 ns (500 MHz), register 5 ns (200 MHz), unrelated phases.
// Handshakes: none; the AXI and AXI-Lite inputs stay idle (no valid, every ready low).
`timescale 1ns / 1ps
module amp_xstart_tb #(
    parameter int unsigned AxiDataW     = 128,
    parameter int unsigned ResetCycles  = 32,
    parameter int unsigned SettleCycles = 64,
    parameter int unsigned CheckCycles  = 256
);

  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxiAddrW = 48;
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned NumControl = 12;

  logic clk = 1'b0;
  logic reg_clk = 1'b0;
  logic rst_n = 1'b0;
  logic reg_rst_n = 1'b0;

  always #1.0 clk = ~clk;
  always #2.5 reg_clk = ~reg_clk;

  // Outputs of the netlist
  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [AxiDataW-1:0] wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic rready;
  logic axil_awready;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_arready;
  logic [AxilDataW-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic irq;

  amp_cde_top u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .reg_clk_i     (reg_clk),
      .reg_rst_ni    (reg_rst_n),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (awsize),
      .m_axi_awburst (awburst),
      .m_axi_awlock  (awlock),
      .m_axi_awcache (awcache),
      .m_axi_awprot  (awprot),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     ({AxiIdW{1'b0}}),
      .m_axi_bresp   (2'b00),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (bready),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_arlock  (arlock),
      .m_axi_arcache (arcache),
      .m_axi_arprot  (arprot),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (1'b0),
      .m_axi_rid     ({AxiIdW{1'b0}}),
      .m_axi_rdata   ({AxiDataW{1'b0}}),
      .m_axi_rresp   (2'b00),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (rready),
      .s_axil_awaddr ({AxilAddrW{1'b0}}),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(axil_awready),
      .s_axil_wdata  ({AxilDataW{1'b0}}),
      .s_axil_wstrb  ({(AxilDataW / 8) {1'b0}}),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (axil_wready),
      .s_axil_bresp  (axil_bresp),
      .s_axil_bvalid (axil_bvalid),
      .s_axil_bready (1'b0),
      .s_axil_araddr ({AxilAddrW{1'b0}}),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(axil_arready),
      .s_axil_rdata  (axil_rdata),
      .s_axil_rresp  (axil_rresp),
      .s_axil_rvalid (axil_rvalid),
      .s_axil_rready (1'b0),
      .irq_o         (irq)
  );

  wire [NumControl-1:0] control = {
    awvalid,
    wvalid,
    wlast,
    bready,
    arvalid,
    rready,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    irq
  };

  // Names of the control outputs, in the order of the vector above (bit 11 first).
  function automatic string control_name(input int unsigned bit_index);
    case (bit_index)
      11: return "m_axi_awvalid";
      10: return "m_axi_wvalid";
      9: return "m_axi_wlast";
      8: return "m_axi_bready";
      7: return "m_axi_arvalid";
      6: return "m_axi_rready";
      5: return "s_axil_awready";
      4: return "s_axil_wready";
      3: return "s_axil_bvalid";
      2: return "s_axil_arready";
      1: return "s_axil_rvalid";
      default: return "irq_o";
    endcase
  endfunction

  initial begin
    int unsigned first_known;
    first_known = 0;
    repeat (ResetCycles) @(posedge clk);
    // Release the register reset on its own clock, then the core reset.
    @(negedge reg_clk) reg_rst_n = 1'b1;
    @(negedge clk) rst_n = 1'b1;
    for (int unsigned cycle = 1; cycle <= SettleCycles + CheckCycles; cycle++) begin
      @(posedge clk);
      #0.1;
      if (first_known == 0 && ^control !== 1'bx) first_known = cycle;
      if (cycle > SettleCycles) begin
        for (int unsigned b = 0; b < NumControl; b++) begin
          if (control[b] !== 1'b0 && control[b] !== 1'b1) begin
            $fatal(1, "xstart: FAIL: %s is %b %0d core cycles after the reset release",
                   control_name(b), control[b], cycle);
          end
        end
      end
    end
    $display("xstart: PASS: %0d control outputs known from %0d core cycles after the reset",
             NumControl, first_known);
    $display("xstart: release, checked on each of the %0d cycles after cycle %0d", CheckCycles,
             SettleCycles);
    $finish;
  end

endmodule
