ras/wren_regs_pkg.sv
ras/wren_event_counter.sv
ras/wren_ras.sv
ras/wren_csr.sv
