l2/wren_l2s_way.sv
l2/wren_l2s_state.sv
l2/wren_l2s_admit.sv
l2/wren_l2s_input.sv
l2/wren_l2s_clean.sv
l2/wren_l2s_rsp.sv
l2/wren_l2s.sv
l2/wren_mtq.sv
