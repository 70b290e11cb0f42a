# FTQ unit testbench

FTQ_TB_DIR   := build/ftq/unit_ftq$(COV_SUFFIX)
FTQ_TB_SEEDS := 1 2 3 4
FTQ_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/prim/sbp_rf_1r1w.sv rtl/core/sbp_ftq_retire.sv rtl/core/sbp_ftq.sv \
                dv/unit/ftq/tb_sbp_ftq.sv

TESTS += unit_ftq

.PHONY: test-unit_ftq
test-unit_ftq:
	@echo "unit_ftq: building in $(FTQ_TB_DIR)"
	@mkdir -p $(FTQ_TB_DIR)
	$(VERILATOR) --binary --timing --assert +define+SBP_ASSERT_ON $(COV_FLAGS) \
	  --x-initial unique --x-assign unique --timescale 1ns/1ps -j 2 \
	  -Irtl/include lint/sbp.vlt $(FTQ_TB_SRCS) --top-module tb_sbp_ftq \
	  --Mdir $(FTQ_TB_DIR) -o Vtb_sbp_ftq > $(FTQ_TB_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(FTQ_TB_DIR)/build.log; exit 1; }
	@for seed in $(FTQ_TB_SEEDS); do \
	  echo "unit_ftq: seed $$seed"; \
	  $(FTQ_TB_DIR)/Vtb_sbp_ftq +verilator+rand+reset+2 $(call cov_file,unit_ftq.seed$${seed}) +verilator+seed+$$seed +seed=$$seed \
	    || exit 1; \
	done
