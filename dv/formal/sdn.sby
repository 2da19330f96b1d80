[tasks]
safety free
recovery free
answer prompt
cover booted
remote prompt
remote_cover prompt
silent prompt_silent
silent_cover prompt_silent

[options]
safety: mode bmc
safety: depth 24
recovery: mode bmc
recovery: depth 30
answer: mode bmc
answer: depth 26
cover: mode cover
cover: depth 20
remote: mode bmc
remote: depth 38
remote_cover: mode cover
remote_cover: depth 38
silent: mode bmc
silent: depth 26
silent_cover: mode cover
silent_cover: depth 26
multiclock off
vcd_sim on

[engines]
safety: abc orpos; bmc3
recovery: abc orpos; bmc3
answer: abc orpos; bmc3
remote: abc orpos; bmc3
silent: abc orpos; bmc3
cover: smtbmc --nopresat yices
remote_cover: smtbmc --nopresat yices
silent_cover: smtbmc --nopresat yices

[script]
free: read_slang --ignore-assertions --top wren_formal_sdn_bench -F rtl/common.f -F rtl/sdn.f wren_formal_sdn_bench.sv
booted: read_slang --ignore-assertions --top wren_formal_sdn_bench -F rtl/common.f -F rtl/sdn.f wren_formal_sdn_bench.sv
prompt: read_slang --ignore-assertions -G Prompt=1 --top wren_formal_sdn_bench -F rtl/common.f -F rtl/sdn.f wren_formal_sdn_bench.sv
prompt_silent: read_slang --ignore-assertions -G Prompt=1 -G SilentTiles=2 -G DropBudget=0 --top wren_formal_sdn_bench -F rtl/common.f -F rtl/sdn.f wren_formal_sdn_bench.sv
safety: read_slang --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
recovery: read_slang -D RECOVERY --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
answer: read_slang -D BOOTED=42 -D LOCAL --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
cover: read_slang -D BOOTED=42 -D ANSWER --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
remote: read_slang -D BOOTED=42 -D REMOTE --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
remote_cover: read_slang -D BOOTED=42 -D REMOTE -D REMOTE_COVER --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
silent: read_slang -D BOOTED=42 -D SILENT --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
silent_cover: read_slang -D BOOTED=42 -D SILENT -D SILENT_COVER --top wren_formal_sdn rtl/common/wren_pkg.sv wren_formal_sdn.sv
prep -top wren_formal_sdn
flatten
memory_map
setundef -zero -init
opt -full
~free: chformal -lower
~free: sim -clock clk_i -resetn rst_ni -n 42 -w
techmap
opt -fast
setundef -zero

[files]
rtl rtl
dv/formal/wren_formal_sdn_bench.sv
dv/formal/wren_formal_sdn.sv
