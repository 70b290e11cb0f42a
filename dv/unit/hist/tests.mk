# History unit testbench

HIST_TB_DIR   := build/fe3/unit_hist$(COV_SUFFIX)
HIST_TB_SEEDS := 1 2 3
HIST_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/core/sbp_hist.sv dv/unit/hist/tb_sbp_hist.sv

TESTS += unit_hist

.PHONY: test-unit_hist
test-unit_hist:
	@echo "unit_hist: building in $(HIST_TB_DIR)"
	@mkdir -p $(HIST_TB_DIR)
	$(VERILATOR) --binary --timing --assert +define+SBP_ASSERT_ON $(COV_FLAGS) \
	  --x-initial unique --x-assign unique --timescale 1ns/1ps $(TB_BUILD) \
	  -Irtl/include lint/sbp.vlt $(HIST_TB_SRCS) --top-module tb_sbp_hist \
	  --Mdir $(HIST_TB_DIR) -o Vtb_sbp_hist > $(HIST_TB_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(HIST_TB_DIR)/build.log; exit 1; }
	@for seed in $(HIST_TB_SEEDS); do \
	  echo "unit_hist: seed $$seed"; \
	  $(HIST_TB_DIR)/Vtb_sbp_hist +verilator+rand+reset+2 $(call cov_file,unit_hist.seed$${seed}) +seed=$$seed || exit 1; \
	done
