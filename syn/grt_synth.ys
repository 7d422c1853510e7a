# Generic synthesis of the scalar build

# Synthesize
synth -flatten -noabc -top grt_rename

# Write the cell report
tee -q -o build/synth/grt_scalar_stat.txt stat
