# simulator: compile and run a SystemVerilog testbench (exit 1 on $error or failed assertion)
SIM_RUN ?= poppy sim
# simulator: build a C++ harness, takes Verilator's options
SIM_VERILATE ?= poppy verilate
# structural check of the elaborated design: latches, loops, undriven and multiply driven nets
# $(call ELAB_CHECK,top,filelist)
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)
# synthesis of one top at the slow corner: $(call SYNTH_RUN,top,filelist,sdc,outdir)
SYNTH_RUN = tools/synth.sh $(1) $(2) $(3) $(4)
# equivalence
EQUIV ?= eqcheck
# place and route, OpenROAD command line
PNR_EXE ?= laypnr
# simulator: random two-state start of one module, $(call SIM_RANDOM_START,seed,module)
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)
