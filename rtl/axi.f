axi/wren_axi.sv
