[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 6
bmc: timeout 420
cover: mode cover
cover: depth 8
cover: timeout 420

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL gw_pkg.sv gw_replay.sv gw_sched_delay.sv gw_formal_reset.sv gw_poison_live.sv --top gw_poison_live
prep -top gw_poison_live

[files]
../rtl/cfg/small/gw_cfg.svh
../rtl/gw_pkg.sv
../rtl/gw_replay.sv
../rtl/gw_sched_delay.sv
gw_formal_reset.sv
gw_poison_live.sv
