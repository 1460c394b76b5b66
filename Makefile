BUILD ?= build
SEED ?= 1

include tools/tools.mk

TEST_TARGETS :=

include $(sort $(wildcard dv/*/rules.mk))

.PHONY: test clean

test: $(TEST_TARGETS)

clean:
	rm -rf $(BUILD)
