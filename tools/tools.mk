# simulator: the run template filled in by dv/run_tests.py
SIM_RUN = poppy sim --timescale 1ps/1ps {files} {defines} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut}

# elaboration check, every build
ELAB_CMD = gatesyn lint --top sco_top --rules chip --no-latches

# synthesis and layout
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CMD = gatesyn --threads $(NPROC) --same-polarity
PNR_EXE = /usr/local/bin/laypnr
EQ_CMD = eqcheck
