rni/wren_ring_credit.sv
rni/wren_ring_stop.sv
rni/wren_rni.sv
