# Map a share of the distinct modules with the steps of the ORFS synthesis script
yosys -import

set lib_args {}
foreach lib $::env(LIB_FILES) {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $::env(DONT_USE_CELLS) {
  lappend dont_use_args -dont_use $cell
}

read_liberty -overwrite -setattr liberty_cell -lib {*}$::env(LIB_FILES)
read_liberty -overwrite -setattr liberty_cell \
  -unit_delay -wb -ignore_miss_func -ignore_buses {*}$::env(LIB_FILES)
read_rtlil $::env(ELAB_RTLIL)
setattr -mod -unset top =*

# Every module outside this share becomes a box with its ports only
set share [split [string trim [read [open $::env(SHARE_FILE)]]] "\n"]
set others {}
set modules [tee -q -s result.string select -list-mod =* =A:blackbox %d =A:liberty_cell %d]
foreach module $modules {
  if {[lsearch -exact $share $module] < 0} {
    lappend others $module
  }
}
if {[llength $others] > 0} {
  blackbox {*}$others
}

# The coarse steps of synth, run once because nothing is flattened here, and
# without its check passes. On the read multiplexers of the encoder input
# store they were still building their edge database after 40 minutes, and
# check -assert runs on the mapped netlist below anyway.
hierarchy -check
procs
opt_expr
opt_clean
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
alumacc
share
opt
memory -nomap
opt_clean

json -o $::env(SHARE_OUT).mem.json
exec -- python3 $::env(SCRIPTS_DIR)/mem_dump.py \
  --max-bits $::env(SYNTH_MEMORY_MAX_BITS) $::env(SHARE_OUT).mem.json

synth -run fine:check -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

chformal -remove
delete t:\$print
renames -wire
opt -purge

techmap -map $::env(LATCH_MAP_FILE)
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero

set constr [open $::env(SHARE_OUT).constr w]
puts $constr "set_driving_cell $::env(ABC_DRIVER_CELL)"
puts $constr "set_load $::env(ABC_LOAD_IN_FF)"
close $constr
abc -script $::env(SCRIPTS_DIR)/abc_area.script {*}$lib_args {*}$dont_use_args \
  -constr $::env(SHARE_OUT).constr

splitnets
opt_clean -purge
hilomap -singleton -hicell {*}$::env(TIEHI_CELL_AND_PORT) -locell {*}$::env(TIELO_CELL_AND_PORT)
insbuf -buf {*}$::env(MIN_BUF_CELL_AND_PORTS)

tee -o $::env(SHARE_OUT).stat stat {*}$lib_args
check -assert -mapped
write_verilog -nohex -nodec $::env(SHARE_OUT).v
