SHELL     := /bin/bash
TOP       ?= lst_top
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
SBY       ?= sby
VJOBS     ?= 2
RUNJOBS   ?= 4
SEED      ?= 1
TIMEOUT   ?= 600

RTL_F := rtl/lst.f
VLT   := rtl/lint.vlt

# Every folder with a files.f is one testbench, top module tb_<name>. The
# top-level testbench in dv/tb is named top, and its minimal build in
# dv/tb/minimal top_minimal.
UNIT_TESTS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))
TOP_TESTS  := $(if $(wildcard dv/tb/files.f),top) $(if $(wildcard dv/tb/minimal/files.f),top_minimal)
TESTS      := $(UNIT_TESTS) $(TOP_TESTS)
test_dir    = $(if $(filter top,$1),dv/tb,$(if $(filter top_minimal,$1),dv/tb/minimal,dv/unit/$1))

SBY_FILES  := $(wildcard dv/formal/*/*.sby)
PROOFS     := $(patsubst dv/formal/%.sby,%,$(SBY_FILES))

.PHONY: all lint lint-default lint-minimal elab test formal mutants clean FORCE

all: lint elab test

# LINT
lint: lint-default lint-minimal

lint-default:
	$(VERILATOR) --lint-only -Wall --assert $(VLT) -F $(RTL_F) --top-module $(TOP)
	$(SLANG) -q -Werror -F $(RTL_F) --top $(TOP)

# Verilator takes no struct on -G, so the minimal build goes through a wrapper
lint-minimal:
	$(VERILATOR) --lint-only -Wall --assert $(VLT) -F $(RTL_F) rtl/lst_lint_minimal.sv \
	  +define+LST_TOP=$(TOP) --top-module lst_lint_minimal
	$(SLANG) -q -Werror -F $(RTL_F) --top $(TOP) -G CFG=lst_pkg::CFG_MINIMAL

# ELAB
# Every latch is unintended here. check -assert fails on combinational loops
# and multiple drivers. read_slang drives an undriven net with x through a
# buffer, which check takes for a driver, so such buffers are made visible
# and their nets listed in the log.
ELAB_SCRIPT = read_slang -DSYNTHESIS -F $(RTL_F) --top $(TOP); \
  hierarchy -check -top $(TOP); \
  proc; \
  flatten; \
  check -assert -nolatches; \
  setundef -anyseq t:$$buf; \
  select -list t:$$anyseq %co:+[Y] %co:+[A] %co:+[Y] w:$$auto$$* %d w:* %i; \
  select -assert-none t:$$anyseq

elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -p '$(ELAB_SCRIPT)' \
	  || { echo "elab: $(TOP) failed, see $(BUILD)/elab/yosys.log"; exit 1; }
	@echo "elab: $(TOP) clean"

# TEST
# Each run of a testbench passes only if it exits 0 and closes with a
# line of at least one pass and no failure. A runs file in the folder
# lists one run per line as a name and its plusargs; an executable prep
# file is called first with the build folder as its argument. Runs start
# in the build folder, up to RUNJOBS at a time, and get the repository root
# as +root.
# The summary waits for lint and elab when they run in the same call, so
# that its closing line comes last.
test: $(addprefix $(BUILD)/test/,$(addsuffix /results,$(TESTS))) | $(filter lint elab,$(MAKECMDGOALS))
	@pass=0; fail=0; known=0; \
	for r in $^; do \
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
	[ $$known -eq 0 ] || echo "$$known failed as known issues, each listed in dv/known_issues.txt"; \
	echo "$$pass passed, $$((fail - known)) failed"; \
	[ $$fail -eq $$known ] && [ $$((pass + fail)) -gt 0 ]

$(BUILD)/test/%/results: FORCE
	@mkdir -p $(BUILD)/test/$*
	@out=$(BUILD)/test/$*; dir=$(call test_dir,$*); : > $$out/results; \
	if [ -f $$dir/runs ]; then grep -Ev '^\s*(#|$$)' $$dir/runs > $$out/runs; \
	else echo "$*" > $$out/runs; fi; \
	ok=1; \
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  -j $(VJOBS) -Mdir $$out/obj -o sim -F $$dir/files.f --top-module tb_$* \
	  > $$out/build.log 2>&1 || { ok=0; echo "$*: build failed, see $$out/build.log"; }; \
	if [ $$ok = 1 ] && [ -x $$dir/prep ]; then \
	  $$dir/prep $$out > $$out/prep.log 2>&1 || { ok=0; echo "$*: prep failed, see $$out/prep.log"; }; \
	fi; \
	running=0; \
	while read -r run args; do \
	  name=$*; [ "$$run" = "$*" ] || name=$*/$$run; \
	  ( if [ $$ok = 1 ] && (cd $$out && timeout $(TIMEOUT) obj/sim +verilator+rand+reset+2 \
	        +verilator+seed+$(SEED) +root=$(CURDIR) $$args) > $$out/$$run.log 2>&1 \
	      && grep -Eq '^([A-Za-z]+: )?[1-9][0-9]* passed, 0 failed$$' $$out/$$run.log; then \
	      echo "PASS $$name" > $$out/$$run.result; \
	    else \
	      echo "FAIL $$name $$out/$$run.log" > $$out/$$run.result; \
	    fi ) & \
	  running=$$((running + 1)); \
	  if [ $$running -ge $(RUNJOBS) ]; then wait -n; running=$$((running - 1)); fi; \
	done < $$out/runs; \
	wait; \
	while read -r run args; do cat $$out/$$run.result >> $$out/results; done < $$out/runs

# COVERAGE (outside CI)
include dv/cover/coverage.mk

# FORMAL
formal: $(addprefix $(BUILD)/formal/,$(addsuffix .result,$(PROOFS)))
	@pass=0; fail=0; \
	for r in $^; do \
	  read -r verdict name < $$r; echo "$$verdict  $$name"; \
	  if [ "$$verdict" = PASS ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# sby runs in the folder of its .sby file, so [files] paths are relative to
# it, and exits non-zero on a failed, undecided or errored task
$(BUILD)/formal/%.result: FORCE
	@mkdir -p $(dir $@)
	@if (cd $(dir dv/formal/$*) && TMPDIR=/tmp $(SBY) -f --prefix $(abspath $(BUILD)/formal/$*) \
	    $(notdir $*).sby) > $(BUILD)/formal/$*.log 2>&1; then \
	  echo "PASS $*" > $@; \
	else \
	  echo "FAIL $*" > $@; echo "$*: see $(BUILD)/formal/$*.log"; \
	fi

# MUTANTS
# Each row of the mutant table is applied to its own copy of rtl/ and dv/
# and run against the test it names. MUTANTS picks rows by id or unit.
MUTANTS      ?=
MUTANT_TABLE ?= dv/mutants/table.tsv
MUTANT_JOBS  ?= 2

mutants:
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) --build $(BUILD) --jobs $(MUTANT_JOBS) \
	  --vjobs $(VJOBS) --seed $(SEED) --timeout $(TIMEOUT) $(MUTANTS)

# SYNTHESIS AND LAYOUT (outside CI)
include syn/Makefile.inc

clean:
	rm -rf $(BUILD)

FORCE:
