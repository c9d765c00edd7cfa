# Cell conservation and reference counts of the buffer manager
# Run from the repository root, as dv/formal/run.sh does
[tasks]
cells4 mgr
counts4 mgr
cover4 mgr
cells8 mgr
counts8 mgr
cover8 mgr
refcnt
freelist free
freecover free

[options]
cells4: mode bmc
cells4: depth 19
counts4: mode bmc
counts4: depth 17
cells8: mode bmc
cells8: depth 18
counts8: mode bmc
counts8: depth 15
cover4: mode cover
cover4: depth 20
cover8: mode cover
cover8: depth 20
refcnt: mode bmc
refcnt: depth 13
freelist: mode prove
freelist: depth 3
freecover: mode cover
freecover: depth 16

[engines]
smtbmc bitwuzla

[script]
cells4: read_slang -DFORMAL -G NUM_CELLS=4 -G CHECKS=1 kf_tm_pkg.sv kf_fifo.sv kf_ram_1r1w.sv kf_ram_1p.sv kf_buf_rr.sv kf_buf_age.sv kf_buf_pick.sv kf_buf_req.sv kf_buf_hold.sv kf_buf_arb.sv kf_buf_free.sv kf_buf_alloc.sv kf_buf_table.sv kf_buf_refcnt.sv kf_buf_free_eng.sv kf_buf_mgr.sv fv_buf.sv --top fv_buf
counts4: read_slang -DFORMAL -G NUM_CELLS=4 -G CHECKS=2 kf_tm_pkg.sv kf_fifo.sv kf_ram_1r1w.sv kf_ram_1p.sv kf_buf_rr.sv kf_buf_age.sv kf_buf_pick.sv kf_buf_req.sv kf_buf_hold.sv kf_buf_arb.sv kf_buf_free.sv kf_buf_alloc.sv kf_buf_table.sv kf_buf_refcnt.sv kf_buf_free_eng.sv kf_buf_mgr.sv fv_buf.sv --top fv_buf
cover4: read_slang -DFORMAL -G NUM_CELLS=4 kf_tm_pkg.sv kf_fifo.sv kf_ram_1r1w.sv kf_ram_1p.sv kf_buf_rr.sv kf_buf_age.sv kf_buf_pick.sv kf_buf_req.sv kf_buf_hold.sv kf_buf_arb.sv kf_buf_free.sv kf_buf_alloc.sv kf_buf_table.sv kf_buf_refcnt.sv kf_buf_free_eng.sv kf_buf_mgr.sv fv_buf.sv --top fv_buf
cells8: read_slang -DFORMAL -G NUM_CELLS=8 -G CHECKS=1 kf_tm_pkg.sv kf_fifo.sv kf_ram_1r1w.sv kf_ram_1p.sv kf_buf_rr.sv kf_buf_age.sv kf_buf_pick.sv kf_buf_req.sv kf_buf_hold.sv kf_buf_arb.sv kf_buf_free.sv kf_buf_alloc.sv kf_buf_table.sv kf_buf_refcnt.sv kf_buf_free_eng.sv kf_buf_mgr.sv fv_buf.sv --top fv_buf
counts8: read_slang -DFORMAL -G NUM_CELLS=8 -G CHECKS=2 kf_tm_pkg.sv kf_fifo.sv kf_ram_1r1w.sv kf_ram_1p.sv kf_buf_rr.sv kf_buf_age.sv kf_buf_pick.sv kf_buf_req.sv kf_buf_hold.sv kf_buf_arb.sv kf_buf_free.sv kf_buf_alloc.sv kf_buf_table.sv kf_buf_refcnt.sv kf_buf_free_eng.sv kf_buf_mgr.sv fv_buf.sv --top fv_buf
cover8: read_slang -DFORMAL -G NUM_CELLS=8 kf_tm_pkg.sv kf_fifo.sv kf_ram_1r1w.sv kf_ram_1p.sv kf_buf_rr.sv kf_buf_age.sv kf_buf_pick.sv kf_buf_req.sv kf_buf_hold.sv kf_buf_arb.sv kf_buf_free.sv kf_buf_alloc.sv kf_buf_table.sv kf_buf_refcnt.sv kf_buf_free_eng.sv kf_buf_mgr.sv fv_buf.sv --top fv_buf
mgr: prep -top fv_buf
refcnt: read_slang -DFORMAL -G NUM_CELLS=8 kf_tm_pkg.sv kf_ram_1r1w.sv kf_buf_rr.sv kf_buf_refcnt.sv fv_buf_refcnt.sv --top fv_buf_refcnt
refcnt: prep -top fv_buf_refcnt
free: read_slang -DFORMAL -G BANK_CELLS=8 kf_tm_pkg.sv kf_ram_1r1w.sv kf_buf_free.sv fv_buf_free.sv --top fv_buf_free
free: prep -top fv_buf_free

[files]
rtl/common/kf_tm_pkg.sv
rtl/common/kf_fifo.sv
rtl/common/kf_ram_1r1w.sv
rtl/common/kf_ram_1p.sv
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
dv/formal/buf/fv_buf.sv
dv/formal/buf/fv_buf_refcnt.sv
dv/formal/buf/fv_buf_free.sv
