ust_sync_rst.v
ust_ram_1p.v
ust_ram_1r1w.v
ust_ram_2r1w.v
