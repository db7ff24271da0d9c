# =============================================================================
# Makefile : lint, tests, elaboration, coverage, formal, mutants and layout
# =============================================================================

SHELL      := /bin/bash
PYTHON     ?= python3
BUILD      ?= build
# the CPUs this process may run on, so that a run under taskset keeps to them
JOBS       ?= $(shell $(PYTHON) -c 'import os; print(len(os.sched_getaffinity(0)))')
BUILDS     := inv_fce_nic inv_fce_lookup
POINTS     := min default max slice4

export TMPDIR ?= /tmp
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: all ci lint test regress elab coverage formal mutants rewrite regs synth pnr clean

all: ci

ci: lint test elab

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped build at every point
# -----------------------------------------------------------------------------
#                  NUM_BANKS  BANK_ENTRIES  TCAM_ENTRIES  TCAM_SLICE_BITS
LINT_min      := 2          1024          64            8
LINT_default  := 4          8192          512           8
LINT_max      := 8          16384         2048          8
LINT_slice4   := 4          8192          512           4

lint_params = -GNUM_BANKS=$(word 1,$(LINT_$(1))) -GBANK_ENTRIES=$(word 2,$(LINT_$(1))) \
              -GTCAM_ENTRIES=$(word 3,$(LINT_$(1))) -GTCAM_SLICE_BITS=$(word 4,$(LINT_$(1)))

lint:
	@set -e; for build in $(BUILDS); do \
	  $(foreach point,$(POINTS), \
	  echo "lint verilator $$build $(point)"; \
	  verilator --lint-only -Wall --top-module $$build $(call lint_params,$(point)) \
	    lint/verilator.vlt -F rtl/$$build.f; \
	  echo "lint slang $$build $(point)"; \
	  out=$$(slang --top $$build $(call lint_params,$(point)) -F rtl/$$build.f -Weverything \
	    $$(grep -v '^#' lint/slang.waivers | cut -d' ' -f1) 2>&1) || { echo "$$out"; exit 1; }; \
	  echo "$$out" | tail -1; \
	  if echo "$$out" | grep -q "warning:"; then echo "$$out"; exit 1; fi;) \
	done

# -----------------------------------------------------------------------------
# Simulation. make test runs with coverage instrumentation so that make
# coverage can merge the data of the last run instead of simulating again.
# make regress adds the tests of dv/regress.txt, in a folder of its own and
# without coverage.
# -----------------------------------------------------------------------------
test:
	$(PYTHON) dv/run_tests.py --coverage --build-root $(BUILD)/sim --jobs $(JOBS) $(if $(TESTS),'$(TESTS)')

regress:
	$(PYTHON) dv/run_tests.py --suite regress --build-root $(BUILD)/regress --jobs $(JOBS) \
	  --timeout 14400 $(if $(TESTS),'$(TESTS)')

# -----------------------------------------------------------------------------
# Elaboration: latches, loops, undriven and multiply driven nets
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab; \
	printf '%s\n' $(BUILDS) | xargs -P $(JOBS) -I {} sh -c \
	  'echo "elab {}"; yosys -q -l $(BUILD)/elab/{}.log -c syn/elab.tcl -- {}' \
	  || { echo "elab failed (see $(BUILD)/elab/*.log)"; exit 1; }

# -----------------------------------------------------------------------------
# Layout flow, outside CI
# -----------------------------------------------------------------------------
synth pnr:
	$(MAKE) -C syn $@

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line test bugs, each run on a copy
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) scripts/mutants.py run --build-root $(BUILD) --jobs $(JOBS)

# -----------------------------------------------------------------------------
# Coverage: line, branch and cover point figures of the last make test; the
# suite runs first only when that data is missing, partial or stale
# -----------------------------------------------------------------------------
coverage:
	@$(PYTHON) scripts/coverage.py --build-root $(BUILD)/sim --data-ready || \
	  $(PYTHON) dv/run_tests.py --coverage --build-root $(BUILD)/sim --jobs $(JOBS)
	$(PYTHON) scripts/coverage.py --build-root $(BUILD)/sim

# -----------------------------------------------------------------------------
# Formal: every SymbiYosys task under formal/, each must pass. A job that
# runs past FORMAL_TIMEOUT seconds is stopped with its solvers and fails.
# -----------------------------------------------------------------------------
FORMAL_TIMEOUT ?= 3600
FORMAL_JOBS    := $(shell awk '$$1 !~ /^(#|$$)/ { print $$1 }' formal/tasks.txt)

# The jobs run together under one make job server, which sby shares, so that
# no more tasks run at once than there are CPUs and no CPU waits for the
# last task of a job while tasks of the next job could run.
formal:
	@mkdir -p $(BUILD)/formal; rm -f $(BUILD)/formal/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix formal-job/,$(FORMAL_JOBS))
	@pass=0; fail=0; \
	for job in $(FORMAL_JOBS); do \
	  result=$(BUILD)/formal/$$(basename $$job .sby).result; \
	  if grep -q '^PASS' $$result 2>/dev/null; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	  [ -f $$result ] || echo "FAIL  $$job (no result)"; \
	done; \
	[ $$((pass+fail)) -gt 0 ] || { echo "no formal jobs found"; fail=1; }; \
	echo "$$pass passed, $$fail failed"; [ $$fail = 0 ]

formal-job/%:
	+@job=$*; name=$$(basename $$job .sby); \
	tasks=$$(awk -v job=$$job '$$1 == job { $$1 = ""; print }' formal/tasks.txt); \
	start=$$SECONDS; \
	(cd formal/$$(dirname $$job) && timeout --kill-after=60 $(FORMAL_TIMEOUT) \
	  sby -f --prefix $(CURDIR)/$(BUILD)/formal/$$name $$(basename $$job) $$tasks) \
	  < /dev/null > $(BUILD)/formal/$$name.log 2>&1; status=$$?; \
	seconds=$$((SECONDS - start)); \
	if [ $$status = 0 ]; then result="PASS  $$job$$tasks ($$seconds s)"; \
	else \
	  case $$status in 124|137) why="time-out after $(FORMAL_TIMEOUT) s, ";; *) why="";; esac; \
	  result="FAIL  $$job$$tasks ($${why}see $(BUILD)/formal/$$name.log)"; \
	fi; \
	echo "$$result" | tee $(BUILD)/formal/$$name.result

# -----------------------------------------------------------------------------
# Rewrite check: tshark verifies the checksums of the frames that the edit
# testbench delivered for the scapy cases and that the nic delivered for the
# IPv6 and tunnel edits (run after make test)
# -----------------------------------------------------------------------------
rewrite:
	/usr/bin/python3 dv/scripts/edit_rewrite.py check $(BUILD)/sim/edit_na/edit_rewrite_out.txt
	/usr/bin/python3 dv/scripts/edit_rewrite.py check $(BUILD)/sim/fce_nic_default/rewrite_v6_out.txt
	/usr/bin/python3 dv/scripts/edit_rewrite.py check $(BUILD)/sim/fce_nic_default/tunnel_edits_out.txt

# -----------------------------------------------------------------------------
# Register header: compiled, and its values compared with the register map of
# the specification
# -----------------------------------------------------------------------------
regs:
	@mkdir -p $(BUILD)/regs
	$(CC) -std=c99 -Wall -Wextra -Werror -Isw -o $(BUILD)/regs/check_regs dv/sw/check_regs.c
	$(BUILD)/regs/check_regs > $(BUILD)/regs/values.txt
	$(PYTHON) dv/check_regs.py --spec doc/interface.rst --header sw/inv_fce_regs.h \
	  --values $(BUILD)/regs/values.txt
