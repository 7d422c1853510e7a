# Gorget-RAT netlist flattening

# Replace every cell by its Liberty function and keep the ports
hierarchy -check -top grt_rename
flatten
opt_clean
check -assert
rename -hide w:* i:* %d o:* %d
stat
