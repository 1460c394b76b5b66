GATE_BUILD := $(BUILD)/gate
GATE_NETLIST := $(BUILD)/synth/egb_top.v
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GATE_MACROS := dv/gate/fakeram7_256x256.sv dv/gate/fakeram7_64x256.sv dv/gate/fakeram7_128x64.sv
GATE_CASE ?= dv/tests/cases/top_main_mono_64x32.case
GATE_VFLAGS := --cc --exe --build -j 4 --x-assign unique --x-initial unique -Wno-fatal \
  --top-module egb_top -o Vegb_top

.PHONY: gate-top gate-reset

$(GATE_NETLIST): $(wildcard rtl/*.sv rtl/*.f) syn/egb.sdc
	$(MAKE) synth

# the top-level harness on the synthesized netlist, with a random start state; the
# harness sources are named in dv/top/rules.mk, which is read after this file
.SECONDEXPANSION:
$(GATE_BUILD)/sim/Vegb_top: $(GATE_NETLIST) $(GATE_MACROS) $$(TOP_SOURCES) $$(TOP_HEADERS)
	rm -rf $(GATE_BUILD)/sim
	mkdir -p $(GATE_BUILD)/sim
	$(SIM_VERILATE) $(GATE_VFLAGS) --Mdir $(GATE_BUILD)/sim -CFLAGS "$(TOP_CFLAGS)" \
	  $(abspath $(TOP_SOURCES)) $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS)

gate-top: $(GATE_BUILD)/sim/Vegb_top top-scenes
	$(TOP_RUN) --timeout 3600 --harness $(GATE_BUILD)/sim/Vegb_top --logs $(GATE_BUILD)/logs \
	  $(GATE_CASE)

# the netlist from unknown values through reset, with every control output checked
gate-reset: $(GATE_NETLIST) $(GATE_MACROS) dv/gate/tb_gate_reset.sv
	mkdir -p $(GATE_BUILD)/reset
	$(SIM_RUN) $(SIM_GATE_FLAGS) --top tb_gate_reset dv/gate/tb_gate_reset.sv rtl/egb_pkg.sv \
	  $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS) > $(GATE_BUILD)/reset/sim.log 2>&1 || { \
	  tail -20 $(GATE_BUILD)/reset/sim.log; exit 1; }
	tail -3 $(GATE_BUILD)/reset/sim.log
	grep -q '^PASS' $(GATE_BUILD)/reset/sim.log
