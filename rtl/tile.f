-F common.f
-F l1.f
-F rni.f
-F l2.f
-F ptw.f
-F pwc.f
-F axi.f
-F sdn.f
-F ras.f
wren_tile.sv
