DMA_BUILD := $(BUILD)/dma
DMA_CREDITS ?= 64
DMA_DEPENDS := $(wildcard rtl/*.sv rtl/*.f rtl/chk/*.sv) dv/dma/files.f dv/dma/tb_dma_top.sv dv/dma/tb_dma_binds.sv \
  dv/dma/dma_main.cpp dv/common/axi_mem.h
DMA_FLAGS := --cc --exe --build -j 4 --top-module tb_dma_top -Wno-fatal -Wno-lint -Wno-style --assert \
  -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/common" -f dv/dma/files.f $(wildcard rtl/chk/egb_fetch_chk.sv) \
  $(wildcard rtl/chk/egb_writeback_chk.sv) rtl/chk/egb_model_dma_chk.sv dv/dma/tb_dma_top.sv \
  dv/dma/tb_dma_binds.sv $(CURDIR)/dv/dma/dma_main.cpp

.PHONY: test-dma

$(DMA_BUILD)/out8/dma: $(DMA_DEPENDS)
	mkdir -p $(DMA_BUILD)
	$(SIM_VERILATE) $(DMA_FLAGS) -GFETCH_OUTSTANDING=8 --Mdir $(DMA_BUILD)/out8 -o dma

$(DMA_BUILD)/out10/dma: $(DMA_DEPENDS)
	mkdir -p $(DMA_BUILD)
	$(SIM_VERILATE) $(DMA_FLAGS) -GFETCH_OUTSTANDING=10 --Mdir $(DMA_BUILD)/out10 -o dma

test-dma: $(DMA_BUILD)/out8/dma $(DMA_BUILD)/out10/dma
	status=0; \
	echo "FETCH_OUTSTANDING 8"; $(DMA_BUILD)/out8/dma --set all --credits $(DMA_CREDITS) --seed $(SEED) || status=1; \
	echo "FETCH_OUTSTANDING 10"; $(DMA_BUILD)/out10/dma --set rate --credits $(DMA_CREDITS) --seed $(SEED) || status=1; \
	exit $$status

TEST_TARGETS += test-dma

# surviving DMA mutants that no case can kill
EQY ?= eqy
SBY ?= sby
DMA_PROOF := $(BUILD)/mutants-proof-dma
DMA_FETCH_SOURCES := rtl/egb_pkg.sv rtl/egb_fifo.sv rtl/egb_ram_1p.sv rtl/egb_fetch.sv
DMA_WB_SOURCES := rtl/egb_pkg.sv rtl/egb_fifo.sv rtl/egb_ram_1p.sv rtl/egb_writeback.sv

# $(1) folder, $(2) row whose fault goes into the gate copy of the fetch
define DMA_FETCH_TREE
	rm -rf $(1)
	mkdir -p $(1)/gold $(1)/gate
	cp $(DMA_FETCH_SOURCES) $(1)/gold/
	cp $(DMA_FETCH_SOURCES) $(1)/gate/
	python3 dv/mutants/equiv/apply.py dv/mutants/mutants.tsv $(2) $(1)/gate/egb_fetch.sv
	printf '%s\n' $(notdir $(DMA_FETCH_SOURCES)) > $(1)/gold/files.f
	cp $(1)/gold/files.f $(1)/gate/files.f
	cp dv/mutants/equiv/M19.eqy $(1)/
endef

.PHONY: mutant-equiv-dma mutant-equiv-m19 mutant-equiv-m22
mutant-equiv-dma: mutant-equiv-m19 mutant-equiv-m22

# M19 must be proved equivalent, and M20, a fault in the same partition that
# the testbench kills, must fail in the fence gate's two registers alone
mutant-equiv-m19:
	$(call DMA_FETCH_TREE,$(DMA_PROOF)/M19,M19)
	cd $(DMA_PROOF)/M19 && $(EQY) -f -j 4 M19.eqy > eqy.log 2>&1 || { tail -20 eqy.log; exit 1; }
	grep "DONE (PASS" $(DMA_PROOF)/M19/eqy.log
	$(call DMA_FETCH_TREE,$(DMA_PROOF)/M19-control,M20)
	cd $(DMA_PROOF)/M19-control && ! $(EQY) -f -j 4 M19.eqy > eqy.log 2>&1
	grep -q "Failed to prove equivalence for 2/" $(DMA_PROOF)/M19-control/eqy.log
	grep "partition 'egb_fetch.fence_ok_q' using strategy 'pdr': partitions not equivalent" \
	  $(DMA_PROOF)/M19-control/eqy.log
	grep "partition 'egb_fetch.fence_seen_q' using strategy 'pdr': partitions not equivalent" \
	  $(DMA_PROOF)/M19-control/eqy.log

# Two properties of the writeback under the engine's credit and framing rules,
# proved by k-induction: the response after a burst that ends its frame starts a
# new frame (order), and no push meets a full burst queue (queue). The controls
# must fail: order without the eof rule of the framing, and the queue bound on a
# copy whose credits reserve no burst queue entry. The cover must reach a
# response after a frame end and one that reads the held error.
define M22_TREE
	rm -rf $(DMA_PROOF)/M22
	mkdir -p $(DMA_PROOF)/M22
	cp $(DMA_WB_SOURCES) dv/mutants/equiv/M22.sby dv/mutants/equiv/M22_order.sv \
	  dv/mutants/equiv/M22_queue.sv $(DMA_PROOF)/M22/
	sed 's/ && (entries_reserved < RESERVE_W.(AWQ_DEPTH))//' rtl/egb_writeback.sv \
	  > $(DMA_PROOF)/M22/egb_writeback_open.sv
	! cmp -s rtl/egb_writeback.sv $(DMA_PROOF)/M22/egb_writeback_open.sv
endef

mutant-equiv-m22:
	$(M22_TREE)
	cd $(DMA_PROOF)/M22 && $(SBY) -f -j 2 M22.sby order order_cover queue order_control \
	  queue_control > sby.log 2>&1 || { tail -20 sby.log; exit 1; }
	grep "DONE (PASS" $(DMA_PROOF)/M22/M22_order/logfile.txt
	grep "DONE (PASS" $(DMA_PROOF)/M22/M22_order_cover/logfile.txt
	grep "DONE (PASS" $(DMA_PROOF)/M22/M22_queue/logfile.txt
	grep "failed assertion m22_order.new_frame_after_end" $(DMA_PROOF)/M22/M22_order_control/logfile.txt
	grep "failed assertion m22_queue.no_overflow" $(DMA_PROOF)/M22/M22_queue_control/logfile.txt
