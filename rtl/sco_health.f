rtl/sco_health_fault.sv
rtl/sco_health_sum.sv
rtl/sco_health_band.sv
rtl/sco_health_dead.sv
rtl/sco_health_verdict.sv
rtl/sco_health_log.sv
rtl/sco_health_fifo.sv
rtl/sco_health.sv
