# Synthesis of one module for area

# Repeat the steps of the flow's synthesis (synth_canonicalize.tcl and synth.tcl) on one
# module, so that its area can be compared before and after a change without synthesizing
# the whole block. Submodules are kept, as in make synth-sched.
yosys -import

set lib_files $::env(LIB_FILES)
set lib_args {}
foreach lib $lib_files {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $::env(DONT_USE_CELLS) {
  lappend dont_use_args -dont_use $cell
}

# Read the cells and the design
read_liberty -overwrite -setattr liberty_cell -lib {*}$lib_files
read_liberty -overwrite -setattr liberty_cell -unit_delay -wb -ignore_miss_func -ignore_buses {*}$lib_files
set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $::env(UNIT_TOP)]
foreach param $::env(UNIT_PARAMS) {
  lappend slang_args -G $param
}
foreach define $::env(UNIT_DEFINES) {
  lappend slang_args -D$define
}
read_slang {*}$slang_args {*}$::env(UNIT_FILES)
setattr -unset init
hierarchy -check -top $::env(UNIT_TOP)
opt_clean -purge

# Coarse synthesis with every module kept
synth -run :fine
keep_hierarchy
synth -flatten -run coarse:fine -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
synth -top $::env(UNIT_TOP) -run fine: -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
renames -wire
opt -purge

# Map flip-flops and logic as the flow does
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero
set constr_file $::env(UNIT_WORK)/abc.constr
set constr [open $constr_file w]
puts $constr "set_driving_cell $::env(ABC_DRIVER_CELL)"
puts $constr "set_load $::env(ABC_LOAD_IN_FF)"
close $constr
abc -script $::env(FLOW_HOME)/scripts/abc_area.script {*}$lib_args {*}$dont_use_args \
  -constr $constr_file -D $::env(UNIT_PERIOD)
splitnets
opt_clean -purge
hilomap -singleton -hicell {*}$::env(TIEHI_CELL_AND_PORT) -locell {*}$::env(TIELO_CELL_AND_PORT)
insbuf -buf {*}$::env(MIN_BUF_CELL_AND_PORTS)

# Report and write the netlist
check -assert -mapped
tee -o $::env(UNIT_WORK)/stat.txt stat {*}$lib_args
write_verilog -nohex -nodec $::env(UNIT_WORK)/netlist.v
