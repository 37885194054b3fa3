[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 5
bmc: timeout 420
cover: mode cover
cover: depth 6
cover: timeout 420

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL gw_pkg.sv gw_rob_commit.sv gw_rob.sv gw_formal_reset.sv gw_rob_chain.sv --top gw_rob_chain
prep -top gw_rob_chain
memory_map
opt -fast

[files]
../rtl/cfg/small/gw_cfg.svh
../rtl/gw_pkg.sv
../rtl/gw_rob_commit.sv
../rtl/gw_rob.sv
gw_formal_reset.sv
gw_rob_chain.sv
