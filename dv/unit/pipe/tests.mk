# Prediction pipeline and micro-BTB testbench

PIPE_TB_SEEDS := 1 2
PIPE_TB_SRCS  := rtl/pkg/sbp_pkg.sv rtl/core/sbp_pipe.sv rtl/core/sbp_ubtb_hints.sv \
                 rtl/core/sbp_ubtb.sv dv/unit/pipe/tb_sbp_pipe.sv

TESTS += unit_pipe

.PHONY: test-unit_pipe
test-unit_pipe:
	$(call unit_tb,unit_pipe,tb_sbp_pipe,$(PIPE_TB_SRCS),$(PIPE_TB_SEEDS),--timescale 1ns/1ps,+verilator+seed+$$seed +seed=$$seed)
