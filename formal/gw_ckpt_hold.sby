[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
prove: timeout 600
bmc: mode bmc
bmc: depth 7
bmc: timeout 420
cover: mode cover
cover: depth 10
cover: timeout 420

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL gw_pkg.sv gw_acct_ckpt.sv gw_formal_reset.sv gw_ckpt_hold.sv --top gw_ckpt_hold
prep -top gw_ckpt_hold

[files]
../rtl/cfg/small/gw_cfg.svh
../rtl/gw_pkg.sv
../rtl/gw_acct_ckpt.sv
gw_formal_reset.sv
gw_ckpt_hold.sv
