EQY ?= eqy
SBY ?= sby
VIDEO_PROOF := $(BUILD)/mutants-proof-video
VIDEO_MUTANTS := dv/mutants/mutants.tsv
VIDEO_CONTROLS := dv/mutants/equiv/video_controls.tsv
VIDEO_EDIT := python3 dv/mutants/equiv/edit_rows.py
VIDEO_TOP_SOURCES := $(shell awk '$$1 == "-f" { while ((getline entry < $$2) > 0) print entry; next } { print }' rtl/egb.f)
VIDEO_OUT_SOURCES := rtl/egb_pkg.sv rtl/egb_fifo.sv rtl/egb_out.sv
VIDEO_FC_SOURCES := rtl/egb_pkg.sv rtl/egb_ram_1p.sv rtl/egb_fifo.sv rtl/egb_input_fifo.sv \
  rtl/egb_line_map.sv rtl/egb_zone_lookup.sv rtl/egb_stats_gate.sv rtl/egb_frame_ctrl.sv \
  dv/mutants/equiv/line_map_pair.sv

# $(1) folder, $(2) sources, $(3) proof file
define VIDEO_EQUIV_TREE
	rm -rf $(1)
	mkdir -p $(1)/gold $(1)/gate
	cp $(2) $(1)/gold/
	cp $(2) $(1)/gate/
	printf '%s\n' $(notdir $(2)) > $(1)/gold/files.f
	cp $(1)/gold/files.f $(1)/gate/files.f
	cp $(3) $(1)/
endef

# $(1) folder, $(2) proof file
define VIDEO_EQY_PASS
	cd $(1) && $(EQY) -f -j 3 $(2) > eqy.log 2>&1 || { tail -20 eqy.log; exit 1; }
	grep "DONE (PASS" $(1)/eqy.log
endef

# $(1) folder, $(2) proof file, $(3) number of partitions that must fail
define VIDEO_EQY_FAIL
	cd $(1) && ! $(EQY) -f -j 3 $(2) > eqy.log 2>&1
	grep "Failed to prove equivalence for $(3)/" $(1)/eqy.log
endef

# $(1) folder, $(2) row that makes the faulty map
define VIDEO_MAP_TREE
	rm -rf $(1)
	mkdir -p $(1)/mutant
	cp $(VIDEO_FC_SOURCES) dv/mutants/equiv/M29.sby $(1)/
	cp rtl/egb_line_map.sv $(1)/mutant/
	$(VIDEO_EDIT) $(1)/mutant $(2)
	sed 's/^module egb_line_map$$/module egb_line_map_mutant/' $(1)/mutant/egb_line_map.sv \
	  > $(1)/egb_line_map_mutant.sv
	grep -q '^module egb_line_map_mutant$$' $(1)/egb_line_map_mutant.sv
endef

# $(1) folder, $(2) task, $(3) status word
define VIDEO_SBY
	cd $(1) && $(SBY) -f M29.sby $(2) > $(2).log 2>&1 || true
	grep -q '^$(3)' $(1)/M29_$(2)/status || { tail -20 $(1)/$(2).log; exit 1; }
endef

.PHONY: mutant-equiv-video mutant-equiv-m27 mutant-equiv-m29 mutant-equiv-m31
mutant-equiv-video: mutant-equiv-m27 mutant-equiv-m29 mutant-equiv-m31

# M31 must be proved equivalent, and the same line with ones for padding
# must fail at the skid buffer's input alone
mutant-equiv-m31:
	$(call VIDEO_EQUIV_TREE,$(VIDEO_PROOF)/M31,$(VIDEO_OUT_SOURCES),dv/mutants/equiv/M31.eqy)
	$(VIDEO_EDIT) $(VIDEO_PROOF)/M31/gate $(VIDEO_MUTANTS) M31
	$(call VIDEO_EQY_PASS,$(VIDEO_PROOF)/M31,M31.eqy)
	$(call VIDEO_EQUIV_TREE,$(VIDEO_PROOF)/M31-control,$(VIDEO_OUT_SOURCES),dv/mutants/equiv/M31.eqy)
	$(VIDEO_EDIT) $(VIDEO_PROOF)/M31-control/gate $(VIDEO_CONTROLS) C31
	$(call VIDEO_EQY_FAIL,$(VIDEO_PROOF)/M31-control,M31.eqy,1)
	grep "partition 'egb_out.u_skid.push_data' using strategy 'sat': partitions not equivalent" \
	  $(VIDEO_PROOF)/M31-control/eqy.log

# M27 must be proved equivalent. With the fetch start also raised by every
# model snapshot in both copies, the fetch takes its snapshot register before
# the first start, where the parity's reset value decides its contents, and
# the fetch's snapshot registers must fail
.PHONY: mutant-equiv-m27-proof mutant-equiv-m27-control
mutant-equiv-m27: mutant-equiv-m27-proof mutant-equiv-m27-control

mutant-equiv-m27-proof:
	$(call VIDEO_EQUIV_TREE,$(VIDEO_PROOF)/M27,$(VIDEO_TOP_SOURCES),dv/mutants/equiv/M27.eqy)
	$(VIDEO_EDIT) $(VIDEO_PROOF)/M27/gate $(VIDEO_MUTANTS) M27
	$(call VIDEO_EQY_PASS,$(VIDEO_PROOF)/M27,M27.eqy)

mutant-equiv-m27-control:
	$(call VIDEO_EQUIV_TREE,$(VIDEO_PROOF)/M27-control,$(VIDEO_TOP_SOURCES),dv/mutants/equiv/M27.eqy)
	$(VIDEO_EDIT) $(VIDEO_PROOF)/M27-control/gold $(VIDEO_CONTROLS) C27
	$(VIDEO_EDIT) $(VIDEO_PROOF)/M27-control/gate $(VIDEO_MUTANTS) M27
	$(VIDEO_EDIT) $(VIDEO_PROOF)/M27-control/gate $(VIDEO_CONTROLS) C27
	$(call VIDEO_EQY_FAIL,$(VIDEO_PROOF)/M27-control,M27.eqy,5)
	grep "partition 'egb_top.u_fetch.start_base_q' using strategy 'pdr': partitions not equivalent" \
	  $(VIDEO_PROOF)/M27-control/eqy.log

# M29 must pass both proofs. A first model frame that does not invalidate
# must fail the first and, without its strengthening, let a beat reach the
# engine within the bounded run, and a guard that an invalidation leaves clear
# must give a different answer within the bounded run
mutant-equiv-m29:
	$(call VIDEO_MAP_TREE,$(VIDEO_PROOF)/M29,$(VIDEO_MUTANTS) M29)
	$(call VIDEO_SBY,$(VIDEO_PROOF)/M29,engine,PASS)
	$(call VIDEO_SBY,$(VIDEO_PROOF)/M29,map,PASS)
	$(call VIDEO_MAP_TREE,$(VIDEO_PROOF)/M29-control-engine,$(VIDEO_MUTANTS) M29)
	$(VIDEO_EDIT) $(VIDEO_PROOF)/M29-control-engine $(VIDEO_CONTROLS) C29E
	$(call VIDEO_SBY,$(VIDEO_PROOF)/M29-control-engine,engine,FAIL)
	$(call VIDEO_SBY,$(VIDEO_PROOF)/M29-control-engine,reach,FAIL)
	grep "failed assertion line_map_pair.engine_after_invalidate" $(VIDEO_PROOF)/M29-control-engine/reach.log
	$(call VIDEO_MAP_TREE,$(VIDEO_PROOF)/M29-control-map,$(VIDEO_CONTROLS) C29M)
	$(call VIDEO_SBY,$(VIDEO_PROOF)/M29-control-map,lookup,FAIL)
	grep -E "failed assertion line_map_pair.(init_equal|next_equal)" \
	  $(VIDEO_PROOF)/M29-control-map/lookup.log
