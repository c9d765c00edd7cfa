rtl/buf/kf_buf_rr.sv
rtl/buf/kf_buf_age.sv
rtl/buf/kf_buf_pick.sv
rtl/buf/kf_buf_req.sv
rtl/buf/kf_buf_hold.sv
rtl/buf/kf_buf_arb.sv
rtl/buf/kf_buf_free.sv
rtl/buf/kf_buf_alloc.sv
rtl/buf/kf_buf_table.sv
rtl/buf/kf_buf_refcnt.sv
rtl/buf/kf_buf_free_eng.sv
rtl/buf/kf_buf_mgr.sv
