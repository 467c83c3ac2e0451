dv/assertions/amp_fifo_sync_chk.sv
dv/assertions/amp_fifo_ram_chk.sv
dv/assertions/amp_reg_slice_chk.sv
dv/assertions/amp_arb_rr_chk.sv
dv/assertions/amp_arb_wrr_chk.sv
dv/assertions/amp_credit_cnt_chk.sv
dv/assertions/amp_fifo_async_chk.sv
dv/assertions/amp_sync_handshake_chk.sv
dv/assertions/amp_common_bind.sv
dv/assertions/amp_axi4_mgr_chk.sv
dv/assertions/amp_axil_sub_chk.sv
dv/assertions/amp_inf_fill_chk.sv
dv/assertions/amp_inf_dyn_hdr_chk.sv
dv/assertions/amp_inf_bind.sv
dv/assertions/amp_top_bind.sv
