# Top-level testbench: captures, the test suite, and line and branch coverage
TB_DIR := dv/tb
TB_BUILD := $(BUILD)/tb
TB_CASES := $(TB_BUILD)/cases
TB_RTL_F ?= $(RTL_F)
TB_F ?= $(TB_DIR)/tb.f
TB_JOBS ?= $(JOBS)
TB_PLUSARGS ?=
TB_KNOWN := $(TB_DIR)/known_issues.txt
TB_TESTS ?= main_path tie_fcs skew_loss loss_both multi_trigger fcs_after_start \
	stale_leg four_pairs_limit reports kill_mid_burst backpressure line_rate \
	commit_decisive commit_random reset_traffic reset_after latency drain_commit apb_errors \
	status_irq table_updates commit_bad_frame drain_pending k_beta_change tie_fcs_early \
	long_frames abort_causes log_overflow log_reset log_disable mon_disabled mon_late mon_early mon_map mon_beat_start \
	hold_long reports_early replay_at_limit release_wait release_wait_filler \
	behind_bad_1 behind_bad_8 behind_bad_max \
	release_wait_trades_1 release_wait_trades_2 release_wait_trades_3 release_wait_trades_4 \
	report_edge replay_caught_up replay_slot_taken \
	basket_entry_exit basket_leg_c_reject basket_stale_c basket_same_inst basket_bad_frame basket_limits \
	basket_commit_pending basket_struct_commit basket_line_rate commit_random_baskets latency_mixed basket_kill \
	basket_reports_early basket_backlog build_queue_edge risk_queue_tokens cooldown_edge report_burst \
	commit_random_seed21 lookup_churn bad_end_ask_pair bad_end_ask_basket bad_end_ask_status apb_reset_hold \
	exit_limits wide_limits reject_early_start $(TB_WMID_TESTS) \
	reject_engine_busy reject_engine_apb
# Tests with weighted entries, whose weighted mids NumPy checks after the run
TB_WMID_TESTS ?= weighted_pair weighted_basket weighted_shared_leg weighted_change weighted_bad_frame \
	weighted_line_rate commit_random_weighted latency_weighted weighted_extremes \
	latency_skid_long
TB_WMID_CHECK := dv/model/wmid_check.py
TB_COV_BUILD := $(TB_BUILD)/cov
# The coverage build inlines every test into one coroutine, and the C++
# compiler's time and memory for that function grow faster than its size (a
# build of all tests did not finish in 25 minutes). So each group of tests
# (run_test's TB_SKIP_ blocks) has a build of its own, verilated first and
# compiled once the verilator process has exited. The coroutine files compile
# in two chains, each group's after the one before it in its chain, so that
# at most two such compiles run at once (each took 3.5 to 5.1 GB when
# measured). A new test goes into a group with few tests, and each list
# names the tests of its block. The chains start with the groups that hold
# the longest runs (commit_random_weighted, commit_random_baskets, then
# commit_random and its seed-21 copy), so that their runs do not end the
# build.
TB_COV_GROUPS := H F A G B C D E
TB_COV_CHAINS := H-A-B-D F-G-C-E
TB_COV_TESTS_A ?= main_path tie_fcs skew_loss loss_both multi_trigger fcs_after_start line_rate commit_random \
	behind_bad_1 behind_bad_8 commit_random_seed21
TB_COV_TESTS_B ?= drain_commit apb_errors status_irq table_updates commit_bad_frame drain_pending long_frames \
	log_overflow behind_bad_max report_edge wide_limits
TB_COV_TESTS_C ?= stale_leg four_pairs_limit reports kill_mid_burst backpressure commit_decisive reset_traffic \
	mon_late release_wait_trades_1 release_wait_trades_2 exit_limits
TB_COV_TESTS_D ?= reset_after latency hold_long reports_early k_beta_change tie_fcs_early abort_causes mon_early \
	release_wait_trades_3 release_wait_trades_4 reject_early_start reject_engine_busy
TB_COV_TESTS_E ?= log_reset log_disable mon_disabled mon_map mon_beat_start replay_at_limit release_wait \
	release_wait_filler replay_caught_up replay_slot_taken lookup_churn reject_engine_apb
TB_COV_TESTS_F ?= basket_entry_exit basket_leg_c_reject basket_stale_c basket_same_inst basket_bad_frame \
	basket_limits commit_random_baskets cooldown_edge report_burst bad_end_ask_pair bad_end_ask_basket
TB_COV_TESTS_G ?= basket_commit_pending basket_struct_commit basket_line_rate latency_mixed basket_kill \
	basket_reports_early basket_backlog build_queue_edge risk_queue_tokens bad_end_ask_status apb_reset_hold
TB_COV_TESTS_H ?= $(TB_WMID_TESTS)
TB_COV_ALL = $(foreach group,$(TB_COV_GROUPS),$(TB_COV_TESTS_$(group)))
# Group of test $(1)
tb_cov_group = $(firstword $(foreach group,$(TB_COV_GROUPS),$(if $(filter $(1),$(TB_COV_TESTS_$(group))),$(group))))
TB_COV_FLAGS := --cc --exe --main --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique dv/tb/cov.vlt
# The RTL and the testbench classes compile at -O1, which runs a test two
# to three times faster (commit_random_baskets 1.8 times) for about 80 s more
# compile a group. The coroutine file stays at -O0, where its compile takes
# 1.8 to 3.2 minutes, because at -O1 it had run past four minutes unfinished.
# It reads the precompiled header's source, as the header was compiled at -O1.
TB_COV_CFLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TB_COV_MAIN_CFLAGS := OPT_FAST=-O0 VK_PCH_I_FAST="-include Vtb_top__pch.h"
TB_COV_MIN ?= 90

# commit_random under the simulator's seed 21, whose stream fills the report
# pipe's queue to risk behind 24 reports in a row and ends a pair's group
# a few cycles before its exit signal. The seed holds even when SIM_SEED is
# given on the command line. Verilator's stream differs from the
# simulator's, so its coverage run only adds another stream.
tb-run-commit_random_seed21: override SIM_SEED = 21
TB_COV_SEED ?= 1
tb-cov-run-commit_random_seed21: override TB_COV_SEED = 21

# Tests that run longest, started first so that they do not finish last
TB_LONG ?= commit_random commit_random_seed21 commit_random_baskets commit_random_weighted log_overflow main_path line_rate \
	basket_line_rate weighted_line_rate latency_mixed
TB_ORDER = $(filter $(TB_TESTS),$(TB_LONG)) $(filter-out $(TB_LONG),$(TB_TESTS))

TOP_TESTS += test-top

TB_COV_STEPS := verilate pch objs main build runs
.PHONY: test-top cov-top tb-cases tb-cov-groups tb-cov-clean \
	$(foreach step,$(TB_COV_STEPS),$(addprefix tb-cov-$(step)-,$(TB_COV_GROUPS)))

# The captures do not depend on the RTL, so they are made once a build folder
tb-cases: $(TB_CASES)/done

$(TB_CASES)/done: $(wildcard dv/tests/cases/*.py dv/tests/cases/*/*.py)
	@rm -rf $(TB_CASES)
	@mkdir -p $(TB_CASES)
	$(PYTHON) dv/tests/cases/top_cases.py --out $(TB_CASES)
	@touch $@

# The weighted mids of run folder $(1), test $(2), against their bound. A
# test with weighted entries fails when the check fails or cannot run; its
# error line goes to the log and its status to rc.
define tb_wmid_check
if [ -n "$(filter $(2),$(TB_WMID_TESTS))" ]; then \
  $(PYTHON) $(TB_WMID_CHECK) $(1)/wmid.txt > $(1)/wmid.log 2>&1; \
  status=$$?; cat $(1)/wmid.log >> $(1)/sim.log; \
  if [ $$status -ne 0 ]; then \
    echo "ERROR weighted mid check of $(2) failed with status $$status" >> $(1)/sim.log; echo 1 > $(1)/rc; \
  fi; \
fi
endef

# One test: its log says PASSED or FAILED, and the simulator's exit stays in
# rc. The testbench writes every weighted update's mid to wmid.txt.
tb-run-%: tb-cases
	@mkdir -p $(TB_BUILD)/$*
	@rm -f $(TB_BUILD)/$*/rc $(TB_BUILD)/$*/wmid.txt
	@$(SIM) -f $(TB_RTL_F) -F $(TB_F) --top tb_top $(SIM_FLAGS) \
	  $(SIM_RANDOM_MODULE_FLAG) ut_t2t_top +TEST=$* +CASES=$(abspath $(TB_CASES)) \
	  +WMID_FILE=$(abspath $(TB_BUILD)/$*/wmid.txt) $(TB_PLUSARGS) \
	  > $(TB_BUILD)/$*/sim.log 2>&1; echo $$? > $(TB_BUILD)/$*/rc
	@$(call tb_wmid_check,$(TB_BUILD)/$*,$*)

# Verdicts of the runs of tests $(2), each in folder $(1)/TEST with its log
# (sim.log) and exit status (rc), and the count in $(BUILD)/totals/$(3).txt.
# A test passes when its run exited with 0 and its log says PASSED. A
# failing test listed in the known issues does not fail the suite when it
# ran to its end and every error line matches the listed pattern; an
# unlisted failure does. The shell variable unknown counts those, and the
# listed failures are counted apart, in $(BUILD)/totals/$(3).known.
define tb_verdicts
passed=0; known=0; unknown=0; \
for t in $(2); do \
  log=$(1)/$$t/sim.log; rc=$$(cat $(1)/$$t/rc 2>/dev/null || echo 1); \
  if [ "$$rc" = 0 ] && grep -q "^TEST $$t PASSED" $$log; then \
    passed=$$((passed + 1)); echo "PASS  $$t"; \
  else \
    pattern=$$(awk -F ' [|] ' -v t=$$t '$$1 == t { print $$2 }' $(TB_KNOWN)); \
    reason=$$(awk -F ' [|] ' -v t=$$t '$$1 == t { print $$3 }' $(TB_KNOWN)); \
    other=$$(grep -E "$(TB_ERROR_LINE)" $$log 2>/dev/null | grep -Ev "$${pattern:-^$$}" | head -n 5); \
    if [ -n "$$pattern" ] && grep -q "^TEST $$t " $$log && [ -z "$$other" ]; then \
      known=$$((known + 1)); echo "FAIL  $$t (known: $$reason)"; \
    else \
      unknown=$$((unknown + 1)); echo "FAIL  $$t (not a known issue)"; \
      { [ -n "$$other" ] && echo "$$other" || tail -n 5 $$log 2>/dev/null; } | cut -c1-300 | sed 's/^/      /'; \
    fi; \
  fi; \
done; \
mkdir -p $(BUILD)/totals; echo "$$known" > $(BUILD)/totals/$(3).known; \
if [ $$known -gt 0 ]; then echo "known issues failing as listed: $$known"; fi; \
echo "$$passed passed, $$unknown failed" | tee $(BUILD)/totals/$(3).txt
endef

# Error lines of either simulator: the simulator's own, and Verilator's
TB_ERROR_LINE := ERROR|%Error

# The whole suite, each test a job of the caller's make -j pool (TB_JOBS
# at a time otherwise), longest first. A design assertion fails a test whose
# own checks passed, so such a test counts as failing too.
test-top: tb-cases
	@$(MAKE) --no-print-directory -Otarget $(call pool,$(TB_JOBS)) \
	  $(addprefix tb-run-,$(TB_ORDER))
	@$(call tb_verdicts,$(TB_BUILD),$(TB_TESTS),test-top); \
	echo "Latency in cycles from the decisive byte to the group's first beat, i_ord_ready high (target 20 for first):"; \
	echo "  first = first group of a message, extra = later groups of the same message,"; \
	echo "  replay = orders from a standby copy, replayed after the first copy failed or behind a replay"; \
	for kind in first extra replay; do \
	  for t in $(TB_TESTS); do cat $(TB_BUILD)/$$t/sim.log; done | awk -v k=$$kind '$$1 == "LATENCY" && $$2 == k { print $$3 }' | sort -n > $(TB_BUILD)/latency_$$kind.txt; \
	  n=$$(wc -l < $(TB_BUILD)/latency_$$kind.txt); \
	  if [ $$n -gt 0 ]; then \
	    echo "  $$kind: $$n samples, max $$(tail -n 1 $(TB_BUILD)/latency_$$kind.txt), median $$(sed -n "$$(( (n + 1) / 2 ))p" $(TB_BUILD)/latency_$$kind.txt)"; \
	  else echo "  $$kind: no samples"; fi; \
	done; \
	echo "  by entry, first groups of a message right behind one whose groups took more than eight beats (behind_long),"; \
	echo "  and first groups whose decisive field the log shows held in the arbiter's skid after a commit (skid):"; \
	for kind in first extra; do \
	  for entry in pair basket behind_long skid weighted_pair weighted_basket; do \
	    for t in $(TB_TESTS); do cat $(TB_BUILD)/$$t/sim.log; done | \
	      awk -v k=$$kind -v e=$$entry '$$1 == "LATENCY" && $$2 == k && \
	        (e ~ /^weighted_/ ? ($$4 == substr(e, 10) && $$NF == "weighted") : ($$4 == e || $$5 == e || $$6 == e)) { print $$3 }' | \
	      sort -n > $(TB_BUILD)/latency_$${kind}_$$entry.txt; \
	    n=$$(wc -l < $(TB_BUILD)/latency_$${kind}_$$entry.txt); \
	    if [ $$n -gt 0 ]; then \
	      echo "  $$kind $$entry: $$n samples, max $$(tail -n 1 $(TB_BUILD)/latency_$${kind}_$$entry.txt), median $$(sed -n "$$(( (n + 1) / 2 ))p" $(TB_BUILD)/latency_$${kind}_$$entry.txt)"; \
	    fi; \
	  done; \
	done; \
	test $$unknown -eq 0

# One coverage run, with its own data file, log and exit status, from the
# build of its group. Verilator reports $error and failed assertions as
# %Error lines and still exits with 0 after $finish, so such a line sets the
# status to 1, as the simulator's own exit would be.
TB_COV_RUNS := $(TB_COV_BUILD)/runs
tb-cov-run-%:
	@rm -rf $(TB_COV_RUNS)/$* && mkdir -p $(TB_COV_RUNS)/$*
	@$(TB_COV_BUILD)/obj_$(call tb_cov_group,$*)/tb_top +TEST=$* \
	  +CASES=$(abspath $(TB_CASES)) +verilator+seed+$(TB_COV_SEED) +verilator+rand+reset+2 +verilator+error+limit+1000000 \
	  +verilator+coverage+file+$(TB_COV_RUNS)/$*/coverage.dat +WMID_FILE=$(abspath $(TB_COV_RUNS)/$*/wmid.txt) \
	  > $(TB_COV_RUNS)/$*/sim.log 2>&1; \
	rc=$$?; grep -q "%Error" $(TB_COV_RUNS)/$*/sim.log && rc=1; echo $$rc > $(TB_COV_RUNS)/$*/rc; \
	$(call tb_wmid_check,$(TB_COV_RUNS)/$*,$*); \
	grep -h "^TEST " $(TB_COV_RUNS)/$*/sim.log || echo "TEST $* did not finish"

tb-cov-groups:
	@test "$(sort $(TB_TESTS))" = "$(sort $(TB_COV_ALL))" || \
	  { echo "the coverage groups do not list exactly the tests of TB_TESTS"; exit 1; }
	@test $(words $(TB_COV_ALL)) -eq $(words $(sort $(TB_COV_ALL))) || \
	  { echo "a test is in more than one coverage group"; exit 1; }
	@test "$(sort $(subst -, ,$(TB_COV_CHAINS)))" = "$(sort $(TB_COV_GROUPS))" && \
	  test $(words $(subst -, ,$(TB_COV_CHAINS))) -eq $(words $(TB_COV_GROUPS)) || \
	  { echo "the coroutine chains do not name every coverage group once"; exit 1; }

tb-cov-clean:
	@rm -rf $(TB_COV_RUNS)
	@mkdir -p $(TB_COV_RUNS)

# The C++ of one group, with the other groups' tests left out
$(addprefix tb-cov-verilate-,$(TB_COV_GROUPS)): tb-cov-verilate-%: tb-cov-groups
	@rm -rf $(TB_COV_BUILD)/obj_$* && mkdir -p $(TB_COV_BUILD)
	verilator $(TB_COV_FLAGS) $(addprefix +define+TB_SKIP_,$(filter-out $*,$(TB_COV_GROUPS))) --top-module tb_top \
	  -Mdir $(TB_COV_BUILD)/obj_$* -f $(TB_RTL_F) -F $(TB_F) -o tb_top > $(TB_COV_BUILD)/build_$*.log 2>&1 || \
	  { tail -n 30 $(TB_COV_BUILD)/build_$*.log; exit 1; }

# The compile of one group, in four steps so that two sub-makes never build
# the same file in one folder: the precompiled header, then side by side the
# coroutine file (the largest) and every other file, then the link. The
# other files take their jobs from the caller's pool, or TB_JOBS at a time
# without one.
TB_COV_MAKE = $(MAKE) -C $(TB_COV_BUILD)/obj_$* -f Vtb_top.mk $(TB_COV_CFLAGS)
TB_COV_MAIN = $$(basename $$(ls -S $(TB_COV_BUILD)/obj_$*/*.cpp | head -n 1) .cpp).o
TB_COV_LOG = >> $(TB_COV_BUILD)/build_$*.log 2>&1 || { tail -n 30 $(TB_COV_BUILD)/build_$*.log; exit 1; }

$(addprefix tb-cov-pch-,$(TB_COV_GROUPS)): tb-cov-pch-%: tb-cov-verilate-%
	+$(TB_COV_MAKE) Vtb_top__pch.h.fast.gch Vtb_top__pch.h.slow.gch $(TB_COV_LOG)

$(addprefix tb-cov-objs-,$(TB_COV_GROUPS)): tb-cov-objs-%: tb-cov-pch-%
	+main=$(TB_COV_MAIN); $(TB_COV_MAKE) $(call pool,$(TB_JOBS)) DEPS= \
	  $$(cd $(TB_COV_BUILD)/obj_$* && ls *.cpp | sed 's/\.cpp$$/.o/' | grep -vxF $$main) $(TB_COV_LOG)

# The coroutine file. Each group's waits for the one before it in its chain,
# to keep at most two of these, the largest processes of the build, at once.
$(addprefix tb-cov-main-,$(TB_COV_GROUPS)): tb-cov-main-%: tb-cov-pch-%
	+$(TB_COV_MAKE) $(TB_COV_MAIN_CFLAGS) DEPS= $(TB_COV_MAIN) $(TB_COV_LOG)

tb_cov_chain = $(if $(word 2,$(1)),$(eval tb-cov-main-$(word 2,$(1)): tb-cov-main-$(word 1,$(1)))$(call \
  tb_cov_chain,$(wordlist 2,$(words $(1)),$(1))))
$(foreach chain,$(TB_COV_CHAINS),$(call tb_cov_chain,$(subst -, ,$(chain))))

$(addprefix tb-cov-build-,$(TB_COV_GROUPS)): tb-cov-build-%: tb-cov-main-% tb-cov-objs-%
	+$(TB_COV_MAKE) $(call pool,$(TB_JOBS)) default $(TB_COV_LOG)

# The runs of one group, longest first, as soon as its build is ready
$(addprefix tb-cov-runs-,$(TB_COV_GROUPS)): tb-cov-runs-%: tb-cov-build-% tb-cov-clean tb-cases
	@$(MAKE) --no-print-directory -Otarget $(call pool,$(TB_JOBS)) \
	  $(addprefix tb-cov-run-,$(filter $(TB_COV_TESTS_$*),$(TB_ORDER)))

# Line and branch coverage of the RTL under Verilator, over the same suite.
# Every coverage run is a test and gets the verdict of test-top, and the
# merged figure must meet TB_COV_MIN.
cov-top: $(addprefix tb-cov-runs-,$(TB_COV_GROUPS))
	@$(call tb_verdicts,$(TB_COV_RUNS),$(TB_COV_ALL),cov-top); \
	verilator_coverage --write-info $(TB_COV_BUILD)/coverage.info $(TB_COV_RUNS)/*/coverage.dat || exit 1; \
	awk -v min=$(TB_COV_MIN) ' \
	  /^SF:/ { rtl = ($$0 ~ /^SF:(.*\/)?rtl\//) } \
	  rtl && /^DA:/ { split(substr($$0, 4), f, ","); lines++; if (f[2] > 0) lines_hit++ } \
	  rtl && /^BRDA:/ { split(substr($$0, 6), f, ","); branches++; if (f[4] != "-" && f[4] > 0) branches_hit++ } \
	  END { \
	    if (lines == 0) { print "no RTL coverage recorded"; exit 1 } \
	    lp = 100 * lines_hit / lines; bp = branches ? 100 * branches_hit / branches : 0; \
	    printf "RTL line coverage %.1f%% (%d of %d), branch coverage %.1f%% (%d of %d), target %d%%\n", \
	      lp, lines_hit, lines, bp, branches_hit, branches, min; \
	    exit (lp < min || bp < min) }' $(TB_COV_BUILD)/coverage.info || exit 1; \
	test $$unknown -eq 0
