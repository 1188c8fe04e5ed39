# ============================================================================
# unit.mk : divider unit test at both quotient widths in use
# ============================================================================

DIV_TB_DIR := dv/unit/div

UNIT_TESTS += test-div

test-div: test-div-q48 test-div-q47

test-div-q%:
	mkdir -p $(BUILD)/div_q$*
	$(PYTHON) $(DIV_TB_DIR)/div_vectors.py --seed $(SEED) --quo-width $* \
	    --out $(BUILD)/div_q$*/vectors.txt
	mkdir -p $(BUILD)/div_q$*
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_div -GQUO_W=$* -Mdir $(BUILD)/div_q$* \
	    -o vsim rtl/result/tmu_div.sv $(DIV_TB_DIR)/tb_div.sv
	$(BUILD)/div_q$*/vsim $(VSIM_RUN) +vectors=$(BUILD)/div_q$*/vectors.txt
