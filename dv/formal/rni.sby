[tasks]
safety
cover

[options]
safety: mode bmc
safety: depth 22
cover: mode cover
cover: depth 20
multiclock off
vcd_sim on

[engines]
smtbmc --nopresat yices

[script]
read_slang --ignore-assertions --top wren_formal_rni_bench -F rtl/common.f -F rtl/rni.f wren_formal_rni_bench.sv
read_slang --top wren_formal_rni rtl/common/wren_pkg.sv wren_formal_rni.sv
prep -top wren_formal_rni
flatten
memory_map
setundef -zero -init
opt -full

[files]
rtl rtl
dv/formal/wren_formal_rni_bench.sv
dv/formal/wren_formal_rni.sv
