# COVERAGE
# Every testbench of the test target is built again with line and user
# coverage and run with the same runs. The cover points are bound into
# lst_top only in the top-level build. Runs that fail still count.
COV_BUILD          ?= $(BUILD)/coverage
COV_MIN            ?= 90
COV_JOBS           ?= 2
VERILATOR_COVERAGE ?= verilator_coverage

# A failing run leaves through exit(), which skips the coverage write of the
# generated main, so exit is wrapped to write it first
COV_FLAGS = --coverage-line --coverage-user $(CURDIR)/dv/cover/lst_cov_exit.cpp \
  -LDFLAGS -Wl,--wrap=exit
cov_binds = $(if $(filter top,$1),dv/cover/lst_cover.sv)

.PHONY: coverage

coverage: $(addprefix $(COV_BUILD)/,$(addsuffix /results,$(TESTS)))
	@cat $^ | awk '{ n[$$1]++ } $$1 == "FAIL" { print "FAIL  " $$2 " " $$3 } \
	  END { printf "coverage runs: %d passed, %d failed\n", n["PASS"], n["FAIL"] }'
	@rm -f $(COV_BUILD)/merged.dat
	@$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat \
	  $(addsuffix /dat/*.dat,$(addprefix $(COV_BUILD)/,$(TESTS))) > /dev/null
	@rm -rf $(COV_BUILD)/annotate
	@$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotate --annotate-min 1 \
	  $(COV_BUILD)/merged.dat > $(COV_BUILD)/annotate.log
	@echo "coverage: uncovered lines are marked in $(COV_BUILD)/annotate"
	@python3 dv/cover/cov_report.py $(COV_BUILD)/merged.dat --min $(COV_MIN) \
	  | tee $(COV_BUILD)/report.txt; status=$${PIPESTATUS[0]}; \
	for failed in $(COV_BUILD)/*/build.failed; do \
	  [ -e $$failed ] && { echo "coverage: $$(dirname $$failed) did not build"; status=1; }; \
	done; \
	exit $$status

$(COV_BUILD)/%/results: FORCE
	@mkdir -p $(COV_BUILD)/$*
	@out=$(COV_BUILD)/$*; dir=$(call test_dir,$*); : > $$out/results; \
	rm -rf $$out/dat $$out/build.failed; mkdir -p $$out/dat; \
	if [ -f $$dir/runs ]; then grep -Ev '^\s*(#|$$)' $$dir/runs > $$out/runs; \
	else echo "$*" > $$out/runs; fi; \
	ok=1; \
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique \
	  $(COV_FLAGS) -j $(VJOBS) -Mdir $$out/obj -o sim -F $$dir/files.f $(call cov_binds,$*) \
	  --top-module tb_$* > $$out/build.log 2>&1 || { ok=0; touch $$out/build.failed; \
	  echo "$*: build failed, see $$out/build.log"; }; \
	if [ $$ok = 1 ] && [ -x $$dir/prep ]; then \
	  PYTHONDONTWRITEBYTECODE=1 $$dir/prep $$out > $$out/prep.log 2>&1 || { ok=0; echo "$*: prep failed, see $$out/prep.log"; }; \
	fi; \
	running=0; \
	while read -r run args; do \
	  name=$*; [ "$$run" = "$*" ] || name=$*/$$run; \
	  ( if [ $$ok = 1 ] && (cd $$out && timeout $(TIMEOUT) obj/sim +verilator+rand+reset+2 \
	        +verilator+seed+$(SEED) +verilator+coverage+file+dat/$$run.dat +root=$(CURDIR) \
	        $$args) > $$out/$$run.log 2>&1 \
	      && grep -Eq '^([A-Za-z]+: )?[1-9][0-9]* passed, 0 failed$$' $$out/$$run.log; then \
	      echo "PASS $$name" > $$out/$$run.result; \
	    else \
	      echo "FAIL $$name $$out/$$run.log" > $$out/$$run.result; \
	    fi ) & \
	  running=$$((running + 1)); \
	  if [ $$running -ge $(COV_JOBS) ]; then wait -n; running=$$((running - 1)); fi; \
	done < $$out/runs; \
	wait; \
	while read -r run args; do cat $$out/$$run.result >> $$out/results; done < $$out/runs
