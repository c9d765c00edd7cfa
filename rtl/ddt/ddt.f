rtl/ddt/kf_ddt_pkg.sv
rtl/ddt/kf_ddt_hash.sv
rtl/ddt/kf_ddt_stash.sv
rtl/ddt/kf_ddt_issue.sv
rtl/ddt/kf_ddt_match.sv
rtl/ddt/kf_ddt.sv
