sdn/wren_sdn_wait.sv
sdn/wren_sdn_slots.sv
sdn/wren_sdn_queue.sv
sdn/wren_sdn_query.sv
sdn/wren_sdn_seq.sv
sdn/wren_sdn_clean.sv
sdn/wren_sdn.sv
