# Micro-BTB unit testbench

UBTB_TB_SEEDS := 1 2
UBTB_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/core/sbp_ubtb_hints.sv rtl/core/sbp_ubtb.sv \
                 dv/unit/ubtb/tb_sbp_ubtb.sv

TESTS += unit_ubtb

.PHONY: test-unit_ubtb
test-unit_ubtb:
	$(call unit_tb,unit_ubtb,tb_sbp_ubtb,$(UBTB_TB_SRCS),$(UBTB_TB_SEEDS),--timescale 1ns/1ps,+verilator+seed+$$seed +seed=$$seed)
