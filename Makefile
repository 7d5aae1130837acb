SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

include tools/tools.mk
include rtl/builds.mk
include rtl/units.mk
include syn/pnr.mk

BUILD ?= build
JOBS ?= $(shell nproc)
# full-engine simulations at once; the largest point takes about 1.3 GB
HEAVY_JOBS ?= 6
SIM ?= $(SIM_DEFAULT)
TESTS ?=
GROUPS ?=
IDS ?=
PYTHON ?= python3
# wall-clock limit of one Verilator compile, in seconds
COMPILE_TIMEOUT ?= 900

# simulator templates for scripts/run_tests.py and scripts/mutants.py
export LME_SIM := $(SIM)
export LME_SIM_RUN := $(SIM_RUN)
export LME_SIM_ELAB := $(SIM_ELAB)
export LME_SIM_PARAM := $(SIM_PARAM)
export LME_SIM_RANDINIT := $(SIM_RANDINIT)
export LME_SIM_CACHE := $(SIM_CACHE)

# checked tops: the shipped builds and the corners of the parameter range once lme_top exists, then every unit top
CHECK_BUILDS := $(BUILDS) $(CORNERS)
CHECK_TOPS := $(if $(wildcard rtl/lme_top.sv),$(CHECK_BUILDS)) $(UNIT_TOPS)
UNIT_SEARCH := -y rtl -y rtl/macros +libext+.sv
MACRO_MODELS := $(wildcard rtl/macros/*.sv)

top_of = $(if $(filter $(1),$(CHECK_BUILDS)),lme_top,$(1))
sources_of = $(if $(filter $(1),$(CHECK_BUILDS)),-f $($(1)_FILES) $($(1)_PARAMS),rtl/lme_pkg.sv $(wildcard rtl/$(1)_pkg.sv) rtl/$(1).sv $(UNIT_SEARCH))
# a build's list is flattened without the macro models, which the synthesis lint reads as trusted files
flat_list = bash -c 'expand() { while read -r line; do case "$$line" in -f*) expand < $${line\#-f };; "") ;; *) echo "$$line";; esac; done; }; expand < $(1) | grep -v "^rtl/macros/"' > $(2)
elab_sources_of = $(if $(filter $(1),$(CHECK_BUILDS)),-f $(BUILD)/elab/$(1).f $($(1)_PARAMS),rtl/lme_pkg.sv $(wildcard rtl/$(1)_pkg.sv) rtl/$(1).sv -y rtl +libext+.sv)

lint_cmd = verilator --lint-only -Wall --top-module $(call top_of,$(1)) lint/verilator.vlt $(call sources_of,$(1)) \
	&& slang --quiet --top $(call top_of,$(1)) -f lint/slang.args $(call sources_of,$(1))
elab_cmd = $(if $(filter $(1),$(CHECK_BUILDS)),$(call flat_list,$($(1)_FILES),$(BUILD)/elab/$(1).f) && )$(ELAB_LINT) --top $(call top_of,$(1)) $(addprefix --ours ,$(MACRO_MODELS)) $(call elab_sources_of,$(1))

# one PASS or FAIL line a top, then the closing count
define check_tops
mkdir -p $(BUILD)/$(1); pass=0; fail=0; \
if [ -z "$(strip $(CHECK_TOPS))" ]; then echo "ERROR  no build or unit top to check"; fail=1; fi; \
$(foreach t,$(CHECK_TOPS),\
if ( $(call $(1)_cmd,$(t)) ) > $(BUILD)/$(1)/$(t).log 2>&1; then echo "PASS   $(1) $(t)"; pass=$$((pass+1)); \
else echo "FAIL   $(1) $(t)  ($(BUILD)/$(1)/$(t).log)"; fail=$$((fail+1)); fi;) \
echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]
endef

.PHONY: help lint elab test test-verilator perf mutants mutants-draw model synth pnr coverage formal ci check-tools versions clean

help:
	@echo "make lint | elab | test [TESTS=glob GROUPS=list SIM=verilator] | mutants [IDS=...] | ci"
	@echo "make test-verilator [TESTS=glob]"
	@echo "make perf [TESTS=glob]"
	@echo "make model | synth [SYNTH_RUNS='builds, unit tops or lme_match_<build>'] | formal | pnr | coverage | versions | clean"

lint:
	@$(call check_tops,lint)

elab:
	@$(call check_tops,elab)

test:
	@$(PYTHON) scripts/run_tests.py -j $(JOBS) --heavy-jobs $(HEAVY_JOBS) --out $(BUILD)/test --tests '$(TESTS)' --groups '$(GROUPS)' \
	  --compile-timeout $(COMPILE_TIMEOUT)

# the top-level tests of dv/verilator_tests in Verilator, outside CI; without optimization, because the
# compile takes longer than the directed tests
VERILATOR_TESTS := $(shell sed 's/\#.*//' dv/verilator_tests 2>/dev/null)

test-verilator:
	@$(PYTHON) scripts/run_tests.py --sim verilator -j $(JOBS) --heavy-jobs $(HEAVY_JOBS) --out $(BUILD)/test-verilator \
	  --verilator-args='-CFLAGS -O0' --tests '$(or $(TESTS),$(strip $(VERILATOR_TESTS)),none)' --compile-timeout $(COMPILE_TIMEOUT)

# long runs and target measurements, outside CI (dv/perf.d)
perf:
	@$(PYTHON) scripts/run_tests.py -j $(JOBS) --out $(BUILD)/perf --list-dir dv/perf.d --tests '$(TESTS)'

mutants:
	@$(PYTHON) scripts/mutants.py run -j $(JOBS) --out $(BUILD)/mutants --units '$(MUTANT_UNITS)' --ids '$(IDS)'

mutants-draw:
	@$(PYTHON) scripts/mutants.py draw --unit '$(UNIT)' --test '$(TEST)' --count '$(COUNT)' --seed '$(SEED)' --lines '$(LINES)' --match '$(MATCH)' --files $(FILES)

model:
	@mkdir -p $(BUILD)/model; pass=0; fail=0; \
	models="$(wildcard model/*.m)"; \
	if [ -z "$$models" ]; then echo "ERROR  no model/*.m"; fail=1; fi; \
	for m in $$models; do \
	  n=$$(basename $$m .m); out=$(BUILD)/model/$$n; \
	  if ( rumur $$(cat model/$$n.opts 2>/dev/null) --output $$out.c $$m && cc -O2 -mcx16 -o $$out $$out.c -lpthread \
	       && timeout 300 $$out ) > $$out.log 2>&1; then \
	    echo "PASS   model $$n"; pass=$$((pass+1)); \
	  else echo "FAIL   model $$n  ($$out.log)"; fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# synthesis: the shipped builds once their file lists exist, else every unit top of SYNTH_TOPS
SYNTH_RUNS := $(if $(wildcard $(equities_FILES)),$(BUILDS),$(SYNTH_TOPS))
unit_list = { echo rtl/lme_pkg.sv; $(if $(wildcard rtl/$(1)_pkg.sv),echo rtl/$(1)_pkg.sv;) echo rtl/$(1).sv; \
	echo -y rtl; echo -y rtl/macros; echo +libext+.sv; } > $(2)

# a unit run at a build's sizes is named <unit>_<build>, such as lme_match_futures; the build's
# parameters that the unit lacks are left out
UNIT_BUILD_RUNS := $(foreach b,$(BUILDS),lme_match_$(b))
$(foreach b,$(BUILDS),$(eval lme_match_$(b)_TOP := lme_match)$(eval lme_match_$(b)_PARAMS := $(filter-out -GNUM_GATEWAYS=%,$($(b)_PARAMS))))
synth_top = $(or $($(1)_TOP),$(1))

synth_cmd = $(if $(filter $(1),$(BUILDS)),$(SYNTH_SCRIPT) lme_top $($(1)_FILES) syn/lme_top.sdc $(BUILD)/synth/$(1) $($(1)_PARAMS),\
	mkdir -p $(BUILD)/synth/$(1) && $(call unit_list,$(call synth_top,$(1)),$(BUILD)/synth/$(1)/files.f) \
	&& $(SYNTH_SCRIPT) $(call synth_top,$(1)) $(BUILD)/synth/$(1)/files.f syn/lme_top.sdc $(BUILD)/synth/$(1) \
	$(if $(filter $(1),$(UNIT_BUILD_RUNS)),$($(1)_PARAMS)))

synth:
	@mkdir -p $(BUILD)/synth; pass=0; fail=0; \
	$(foreach t,$(SYNTH_RUNS),\
	if $(call synth_cmd,$(t)); then pass=$$((pass+1)); else echo "FAIL   synth $(t)  ($(BUILD)/synth/$(t)/synth.log)"; fail=$$((fail+1)); fi;) \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# a proof past this wall-clock limit fails
FORMAL_TIMEOUT ?= 1800

formal:
	@mkdir -p $(BUILD)/formal; pass=0; fail=0; \
	proofs="$(wildcard formal/*.sby)"; \
	if [ -z "$$proofs" ]; then echo "formal: no formal/*.sby yet, not yet available"; exit 1; fi; \
	for p in $$proofs; do \
	  n=$$(basename $$p .sby); \
	  depth=$$(awk '$$1 == "mode" {mode = $$2} $$1 == "depth" {depth = $$2} END {if (mode == "bmc") print "bounded, depth " depth; else if (mode == "cover") print "cover, depth " depth; else if (depth) print "unbounded, induction depth " depth; else print "unbounded"}' $$p); \
	  start=$$(date +%s); \
	  if timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$$n $$p > $(BUILD)/formal/$$n.log 2>&1 \
	     && grep -q 'DONE (PASS' $(BUILD)/formal/$$n.log; then \
	    cpu=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' $(BUILD)/formal/$$n.log | tail -n 1); \
	    echo "PASS   formal $$n  ($$depth, $$(( $$(date +%s) - start )) s, $${cpu:-?} s of process time)"; pass=$$((pass+1)); \
	  else echo "FAIL   formal $$n  ($$depth, $(BUILD)/formal/$$n.log)"; fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# layout: each top of PNR_TOPS synthesized at reduced size, laid out by OpenROAD-flow-scripts under the
# router, timed at both corners, proved against its RTL, and its netlist run from X through reset
PNR_JOBS ?= $(words $(PNR_TOPS))
PNR_CORES ?= $(shell echo $$(( $(JOBS) / $(PNR_JOBS) > 1 ? $(JOBS) / $(PNR_JOBS) : 1 )))
# PNR_KEEP_SYNTH=1 lays out the netlist of an earlier synthesis of the same top, where there is one
# the databases of the flow's steps before the last are deleted once the flow ends, because the seven
# layouts at once fill some 65 GB with them; PNR_KEEP_STAGES=1 keeps them
# the flow's goal, the whole flow when empty; cts stops after the clock tree, whose insertion delay it reports
PNR_FLOW_GOAL ?=
ASAP7 = $(FLOW_HOME)/platforms/asap7
ASAP7_CELL_MODELS = $(wildcard $(ASAP7)/verilog/stdcell/*RVT*.v) $(ASAP7)/verilog/stdcell/empty.v
asap7_libs = $(addprefix $(ASAP7)/lib/NLDM/asap7sc7p5t_,AO_RVT_$(1)_nldm_211120.lib.gz INVBUF_RVT_$(1)_nldm_220122.lib.gz \
	OA_RVT_$(1)_nldm_211120.lib.gz SIMPLE_RVT_$(1)_nldm_211120.lib.gz SEQ_RVT_$(1)_nldm_220123.lib) \
	$(wildcard $(ASAP7)/lib/NLDM/fakeram7_*.lib $(ASAP7)/lib/NLDM/fakeregfile_*.lib)

pnr:
	@[ -n "$(FLOW_HOME)" ] || { echo "ERROR  FLOW_HOME is not set"; echo "0 passed, 1 failed"; exit 1; }
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_TOPS)) || true
	@$(PYTHON) syn/pnr_summary.py $(BUILD)/pnr $(PNR_TOPS) | tee $(BUILD)/pnr/summary.txt

# every step runs and leaves its own log, and synthesis and the layout their exit status (synth/synth.rc,
# flow.rc), so that the summary names each unmet criterion
# the flow's own make runs alone, because its steps write side files that a parallel make does not wait for
# a shipped build runs as lme_top from its file list, and its routed netlist runs the smoke test of the testbench
# equivalence is proved in two steps, the synthesized netlist against the RTL, one kept unit at a time
# with the units below it as black boxes, and the routed netlist against the synthesized one, register
# by register, since the layout moves no register
pnr_design = $(if $(filter $(1),$(BUILDS)),lme_top,$(1))
pnr_files = $(if $(filter $(1),$(BUILDS)),$($(1)_FILES),$(2)/files.f)
pnr_xcheck = $(if $(filter $(1),$(BUILDS)),\
	$(GATE_SIM) +define+LME_GATE rtl/lme_pkg.sv -f dv/tb/tb_files.f $(2)/flow/results/asap7/lme_top/base/6_final.v $(ASAP7_CELL_MODELS) $(MACRO_MODELS) \
	  --top tb_lme_top --seed 1 $($(1)_PNR_PARAMS) +test=smoke,\
	$(GATE_SIM) -I dv/gate $(2)/flow/results/asap7/$(1)/base/6_final.v $(ASAP7_CELL_MODELS) $(MACRO_MODELS) dv/gate/tb_gate_$(1).sv --top tb_gate_$(1))

pnr-%:
	@d=$(BUILD)/pnr/$*; top=$(call pnr_design,$*); \
	$(if $(PNR_KEEP_SYNTH),mkdir -p $$d && find $$d -mindepth 1 -maxdepth 1 ! -name synth -exec rm -rf {} +,rm -rf $$d); mkdir -p $$d/flow; \
	$(if $(filter $*,$(BUILDS)),,$(call unit_list,$*,$$d/files.f);) \
	$(if $(PNR_KEEP_SYNTH),[ -s $$d/synth/$$top.v ] ||) { mkdir -p $$d/synth; SYNTH_KEEP='$($*_PNR_KEEP)' \
	  $(SYNTH_SCRIPT) $$top $(call pnr_files,$*,$$d) syn/lme_top.sdc $$d/synth $($*_PNR_PARAMS); echo $$? > $$d/synth/synth.rc; }; \
	[ "$$(cat $$d/synth/synth.rc 2>/dev/null)" = 0 ] || echo "FAIL   synth $*"; \
	( cd $$d/flow && MAKEFLAGS= make -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	    PNR_TOP=$$top PNR_NETLIST=$(abspath $(BUILD))/pnr/$*/synth/$$top.v WORK_HOME=$(abspath $(BUILD))/pnr/$*/flow \
	    OPENROAD_EXE=$$(command -v $(PNR_EXE)) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_GOAL) ) > $$d/flow.log 2>&1; echo $$? > $$d/flow.rc; \
	[ "$$(cat $$d/flow.rc)" = 0 ] || echo "FAIL   layout $*  ($$d/flow.log)"; \
	$(if $(PNR_KEEP_STAGES),,find $$d/flow/results -name '*.odb' ! -name '6_final.odb' -delete;) \
	for corner in WC:SS BC:FF; do \
	  SIGNOFF_TOP=$$top SIGNOFF_DIR=$$d/flow/results/asap7/$$top/base SIGNOFF_SDC=syn/lme_top.sdc SIGNOFF_CORNER=$${corner%:*} \
	  SIGNOFF_LIBS="$$( [ $${corner#*:} = SS ] && echo '$(call asap7_libs,SS)' || echo '$(call asap7_libs,FF)' )" \
	  sta -no_init -exit syn/signoff.tcl > $$d/signoff_$${corner%:*}.log 2>&1; \
	done; \
	$(EQUIV_UNITS_SCRIPT) $$top $$d/synth $$d/synth/$$top.v $$d/equiv/synth; \
	$(EQUIV_SCRIPT) $$top $$d/synth $$d/flow/results/asap7/$$top/base/6_final.v $$d/equiv/layout $$d/synth/$$top.v; \
	$(call pnr_xcheck,$*,$$d) > $$d/xcheck.log 2>&1; echo $$? > $$d/xcheck.rc

# the tests of dv/coverage_tests in Verilator, merged line, branch and cover point counts
coverage:
	@$(PYTHON) scripts/coverage.py -j $(JOBS) --out $(BUILD)/coverage --compile-timeout $(COMPILE_TIMEOUT)

# every step runs even when an earlier one fails, and the closing line sums their counts
ci:
	@mkdir -p $(BUILD)/ci; pass=0; fail=0; \
	for step in lint test elab mutants coverage formal; do \
	  echo "== $$step"; \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$step 2>&1 | tee $(BUILD)/ci/$$step.log; rc=$${PIPESTATUS[0]}; \
	  counts=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/ci/$$step.log | tail -n 1); \
	  if [ -z "$$counts" ]; then echo "ERROR  $$step gave no count"; fail=$$((fail+1)); continue; fi; \
	  p=$${counts%% passed*}; f=$${counts#*, }; f=$${f%% failed}; \
	  if [ $$rc -ne 0 ] && [ $$f -eq 0 ]; then echo "ERROR  $$step exited $$rc"; f=1; fi; \
	  pass=$$((pass+p)); fail=$$((fail+f)); \
	done; \
	echo "== ci"; echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

check-tools:
	@missing=0; for t in $(TEAM_TOOLS) verilator verilator_coverage slang sby yosys yosys-abc yosys-smtbmc bitwuzla python3 shuf; do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; missing=1; }; done; exit $$missing

versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version; sby --version; rumur --version 2>&1 | head -n 1

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/test-verilator $(BUILD)/mutants $(BUILD)/model $(BUILD)/synth $(BUILD)/pnr $(BUILD)/formal $(BUILD)/coverage $(BUILD)/ci
