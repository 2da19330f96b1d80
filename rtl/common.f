common/wren_pkg.sv
common/wren_fifo.sv
common/wren_rr_arb.sv
common/wren_ram_model.sv
common/wren_ram_sp.sv
common/wren_secded_enc.sv
common/wren_secded_dec.sv
common/wren_parity.sv
common/wren_err_merge.sv
common/wren_rst_sync.sv
common/wren_rst_edge_sync.sv
