# Exactly one of two copies of a frame is delivered, at 2 sets and a 2-entry stash.
# Run from the repository root: sby -f dv/formal/ddt/ddt.sby -d build/ddt/formal/ddt
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL kf_tm_pkg.sv kf_fifo.sv kf_ram_1p.sv kf_ddt_pkg.sv kf_ddt_hash.sv kf_ddt_stash.sv kf_ddt_issue.sv kf_ddt_match.sv kf_ddt.sv kf_ddt_once_check.sv ddt_formal.sv --top ddt_formal
prep -top ddt_formal
memory_map
opt -fast

[files]
rtl/common/kf_tm_pkg.sv
rtl/common/kf_fifo.sv
rtl/common/kf_ram_1p.sv
rtl/ddt/kf_ddt_pkg.sv
rtl/ddt/kf_ddt_hash.sv
rtl/ddt/kf_ddt_stash.sv
rtl/ddt/kf_ddt_issue.sv
rtl/ddt/kf_ddt_match.sv
rtl/ddt/kf_ddt.sv
dv/formal/ddt/kf_ddt_once_check.sv
dv/formal/ddt/ddt_formal.sv
