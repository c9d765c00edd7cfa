dv/unit/stats/tb_stats.sv
