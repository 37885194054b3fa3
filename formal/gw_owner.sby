[tasks]
prove
bmc
cover

[options]
bmc: timeout 480
cover: timeout 480
prove: mode prove
prove: depth 1
prove: timeout 3600
bmc: mode bmc
bmc: depth 6
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -U SYNTHESIS -D FORMAL -D GW_OWNER_INVARIANTS gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
bmc: read_slang -U SYNTHESIS -D FORMAL gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
cover: read_slang -U SYNTHESIS -D FORMAL gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
prep -top gw_owner

[files]
../rtl/cfg/small/gw_cfg.svh
../rtl/gw_pkg.sv
../rtl/gw_freelist_file.sv
../rtl/gw_freelist.sv
../rtl/gw_rat_ckpt.sv
../rtl/gw_rat.sv
gw_formal_reset.sv
gw_owner.sv
