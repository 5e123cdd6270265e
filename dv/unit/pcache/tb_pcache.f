-f dv/unit/pcache/pcache.f
dv/unit/pcache/tb_pcache.sv
