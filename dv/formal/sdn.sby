[tasks]
safety
answer
recovery
cover

[options]
safety: mode bmc
safety: depth 30
answer: mode bmc
answer: depth 35
recovery: mode bmc
recovery: depth 30
cover: mode cover
cover: depth 36
multiclock off
vcd_sim on

[engines]
smtbmc --nopresat yices

[script]
read_slang --ignore-assertions --top wren_formal_sdn_bench -F rtl/common.f -F rtl/sdn.f wren_formal_sdn_bench.sv
safety: read_slang --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
answer: read_slang -D ANSWER --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
cover: read_slang -D ANSWER --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
recovery: read_slang -D RECOVERY --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
prep -top wren_formal_sdn
flatten
memory_map
setundef -zero -init
opt -full

[files]
rtl rtl
dv/formal/wren_formal_sdn_bench.sv
dv/formal/wren_formal_sdn.sv
