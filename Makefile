# ucalegon-switch: the sign-off checks (lint, test, elab, formal, coverage, mutants) and pnr for a release.
# `make ci` is the CI command; it runs every check and ends with "N passed, N failed".
SHELL := /bin/bash
.DEFAULT_GOAL := ci
.PHONY: ci lint test elab coverage formal mutants pnr summary clean

BUILD := build
RESULTS := $(BUILD)/results
# One compiler cache for every simulation build (test, coverage, mutants): the mutants' baseline
# builds equal the test phase's, and every build shares the Verilator runtime library.
SIM_CCACHE := $(BUILD)/ccache
PYTHON ?= python3
# Keep Python's byte-code caches out of the source tree.
export PYTHONDONTWRITEBYTECODE := 1

RTL_V := $(wildcard rtl/*.v)
HDL_FILES := $(RTL_V) $(wildcard rtl/include/*.vh rtl/checkers/*.sv tb/*.sv tb/*/*.sv tb/*/*.svh tb/*/*.v \
  formal/*.sv)
CHECKERS_F := rtl/checkers/checkers.f
# The released element and fabric's test lists (also the coverage and mutants runs), then
# every companion block's tests/cases/<block>*.list.
RELEASED_LISTS := tests/cases/element.list tests/cases/element_fuzz.list tests/cases/fabric.list
TEST_LISTS := $(RELEASED_LISTS) $(filter-out $(RELEASED_LISTS) tests/cases/configs.list,$(wildcard tests/cases/*.list))

# Companion blocks: each tests/cases/<block>.configs names its RTL tops ("top <module>[@<label>]
# <file list> [NAME=VALUE ...]", a label for a module checked at more than one parameter set)
# and its benches ("bench <name> <top> <RTL list> <bench list> <checker list> [cxx=O0]");
# every top is linted and elaborated, every bench linted.
CFG_FILES := $(wildcard tests/cases/*.configs)
BLOCK_TOPS := $(shell awk '$$1=="top"{print $$2}' $(CFG_FILES) /dev/null)
BLOCK_BENCHES := $(shell awk '$$1=="bench"{print $$2}' $(CFG_FILES) /dev/null)
top_field = $(shell awk -v t=$(1) '$$1=="top" && $$2==t {print $$$(2)}' $(CFG_FILES))
top_module = $(firstword $(subst @, ,$(1)))
top_gflags = $(shell awk -v t=$(1) '$$1=="top" && $$2==t {for (i=4; i<=NF; i++) printf "-G%s ", $$i}' $(CFG_FILES))
bench_field = $(shell awk -v b=$(1) '$$1=="bench" && $$2==b {print $$$(2)}' $(CFG_FILES))
bench_args = -f $(call bench_field,$(1),4) -f $(call bench_field,$(1),6) -f $(call bench_field,$(1),5)

# Element variants linted and elaborated: name and FS_DELAY NIBBLE_SEL STRIP_ROUTE ROUTE_SWAP_EN
VARIANTS := original front back fwd0 nib1 swap0
params_original := 0 0 1 0
params_front := 5 0 0 1
params_back := 8 1 1 0
params_fwd0 := 0 0 0 0
params_nib1 := 0 1 1 0
params_swap0 := 0 0 1 1
gflags = $(shell set -- $(params_$(1)); echo -GFS_DELAY=$$1 -GNIBBLE_SEL=$$2 -GSTRIP_ROUTE=$$3 -GROUTE_SWAP_EN=$$4)
slang_gflags = $(shell set -- $(params_$(1)); echo -G FS_DELAY=$$1 -G NIBBLE_SEL=$$2 -G STRIP_ROUTE=$$3 -G ROUTE_SWAP_EN=$$4)

# record(name, command): runs one check, keeps its log, writes PASS or FAIL for the summary.
define record
@mkdir -p $(RESULTS); \
if ( $(2) ) > $(RESULTS)/$(1).log 2>&1; then echo PASS > $(RESULTS)/$(1).result; echo "PASS  $(1)"; \
else echo FAIL > $(RESULTS)/$(1).result; echo "FAIL  $(1) (log: $(RESULTS)/$(1).log)"; \
tail -n 25 $(RESULTS)/$(1).log; exit 1; fi
endef

# CI runs the sign-off in phases, each a sub-make with -k so that every check is recorded: lint and
# elab first (single-threaded checks sharing every core), then formal beside the simulation phases
# (test, coverage, mutants, one after another, each runner on every core). The simulation phases
# run under nice, so the builds take only the cores the proofs leave idle and the proofs keep their
# wall-clock margin. A phase that stops without recording a failed check of its own (a crashed
# script, say) still fails CI.
NPROC := $(shell nproc)
SIM_NICE := 10
# ci_phase(name, make arguments, result prefixes): one phase and its fallback failure record.
ci_phase = $(MAKE) --no-print-directory -k $(2) || \
  grep -qs '^FAIL' $(foreach p,$(3),$(RESULTS)/$(p).*result) || \
  echo "FAIL make stopped without recording a failed check ($(2))" > $(RESULTS)/make.$(1).result
ci:
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	@$(call ci_phase,lint_elab,-j $(NPROC) lint elab,lint elab)
	@{ $(call ci_phase,formal,-j $(NPROC) formal,formal); } & \
	for phase in test coverage mutants; do \
	  nice -n $(SIM_NICE) $(call ci_phase,$$phase,$$phase,$$phase); \
	done; \
	wait
	@$(PYTHON) tb/run_tests.py --summary --results $(RESULTS)

summary:
	@$(PYTHON) tb/run_tests.py --summary --results $(RESULTS)

# ---------------------------------------------------------------- lint
# slang fails on any warning. Verible's format lays out the inner loop of a nested for
# without begin at the outer loop's indent, which slang's misleading-indentation check flags.
SLANG := slang -q -Wextra -Werror -Wno-misleading-indentation
LINT_CHECKS := $(addprefix lint.verilator.,$(VARIANTS) fabric element_tb element_fuzz_tb fabric_tb formal gate_tb) \
  $(addprefix lint.slang.,$(VARIANTS) fabric element_tb element_fuzz_tb fabric_tb formal gate_tb) lint.verible \
  $(addprefix lint.verilator.top.,$(BLOCK_TOPS)) $(addprefix lint.slang.top.,$(BLOCK_TOPS)) \
  $(addprefix lint.verilator.tb.,$(BLOCK_BENCHES)) $(addprefix lint.slang.tb.,$(BLOCK_BENCHES)) \
  lint.filelists
lint: $(LINT_CHECKS)

lint.verilator.top.%:
	$(call record,$@,verilator --lint-only -Wall -f $(call top_field,$*,3) --top-module $(call top_module,$*) $(call top_gflags,$*))
lint.slang.top.%:
	$(call record,$@,$(SLANG) -f $(call top_field,$*,3) --top $(call top_module,$*) $(call top_gflags,$*))
lint.verilator.tb.%:
	$(call record,$@,verilator --lint-only -Wall --timing --assert $(call bench_args,$*) --top-module $(call bench_field,$*,3))
lint.slang.tb.%:
	$(call record,$@,$(SLANG) $(call bench_args,$*) --top $(call bench_field,$*,3))

lint.verilator.%:
	$(call record,$@,verilator --lint-only -Wall -f rtl/element.f --top-module ucs_element $(call gflags,$*))
lint.verilator.fabric:
	$(call record,$@,verilator --lint-only -Wall --assert -f rtl/fabric.f -f $(CHECKERS_F) --top-module ucs_fabric16)
lint.verilator.element_tb:
	$(call record,$@,verilator --lint-only -Wall --timing --assert -f rtl/element.f -f $(CHECKERS_F) -f tb/element_tb.f --top-module ucs_element_tb)
lint.verilator.element_fuzz_tb:
	$(call record,$@,verilator --lint-only -Wall --timing --assert -f rtl/element.f -f $(CHECKERS_F) -f tb/element_fuzz_tb.f --top-module ucs_element_fuzz_tb)
lint.verilator.fabric_tb:
	$(call record,$@,verilator --lint-only -Wall --timing --assert -f rtl/fabric.f -f $(CHECKERS_F) -f tb/fabric_tb.f --top-module ucs_fabric_tb)

lint.verilator.formal:
	$(call record,$@,verilator --lint-only -Wall -f rtl/element.f formal/ucs_element_props.sv --top-module ucs_element_props && \
	  verilator --lint-only -Wall -f rtl/element.f formal/ucs_swap_tieoff_wrap.sv --top-module ucs_swap_tieoff_wrap && \
	  verilator --lint-only -Wall -f rtl/lib.f formal/ucs_lib_async_fifo_props.sv --top-module ucs_lib_async_fifo_props)

lint.verilator.gate_tb:
	$(call record,$@,verilator --lint-only -Wall --timing --timescale 1ns/10ps -f rtl/element.f tb/gate/ucs_element_gate_tb.v --top-module ucs_element_gate_tb)

lint.slang.%:
	$(call record,$@,$(SLANG) -f rtl/element.f --top ucs_element $(call slang_gflags,$*))
lint.slang.fabric:
	$(call record,$@,$(SLANG) -f rtl/fabric.f -f $(CHECKERS_F) --top ucs_fabric16)
lint.slang.element_tb:
	$(call record,$@,$(SLANG) -f rtl/element.f -f $(CHECKERS_F) -f tb/element_tb.f --top ucs_element_tb)
lint.slang.element_fuzz_tb:
	$(call record,$@,$(SLANG) -f rtl/element.f -f $(CHECKERS_F) -f tb/element_fuzz_tb.f --top ucs_element_fuzz_tb)
lint.slang.fabric_tb:
	$(call record,$@,$(SLANG) -f rtl/fabric.f -f $(CHECKERS_F) -f tb/fabric_tb.f --top ucs_fabric_tb)

lint.slang.formal:
	$(call record,$@,$(SLANG) -f rtl/element.f formal/ucs_element_props.sv --top ucs_element_props && \
	  $(SLANG) -f rtl/element.f formal/ucs_swap_tieoff_wrap.sv --top ucs_swap_tieoff_wrap && \
	  $(SLANG) -f rtl/lib.f formal/ucs_lib_async_fifo_props.sv --top ucs_lib_async_fifo_props)

lint.slang.gate_tb:
	$(call record,$@,$(SLANG) --timescale 1ns/10ps -f rtl/element.f tb/gate/ucs_element_gate_tb.v --top ucs_element_gate_tb)

# The merged file lists of the benches that hold several blocks are generated from the block
# lists (tb/gen_filelist.py); a list that differs from what the generator writes fails.
lint.filelists:
	$(call record,$@,$(PYTHON) tb/gen_filelist.py --check)

lint.verible:
	$(call record,$@,rc=0; for f in $(HDL_FILES); do verible-verilog-format --verify $$f || { echo "needs formatting: $$f"; rc=1; }; done; exit $$rc)

# ---------------------------------------------------------------- test
# Every run of every test list, with assertions and the bound checkers on; test-<block> runs
# one block's lists (tests/cases/<block>*.list).
test:
	@mkdir -p $(RESULTS)
	$(PYTHON) tb/run_tests.py --build $(BUILD)/sim --results $(RESULTS) --ccache $(SIM_CCACHE) $(TEST_LISTS)
test-%:
	@mkdir -p $(RESULTS)
	$(PYTHON) tb/run_tests.py --build $(BUILD)/sim --results $(RESULTS) --ccache $(SIM_CCACHE) $(filter-out tests/cases/configs.list,$(wildcard tests/cases/$**.list))

# ---------------------------------------------------------------- elab
# Yosys reads the whole design through slang for every top and variant and fails on any
# latch, combinational loop, undriven or multiply driven net.
ELAB_CHECKS := $(addprefix elab.,$(VARIANTS) board fabric) $(addprefix elab.top.,$(BLOCK_TOPS))
elab: $(ELAB_CHECKS)
elab_script = read_slang -f $(1) --top $(2) $(3); hierarchy -check -top $(2); proc; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; flatten; opt_clean; check -assert

elab.top.%:
	$(call record,$@,TMPDIR=/tmp yosys -q -p '$(call elab_script,$(call top_field,$*,3),$(call top_module,$*),$(call top_gflags,$*))')
elab.%:
	$(call record,$@,TMPDIR=/tmp yosys -q -p '$(call elab_script,rtl/element.f,ucs_element,$(call slang_gflags,$*))')
elab.board:
	$(call record,$@,TMPDIR=/tmp yosys -q -p '$(call elab_script,rtl/fabric.f,ucs_fabric_board,)')
elab.fabric:
	$(call record,$@,TMPDIR=/tmp yosys -q -p '$(call elab_script,rtl/fabric.f,ucs_fabric16,)')

# ---------------------------------------------------------------- coverage
# Every run of the released test lists built with line, toggle and cover-point coverage, counted
# per instance; fails below 90% of the lines, branches or toggle bits (both directions) of the
# element and fabric RTL, on an exclusion without a reason or one that hides a reached point, and
# on any checker or bench cover point never hit.
coverage:
	$(call record,coverage,$(PYTHON) tb/run_tests.py --coverage $(BUILD)/coverage --ccache $(SIM_CCACHE) $(RELEASED_LISTS) && $(PYTHON) tb/coverage_check.py $(BUILD)/coverage)

# ---------------------------------------------------------------- mutants
# Thirty one-line RTL faults (deliberate test bugs, applied to copies under build/mutants/), each
# run against the test tests/cases/mutants.tsv names twice: built with the bound checkers and
# without them (model scoreboard, end-to-end checker and bench checks alone). A fault marked
# equivalent is re-proved by eqy once on every run. Fails on a survivor, an error, or more than
# two waivers in either column.
mutants:
	$(call record,mutants,$(PYTHON) tb/run_mutants.py --build $(BUILD)/mutants --ccache $(SIM_CCACHE))

# ---------------------------------------------------------------- formal
# Every formal/<name>.sby (all its tasks: prove tasks with an unbounded engine, cover tasks for
# reachability) and every formal/<name>.eqy equivalence check is one check, formal.sby.<name> or
# formal.eqy.<name>; a fail, unknown or time-out fails. sby runs its tasks and eqy its
# partitions on every core; under make -j they take their jobs from make's jobserver instead, so
# that the checks run side by side within make's job count (eqy's own make joins the jobserver
# only when eqy is given no -j).
FORMAL_CHECKS := $(patsubst formal/%.sby,formal.sby.%,$(wildcard formal/*.sby)) \
  $(patsubst formal/%.eqy,formal.eqy.%,$(wildcard formal/*.eqy))
formal: $(FORMAL_CHECKS)
formal.sby.%:
	$(call record,$@,mkdir -p $(BUILD)/formal && TMPDIR=/tmp sby -f -j $$(nproc) --prefix $(BUILD)/formal/$* formal/$*.sby)
formal.eqy.%:
	$(call record,$@,mkdir -p $(BUILD)/formal && TMPDIR=/tmp eqy -f $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $$(nproc)) -d $(BUILD)/formal/$* formal/$*.eqy)

# ---------------------------------------------------------------- pnr (release, outside CI)
# The stock OpenROAD flow on ASAP7 for each block, then flow/check_reports.py (routed nets,
# router DRC, setup and hold slack at WC and BC) and, for the element, the gate-level reset
# check in Icarus. Runs in a folder outside the repository.
PNR_BUILD ?= /tmp/ucs_pnr
pnr:
	flow/run_pnr.sh element $(PNR_BUILD)/element
	flow/run_pnr.sh fabric16 $(PNR_BUILD)/fabric16

# ---------------------------------------------------------------- synth (companion blocks, outside CI)
# The stock OpenROAD flow through floorplan for flow/<block>/config.mk, then the worst setup and
# hold slack per clock at WC and BC; fails on a missing figure or a negative setup slack.
SYNTH_BUILD ?= /tmp/ucs_synth
synth-%:
	flow/run_synth.sh $* $(SYNTH_BUILD)/$*

clean:
	rm -rf $(BUILD)
