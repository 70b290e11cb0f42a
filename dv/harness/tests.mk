# Top-level tests on the Verilator harness

HARNESS_DIR   := dv/harness
MODEL_DIR     := dv/model
HARNESS_BUILD := build/harness$(COV_SUFFIX)
HARNESS_SIM   := $(HARNESS_BUILD)/obj/Vsbp_top
HARNESS_UP    := $(shell realpath -m --relative-to=$(HARNESS_BUILD)/obj .)
REF_DIR       := $(MODEL_DIR)/ref
HARNESS_SRCS  := $(wildcard $(HARNESS_DIR)/*.cc $(HARNESS_DIR)/*.h $(MODEL_DIR)/*.cc $(MODEL_DIR)/*.h \
                   $(REF_DIR)/*.cc $(REF_DIR)/*.h) sw/sbp_regs.h
HARNESS_CXX   := $(MODEL_DIR)/sbp_trace.cc $(MODEL_DIR)/sbp_port_model.cc $(HARNESS_DIR)/sbp_core.cc \
                 $(HARNESS_DIR)/sbp_bench.cc $(HARNESS_DIR)/sbp_tests.cc $(HARNESS_DIR)/sbp_tests_value.cc \
                 $(HARNESS_DIR)/sbp_race.cc $(HARNESS_DIR)/sbp_sim_main.cc \
                 $(wildcard $(REF_DIR)/*.cc)
HARNESS_RUN   := +verilator+rand+reset+2

# Random initial state seed, 7 unless a test names its own
HARNESS_STATE_SEED              := 7
HARNESS_STATE_SEED_top_random_2 := 12
HARNESS_STATE_SEED_top_random_3 := 13
HARNESS_STATE_SEED_top_random_4 := 14

HARNESS_TESTS := top_zero_bubble top_override top_redirects top_latency_full top_ras_calls top_ras_recursion top_history \
                 top_straddle top_reset top_value_stride top_value_dr7 top_value_tracker_full \
                 top_value_squash top_apb top_ignored top_predictors_off \
                 top_value_accuracy top_power_reads top_power_mispredict top_redirect_latency \
                 top_bimodal_bias top_ittage_dispatch top_new_branch top_ras_edges top_rvc_edge \
                 top_value_cross top_value_inflight top_value_cycle3 top_value_ring top_value_stride_cycle \
                 top_value_cycle_cross top_value_two_per_cycle top_gating_loop_exit top_gating_ubtb_overflow \
                 top_idle top_idle_forced top_sweep top_tage_useful top_random_1 top_random_2 top_random_3 top_random_4 \
                 top_redirect_race
HARNESS_TESTS += top_value_wide_swap top_value_wide_pair top_value_mark_burst top_value_pause
HARNESS_TESTS += top_value_pick
HARNESS_TESTS += top_value_rename_early
HARNESS_TESTS += top_value_index
HARNESS_TESTS += top_redirect_waiting
HARNESS_TESTS += top_ret_no_stack
HARNESS_TESTS += top_value_wide_age
HARNESS_TESTS += top_btb_sweep_hints
include dv/harness/value_tests.mk

# The tests that measure a stated target judge the design alone, so that a
# met target keeps failing CI on its own when it regresses. Three of them run
# again in lockstep with the reference model as their own test, named with a
# _ref suffix. A twin runs the whole workload of its target unless a limit is
# named here.
# top_power_reads_ref runs the first 40,000 instructions of each workload
# trace, because the target itself is judged by top_power_reads.
TARGET_TESTS := top_zero_bubble top_redirect_latency top_value_accuracy top_power_reads top_power_mispredict
REF_TWINS    := top_zero_bubble_ref top_redirect_latency_ref top_power_reads_ref
REF_TWIN_MAX_INSTS_top_power_reads := 40000

TESTS += harness_selftest $(HARNESS_TESTS) $(REF_TWINS)

# Build the simulator before the runner starts, so that no test's time limit
# counts its build
TEST_PREREQS += harness-sim

.PHONY: harness-sim test-harness_selftest $(addprefix test-,$(HARNESS_TESTS) $(REF_TWINS))

# Build the simulator once; parallel test runs wait on the lock
harness-sim:
	@mkdir -p $(HARNESS_BUILD)
	@flock $(HARNESS_BUILD)/.lock $(MAKE) --no-print-directory $(HARNESS_SIM)

# Give the sources and include paths relative to the object folder, so that a
# mutant's copy compiles the same command lines and ccache serves every file
# that its line leaves unchanged. The code that Verilator marks as run once
# at start-up is left unoptimized, to shorten the build.
$(HARNESS_SIM): $(HARNESS_SRCS) $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')
	@echo "harness: building $@"
	$(VERILATOR) --cc --exe --build $(TB_BUILD) -F $(FILELIST) --top-module $(TOP) \
	  --assert +define+SBP_ASSERT_ON $(COV_FLAGS) --x-initial unique --x-assign unique -Wno-fatal \
	  -Mdir $(HARNESS_BUILD)/obj -o Vsbp_top -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 \
	  -CFLAGS "-std=c++17 $(addprefix -I$(HARNESS_UP)/,$(MODEL_DIR) $(REF_DIR) $(HARNESS_DIR) sw)" $(HARNESS_CXX)

$(HARNESS_BUILD)/selftest: $(HARNESS_SRCS)
	@mkdir -p $(HARNESS_BUILD)
	g++ -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR) -I$(REF_DIR) -I$(HARNESS_DIR) -Isw \
	  $(wildcard $(MODEL_DIR)/*.cc $(REF_DIR)/*.cc) \
	  $(HARNESS_DIR)/sbp_core.cc $(HARNESS_DIR)/sbp_bench.cc $(HARNESS_DIR)/sbp_tests.cc $(HARNESS_DIR)/sbp_tests_value.cc \
	  $(HARNESS_DIR)/sbp_race.cc \
	  $(HARNESS_DIR)/sbp_selftest.cc -o $@

test-harness_selftest: $(HARNESS_BUILD)/selftest
	$(HARNESS_BUILD)/selftest

$(addprefix test-,$(HARNESS_TESTS)): test-%: harness-sim
	$(HARNESS_SIM) +test=$* +traces=$(TRACE_DIR) $(HARNESS_RUN) $(call cov_file,$*) \
	  +verilator+seed+$(or $(HARNESS_STATE_SEED_$*),$(HARNESS_STATE_SEED)) $(if $(filter $*,$(TARGET_TESTS)),+no_ref)

$(addprefix test-,$(REF_TWINS)): test-%_ref: harness-sim
	$(HARNESS_SIM) +test=$* +traces=$(TRACE_DIR) $(HARNESS_RUN) $(call cov_file,$*_ref) \
	  +verilator+seed+$(or $(HARNESS_STATE_SEED_$*),$(HARNESS_STATE_SEED)) \
	  $(addprefix +max_insts=,$(REF_TWIN_MAX_INSTS_$*))
