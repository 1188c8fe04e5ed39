# ============================================================================
# gate.mk : gate-level case run and reset check of the synthesized netlist
# ============================================================================

GATE_BUILD         := $(BUILD)/gate
GATE_CELLS         =  $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MACROS        := dv/gate/fakeram7_256x32.sv dv/gate/fakeregfile_128x64.sv
GATE_FLOPS         := dv/gate/DFFHQx4_ASAP7_75t_R.sv dv/gate/DFFASRHQNx1_ASAP7_75t_R.sv
GATE_CASE          := gate_cal_prop
GATE_SIM_JOBS      ?= 4
GATE_SIM_TIMEOUT   ?= 14400
GATE_RESET_TIMEOUT ?= 1800
ICARUS             ?= iverilog

# run_cases.py builds with -Wno-fatal, which would turn the parameter check
# of dv/gate/tmu_top.sv into a warning, so that check is made an error again.
GATE_VFLAGS        ?= -Wno-SPECIFYIGN -Werror-USERFATAL

# The netlist of make synth-tmu is required, not rebuilt here
GATE_NEED_NETLIST = \
	test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FAIL: FLOW_HOME does not hold the ASAP7 platform"; exit 1; }; \
	test -s $(SYN_NETLIST) || { echo "FAIL: no netlist at $(SYN_NETLIST), run make synth first"; exit 1; }

.PHONY: gate gate-flops gate-sim gate-reset
gate: gate-sim gate-reset

# ----------------------------------------------------------------------------
# Two-state flop models against the platform's cells, Icarus
# ----------------------------------------------------------------------------
gate-flops:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FAIL: FLOW_HOME does not hold the ASAP7 platform"; exit 1; }
	mkdir -p $(GATE_BUILD)
	sed 's/^module \([A-Za-z0-9]*\)_ASAP7_75t_R /module \1_model /' $(GATE_FLOPS) > $(GATE_BUILD)/flop_models.sv
	$(ICARUS) -g2012 -s tb_gate_flops -o $(GATE_BUILD)/flops.vvp dv/gate/tb_gate_flops.sv $(GATE_BUILD)/flop_models.sv \
		$(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v > $(GATE_BUILD)/flops.build.log 2>&1 || \
		{ tail -20 $(GATE_BUILD)/flops.build.log; echo "FAIL: Icarus build, see $(GATE_BUILD)/flops.build.log"; exit 1; }
	set -o pipefail; timeout 300 vvp -n $(GATE_BUILD)/flops.vvp | tee $(GATE_BUILD)/flops.log || \
		{ echo "FAIL: simulation ended with an error or a time-out"; exit 1; }
	grep -q '^gate-flops: PASS' $(GATE_BUILD)/flops.log || { echo "FAIL: no pass line in $(GATE_BUILD)/flops.log"; exit 1; }

# ----------------------------------------------------------------------------
# Case through the top-level testbench on the netlist, Verilator
# ----------------------------------------------------------------------------
# The netlist module is renamed so that dv/gate/tmu_top.sv can stand in for
# the parameterized top that the testbench instantiates. Verilator runs the
# platform's table-based flops at about 50 clocks a second, so the two flop
# cells of the netlist are replaced by two-state models. Icarus keeps them.
# The known-issues list is replaced by an empty one, so that a failure of the
# gate case can never pass as an expected one.
gate-sim: gate-flops
	@$(GATE_NEED_NETLIST)
	mkdir -p $(GATE_BUILD)/cases
	sed 's/^module tmu_top(/module tmu_top_netlist(/' $(SYN_NETLIST) > $(GATE_BUILD)/tmu_top_netlist.v
	grep -q '^module tmu_top_netlist(' $(GATE_BUILD)/tmu_top_netlist.v || \
		{ echo "FAIL: no module tmu_top in $(SYN_NETLIST)"; exit 1; }
	{ echo "+incdir+rtl/pkg"; echo "rtl/pkg/tmu_pkg.sv"; \
	  ls $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v | grep -v _SEQ_; \
	  echo $(GATE_FLOPS) $(GATE_MACROS) | tr ' ' '\n'; \
	  echo $(abspath $(GATE_BUILD))/tmu_top_netlist.v; echo dv/gate/tmu_top.sv; } > $(GATE_BUILD)/gate.f
	$(PYTHON) dv/gate/gate_case.py --out $(GATE_BUILD)/cases
	VERILATOR=$(VERILATOR) $(PYTHON) dv/tb/run_cases.py --build $(GATE_BUILD) --rtl $(GATE_BUILD)/gate.f \
		--build-jobs $(GATE_SIM_JOBS) --vflags='$(GATE_VFLAGS)' --seed $(SEED) --timeout $(GATE_SIM_TIMEOUT) \
		--known /dev/null \
		$(abspath $(GATE_BUILD))/cases/$(GATE_CASE).case

# ----------------------------------------------------------------------------
# Reset from unknown state, Icarus
# ----------------------------------------------------------------------------
gate-reset:
	@$(GATE_NEED_NETLIST)
	mkdir -p $(GATE_BUILD)
	$(ICARUS) -g2012 -s tb_gate_reset -o $(GATE_BUILD)/reset.vvp dv/gate/tb_gate_reset.sv $(GATE_MACROS) \
		$(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v $(SYN_NETLIST) > $(GATE_BUILD)/reset.build.log 2>&1 || \
		{ tail -20 $(GATE_BUILD)/reset.build.log; echo "FAIL: Icarus build, see $(GATE_BUILD)/reset.build.log"; exit 1; }
	set -o pipefail; timeout $(GATE_RESET_TIMEOUT) vvp -n $(GATE_BUILD)/reset.vvp | tee $(GATE_BUILD)/reset.log || \
		{ echo "FAIL: simulation ended with an error or a time-out"; exit 1; }
	grep -q '^gate-reset: PASS' $(GATE_BUILD)/reset.log || { echo "FAIL: no pass line in $(GATE_BUILD)/reset.log"; exit 1; }

# ============================================================================
# Timing generator netlist of make synth-tg
# ============================================================================
GATE_TG_BUILD      := $(BUILD)/gate_tg
GATE_TG_NETLIST     = $(TG_SYN_BUILD)/results/asap7/tg/base/1_2_yosys.v
GATE_TG_MACROS     := dv/gate/fakeram7_64x256.sv
GATE_TG_CASE       := tg_gate
GATE_TG_TIMEOUT    ?= 3600

GATE_TG_NEED_NETLIST = \
	test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FAIL: FLOW_HOME does not hold the ASAP7 platform"; exit 1; }; \
	test -s $(GATE_TG_NETLIST) || { echo "FAIL: no netlist at $(GATE_TG_NETLIST), run make synth-tg first"; exit 1; }; \
	grep -q '^module tmu_tg_top(' $(GATE_TG_NETLIST) || { echo "FAIL: no module tmu_tg_top in $(GATE_TG_NETLIST)"; exit 1; }

.PHONY: gate-tg gate-sim-tg gate-reset-tg
gate-tg: gate-sim-tg gate-reset-tg

# ----------------------------------------------------------------------------
# Case through the timing generator testbench on the netlist, Verilator
# ----------------------------------------------------------------------------
# The testbench instantiates the netlist's tmu_tg_top directly, as the block
# has no parameters. The flops are the two-state models of gate-flops, and
# the known-issues list is replaced by an empty one as for gate-sim.
gate-sim-tg: gate-flops
	@$(GATE_TG_NEED_NETLIST)
	mkdir -p $(GATE_TG_BUILD)
	{ echo "+incdir+rtl/pkg"; echo "rtl/tg/tmu_tg_pkg.sv"; \
	  ls $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v | grep -v _SEQ_; \
	  echo $(GATE_FLOPS) $(GATE_TG_MACROS) | tr ' ' '\n'; echo $(GATE_TG_NETLIST); } > $(GATE_TG_BUILD)/gate.f
	VERILATOR=$(VERILATOR) $(PYTHON) dv/tg/run_cases.py --build $(GATE_TG_BUILD) --rtl $(GATE_TG_BUILD)/gate.f \
		--build-jobs $(GATE_SIM_JOBS) --vflags='-Wno-SPECIFYIGN' --seed $(SEED) --timeout $(GATE_TG_TIMEOUT) \
		--known /dev/null -j 1 $(GATE_TG_CASE)
	@awk '$$1 ~ /^(apb|take|ev|ref|res|trig|fix|irq)$$/ { count[$$1]++ } $$1 == "end" { cycles = $$2 } \
	  END { printf "gate-sim-tg: %s checked over %d cycles: %d apb, %d take, %d ev, %d ref, %d res, %d trig, %d fix, %d irq\n", \
	        "$(GATE_TG_CASE)", cycles, count["apb"], count["take"], count["ev"], count["ref"], count["res"], \
	        count["trig"], count["fix"], count["irq"] }' $(GATE_TG_BUILD)/cases/$(GATE_TG_CASE).log

# ----------------------------------------------------------------------------
# Timing generator reset from unknown state, Icarus
# ----------------------------------------------------------------------------
gate-reset-tg:
	@$(GATE_TG_NEED_NETLIST)
	mkdir -p $(GATE_TG_BUILD)
	$(ICARUS) -g2012 -s tb_gate_reset_tg -I rtl/pkg -o $(GATE_TG_BUILD)/reset.vvp rtl/tg/tmu_tg_pkg.sv \
		dv/gate/tb_gate_reset_tg.sv $(GATE_TG_MACROS) $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v \
		$(GATE_TG_NETLIST) > $(GATE_TG_BUILD)/reset.build.log 2>&1 || \
		{ tail -20 $(GATE_TG_BUILD)/reset.build.log; echo "FAIL: Icarus build, see $(GATE_TG_BUILD)/reset.build.log"; exit 1; }
	set -o pipefail; timeout $(GATE_RESET_TIMEOUT) vvp -n $(GATE_TG_BUILD)/reset.vvp | tee $(GATE_TG_BUILD)/reset.log || \
		{ echo "FAIL: simulation ended with an error or a time-out"; exit 1; }
	grep -q '^gate-reset-tg: PASS' $(GATE_TG_BUILD)/reset.log || { echo "FAIL: no pass line in $(GATE_TG_BUILD)/reset.log"; exit 1; }

# ============================================================================
# Pattern sequencer netlist of make synth-ps
# ============================================================================
GATE_PS_BUILD      := $(BUILD)/gate_ps
GATE_PS_NETLIST     = $(PS_SYN_BUILD)/results/asap7/ps/base/1_2_yosys.v
GATE_PS_MACROS     := dv/gate/fakeram7_256x256.sv dv/gate/fakeram7_256x32.sv
GATE_PS_CASE       := ps_match_timeout
GATE_PS_TIMEOUT    ?= 3600

GATE_PS_NEED_NETLIST = \
	test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FAIL: FLOW_HOME does not hold the ASAP7 platform"; exit 1; }; \
	test -s $(GATE_PS_NETLIST) || { echo "FAIL: no netlist at $(GATE_PS_NETLIST), run make synth-ps first"; exit 1; }; \
	grep -q '^module tmu_ps_top(' $(GATE_PS_NETLIST) || { echo "FAIL: no module tmu_ps_top in $(GATE_PS_NETLIST)"; exit 1; }

.PHONY: gate-ps gate-sim-ps gate-reset-ps
gate-ps: gate-sim-ps gate-reset-ps

# ----------------------------------------------------------------------------
# Case through the sequencer testbench on the netlist, Verilator
# ----------------------------------------------------------------------------
# Both instances of the testbench are the netlist's tmu_ps_top, which has no
# parameters. Flops and known issues are handled as for gate-sim-tg.
gate-sim-ps: gate-flops
	@$(GATE_PS_NEED_NETLIST)
	mkdir -p $(GATE_PS_BUILD)
	{ echo "+incdir+rtl/pkg"; echo "rtl/ps/tmu_ps_pkg.sv"; \
	  ls $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v | grep -v _SEQ_; \
	  echo $(GATE_FLOPS) $(GATE_PS_MACROS) | tr ' ' '\n'; echo $(GATE_PS_NETLIST); } > $(GATE_PS_BUILD)/gate.f
	VERILATOR=$(VERILATOR) $(PYTHON) dv/ps/run_cases.py --build $(GATE_PS_BUILD) --rtl $(GATE_PS_BUILD)/gate.f \
		--build-jobs $(GATE_SIM_JOBS) --vflags='-Wno-SPECIFYIGN' --seed $(SEED) --timeout $(GATE_PS_TIMEOUT) \
		--known /dev/null -j 1 $(GATE_PS_CASE)
	@awk '$$1 ~ /^(apb|vec|res|port|irq)$$/ { count[$$1]++ } $$1 == "apb" && $$5 ~ /^0x4/ { capture++ } \
	  $$1 == "end" { cycles = $$2 } \
	  END { printf "gate-sim-ps: %s checked over %d cycles: %d apb (%d capture memory), %d vec, %d res, %d port, %d irq\n", \
	        "$(GATE_PS_CASE)", cycles, count["apb"], capture, count["vec"], count["res"], count["port"], count["irq"] }' \
	  $(GATE_PS_BUILD)/cases/$(GATE_PS_CASE).log

# ----------------------------------------------------------------------------
# Sequencer reset from unknown state, Icarus
# ----------------------------------------------------------------------------
gate-reset-ps:
	@$(GATE_PS_NEED_NETLIST)
	mkdir -p $(GATE_PS_BUILD)
	$(ICARUS) -g2012 -s tb_gate_reset_ps -I rtl/pkg -o $(GATE_PS_BUILD)/reset.vvp rtl/ps/tmu_ps_pkg.sv \
		dv/gate/tb_gate_reset_ps.sv $(GATE_PS_MACROS) $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v \
		$(GATE_PS_NETLIST) > $(GATE_PS_BUILD)/reset.build.log 2>&1 || \
		{ tail -20 $(GATE_PS_BUILD)/reset.build.log; echo "FAIL: Icarus build, see $(GATE_PS_BUILD)/reset.build.log"; exit 1; }
	set -o pipefail; timeout $(GATE_RESET_TIMEOUT) vvp -n $(GATE_PS_BUILD)/reset.vvp | tee $(GATE_PS_BUILD)/reset.log || \
		{ echo "FAIL: simulation ended with an error or a time-out"; exit 1; }
	grep -q '^gate-reset-ps: PASS' $(GATE_PS_BUILD)/reset.log || { echo "FAIL: no pass line in $(GATE_PS_BUILD)/reset.log"; exit 1; }
