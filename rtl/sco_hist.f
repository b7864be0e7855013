rtl/sco_hist_ram.sv
rtl/sco_hist.sv
