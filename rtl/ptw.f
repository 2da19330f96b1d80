ptw/wren_ptw_pkg.sv
ptw/wren_ptw_check.sv
ptw/wren_ptw_fill_queue.sv
ptw/wren_ptw_walker_payload.sv
ptw/wren_ptw_walker_restart.sv
ptw/wren_ptw_walker_guest.sv
ptw/wren_ptw_walker_control.sv
ptw/wren_ptw_walker.sv
ptw/wren_ptw.sv
