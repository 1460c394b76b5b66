.PHONY: test-stats-gate

STATS_GATE_SEEDS := 1 2 3 4

# the snapshot gate alone against the testbench's model of the hold rule
test-stats-gate:
	status=0; \
	for seed in $(STATS_GATE_SEEDS); do \
	  $(SIM_RUN) -f dv/stats_gate/files.f dv/stats_gate/tb_stats_gate.sv --top tb_stats_gate --seed $$seed || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-stats-gate
