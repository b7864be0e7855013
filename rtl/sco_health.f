rtl/sco_health_verdict.sv
rtl/sco_health_log.sv
rtl/sco_health.sv
