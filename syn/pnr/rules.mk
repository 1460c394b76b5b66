# the longest first, so that the streams end together
PNR_UNITS ?= egb_denoise egb_engine egb_frame_ctrl egb_stats egb_morph egb_shadow egb_tracker \
  egb_fetch egb_writeback egb_regs egb_out egb_stats_fork egb_reset_sync egb_mask_fork
PNR_BUILD := $(abspath $(BUILD))/pnr
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_SDC := syn/pnr/constraints.sdc
PNR_STREAMS ?= 2
PNR_CORES ?= 2

# parameters that the top level gives its units
PNR_PARAMS_egb_engine := WB_CREDITS=64
PNR_PARAMS_egb_writeback := WB_CREDITS=64

PNR_UNIT_BUILD = $(PNR_BUILD)/$(PNR_UNIT)
PNR_FLOW_HOME = $(PNR_UNIT_BUILD)/flow
PNR_RESULTS = $(PNR_FLOW_HOME)/results/asap7/$(PNR_UNIT)/base
PNR_REPORTS = $(PNR_FLOW_HOME)/reports/asap7/$(PNR_UNIT)/base
PNR_SUMMARY = $(PNR_BUILD)/summary.txt

.PHONY: pnr pnr-unit

# every unit, PNR_STREAMS at a time, each from synthesis to the equivalence check
pnr:
	mkdir -p $(PNR_BUILD)
	rm -f $(PNR_SUMMARY)
	status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_STREAMS) $(addprefix pnr-run-,$(PNR_UNITS)) \
	  || status=1; \
	cat $(PNR_SUMMARY); \
	exit $$status

pnr-run-%:
	$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$*

# synthesis to the port budget of the layout, layout and sign-off figures, then equivalence of
# the routed netlist
pnr-unit:
	@test -n "$(PNR_UNIT)" || { echo "set PNR_UNIT, e.g. PNR_UNIT=egb_out"; exit 1; }
	rm -rf $(PNR_UNIT_BUILD)
	mkdir -p $(PNR_FLOW_HOME)
	$(call SYNTH_LAYOUT,$(PNR_UNIT),$(DESIGN_F),$(PNR_SDC),$(PNR_UNIT_BUILD)/synth,$(PNR_PARAMS_$(PNR_UNIT))) \
	  > $(PNR_UNIT_BUILD)/synth.txt 2>&1; \
	status=$$?; \
	echo "$(PNR_UNIT): synthesis: $$(grep -h 'cells,' $(PNR_UNIT_BUILD)/synth.txt | head -1)" \
	  | tee -a $(PNR_SUMMARY); \
	if [ $$status -ne 0 ]; then \
	  echo "$(PNR_UNIT): synthesis failed" | tee -a $(PNR_SUMMARY); exit 1; \
	fi
	cd $(PNR_FLOW_HOME) && $(PNR_FLOW) DESIGN_CONFIG=$(PNR_CONFIG) PNR_UNIT=$(PNR_UNIT) \
	  PNR_NETLIST=$(PNR_UNIT_BUILD)/synth/$(PNR_UNIT).v WORK_HOME=$(PNR_FLOW_HOME) \
	  NUM_CORES=$(PNR_CORES) > $(PNR_FLOW_HOME)/flow.log 2>&1 || { \
	  tail -20 $(PNR_FLOW_HOME)/flow.log; \
	  echo "$(PNR_UNIT): layout failed, see flow.log" | tee -a $(PNR_SUMMARY); exit 1; }
	status=0; \
	python3 syn/pnr/check.py $(PNR_UNIT) $(PNR_REPORTS)/signoff.txt > $(PNR_UNIT_BUILD)/check.txt || status=1; \
	sed 's/^/layout: /' $(PNR_UNIT_BUILD)/check.txt | tee -a $(PNR_SUMMARY); \
	$(call EQUIV_RUN,$(PNR_UNIT),$(DESIGN_F),$(PNR_RESULTS)/6_final.v,$(PNR_UNIT_BUILD)/synth/stages,$(PNR_UNIT_BUILD)/equiv,$(PNR_PARAMS_$(PNR_UNIT))) \
	  > $(PNR_UNIT_BUILD)/equiv.txt 2>&1 || status=1; \
	echo "equivalence: $$(tail -1 $(PNR_UNIT_BUILD)/equiv.txt)" | tee -a $(PNR_SUMMARY); \
	exit $$status
