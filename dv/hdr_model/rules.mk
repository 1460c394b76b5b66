HDR_MODEL_BUILD := $(BUILD)/hdr_model
HDR_MODEL_CFLAGS := -std=c++17 -O2 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/top/model
HDR_ARITH_SOURCES := dv/top/model/egb_hdr_arith.cpp
HDR_MODEL_HEADERS := $(wildcard dv/top/model/egb_hdr_*.h dv/model/egb_hdr_*.h)

$(HDR_MODEL_BUILD)/hdr_arith_check: dv/hdr_model/hdr_arith_check.cpp $(HDR_ARITH_SOURCES) \
    $(HDR_MODEL_HEADERS)
	mkdir -p $(HDR_MODEL_BUILD)
	$(CXX) $(HDR_MODEL_CFLAGS) -o $@ dv/hdr_model/hdr_arith_check.cpp $(HDR_ARITH_SOURCES)

$(HDR_MODEL_BUILD)/hdr_rounding: dv/hdr_model/hdr_rounding.cpp dv/model/egb_hdr_double.cpp \
    $(HDR_ARITH_SOURCES) $(HDR_MODEL_HEADERS)
	mkdir -p $(HDR_MODEL_BUILD)
	$(CXX) $(HDR_MODEL_CFLAGS) -o $@ dv/hdr_model/hdr_rounding.cpp dv/model/egb_hdr_double.cpp \
	  $(HDR_ARITH_SOURCES)

$(HDR_MODEL_BUILD)/tb_hdr_model: dv/hdr_model/tb_hdr_model.cpp dv/top/model/egb_hdr_model.cpp \
    $(HDR_ARITH_SOURCES) $(HDR_MODEL_HEADERS)
	mkdir -p $(HDR_MODEL_BUILD)
	$(CXX) $(HDR_MODEL_CFLAGS) -o $@ dv/hdr_model/tb_hdr_model.cpp dv/top/model/egb_hdr_model.cpp \
	  $(HDR_ARITH_SOURCES)

# every part runs even when an earlier one fails
.PHONY: test-hdr-model
test-hdr-model: $(HDR_MODEL_BUILD)/hdr_arith_check $(HDR_MODEL_BUILD)/hdr_rounding \
    $(HDR_MODEL_BUILD)/tb_hdr_model
	status=0; \
	$(HDR_MODEL_BUILD)/hdr_arith_check || status=1; \
	$(HDR_MODEL_BUILD)/hdr_rounding --known dv/hdr_model/KNOWN_FAILING || status=1; \
	$(HDR_MODEL_BUILD)/tb_hdr_model || status=1; \
	exit $$status

TEST_TARGETS += test-hdr-model
