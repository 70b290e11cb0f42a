# Prediction pipeline and micro-BTB testbench

PIPE_TB_DIR   := build/fe3/unit_pipe$(COV_SUFFIX)
PIPE_TB_SEEDS := 1 2
PIPE_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/core/sbp_pipe.sv rtl/core/sbp_ubtb_hints.sv \
                 rtl/core/sbp_ubtb.sv dv/unit/pipe/tb_sbp_pipe.sv

TESTS += unit_pipe

.PHONY: test-unit_pipe
test-unit_pipe:
	@echo "unit_pipe: building in $(PIPE_TB_DIR)"
	@mkdir -p $(PIPE_TB_DIR)
	$(VERILATOR) --binary --timing --assert +define+SBP_ASSERT_ON $(COV_FLAGS) \
	  --x-initial unique --x-assign unique --timescale 1ns/1ps $(TB_BUILD) \
	  -Irtl/include lint/sbp.vlt $(PIPE_TB_SRCS) --top-module tb_sbp_pipe \
	  --Mdir $(PIPE_TB_DIR) -o Vtb_sbp_pipe > $(PIPE_TB_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(PIPE_TB_DIR)/build.log; exit 1; }
	@for seed in $(PIPE_TB_SEEDS); do \
	  echo "unit_pipe: seed $$seed"; \
	  $(PIPE_TB_DIR)/Vtb_sbp_pipe +verilator+rand+reset+2 $(call cov_file,unit_pipe.seed$${seed}) +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
