# Power unit testbench

PWR_TB_DIR   := $(call unit_tb_dir,unit_pwr)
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
	$(call unit_tb,unit_pwr,tb_sbp_pwr,$(PWR_TB_SRCS),$(PWR_TB_SEEDS),--timescale 1ns/1ps,+seed=$$seed)
	@echo "unit_pwr: building the presence filter testbench"
	@mkdir -p $(PWR_TB_DIR)/filter
	$(call unit_tb_build,$(PWR_TB_DIR)/filter,tb_sbp_pwr_filter,$(FILTER_TB_SRCS),$(COV_FLAGS) --timescale 1ns/1ps)
	@for seed in $(PWR_TB_SEEDS); do \
	  echo "unit_pwr: presence filter, seed $$seed"; \
	  $(PWR_TB_DIR)/filter/Vtb_sbp_pwr_filter +verilator+rand+reset+2 $(call cov_file,unit_pwr.filter.seed$${seed}) +seed=$$seed || exit 1; \
	done
