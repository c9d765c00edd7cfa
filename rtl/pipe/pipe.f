rtl/pipe/kf_eof_park.sv
rtl/pipe/kf_eof_merge.sv
rtl/pipe/kf_eof_pipe.sv
