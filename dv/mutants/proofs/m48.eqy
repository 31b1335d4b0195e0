# Run by dv/mutants/prove.sh, in a folder that holds the sources and the mutant copy
[gold]
read_slang -D SYNTHESIS --top hbv_g2 hbv_pkg.sv hbv_seq_pkg.sv hbv_exp_rom_pkg.sv hbv_seq_core.sv hbv_g2_microcode_pkg.sv hbv_g2.sv
prep -top hbv_g2
memory_map
opt_clean
async2sync

[gate]
read_slang -D SYNTHESIS --top hbv_g2 hbv_pkg.sv hbv_seq_pkg.sv hbv_exp_rom_pkg.sv hbv_seq_core.sv mutant/hbv_g2_microcode_pkg.sv hbv_g2.sv
prep -top hbv_g2
memory_map
opt_clean
async2sync

[strategy sat]
use sat
depth 5
