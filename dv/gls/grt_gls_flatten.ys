# Gorget-RAT netlist flattening

# Replace every cell by its Liberty function and keep the ports
# The caller reads the netlist and names its top with hierarchy -check -top. The modules that
# synthesis marked keep_hierarchy stay modules, each with its cells replaced.
flatten
opt_clean
check -assert
rename -hide w:* i:* %d o:* %d
stat
