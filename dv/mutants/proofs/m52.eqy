# Run by dv/mutants/prove.sh, in a folder that holds the sources and the mutant copy
[gold]
read_slang -D SYNTHESIS --top hbv_drbg hbv_pkg.sv hbv_sha256_round.sv hbv_drbg_kat_pkg.sv hbv_drbg.sv
prep -top hbv_drbg
async2sync

[gate]
read_slang -D SYNTHESIS --top hbv_drbg hbv_pkg.sv hbv_sha256_round.sv hbv_drbg_kat_pkg.sv mutant/hbv_drbg.sv
prep -top hbv_drbg
async2sync

[strategy sat]
use sat
depth 5
