dv/assertions/amp_fifo_sync_chk.sv
dv/assertions/amp_fifo_ram_chk.sv
dv/assertions/amp_reg_slice_chk.sv
dv/assertions/amp_arb_rr_chk.sv
dv/assertions/amp_credit_cnt_chk.sv
dv/assertions/amp_sync_handshake_chk.sv
dv/assertions/amp_common_bind.sv
