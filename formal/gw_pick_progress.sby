[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
prove: timeout 420
cover: mode cover
cover: depth 10
cover: timeout 420

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL gw_pkg.sv gw_sched_age.sv gw_formal_reset.sv gw_pick_progress.sv --top gw_pick_progress
prep -top gw_pick_progress

[files]
../rtl/cfg/small/gw_cfg.svh
../rtl/gw_pkg.sv
../rtl/gw_sched_age.sv
gw_formal_reset.sv
gw_pick_progress.sv
