[tasks]
prove
base
pdr
pdrown
deep
life
bmc
cover

[options]
prove: mode prove
prove: depth 1
prove: timeout 3600
base: mode bmc
base: depth 2
base: timeout 1800
pdr: mode prove
pdr: timeout 1200
pdrown: mode prove
pdrown: timeout 1200
deep: mode bmc
deep: depth 10
deep: timeout 1200
life: mode cover
life: depth 10
life: timeout 1800
bmc: mode bmc
bmc: depth 6
bmc: timeout 480
cover: mode cover
cover: depth 8
cover: timeout 480

[engines]
prove: smtbmc bitwuzla
base: abc bmc3
pdr: abc pdr
pdrown: abc pdr
deep: abc bmc3
life: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -U SYNTHESIS -D FORMAL -D GW_OWNER_INVARIANTS gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
base: read_slang -U SYNTHESIS -D FORMAL -D GW_OWNER_INVARIANTS gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
pdr: read_slang -U SYNTHESIS -D FORMAL -D GW_OWNER_INVARIANTS gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
pdrown: read_slang -U SYNTHESIS -D FORMAL gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
deep: read_slang -U SYNTHESIS -D FORMAL gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
life: read_slang -U SYNTHESIS -D FORMAL -D GW_OWNER_LIFE gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
bmc: read_slang -U SYNTHESIS -D FORMAL gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
cover: read_slang -U SYNTHESIS -D FORMAL gw_pkg.sv gw_freelist_file.sv gw_freelist.sv gw_rat_ckpt.sv gw_rat.sv gw_formal_reset.sv gw_owner.sv --top gw_owner
prep -top gw_owner
pdrown: chformal -assert -remove t:$check n:*a_owner_unique %d

[files]
prove: gw_cfg.svh cfg/gw_cfg.svh
base: gw_cfg.svh cfg/gw_cfg.svh
pdr: gw_cfg.svh cfg/gw_cfg.svh
pdrown: gw_cfg.svh cfg/gw_cfg.svh
deep: gw_cfg.svh cfg/gw_cfg.svh
life: gw_cfg.svh cfg/gw_cfg.svh
bmc: ../rtl/cfg/small/gw_cfg.svh
cover: ../rtl/cfg/small/gw_cfg.svh
../rtl/gw_pkg.sv
../rtl/gw_freelist_file.sv
../rtl/gw_freelist.sv
../rtl/gw_rat_ckpt.sv
../rtl/gw_rat.sv
gw_formal_reset.sv
gw_owner.sv
