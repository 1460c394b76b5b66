.PHONY: test-stats

# plain traffic, full rate, a stalled port, and write errors
test-stats:
	status=0; \
	for run in "+mode=0" "+mode=1" "+mode=2" "+mode=0 +errors=10"; do \
	  $(SIM_RUN) -f dv/stats/files.f dv/stats/tb_stats.sv --top tb_stats --seed $(SEED) $$run || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-stats
