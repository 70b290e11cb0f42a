# Micro-BTB unit testbench

UBTB_TB_DIR   := build/ubtb/unit_ubtb$(COV_SUFFIX)
UBTB_TB_SEEDS := 1 2
UBTB_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/core/sbp_ubtb_hints.sv rtl/core/sbp_ubtb.sv \
                 dv/unit/ubtb/tb_sbp_ubtb.sv

TESTS += unit_ubtb

.PHONY: test-unit_ubtb
test-unit_ubtb:
	@echo "unit_ubtb: building in $(UBTB_TB_DIR)"
	@mkdir -p $(UBTB_TB_DIR)
	$(VERILATOR) --binary --timing --assert +define+SBP_ASSERT_ON $(COV_FLAGS) \
	  --x-initial unique --x-assign unique --timescale 1ns/1ps $(TB_BUILD) \
	  -Irtl/include lint/sbp.vlt $(UBTB_TB_SRCS) --top-module tb_sbp_ubtb \
	  --Mdir $(UBTB_TB_DIR) -o Vtb_sbp_ubtb > $(UBTB_TB_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(UBTB_TB_DIR)/build.log; exit 1; }
	@for seed in $(UBTB_TB_SEEDS); do \
	  echo "unit_ubtb: seed $$seed"; \
	  $(UBTB_TB_DIR)/Vtb_sbp_ubtb +verilator+rand+reset+2 $(call cov_file,unit_ubtb.seed$${seed}) \
	    +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
