# Gorget-RAT netlist flattening

# Replace every cell by its Liberty function and keep the ports
# The caller reads the netlist and names its top with hierarchy -check -top. Synthesis marks
# the modules it kept with keep_hierarchy, which flatten honours, so the mark is cleared first.
setattr -mod -unset keep_hierarchy
setattr -unset keep_hierarchy
flatten

# Check and name
opt_clean
check -assert
rename -hide w:* i:* %d o:* %d
stat
