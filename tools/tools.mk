# simulator: compile and run a SystemVerilog testbench (exit 1 on $error or failed assertion)
SIM_RUN ?= poppy sim
# simulator: build a C++ harness, takes Verilator's options
SIM_VERILATE ?= poppy verilate
# synthesis
SYNTH ?= gatesyn
# structural checks on the elaborated design
ELAB_CHECK ?= gatesyn lint --rules chip --no-latches
# equivalence
EQUIV ?= eqcheck
# place and route, OpenROAD command line
PNR_EXE ?= laypnr
