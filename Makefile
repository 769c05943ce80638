SHELL     := /bin/bash
TOP       ?= lst_top
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
SBY       ?= sby
VJOBS     ?= 2
RUNJOBS   ?= 4
SIM_SLOTS ?= $(shell nproc)
SEED      ?= 1
# Wall-clock guard of one bench run; hangs are caught by the bench's own
# cycle watchdog. The minimal build's 2,000-event samples with coverage and
# the cycle-class probes ran past 600 s on 8 busy cores.
TIMEOUT   ?= 1200

# Each CI target records its verdict and its finishing time, counted from the
# start of this make, for the summary target
MAKE_START := $(shell date +%s)
record = mkdir -p $(BUILD)/status; \
  if [ $(2) -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
  echo "$$verdict $$(( $$(date +%s) - $(MAKE_START) ))" > $(BUILD)/status/$(1)

RTL_F := rtl/lst.f
VLT   := rtl/lint.vlt

# Builds checked by lint and elab, each with its configuration in lst_pkg.
# The default build is lst_top as it stands, the others are passed as CFG.
BUILDS       := default minimal no_fit no_rz no_dedup
CFG_default  := CFG_DEFAULT
CFG_minimal  := CFG_MINIMAL
CFG_no_fit   := CFG_NO_FIT
CFG_no_rz    := CFG_NO_RZ
CFG_no_dedup := CFG_NO_DEDUP
OTHER_BUILDS := $(filter-out default,$(BUILDS))

# Every folder with a files.f is one testbench, top module tb_<name>. The
# top-level testbench in dv/tb is named top, and that of another build in
# dv/tb/<build> top_<build>.
UNIT_TESTS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))
TOP_TESTS  := $(if $(wildcard dv/tb/files.f),top) \
  $(foreach b,$(OTHER_BUILDS),$(if $(wildcard dv/tb/$b/files.f),top_$b))
TESTS      := $(TOP_TESTS) $(UNIT_TESTS)

# With make -j the order of the prerequisites is the order in which the
# builds start, so the longest start first. Two top-level testbenches spend
# the most time in case generation and runs, and the engine, store and
# project_way benches have the largest models to compile.
TESTS_FIRST := top_minimal top engine store project_way
TEST_START  := $(foreach t,$(TESTS_FIRST),$(filter $t,$(TESTS))) $(filter-out $(TESTS_FIRST),$(TESTS))
test_dir    = $(if $(filter top,$1),dv/tb,$(if $(filter $(TOP_TESTS),$1),dv/tb/$(1:top_%=%),dv/unit/$1))

SBY_FILES  := $(wildcard dv/formal/*/*.sby)

# Every Verilator build compiles through ccache when it is installed, with
# the cache in the build folder. The test builds then share the compiled
# run-time library, and each mutant takes the files that its fault leaves
# unchanged from its baseline.
CCACHE    ?= $(shell command -v ccache)
objcache   = $(if $(CCACHE),OBJCACHE=$(CCACHE) CCACHE_DIR=$(abspath $(BUILD))/ccache)

# The model's fast-path C++ is compiled at -Og instead of Verilator's -Os,
# one file per generated .cpp. On the engine bench -Og halved the compiler
# time with runs no slower, and on the top-level bench it took a quarter of
# the time at a tenth more run time. Grouping the files into one per
# compiler job, Verilator's default with -j, cost the top-level bench more
# than twice the CPU, most of it in system time. The run-time library keeps
# -Os.
#
# The default build's top-level bench spends far more CPU in its runs than
# in its build, so its fast-path C++ is compiled at -O1. That cost about 30 s
# more compiler time, cut the run time by 18 to 31% and left the logs and
# coverage data unchanged. The other benches keep -Og: on the engine bench
# -O1 cost four times the CPU that it saved in the runs, and on the minimal
# build's bench about as much as it saved.
CXX_OPT      ?= -Og
CXX_OPT_RUNS ?= -O1
RUN_BOUND    ?= top
cxx_opt       = $(if $(filter $(RUN_BOUND),$1),$(CXX_OPT_RUNS),$(CXX_OPT))

.PHONY: all lint elab test formal formal-first mutants summary pass-line clean FORCE

all: lint elab test

# LINT
lint: $(addprefix lint-,$(BUILDS))
	@$(call record,lint,0)

lint-default: FORCE
	$(VERILATOR) --lint-only -Wall --assert $(VLT) -F $(RTL_F) --top-module $(TOP)
	$(SLANG) -q -Werror -F $(RTL_F) --top $(TOP)

# Verilator takes no struct on -G, so the other builds go through a wrapper
lint-%: FORCE
	$(VERILATOR) --lint-only -Wall --assert $(VLT) -F $(RTL_F) rtl/lst_lint_minimal.sv \
	  +define+LST_TOP=$(TOP) +define+LST_CFG=lst_pkg::$(CFG_$*) --top-module lst_lint_minimal
	$(SLANG) -q -Werror -F $(RTL_F) --top $(TOP) -G CFG=lst_pkg::$(CFG_$*)

# ELAB
# Every latch is unintended here. check -assert fails on combinational loops
# and multiple drivers. read_slang drives an undriven net with x through a
# buffer, which check takes for a driver, so such buffers are made visible
# and their nets listed in the log. A build takes about 80 s and 1.4 GB.
ELAB_SCRIPT = read_slang -DSYNTHESIS -F $(RTL_F) --top $(TOP) -G CFG=lst_pkg::$(CFG_$1); \
  hierarchy -check -top $(TOP); \
  proc; \
  flatten; \
  check -assert -nolatches; \
  setundef -anyseq t:$$buf; \
  select -list t:$$anyseq %co:+[Y] %co:+[A] %co:+[Y] w:$$auto$$* %d w:* %i; \
  select -assert-none t:$$anyseq

elab: $(addprefix elab-,$(BUILDS))
	@$(call record,elab,0)

elab-%: FORCE
	@mkdir -p $(BUILD)/elab/$*
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*/yosys.log -p '$(call ELAB_SCRIPT,$*)' \
	  || { echo "elab: $(TOP) $* failed, see $(BUILD)/elab/$*/yosys.log"; $(call record,elab,1); exit 1; }
	@echo "elab: $(TOP) $* clean"

# TEST
# Each run of a testbench passes only if it exits 0 and closes with a
# line of at least one pass and no failure. A runs file in the folder
# lists one run per line as a name and its plusargs; an executable prep
# file is called with the build folder as its argument while the model
# builds, because the top-level cases take minutes to generate. Runs start
# in the build folder, up to RUNJOBS at a time, and get the repository root
# as +root. With coverage among the goals the same builds and runs also
# collect coverage (see dv/cover/coverage.mk). The runs start in order
# of the size of the case folder that prep made for them (+dir, or the run's
# name), largest first, so that the longest runs do not form the tail; the
# results keep the order of the runs file.
#
# Every run also holds one of SIM_SLOTS lock files in the build folder
# while it simulates, so the runs of all testbenches together never
# outnumber the cores, however many testbenches make runs at once. Eight
# jobs of four runs each on eight cores brought the 2,000-event samples and
# the longest proofs close to their wall-clock limits. The wall-clock limit
# counts from the start of the simulation, not from the wait for a slot.
test_results = $(addprefix $(BUILD)/test/,$(addsuffix /results,$1))
TEST_RESULTS = $(call test_results,$(TESTS))

# With TEST_ONLY set, a testbench makes only the runs named there, each by its
# testbench (all runs) or as testbench/run
TEST_ONLY ?=

# Last line of a passing run, also read by dv/tests/regress and dv/mutants/row.sh
PASS_LINE := ^([A-Za-z]+: )?[1-9][0-9]* passed, 0 failed$$

# Build of testbench $1 into the folder $2, shared by the test rule, bench-%
# and the mutant rows, which add VERILATOR_FLAGS
VERILATOR_FLAGS ?=
bench_build = $(objcache) $(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
  $(cov_build) $(VERILATOR_FLAGS) -j $(VJOBS) -Mdir $2/obj -o sim -F $(call test_dir,$1)/files.f $(call cov_binds,$1) \
  --top-module tb_$1 --output-groups 0 -MAKEFLAGS OPT_FAST=$(call cxx_opt,$1) > $2/build.log 2>&1

# Runs whose budget and target figures the summary prints
FIGURE_RUNS := top/sample_2000 top/sample_2000_spread top_minimal/sample_2000 top_minimal/sample_2000_spread

test: $(call test_results,$(TEST_START))
	@pass=0; fail=0; known=0; \
	for r in $(TEST_RESULTS); do \
	  while read -r verdict name log; do \
	    reason=$$(awk -v n="$$name" '$$1 == n { $$1 = ""; sub(/^ /, ""); print; exit }' \
	      dv/known_issues.txt 2>/dev/null); \
	    if [ "$$verdict" = PASS ]; then \
	      pass=$$((pass + 1)); echo "PASS  $$name"; \
	    elif [ -n "$$reason" ]; then \
	      fail=$$((fail + 1)); known=$$((known + 1)); echo "FAIL  $$name (known issue: $$reason) $$log"; \
	    else \
	      fail=$$((fail + 1)); echo "FAIL  $$name $$log"; \
	    fi; \
	  done < $$r; \
	done; \
	for run in $(FIGURE_RUNS); do \
	  log=$(BUILD)/test/$$run.log; [ -f $$log ] || continue; \
	  grep -E '^(PERF |efficiency |tracks [0-9]|fits within|events cut)' $$log \
	    | sed "s|^|$$run: |"; \
	done; \
	for r in $(TEST_RESULTS); do cat $$(dirname $$r)/cpu 2>/dev/null; done; \
	[ $$known -eq 0 ] || echo "$$known failed as known issues, each listed in dv/known_issues.txt"; \
	echo "$$pass passed, $$((fail - known)) failed"; \
	[ $$fail -eq $$known ] && [ $$((pass + fail)) -gt 0 ]; status=$$?; \
	$(call record,test,$$status); exit $$status

$(BUILD)/test/%/results: FORCE
	@mkdir -p $(BUILD)/test/$*
	@out=$(BUILD)/test/$*; dir=$(call test_dir,$*); : > $$out/results; \
	rm -rf $$out/dat $$out/build.failed; mkdir -p $$out/dat; \
	if [ -f $$dir/runs ]; then grep -Ev '^\s*(#|$$)' $$dir/runs > $$out/runs; \
	else echo "$*" > $$out/runs; fi; \
	if [ -n "$(TEST_ONLY)" ]; then \
	  awk -v only=" $(TEST_ONLY) " 'index(only, " $* ") || index(only, " $*/" $$1 " ")' $$out/runs > $$out/order; \
	  mv $$out/order $$out/runs; \
	fi; \
	ok=1; prep=; TIMEFORMAT='%U %S'; \
	if [ -x $$dir/prep ]; then \
	  { time PYTHONDONTWRITEBYTECODE=1 $$dir/prep $$out > $$out/prep.log 2>&1; } 2> $$out/prep.cpu & prep=$$!; \
	fi; \
	{ time $(call bench_build,$*,$$out); } 2> $$out/build.cpu || { ok=0; touch $$out/build.failed; \
	  echo "$*: build failed, see $$out/build.log"; }; \
	if [ -n "$$prep" ] && ! wait $$prep; then ok=0; echo "$*: prep failed, see $$out/prep.log"; fi; \
	while read -r run args; do \
	  folder=$$run; for arg in $$args; do case $$arg in +dir=*) folder=$${arg#+dir=};; esac; done; \
	  size=$$(du -sk $$out/$$folder 2>/dev/null | cut -f1); \
	  echo "$${size:-0} $$run $$args"; \
	done < $$out/runs | sort -s -k1,1nr | cut -d' ' -f2- > $$out/order; \
	running=0; \
	while read -r run args; do \
	  name=$*; [ "$$run" = "$*" ] || name=$*/$$run; \
	  ( if [ $$ok = 1 ] && { time (cd $$out && $(CURDIR)/dv/tests/sim_slot $(abspath $(BUILD))/slots $(SIM_SLOTS) \
	        timeout $(TIMEOUT) obj/sim +verilator+rand+reset+2 \
	        +verilator+seed+$(SEED) $(call cov_run,$$run) +root=$(CURDIR) $$args > $$run.log 2>&1); } 2> $$out/$$run.cpu \
	      && grep -Eq '$(PASS_LINE)' $$out/$$run.log; then \
	      echo "PASS $$name" > $$out/$$run.result; \
	    else \
	      echo "FAIL $$name $$out/$$run.log" > $$out/$$run.result; \
	    fi ) & \
	  running=$$((running + 1)); \
	  if [ $$running -ge $(RUNJOBS) ]; then wait -n; running=$$((running - 1)); fi; \
	done < $$out/order; \
	wait; \
	while read -r run args; do cat $$out/$$run.result >> $$out/results; done < $$out/runs; \
	cpu() { cat "$$@" 2>/dev/null | awk '{ s += $$1 + $$2 } END { printf "%.0f", s }'; }; \
	runs=$$(while read -r run args; do cat $$out/$$run.cpu 2>/dev/null; done < $$out/runs | cpu); \
	echo "$*: CPU $$(cpu $$out/build.cpu) s build, $$(cpu $$out/prep.cpu) s prep, $$runs s in $$(wc -l < $$out/runs) runs" \
	  > $$out/cpu

# A testbench built alone, into BENCH_OUT/<name>, for runs outside make test
BENCH_OUT ?= $(BUILD)/bench

bench-%: FORCE
	@mkdir -p $(BENCH_OUT)/$*
	@$(call bench_build,$*,$(BENCH_OUT)/$*) || { echo "$*: build failed, see $(BENCH_OUT)/$*/build.log"; exit 1; }

pass-line:
	@echo '$(PASS_LINE)'

# COVERAGE
include dv/cover/coverage.mk

# FORMAL
# Every task of a .sby file runs as a make job of its own, so that the
# FORMAL_TIMEOUT limit covers that task's run alone and never the wait for a
# job slot. sby runs in the folder of its .sby file, so [files] paths are
# relative to it, and exits non-zero on a failed, undecided or errored task.
# A task that has not finished after FORMAL_TIMEOUT seconds is stopped and
# fails. Each task reports its engine and its bound, read from the
# configuration that sby writes into the task folder. Each task gets its own
# folder by -d, so that it keeps its own status database: tasks of one file
# that start together on a shared one have failed with a sqlite I/O error.
FORMAL_TIMEOUT ?= 1800

sby_tasks = $(shell awk '/^\[tasks\]/ { p = 1; next } /^\[/ { p = 0 } \
  p && NF && $$1 !~ /^\#/ { sub(/:$$/, "", $$1); print $$1 }' $1)
ALL_PROOF_RUNS := $(foreach f,$(SBY_FILES),$(foreach t,$(or $(call sby_tasks,$f),-), \
  $(patsubst dv/formal/%.sby,%,$f)@$t))

# The real-lane way tasks are the longest, 3 to 5 minutes each alone and up
# to about 25 minutes beside the rest of CI, so they start first and the
# short tasks fill the tail. CI names
# formal-first ahead of its other goals to start them before the tests.
FORMAL_FIRST := ways/lanes@%
PROOF_RUNS   := $(filter $(FORMAL_FIRST),$(ALL_PROOF_RUNS)) \
  $(filter-out $(FORMAL_FIRST),$(ALL_PROOF_RUNS))
proof_results = $(addprefix $(BUILD)/formal/,$(addsuffix .result,$1))

formal-first: $(call proof_results,$(filter $(FORMAL_FIRST),$(ALL_PROOF_RUNS)))

formal: $(call proof_results,$(PROOF_RUNS))
	@pass=0; fail=0; \
	for r in $^; do \
	  while read -r verdict name detail; do \
	    printf '%-5s %-36s %s\n' "$$verdict" "$$name" "$$detail"; \
	    if [ "$$verdict" = PASS ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	  done < $$r; \
	  [ -s $$r ] || { echo "FAIL  $$r is empty"; fail=$$((fail + 1)); }; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]; status=$$?; \
	$(call record,formal,$$status); exit $$status

FORMAL_TASK = awk ' \
  /^\[/ { section = $$1; next } \
  section == "[options]" && $$1 == "mode" { mode = $$2 } \
  section == "[options]" && $$1 == "depth" { depth = $$2 } \
  section == "[engines]" && NF { engines = engines (engines ? "; " : "") $$0 } \
  END { \
    if (depth == "") depth = 20; \
    if (mode == "prove" && engines ~ /^smtbmc/) bound = "unbounded (k-induction, depth " depth ")"; \
    else if (mode == "prove") bound = "unbounded"; \
    else if (mode == "bmc") bound = "bounded, depth " depth; \
    else bound = mode ", depth " depth; \
    print engines ", " bound \
  }'

# The stem is <folder>/<file>@<task>, with the task - for a file without tasks
$(BUILD)/formal/%.result: FORCE
	@mkdir -p $(dir $@)
	@proof=$(firstword $(subst @, ,$*)); task=$(lastword $(subst @, ,$*)); \
	[ "$$task" = - ] && task=; \
	prefix=$(abspath $(BUILD))/formal/$$proof; dir=$$prefix$${task:+_$$task}; \
	name=$$proof$${task:+:$$task}; log=$(BUILD)/formal/$*.log; \
	rm -rf $$dir; start=$$(date +%s); \
	(cd dv/formal/$$(dirname $$proof) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f \
	  -d $$dir $$(basename $$proof).sby $$task) > $$log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	verdict=$$(awk '{ print $$1; exit }' $$dir/status 2>/dev/null); \
	[ $$status -eq 124 ] && verdict="TIMEOUT after $(FORMAL_TIMEOUT) s"; \
	if [ -f $$dir/config.sby ]; then detail=$$($(FORMAL_TASK) $$dir/config.sby); else detail="no task folder"; fi; \
	if [ $$status -eq 0 ] && [ "$$verdict" = PASS ]; then \
	  echo "PASS $$name $$detail, $$seconds s" > $@; \
	else \
	  echo "FAIL $$name $$detail, $$seconds s, $${verdict:-no status}, sby exit $$status, see $$log" > $@; \
	fi

# MUTANTS
# Each row of the mutant tables is applied to its own copy of the repository
# and run against the test it names, once that test has passed unchanged.
# The baseline is make test itself: a row waits for the results of its
# testbench and needs a pass on every run it makes. Rows build by the bench
# rule of their copy with the flags of the test build, so they take all but
# the files their fault changes from the test build's entries in the compiler
# cache. Without test or coverage among the goals, the testbenches make only
# the runs that the rows name. MUTANTS picks rows by id or unit. Rows run at
# a lower priority, because in CI their builds otherwise hold back the
# minimal build's 2,000-event samples past the wall-clock limit of a run.
MUTANTS      ?=
MUTANT_NICE  ?= 10
EQY_JOBS     ?= 4
EQY_TIMEOUT  ?= 1200
MUTANT_DIR    = $(BUILD)/mutants
row_test      = $(lastword $(subst :, ,$1))
row_verdict   = $(MUTANT_DIR)/$(firstword $(subst :, ,$1)).verdict

ifneq ($(filter mutants,$(MAKECMDGOALS)),)
MUTANT_ROWS := $(shell dv/mutants/rows.sh list $(MUTANTS))
$(foreach r,$(MUTANT_ROWS),$(eval $(call row_verdict,$r): $(call test_results,$(firstword $(subst /, ,$(call row_test,$r))))))
ifeq ($(filter test coverage,$(MAKECMDGOALS)),)
TEST_ONLY := $(sort $(foreach r,$(MUTANT_ROWS),$(call row_test,$r)))
endif
endif

mutants: $(foreach r,$(MUTANT_ROWS),$(call row_verdict,$r))
	@MUTANT_DIR=$(MUTANT_DIR) MUTANT_START=$(MAKE_START) dv/mutants/rows.sh tally $(MUTANTS); status=$$?; \
	$(call record,mutants,$$status); exit $$status

$(MUTANT_DIR)/%.verdict: FORCE
	@export MUTANT_DIR=$(MUTANT_DIR) BUILD=$(abspath $(BUILD)) COVER=$(COVER) VJOBS=$(VJOBS) \
	  CXX_OPT=$(CXX_OPT) CXX_OPT_RUNS=$(CXX_OPT_RUNS) RUN_BOUND='$(RUN_BOUND)' SEED=$(SEED) \
	  TIMEOUT=$(TIMEOUT) EQY_JOBS=$(EQY_JOBS) EQY_TIMEOUT=$(EQY_TIMEOUT) PASS_LINE='$(PASS_LINE)'; \
	nice -n $(MUTANT_NICE) dv/mutants/row.sh $*

# SUMMARY
# Verdicts of the CI targets of the last make, in the order CI runs them
CI_TARGETS := lint elab test coverage formal mutants

summary:
	@pass=0; fail=0; \
	for target in $(CI_TARGETS); do \
	  verdict=FAIL; seconds=; \
	  [ -f $(BUILD)/status/$$target ] && read -r verdict seconds < $(BUILD)/status/$$target; \
	  if [ -n "$$seconds" ]; then at="finished $$seconds s after the start"; else at="failed before its verdict"; fi; \
	  printf '%-5s %-9s %s\n' "$$verdict" "$$target" "$$at"; \
	  if [ "$$verdict" = PASS ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "ci: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# RANDOM REGRESSION (outside CI)
# Draws RAND_SEEDS seeds from RAND_FIRST, runs each on the default and the
# minimal bench against the model, and with REDUCE=1 cuts a failing seed
# down to the smallest event that still fails.
RAND_SEEDS ?= 50
RAND_FIRST ?= 1

regress: FORCE
	dv/tests/regress --seeds $(RAND_SEEDS) --first $(RAND_FIRST) --jobs $(RUNJOBS) --vjobs $(VJOBS) $(if $(REDUCE),--reduce)

# SYNTHESIS AND LAYOUT (outside CI)
include syn/Makefile.inc

# GATE-LEVEL TEST (outside CI)
include dv/netlist/netlist.mk

clean:
	rm -rf $(BUILD)

FORCE:
