# Power unit testbench

PWR_TB_DIR   := build/infra/unit_pwr$(COV_SUFFIX)
PWR_TB_SEEDS := 1 2 3
PWR_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/prim/sbp_clock_gate.sv rtl/core/sbp_pwr_pkg.sv \
                rtl/core/sbp_pwr.sv dv/unit/pwr/tb_sbp_pwr.sv
FILTER_TB_SRCS := rtl/pkg/sbp_pkg.sv rtl/pkg/sbp_hash_pkg.sv rtl/prim/sbp_clock_gate.sv \
                  rtl/core/sbp_pwr_filter.sv dv/unit/pwr/tb_sbp_pwr_filter.sv

TESTS += unit_pwr

.PHONY: test-unit_pwr
test-unit_pwr:
	@echo "unit_pwr: comparing sw/sbp_regs.h with the register package"
	$(PYTHON) dv/unit/pwr/check_regs.py
	@echo "unit_pwr: building in $(PWR_TB_DIR)"
	@mkdir -p $(PWR_TB_DIR)
	$(VERILATOR) --binary --timing --assert +define+SBP_ASSERT_ON $(COV_FLAGS) \
	  --x-initial unique --x-assign unique $(TB_BUILD) --timescale 1ns/1ps \
	  -Irtl/include lint/sbp.vlt $(PWR_TB_SRCS) --top-module tb_sbp_pwr \
	  --Mdir $(PWR_TB_DIR) -o Vtb_sbp_pwr > $(PWR_TB_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(PWR_TB_DIR)/build.log; exit 1; }
	@for seed in $(PWR_TB_SEEDS); do \
	  echo "unit_pwr: seed $$seed"; \
	  $(PWR_TB_DIR)/Vtb_sbp_pwr +verilator+rand+reset+2 $(call cov_file,unit_pwr.seed$${seed}) +seed=$$seed || exit 1; \
	done
	@echo "unit_pwr: building the presence filter testbench"
	$(VERILATOR) --binary --timing --assert +define+SBP_ASSERT_ON $(COV_FLAGS) \
	  --x-initial unique --x-assign unique $(TB_BUILD) --timescale 1ns/1ps \
	  -Irtl/include lint/sbp.vlt $(FILTER_TB_SRCS) --top-module tb_sbp_pwr_filter \
	  --Mdir $(PWR_TB_DIR)/filter -o Vtb_sbp_pwr_filter > $(PWR_TB_DIR)/filter_build.log 2>&1 \
	  || { tail -n 40 $(PWR_TB_DIR)/filter_build.log; exit 1; }
	@for seed in $(PWR_TB_SEEDS); do \
	  echo "unit_pwr: presence filter, seed $$seed"; \
	  $(PWR_TB_DIR)/filter/Vtb_sbp_pwr_filter +verilator+rand+reset+2 $(call cov_file,unit_pwr.filter.seed$${seed}) +seed=$$seed || exit 1; \
	done
