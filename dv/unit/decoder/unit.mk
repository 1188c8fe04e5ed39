# ============================================================================
# unit.mk : thermometer decoder unit test
# ============================================================================

UNIT_TESTS += test-decoder

DECODER_BUILD := $(BUILD)/coarse/decoder
DECODER_SRCS  := rtl/pkg/tmu_pkg.sv \
                 rtl/fine/tmu_therm_decoder.sv \
                 dv/unit/decoder/tb_decoder.sv

.PHONY: test-decoder
test-decoder:
	mkdir -p $(DECODER_BUILD)
	$(PYTHON) dv/unit/decoder/gen_vectors.py --seed $(SEED) --out $(DECODER_BUILD)/vectors.txt
	mkdir -p $(DECODER_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_decoder -Mdir $(DECODER_BUILD) \
	    -o tb_decoder $(DECODER_SRCS)
	$(DECODER_BUILD)/tb_decoder $(VSIM_RUN) +vectors=$(DECODER_BUILD)/vectors.txt
