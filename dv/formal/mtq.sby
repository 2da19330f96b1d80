[tasks]
answers
outstanding
epochs
entries
ports
progress
cover

[options]
answers: mode bmc
answers: depth 14
outstanding: mode bmc
outstanding: depth 16
epochs: mode bmc
epochs: depth 14
entries: mode prove
ports: mode prove
ports: depth 8
progress: mode bmc
progress: depth 42
cover: mode cover
cover: depth 16
multiclock off
vcd_sim on

[engines]
answers: abc bmc3
outstanding: abc bmc3
epochs: abc bmc3
entries: abc pdr
ports: smtbmc yices
progress: abc bmc3
cover: smtbmc --nopresat yices

[script]
~progress: read_slang --ignore-assertions --top wren_formal_mtq_bench -F rtl/common.f -F rtl/l2.f wren_formal_mtq_bench.sv
progress: read_slang --ignore-assertions -G Fair=1 -G MaxWait=0 -G AnswerBound=24 --top wren_formal_mtq_bench -F rtl/common.f -F rtl/l2.f wren_formal_mtq_bench.sv
answers: read_slang -D ANSWERS --top wren_formal_mtq rtl/common/wren_pkg.sv wren_formal_mtq.sv
outstanding: read_slang -D OUTSTANDING --top wren_formal_mtq rtl/common/wren_pkg.sv wren_formal_mtq.sv
epochs: read_slang -D EPOCHS --top wren_formal_mtq rtl/common/wren_pkg.sv wren_formal_mtq.sv
entries: read_slang -D ENTRIES --top wren_formal_mtq rtl/common/wren_pkg.sv wren_formal_mtq.sv
ports: read_slang -D PORTS --top wren_formal_mtq rtl/common/wren_pkg.sv wren_formal_mtq.sv
progress: read_slang -D PROGRESS --top wren_formal_mtq rtl/common/wren_pkg.sv wren_formal_mtq.sv
cover: read_slang --top wren_formal_mtq rtl/common/wren_pkg.sv wren_formal_mtq.sv
prep -top wren_formal_mtq
flatten
memory_map
setundef -zero -init
opt -full

[files]
rtl rtl
dv/formal/wren_formal_mtq_bench.sv
dv/formal/wren_formal_mtq.sv
