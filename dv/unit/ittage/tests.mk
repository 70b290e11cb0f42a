# ITTAGE unit testbench

ITT_TB_DIR   := build/tbl/unit_ittage$(COV_SUFFIX)
ITT_TB_SEEDS := 1 2 3
ITT_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/pkg/sbp_hash_pkg.sv rtl/prim/sbp_sram_sp.sv \
                rtl/core/sbp_bank_port.sv rtl/core/sbp_ittage.sv dv/unit/ittage/tb_sbp_ittage.sv

TESTS += unit_ittage

.PHONY: test-unit_ittage
test-unit_ittage:
	@echo "unit_ittage: building in $(ITT_TB_DIR)"
	@mkdir -p $(ITT_TB_DIR)
	$(VERILATOR) --binary --timing --assert +define+SBP_ASSERT_ON $(COV_FLAGS) \
	  --x-initial unique --x-assign unique $(TB_BUILD) -Wno-fatal \
	  -Irtl/include lint/sbp.vlt $(ITT_TB_SRCS) --top-module tb_sbp_ittage \
	  --Mdir $(ITT_TB_DIR) -o Vtb_sbp_ittage > $(ITT_TB_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(ITT_TB_DIR)/build.log; exit 1; }
	@for seed in $(ITT_TB_SEEDS); do \
	  echo "unit_ittage: seed $$seed"; \
	  $(ITT_TB_DIR)/Vtb_sbp_ittage +verilator+rand+reset+2 $(call cov_file,unit_ittage.seed$${seed}) +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
