# TAGE unit testbench

TAGE_TB_DIR   := build/tbl/unit_tage$(COV_SUFFIX)
TAGE_TB_SEEDS := 1 2 3
TAGE_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/pkg/sbp_hash_pkg.sv rtl/prim/sbp_sram_sp.sv \
                 rtl/core/sbp_bank_port.sv rtl/core/sbp_tage.sv dv/unit/tage/tb_sbp_tage.sv

TESTS += unit_tage

.PHONY: test-unit_tage
test-unit_tage:
	@echo "unit_tage: building in $(TAGE_TB_DIR)"
	@mkdir -p $(TAGE_TB_DIR)
	$(VERILATOR) --binary --timing --assert +define+SBP_ASSERT_ON $(COV_FLAGS) \
	  --x-initial unique --x-assign unique $(TB_BUILD) -Wno-fatal \
	  -Irtl/include lint/sbp.vlt $(TAGE_TB_SRCS) --top-module tb_sbp_tage \
	  --Mdir $(TAGE_TB_DIR) -o Vtb_sbp_tage > $(TAGE_TB_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(TAGE_TB_DIR)/build.log; exit 1; }
	@for seed in $(TAGE_TB_SEEDS); do \
	  echo "unit_tage: seed $$seed"; \
	  $(TAGE_TB_DIR)/Vtb_sbp_tage +verilator+rand+reset+2 $(call cov_file,unit_tage.seed$${seed}) +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
