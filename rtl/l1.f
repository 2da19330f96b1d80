l1/wren_l1_pkg.sv
l1/wren_l1_decode.sv
l1/wren_l1_array.sv
l1/wren_l1_ledger.sv
l1/wren_l1_miss_entries.sv
l1/wren_l1_miss.sv
l1/wren_l1.sv
l1/wren_l1i.sv
l1/wren_l1d.sv
