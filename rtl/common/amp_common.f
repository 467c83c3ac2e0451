rtl/common/amp_sync_2ff.sv
rtl/common/amp_rst_sync.sv
rtl/common/amp_rst_pipe.sv
rtl/common/amp_sync_handshake.sv
rtl/common/amp_ram_1p.sv
rtl/common/amp_ram_2p.sv
rtl/common/amp_fifo_sync.sv
rtl/common/amp_fifo_ram.sv
rtl/common/amp_reg_slice.sv
rtl/common/amp_arb_rr.sv
rtl/common/amp_credit_cnt.sv
rtl/common/amp_clk_gate.sv
