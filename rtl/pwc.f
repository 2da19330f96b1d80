pwc/wren_pwc_entry.sv
pwc/wren_pwc_array.sv
pwc/wren_pwc.sv
