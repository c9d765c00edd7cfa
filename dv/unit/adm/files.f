dv/unit/adm/tb_adm.sv
