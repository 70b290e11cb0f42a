# Return stack unit testbench

RAS_TB_DIR   := build/ftq/unit_ras$(COV_SUFFIX)
RAS_TB_SEEDS := 1 2 3 4
RAS_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/core/sbp_ras.sv dv/unit/ras/tb_sbp_ras.sv

TESTS += unit_ras

.PHONY: test-unit_ras
test-unit_ras:
	@echo "unit_ras: building in $(RAS_TB_DIR)"
	@mkdir -p $(RAS_TB_DIR)
	$(VERILATOR) --binary --timing --assert +define+SBP_ASSERT_ON $(COV_FLAGS) \
	  --x-initial unique --x-assign unique --timescale 1ns/1ps $(TB_BUILD) \
	  -Irtl/include lint/sbp.vlt $(RAS_TB_SRCS) --top-module tb_sbp_ras \
	  --Mdir $(RAS_TB_DIR) -o Vtb_sbp_ras > $(RAS_TB_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(RAS_TB_DIR)/build.log; exit 1; }
	@for seed in $(RAS_TB_SEEDS); do \
	  echo "unit_ras: seed $$seed"; \
	  $(RAS_TB_DIR)/Vtb_sbp_ras +verilator+rand+reset+2 $(call cov_file,unit_ras.seed$${seed}) +verilator+seed+$$seed +seed=$$seed \
	    || exit 1; \
	done
