rtl/sco_regs_pkg.sv
rtl/sco_regs_apb.sv
rtl/sco_regs_config.sv
rtl/sco_regs_requests.sv
rtl/sco_regs_file.sv
rtl/sco_regs_events.sv
rtl/sco_regs_ports.sv
rtl/sco_regs.sv
