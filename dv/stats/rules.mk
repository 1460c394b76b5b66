.PHONY: test-stats

# plain traffic, full rate, a stalled port, write errors, and one-word lines against late responses
test-stats:
	status=0; \
	for run in "+mode=0" "+mode=1" "+mode=2" "+mode=0 +errors=10" "+mode=3"; do \
	  $(SIM_RUN) -f dv/stats/files.f dv/stats/tb_stats.sv --top tb_stats --seed $(SEED) $$run || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-stats
