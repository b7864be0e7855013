+incdir+rtl
rtl/asap7/sco_ram_1p.sv
rtl/asap7/sco_ram_1r1w.sv
