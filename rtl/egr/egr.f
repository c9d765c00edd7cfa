rtl/egr/kf_egr_pkg.sv
rtl/egr/kf_egr_plan.sv
rtl/egr/kf_egr_read.sv
rtl/egr/kf_egr_release.sv
rtl/egr/kf_egr_edit.sv
rtl/egr/kf_egr_axi.sv
rtl/egr/kf_egr_port.sv
