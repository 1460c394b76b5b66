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
# synthesis for layout, keeping the inner stages that guide the equivalence check
# $(call SYNTH_LAYOUT,top,filelist,sdc,outdir,parameter=value ...)
SYNTH_LAYOUT = tools/synth.sh $(1) $(2) $(3) $(4) --stages $(4)/stages $(SYNTH_LAYOUT_DONT_USE) $(addprefix -G,$(5))
# the fast-corner Liberty of these two cells lacks an arc of the slow one, which the timer then skips
SYNTH_LAYOUT_DONT_USE = --dont-use 'XOR2x2_*' --dont-use 'XNOR2x2_*'
# the OpenROAD flow scripts with the router in place of openroad
# its makefile runs one step at a time, so it gets no flags or job slots of the calling make
PNR_FLOW = MAKEFLAGS= $(MAKE) -j1 -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v $(PNR_EXE))
# equivalence of a routed netlist to the RTL
# $(call EQUIV_RUN,top,filelist,netlist,stages,workdir,parameter=value ...)
EQUIV_RUN = tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(6)
# simulator: a gate-level netlist from unknown values, without its specify blocks
SIM_GATE_FLAGS = -nospecify --timescale 1ns/1ps
