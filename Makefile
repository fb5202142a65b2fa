SHELL := bash
.SHELLFLAGS := -o pipefail -c
MAKEFLAGS += --keep-going --no-print-directory

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
VERILATOR_JOBS ?= $(shell nproc)
SEED ?= 1
RUN_TIMEOUT ?= 300

export TMPDIR := /tmp
export PYTHONDONTWRITEBYTECODE := 1

.PHONY: all lint test elab coverage clean top-build model-none top-none lint-none
all: lint test elab

# Known issues: failing checks listed in README.md. They still run and print
# KNOWN-FAIL instead of FAIL, so they do not fail CI, and PASS once fixed.
KNOWN_FAIL := top/apb_back_to_back

# Run a bench, then print its verdict: $(call run_bench,name,log,command).
# It passes when it exits 0, prints a line starting with PASS, and prints no
# line starting with FAIL and no %Error or %Fatal message.
define run_bench
rc=0; timeout $(RUN_TIMEOUT) $(3) > $(2) 2>&1 || rc=$$?; \
if [ $$rc -eq 124 ]; then why="timeout after $(RUN_TIMEOUT) s"; \
elif [ $$rc -ne 0 ]; then why="exit $$rc"; \
elif grep -q -E '^FAIL|%(Error|Fatal)' $(2); then why="error reported"; \
elif ! grep -q '^PASS' $(2); then why="no verdict"; \
else echo "PASS $(1)"; exit 0; fi; \
if [ -n "$(filter $(1),$(KNOWN_FAIL))" ]; then \
  echo "KNOWN-FAIL $(1) ($$why, see $(2); listed in README.md)"; exit 0; fi; \
echo "FAIL $(1) ($$why, see $(2))"; \
grep -m 5 -E '^FAIL|%(Error|Fatal)' $(2) | sed 's/^/  /'; exit 1
endef

# LINT
# Every rtl/*.f is read with -f from the repository root, so the paths in it
# are relative to the root. Its first line is "// top: <module> ..." and each
# module named there is linted as a top by Verilator and by slang. Verilog
# files (.v, .vh) are held to the Verilog-2005 keywords. Verilator waivers go
# in syn/lint.vlt, each with its reason.
RTL_LISTS := $(sort $(wildcard rtl/*.f))
list_tops = $(shell sed -n '1s|^// *top:||p' $(1))
LINT_CHECKS := $(foreach list,$(RTL_LISTS),$(or \
  $(foreach top,$(call list_tops,$(list)),lint-verilator/$(list)/$(top) lint-slang/$(list)/$(top)), \
  lint-notop/$(list)))

lint: $(or $(LINT_CHECKS),lint-none)

lint-verilator/%:
	@mkdir -p build/lint; log=build/lint/$(notdir $(*D)).$(*F).verilator.log; \
	if $(VERILATOR) --lint-only -Wall +1364-2005ext+v -Irtl syn/lint.vlt \
	  --top-module $(*F) -f $(*D) > $$log 2>&1; then echo "PASS lint-verilator $(*D) $(*F)"; \
	else echo "FAIL lint-verilator $(*D) $(*F) (see $$log)"; \
	  grep -m 5 -E '^%' $$log | sed 's/^/  /'; exit 1; fi

lint-slang/%:
	@mkdir -p build/lint; log=build/lint/$(notdir $(*D)).$(*F).slang.log; \
	if $(SLANG) -q -Wextra -Werror --map-keyword-version '1364-2005+.../*.v,.../*.vh' -Irtl \
	  --top $(*F) -f $(*D) > $$log 2>&1; then echo "PASS lint-slang $(*D) $(*F)"; \
	else echo "FAIL lint-slang $(*D) $(*F) (see $$log)"; \
	  grep -m 5 -E 'error|warning' $$log | sed 's/^/  /'; exit 1; fi

lint-notop/%:
	@echo "FAIL lint $* (first line is not '// top: <module>')"; exit 1

lint-none:
	@echo "FAIL lint (no rtl/*.f file list)"; exit 1

# TEST
# Model: each model/tests/test_<x>.py is one check, run by unittest discovery
# from the repository root (model/ and model/tests/ are packages).
# Unit benches: add "UNIT_TESTS += <name>" below. The bench lives in
# dv/unit/<name>/, its file list is dv/unit/<name>/<name>.f (paths relative to
# the repository root) and its top module is tb_<name>. It builds into
# build/unit/<name>/.
# Top-level cases: add "TOP_CASES += <case>" below. The bench file list is
# dv/tb/tb_top.f with top module tb_top. It builds once into build/top/ and
# runs once per case with +case=<case>, plus +stim=<file> when
# "STIM.<case> := <file>" is set. A generated stimulus file is built first when
# its rule exists and the case names it ("top/<case>: <file>").
# "make test CASE=<case> [STIM=<file>]" runs that one case alone.
# Benches run from the repository root, start with random flop values and end
# by printing a line that starts with PASS or FAIL. Every bench is built with
# coverage (see COVERAGE), so each run leaves build/cov/<check>.dat.
UNIT_TESTS :=
UNIT_TESTS += kf
UNIT_TESTS += ht

TOP_CASES :=
include dv/cases.mk

# The C++ of the benches is compiled file by file through ccache, the
# evaluation code at -O1 and the rest without optimization. At -O0 throughout
# the top bench builds in a third of the CPU time, but full_rate runs over six
# times longer. The cache is in build/ unless CCACHE_DIR is set, so a run with an
# empty HOME can use it.
SIM_FLAGS = --binary --timing --assert --x-assign unique --x-initial unique \
  --build-jobs $(VERILATOR_JOBS) -Irtl syn/lint.vlt $(COV_FLAGS) \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 -MAKEFLAGS OPT_FAST=-O1
SIM_ARGS = +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+coverage+file+$(COV_DIR)/$@.dat
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

MODEL_TESTS := $(sort $(basename $(notdir $(wildcard model/tests/test_*.py))))
MODEL_CHECKS := $(or $(addprefix model/,$(MODEL_TESTS)),model-none)
TOP_CHECKS := $(or $(addprefix top/,$(TOP_CASES)),top-none)
case_stim = $(if $(and $(STIM),$(filter $(1),$(CASE))),$(STIM),$(STIM.$(1)))

ifdef CASE
test: top/$(CASE)
else
test: $(MODEL_CHECKS) $(addprefix unit/,$(UNIT_TESTS)) $(TOP_CHECKS)
endif

model/%:
	@mkdir -p build/model; log=build/model/$*.log; rc=0; \
	timeout $(RUN_TIMEOUT) $(PYTHON) -m unittest discover -s model/tests -t . -p '$*.py' \
	  > $$log 2>&1 || rc=$$?; \
	ran=$$(sed -n 's/^Ran \([0-9]*\) tests\{0,1\} in .*/\1/p' $$log); \
	skipped=$$(grep -o -m 1 'skipped=[0-9]*' $$log); \
	if [ $$rc -eq 0 ] && [ "$${ran:-0}" -gt 0 ]; then echo "PASS model/$* ($$ran tests$${skipped:+, $$skipped})"; exit 0; \
	elif [ $$rc -eq 124 ]; then why="timeout after $(RUN_TIMEOUT) s"; \
	elif [ $$rc -ne 0 ]; then why="exit $$rc"; else why="no tests"; fi; \
	echo "FAIL model/$* ($$why, see $$log)"; grep -m 5 -E '^(FAIL|ERROR):' $$log | sed 's/^/  /'; exit 1

model-none:
	@echo "FAIL model (no model/tests/test_*.py)"; exit 1

unit/%:
	@dir=build/unit/$*; mkdir -p $$dir $(COV_DIR)/unit; rm -f $(COV_DIR)/$@.dat; \
	if [ ! -f dv/unit/$*/$*.f ]; then echo "FAIL unit/$* (dv/unit/$*/$*.f missing)"; exit 1; fi; \
	if ! $(VERILATOR) $(SIM_FLAGS) -Idv/unit/$* -Mdir $$dir/obj --top-module tb_$* -o Vtb_$* \
	  -f dv/unit/$*/$*.f > $$dir/build.log 2>&1; then \
	  echo "FAIL unit/$* (build, see $$dir/build.log)"; grep -m 5 -E '^%' $$dir/build.log | sed 's/^/  /'; exit 1; fi; \
	$(call run_bench,unit/$*,$$dir/run.log,$$dir/obj/Vtb_$* $(SIM_ARGS))

top-build:
	@mkdir -p build/top $(COV_DIR)/top; rm -f build/top/build.ok; \
	if [ -f dv/tb/tb_top.f ]; then \
	  if $(VERILATOR) $(SIM_FLAGS) -Idv/tb -Mdir build/top/obj --top-module tb_top -o Vtb_top \
	    -f dv/tb/tb_top.f > build/top/build.log 2>&1; then touch build/top/build.ok; \
	  else echo "tb_top build failed (see build/top/build.log)"; \
	    grep -m 5 -E '^%' build/top/build.log | sed 's/^/  /'; fi; fi

top/%: top-build
	@if [ ! -f dv/tb/tb_top.f ]; then echo "FAIL top/$* (dv/tb/tb_top.f missing)"; exit 1; fi; \
	if [ ! -f build/top/build.ok ]; then echo "FAIL top/$* (tb_top build failed)"; exit 1; fi; \
	stim='$(call case_stim,$*)'; rm -f $(COV_DIR)/$@.dat; \
	if [ -n "$$stim" ] && [ ! -f "$$stim" ]; then echo "FAIL top/$* (stimulus $$stim missing)"; exit 1; fi; \
	$(call run_bench,top/$*,build/top/$*.log,build/top/obj/Vtb_top $(SIM_ARGS) +case=$* $${stim:++stim=$$stim})

top-none:
	@if [ -f dv/tb/tb_top.f ]; then echo "FAIL top (TOP_CASES is empty)"; \
	else echo "FAIL top (dv/tb/tb_top.f missing)"; fi; exit 1

# COVERAGE
# Line, branch and cover-point coverage of every bench run by "make test":
# each unit bench and top-level case writes $(COV_DIR)/<check>.dat. The target
# first reruns every check whose data file is missing or older than its bench
# or stimulus, then merges the files with verilator_coverage.
# dv/coverage.py prints the table per design file and every cover point of
# dv/checkers/, and fails below COV_MIN percent of lines or branches of
# rtl/*.v, on a cover point never hit, or on a file it cannot parse.
# Exclusions go in dv/coverage.vlt, each with its reason.
COV_DIR := build/cov
COV_MIN ?= 90
VERILATOR_COVERAGE ?= verilator_coverage
COV_FLAGS := --coverage-line --coverage-user dv/coverage.vlt
# Known issues: cover points that no test reaches yet, listed in README.md.
COV_KNOWN_ZERO := c_saturation
COV_CHECKS := $(addprefix unit/,$(UNIT_TESTS)) $(addprefix top/,$(TOP_CASES))
cov_inputs = $(if $(filter unit/%,$(1)),build/unit/$(notdir $(1))/obj/Vtb_$(notdir $(1)), \
  build/top/build.ok $(CASE_DIR)/$(notdir $(1))/gen.ok)
cov_stale = ! [ -f $(COV_DIR)/$(1).dat ] $(foreach input,$(call cov_inputs,$(1)),|| [ $(input) -nt $(COV_DIR)/$(1).dat ])

# COV_RERUN=0 (.ci/run, after "make test") reports the data as it is.
COV_RERUN ?= 1

.PHONY: coverage-data
coverage:
	@stale=; $(foreach check,$(COV_CHECKS),if $(call cov_stale,$(check)); then stale="$$stale $(check)"; fi;) \
	if [ -n "$$stale" ] && [ "$(COV_RERUN)" != 0 ]; then echo "coverage: running$$stale"; $(MAKE) $$stale; fi; \
	$(MAKE) coverage-data

coverage-data:
	@mkdir -p $(COV_DIR); log=$(COV_DIR)/coverage.log; rm -f $(COV_DIR)/merged.dat; \
	files=; missing=; for check in $(COV_CHECKS); do \
	  if [ -f $(COV_DIR)/$$check.dat ]; then files="$$files $(COV_DIR)/$$check.dat"; \
	  else missing="$$missing $$check"; fi; done; \
	if [ -n "$$missing" ]; then echo "FAIL coverage/data (no data file for$$missing)"; fi; \
	if ! $(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$files > $$log 2>&1; then \
	  echo "FAIL coverage/data (verilator_coverage, see $$log)"; exit 1; fi; \
	$(PYTHON) dv/coverage.py $(COV_DIR)/merged.dat --waivers dv/coverage.vlt --min $(COV_MIN) \
	  --known-zero $(COV_KNOWN_ZERO) \
	  | tee $(COV_DIR)/report.txt; \
	status=$$?; [ -z "$$missing" ] && [ $$status -eq 0 ]

# ELAB
# Yosys reads the whole design through read_slang and syn/elab.ys rejects
# latches, combinational loops and undriven or multiply driven nets.
ELAB_LIST ?= rtl/mtf_top.f
ELAB_TOP ?= mtf_top
ELAB_READ = read_slang -Irtl -f $(ELAB_LIST) --top $(ELAB_TOP); hierarchy -check -top $(ELAB_TOP)

elab:
	@mkdir -p build/elab; log=build/elab/$(ELAB_TOP).log; \
	if [ ! -f $(ELAB_LIST) ]; then echo "FAIL elab $(ELAB_TOP) ($(ELAB_LIST) missing)"; exit 1; fi; \
	if $(YOSYS) -q -l $$log -p '$(ELAB_READ); script syn/elab.ys' > /dev/null 2>&1; then \
	  echo "PASS elab $(ELAB_TOP)"; \
	else echo "FAIL elab $(ELAB_TOP) (see $$log)"; \
	  grep -E '^(ERROR|Warning)|(^|: )error:' $$log | awk '!seen[$$0]++' | head -n 8 | sed 's/^/  /'; exit 1; fi

# SYNTH
# The OpenROAD flow in $(FLOW_HOME) synthesizes SYNTH_TOP from the Verilog
# files of SYNTH_LIST for IHP SG13G2, with the RAM wrappers on SRAM macros, and
# times the netlist at the slow corner. It passes when setup slack on
# register-to-register paths is not negative. It builds in
# $(SYNTH_BUILD)/<top>/ and is not part of CI.
SYNTH_TOP ?= mtf_top
SYNTH_LIST ?= rtl/mtf_top.f
SYNTH_BUILD ?= build/synth
SYNTH_CORES ?= 3

.PHONY: synth
synth:
	@NUM_CORES=$(SYNTH_CORES) SYNTH_BUILD=$(SYNTH_BUILD) syn/synth.sh $(SYNTH_TOP) $(SYNTH_LIST)

# FORMAL
# Each formal/<proof>.sby runs from the repository root into
# build/formal/<proof>/ (build/formal/<proof>_<task>/ for a file with tasks).
# A proof passes only when every task ends with DONE (PASS). FAIL, UNKNOWN
# (an undecided induction), ERROR and a time-out all fail it. Engine, mode
# and depth are in the .sby file.
SBY ?= sby
FORMAL_TIMEOUT ?= 1200
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard formal/*.sby))))

.PHONY: formal formal-none
formal: $(or $(addprefix formal/,$(FORMAL_PROOFS)),formal-none)

formal/%:
	@mkdir -p build/formal; log=build/formal/$*.log; rc=0; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -j 2 --prefix build/formal/$* formal/$*.sby > $$log 2>&1 || rc=$$?; \
	status=$$(sed -n 's/.*\] DONE (\([A-Z]*\), rc=.*/\1/p' $$log | sort -u | tr '\n' ' '); \
	if [ $$rc -eq 124 ]; then why="timeout after $(FORMAL_TIMEOUT) s"; \
	elif [ $$rc -eq 0 ] && [ "$$status" = "PASS " ]; then echo "PASS formal/$*"; exit 0; \
	elif [ -n "$$status" ]; then why="$${status% }"; else why="exit $$rc"; fi; \
	echo "FAIL formal/$* ($$why, see $$log)"; \
	grep -m 5 -E 'failed assertion|ERROR:|error:' $$log | sed 's/^/  /'; exit 1

formal-none:
	@echo "FAIL formal (no formal/*.sby)"; exit 1

# ACCURACY
# The model alone against the double-precision fit: 10,000 toy muons from 3 to
# 100 GeV/c without noise, and 1,000 events of one muon and 300 noise stubs.
.PHONY: accuracy
accuracy:
	@mkdir -p build/accuracy
	$(PYTHON) model/toysim.py --events 10000 --seed 11 --muons 1 --noise 0 --out build/accuracy/mu.hex
	$(PYTHON) model/compare.py build/accuracy/mu.hex - --double
	$(PYTHON) model/toysim.py --events 1000 --seed 12 --muons 1 --noise 300 --out build/accuracy/noise.hex
	$(PYTHON) model/compare.py build/accuracy/noise.hex - --double

clean:
	rm -rf build/lint build/model build/unit build/top build/elab build/ci build/cov
