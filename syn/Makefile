# =============================================================================
# Makefile : synthesis and layout through the OpenROAD flow
# =============================================================================

SHELL      := /bin/bash
REPO_DIR   := $(abspath ..)
BUILD_DIR  ?= $(REPO_DIR)/build/syn
NUM_CORES  ?= $(shell nproc)

export TMPDIR := /tmp

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
         DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(BUILD_DIR) \
         NUM_CORES=$(NUM_CORES)

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# A run is design:file_list:point. Synthesis takes both variants at full
# size, side by side. Layout takes the runs below one after the other,
# smallest first, each from its variant's file list. Every unit and top
# past 40,000 cells is laid out through its submodules, and a part that
# grows with the table sizes is laid out at the minimum point.
SYNTH_RUNS ?= inv_fce_nic:inv_fce_nic.f:default \
              inv_fce_lookup:inv_fce_lookup.f:default
PNR_RUNS   ?= inv_nic_route:inv_fce_nic.f:default \
              inv_exact_issue:inv_fce_nic.f:default \
              inv_resolve:inv_fce_nic.f:default \
              inv_tcam_upd:inv_fce_nic.f:default \
              inv_age:inv_fce_nic.f:min \
              inv_profile:inv_fce_nic.f:default \
              inv_lookup_cmd:inv_fce_nic.f:default \
              inv_cuckoo_fill:inv_fce_nic.f:min \
              inv_edit_disp:inv_fce_nic.f:default \
              inv_pipe_port:inv_fce_lookup.f:default \
              inv_tcam_prio:inv_fce_nic.f:min \
              inv_lookup_action:inv_fce_nic.f:min \
              inv_tcam_slice:inv_fce_nic.f:default \
              inv_edit_line:inv_fce_nic.f:default \
              inv_edit_ofifo:inv_fce_nic.f:default \
              inv_ingress:inv_fce_nic.f:default \
              inv_key_arb:inv_fce_nic.f:default \
              inv_tcam_match:inv_fce_nic.f:min \
              inv_stats:inv_fce_nic.f:min \
              inv_edit_excq:inv_fce_nic.f:default \
              inv_edit_rewrite:inv_fce_nic.f:default \
              inv_cuckoo_slots:inv_fce_nic.f:default \
              inv_exact:inv_fce_nic.f:min \
              inv_cuckoo_seq:inv_fce_nic.f:default \
              inv_cuckoo_search:inv_fce_nic.f:default \
              inv_ctrl:inv_fce_nic.f:default \
              inv_edit_shift:inv_fce_nic.f:default \
              inv_excp:inv_fce_nic.f:default

# Every unit of the nic variant at the default point, synthesized side by
# side by make synth-units.
UNITS      ?= inv_ingress inv_key_arb inv_profile inv_exact inv_cuckoo \
              inv_exact_path inv_tcam_path inv_resolve inv_lookup inv_edit \
              inv_excp inv_stats inv_age inv_ctrl
UNIT_RUNS  ?= $(foreach unit,$(UNITS),$(unit):inv_fce_nic.f:default)

# Every part whose logic grows with the table sizes, at the maximum point,
# synthesized side by side by make synth-max.
MAX_RUNS   ?= inv_exact_issue:inv_fce_nic.f:max \
              inv_profile:inv_fce_nic.f:max \
              inv_exact:inv_fce_nic.f:max \
              inv_cuckoo_seq:inv_fce_nic.f:max \
              inv_cuckoo_search:inv_fce_nic.f:max \
              inv_cuckoo_fill:inv_fce_nic.f:max \
              inv_cuckoo_slots:inv_fce_nic.f:max \
              inv_tcam_slice:inv_fce_nic.f:max \
              inv_tcam_match:inv_fce_nic.f:max \
              inv_tcam_prio:inv_fce_nic.f:max \
              inv_tcam_upd:inv_fce_nic.f:max \
              inv_resolve:inv_fce_nic.f:max \
              inv_lookup_action:inv_fce_nic.f:max \
              inv_stats:inv_fce_nic.f:max \
              inv_age:inv_fce_nic.f:max \
              inv_ctrl:inv_fce_nic.f:max

# The ternary parts that take the slice width, at 4-bit slices with 512
# and with 2,048 entries, synthesized side by side by make synth-slice4.
# The priority tree and the updater take no slice width, so their netlists
# at these points are those of the default and maximum points.
SLICE4_RUNS ?= inv_tcam_slice:inv_fce_nic.f:slice4 \
               inv_tcam_match:inv_fce_nic.f:slice4 \
               inv_tcam_slice:inv_fce_nic.f:max_slice4 \
               inv_tcam_match:inv_fce_nic.f:max_slice4

run_design = $(word 1,$(subst :, ,$(1)))
run_point  = $(word 3,$(subst :, ,$(1)))
run_rtl    = $(BUILD_DIR)/rtl/$(call run_design,$(1))/$(call run_point,$(1))
run_args   = DESIGN_NAME=$(call run_design,$(1)) \
             INV_LIST=$(word 2,$(subst :, ,$(1))) \
             INV_POINT=$(call run_point,$(1)) \
             INV_RTL_DIR=$(call run_rtl,$(1))

# Copies keep their times, so an unchanged rtl/ does not restart synthesis.
snapshot = mkdir -p $(call run_rtl,$(1)) && \
           rsync -a --delete $(REPO_DIR)/rtl/ $(call run_rtl,$(1))/

summary_of = $(BUILD_DIR)/reports/asap7/$(call run_design,$(1))/$(call run_point,$(1))/$(2)_summary.txt

.PHONY: synth synth-units synth-max synth-slice4 synth-one pnr pnr-one

# -----------------------------------------------------------------------------
# Synthesis, timed at the slow corner
# -----------------------------------------------------------------------------
synth:
	@mkdir -p $(BUILD_DIR)
	@status=0; pids=""; for run in $(SYNTH_RUNS); do \
	  log=$(BUILD_DIR)/synth_$${run%%:*}_$${run##*:}.log; \
	  echo "synth $$run, log $$log"; \
	  $(MAKE) --no-print-directory synth-one RUN=$$run > $$log 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	cat $(foreach run,$(SYNTH_RUNS),$(call summary_of,$(run),synth)) \
	  > $(BUILD_DIR)/synth_summary.txt 2>/dev/null; \
	echo "== $(BUILD_DIR)/synth_summary.txt"; cat $(BUILD_DIR)/synth_summary.txt; \
	exit $$status

synth-units:
	$(MAKE) --no-print-directory synth SYNTH_RUNS="$(UNIT_RUNS)"

synth-max:
	$(MAKE) --no-print-directory synth SYNTH_RUNS="$(MAX_RUNS)"

synth-slice4:
	$(MAKE) --no-print-directory synth SYNTH_RUNS="$(SLICE4_RUNS)"

synth-one:
	rm -f $(call summary_of,$(RUN),synth)
	$(call snapshot,$(RUN))
	$(ORFS) $(call run_args,$(RUN)) synth
	$(ORFS) $(call run_args,$(RUN)) REPORT_STAGE=synth \
	  RUN_SCRIPT=$(CURDIR)/timing_report.tcl RUN_LOG_NAME_STEM=synth_report run

# -----------------------------------------------------------------------------
# Layout, signed off at both corners
# -----------------------------------------------------------------------------
pnr:
	@mkdir -p $(BUILD_DIR)
	@status=0; for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr-one RUN=$$run || status=1; \
	done; \
	cat $(foreach run,$(PNR_RUNS),$(call summary_of,$(run),final)) \
	  > $(BUILD_DIR)/pnr_summary.txt 2>/dev/null; \
	$(MAKE) --no-print-directory gls-top > $(BUILD_DIR)/gls.log 2>&1 || status=1; \
	$(MAKE) --no-print-directory gls >> $(BUILD_DIR)/gls.log 2>&1 || status=1; \
	grep -E "^gls" $(BUILD_DIR)/gls.log >> $(BUILD_DIR)/pnr_summary.txt; \
	echo "== $(BUILD_DIR)/pnr_summary.txt"; cat $(BUILD_DIR)/pnr_summary.txt; \
	exit $$status

pnr-one:
	rm -f $(call summary_of,$(RUN),final)
	$(call snapshot,$(RUN))
	$(ORFS) $(call run_args,$(RUN)) finish
	$(ORFS) $(call run_args,$(RUN)) REPORT_STAGE=final \
	  RUN_SCRIPT=$(CURDIR)/timing_report.tcl RUN_LOG_NAME_STEM=final_report run

# Interim figures of a layout still running: make report STAGE=grt
STAGE ?= grt

.PHONY: report report-one
report:
	@for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory report-one RUN=$$run | tail -n 1; \
	done

report-one:
	$(ORFS) $(call run_args,$(RUN)) REPORT_STAGE=$(STAGE) \
	  RUN_SCRIPT=$(CURDIR)/timing_report.tcl RUN_LOG_NAME_STEM=$(STAGE)_report run

# -----------------------------------------------------------------------------
# Gate-level simulation of routed units
# -----------------------------------------------------------------------------
# The tops cover every synthesized netlist (gls-top below). Two units also
# run their own testbench on the routed netlist, after clock tree, resizing
# and hold buffers: inv_ingress, the widest datapath, and inv_stats, whose
# 72 counter tiles at the minimum point all sit behind hold buffers.
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_RUNS   ?= inv_ingress:inv_fce_nic.f:default inv_stats:inv_fce_nic.f:min
GLS_NETLIST ?= 6_final.v

.PHONY: gls gls-one
gls:
	@status=0; for run in $(GLS_RUNS); do \
	  $(MAKE) --no-print-directory gls-one RUN=$$run || status=1; \
	done; exit $$status

gls-one:
	@design=$(call run_design,$(RUN)); point=$(call run_point,$(RUN)); \
	results=$(BUILD_DIR)/results/asap7/$$design/$$point; \
	bench=$(CURDIR)/gls/tb_gls_$${design#inv_}.sv; \
	out=$(BUILD_DIR)/gls/$$design/$$point; mkdir -p $$out; \
	test -f $$bench || { echo "gls $$design: no testbench"; exit 1; }; \
	status=0; for netlist in $(GLS_NETLIST); do \
	  test -f $$results/$$netlist || { echo "gls $$design $$point $$netlist: missing"; status=1; continue; }; \
	  rm -f $$out/$${netlist%.v}.vvp $$out/$${netlist%.v}.log; \
	  iverilog -g2012 -o $$out/$${netlist%.v}.vvp -s tb_gls_$${design#inv_} \
	    $(CELL_MODELS) $(wildcard $(CURDIR)/models/*.sv) \
	    $$results/$$netlist $$bench > $$out/$${netlist%.v}.build.log 2>&1 || status=1; \
	  vvp -n $$out/$${netlist%.v}.vvp > $$out/$${netlist%.v}.log 2>&1; \
	  result=$$(grep -E "TEST (PASSED|FAILED)" $$out/$${netlist%.v}.log | tail -n 1); \
	  echo "gls $$design $$point $$netlist: $${result:-no result}"; \
	  case "$$result" in "TEST PASSED"*) ;; *) status=1 ;; esac; \
	done; exit $$status

# -----------------------------------------------------------------------------
# Gate-level simulation of the tops
# -----------------------------------------------------------------------------
# Both variants are synthesized at the minimum point. Each netlist leaves
# reset from unknown state in Icarus, and the nic netlist, flattened to its
# cell functions, runs the top-level smoke test in Verilator under the
# testbench's own file list with the RTL swapped out. The two run one after
# the other, because each takes about 6 GB on the nic netlist.
GLS_TOP_RUNS ?= inv_fce_nic:inv_fce_nic.f:min inv_fce_lookup:inv_fce_lookup.f:min
GLS_TOP_DIR   = $(BUILD_DIR)/gls_top
MIN_PARAMS    = -GNUM_BANKS=2 -GBANK_ENTRIES=1024 -GTCAM_ENTRIES=64 -GTCAM_SLICE_BITS=8

# Verilator holds about 6 GB while it converts the nic netlist, so it runs
# without --build and has exited before the C++ compile starts. Without -j
# it leaves its 200 or so output files unmerged, and they compile side by
# side at -O0, about three times faster than at -O1.
GLS_SMOKE_JOBS ?= 2
GLS_SMOKE_OPT  ?= -O0

.PHONY: gls-top gls-top-reset gls-top-smoke
gls-top:
	$(MAKE) --no-print-directory synth SYNTH_RUNS="$(GLS_TOP_RUNS)"
	@status=0; \
	$(MAKE) --no-print-directory gls-top-reset || status=1; \
	$(MAKE) --no-print-directory gls-top-smoke || status=1; \
	exit $$status

gls-top-reset:
	@mkdir -p $(GLS_TOP_DIR); status=0; \
	for run in $(GLS_TOP_RUNS); do \
	  design=$${run%%:*}; point=$${run##*:}; \
	  netlist=$(BUILD_DIR)/results/asap7/$$design/$$point/1_2_yosys.v; \
	  out=$(GLS_TOP_DIR)/$$design; mkdir -p $$out; \
	  test -f $$netlist || { echo "gls-top $$design reset: no netlist"; status=1; continue; }; \
	  rm -f $$out/reset.vvp $$out/reset.log; \
	  iverilog -g2012 -o $$out/reset.vvp -s tb_gls_$${design#inv_} \
	    $(CELL_MODELS) $(wildcard $(CURDIR)/models/*.sv) \
	    $(REPO_DIR)/rtl/pkg/inv_pkg.sv $(REPO_DIR)/rtl/pkg/inv_reg_pkg.sv \
	    $$netlist gls/inv_gls_reset_check.sv gls/tb_gls_$${design#inv_}.sv \
	    > $$out/reset.build.log 2>&1 || status=1; \
	  vvp -n $$out/reset.vvp > $$out/reset.log 2>&1; \
	  result=$$(grep -E "TEST (PASSED|FAILED)" $$out/reset.log | tail -n 1); \
	  echo "gls-top $$design $$point reset from X (Icarus): $${result:-no result}"; \
	  case "$$result" in "TEST PASSED"*) ;; *) status=1 ;; esac; \
	done; exit $$status

gls-top-smoke:
	@netlist=$(BUILD_DIR)/results/asap7/inv_fce_nic/min/1_2_yosys.v; out=$(GLS_TOP_DIR)/inv_fce_nic; \
	mkdir -p $$out; rm -rf $$out/inv_fce_nic_gate.v $$out/obj $$out/smoke.log; \
	test -f $$netlist || { echo "gls-top inv_fce_nic min smoke: no netlist"; exit 1; }; \
	yosys -q -l $$out/flatten.log -c gls/gate_sim.tcl -- $$netlist inv_fce_nic $$out/inv_fce_nic_gate.v \
	  || { echo "gls-top inv_fce_nic min smoke: flattening failed"; exit 1; }; \
	verilator --cc --exe --main --timing --assert -O2 --x-assign unique --x-initial unique \
	  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
	  --top-module tb_fce_nic -Mdir $$out/obj -o tb_fce_nic $(MIN_PARAMS) +define+INV_GATE_NETLIST \
	  -F gls/fce_nic_gate.f $$out/inv_fce_nic_gate.v > $$out/smoke.build.log 2>&1 \
	  && $(MAKE) --no-print-directory -C $$out/obj -f Vtb_fce_nic.mk -j $(GLS_SMOKE_JOBS) \
	       OPT_FAST=$(GLS_SMOKE_OPT) OPT_SLOW=$(GLS_SMOKE_OPT) OPT_GLOBAL=$(GLS_SMOKE_OPT) \
	       >> $$out/smoke.build.log 2>&1 \
	  || { echo "gls-top inv_fce_nic min smoke (Verilator): build failed"; exit 1; }; \
	(cd $$out && ./obj/tb_fce_nic +test=smoke +verilator+seed+1 +verilator+rand+reset+2) \
	  > $$out/smoke.log 2>&1; code=$$?; \
	result=$$(grep -E "TEST (PASSED|FAILED)" $$out/smoke.log | tail -n 1); \
	if [ $$code -ne 0 ] || grep -qiE "%Error|%Fatal|assertion .*failed" $$out/smoke.log; then \
	  result="TEST FAILED (exit $$code, $${result:-no result})"; \
	fi; \
	echo "gls-top inv_fce_nic min smoke (Verilator): $${result:-no result}"; \
	case "$$result" in "TEST PASSED"*) ;; *) exit 1 ;; esac
