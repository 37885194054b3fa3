yosys -import

set unit $::env(UNIT)
set out $::env(UNIT_OUT)

yosys read_slang -D SYNTHESIS --ignore-assertions -I $::env(CFG_DIR) {*}$::env(RTL_FILES) --top $unit
synth -flatten -top $unit -noabc
tee -q -o $out/$unit.fine.txt stat

# source lines survive techmap but not abc, so the structure count is taken here
write_rtlil $out/$unit.il

# abc on the large units of the full build takes longer than the whole flow
if {$::env(UNIT_ABC)} {
  abc
  opt -fast
  tee -q -o $out/$unit.stat.txt stat
}
