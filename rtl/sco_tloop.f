+incdir+rtl
rtl/sco_tloop.sv
