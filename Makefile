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

.PHONY: all lint test elab coverage clean top-build top_small-build model-none top-none lint-none
all: lint test elab

# Known issues: failing checks listed in README.md. They still run and print
# KNOWN-FAIL instead of FAIL, so they do not fail CI, and PASS once fixed.
KNOWN_FAIL :=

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
# the repository root) and its top module is tb_<name>, or UNIT_TOP.<name>
# when set. It builds into build/unit/<name>/.
# Top-level cases: add "TOP_CASES += <case>" below. The bench file list is
# dv/tb/tb_top.f with top module tb_top. It builds once into build/top/ and
# runs once per case with +case=<case>, plus +stim=<file> when
# "STIM.<case> := <file>" is set. A generated stimulus file is built first when
# its rule exists and the case names it ("top/<case>: <file>").
# "make test CASE=<case> [STIM=<file>]" runs that one case alone.
# Small-size cases: add "SMALL_CASES += <case>" below. The same bench is
# built with -DMTF_SMALL once into build/top_small/ and runs each case as
# "top_small/<case>" on the stimulus that dv/tests/cases/<case>.sh writes,
# which runs the model with MTF_SMALL=1.
# Benches run from the repository root, start with random flop values and end
# by printing a line that starts with PASS or FAIL. Every bench is built with
# coverage (see COVERAGE), so each run leaves build/cov/<check>.dat.
UNIT_TESTS :=
UNIT_TESTS += kf
UNIT_TESTS += ht
UNIT_TESTS += regs
UNIT_TESTS += kf_small
UNIT_TOP.kf_small := tb_kf

TOP_CASES :=
SMALL_CASES :=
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
SMALL_CHECKS := $(addprefix top_small/,$(SMALL_CASES))
case_stim = $(if $(and $(STIM),$(filter $(1),$(CASE))),$(STIM),$(STIM.$(1)))

ifdef CASE
test: top/$(CASE)
else
test: $(MODEL_CHECKS) $(addprefix unit/,$(UNIT_TESTS)) $(TOP_CHECKS) $(SMALL_CHECKS)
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
	if ! $(VERILATOR) $(SIM_FLAGS) -Idv/unit/$* -Mdir $$dir/obj --top-module $(or $(UNIT_TOP.$*),tb_$*) -o Vtb_$* \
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

top_small-build:
	@mkdir -p build/top_small $(COV_DIR)/top_small; rm -f build/top_small/build.ok; \
	if [ -f dv/tb/tb_top.f ]; then \
	  if $(VERILATOR) $(SIM_FLAGS) -DMTF_SMALL -Idv/tb -Mdir build/top_small/obj --top-module tb_top \
	    -o Vtb_top -f dv/tb/tb_top.f > build/top_small/build.log 2>&1; then touch build/top_small/build.ok; \
	  else echo "tb_top small build failed (see build/top_small/build.log)"; \
	    grep -m 5 -E '^%' build/top_small/build.log | sed 's/^/  /'; fi; fi

top_small/%: top_small-build
	@if [ ! -f build/top_small/build.ok ]; then echo "FAIL top_small/$* (tb_top small build failed)"; exit 1; fi; \
	$(call run_bench,top_small/$*,build/top_small/$*.log,build/top_small/obj/Vtb_top $(SIM_ARGS) +case=$* +stim=$(CASE_DIR)/$*/stim.hex)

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
# latches, combinational loops and undriven or multiply driven nets. The
# small configuration (rtl/mtf_top_small.f) is elaborated as well.
ELAB_LIST ?= rtl/mtf_top.f
ELAB_TOP ?= mtf_top
ELAB_SMALL_LIST := rtl/mtf_top_small.f
elab_read = read_slang -Irtl -f $(1) --top $(ELAB_TOP); hierarchy -check -top $(ELAB_TOP)

# $(call run_elab,name,file list)
define run_elab
mkdir -p build/elab; log=build/elab/$(1).log; \
if [ ! -f $(2) ]; then echo "FAIL elab $(1) ($(2) missing)"; exit 1; fi; \
if $(YOSYS) -q -l $$log -p '$(call elab_read,$(2)); script syn/elab.ys' > /dev/null 2>&1; then \
  echo "PASS elab $(1)"; \
else echo "FAIL elab $(1) (see $$log)"; \
  grep -E '^(ERROR|Warning)|(^|: )error:' $$log | awk '!seen[$$0]++' | head -n 8 | sed 's/^/  /'; exit 1; fi
endef

.PHONY: elab-small
elab: elab-small
	@$(call run_elab,$(ELAB_TOP),$(ELAB_LIST))

elab-small:
	@$(call run_elab,$(ELAB_TOP)_small,$(ELAB_SMALL_LIST))

# SYNTH
# The OpenROAD flow in $(FLOW_HOME) synthesizes SYNTH_TOP from the Verilog
# files of SYNTH_LIST for IHP SG13G2, with the RAM wrappers on SRAM macros, and
# times the netlist at the slow corner. It passes when setup slack on
# register-to-register paths is not negative. It builds in
# $(SYNTH_BUILD)/<top>/ and is not part of CI.
#
# A flat run of the whole block, or of mtf_kf with its eight engines, needs
# more memory than we have. These two are built from the netlists of their
# parts (SYNTH_PARTS_<top>, SYNTH_JOBS at a time, one core each) and their own
# glue, and the joined netlist is timed as one design. A part's netlist is
# reused while none of its sources is newer.
SYNTH_TOP ?= mtf_top
SYNTH_LIST ?= rtl/mtf_top.f
SYNTH_BUILD ?= build/synth
SYNTH_CORES ?= 3
SYNTH_JOBS ?= 3
SYNTH_PARTS_mtf_top := mtf_link_rx mtf_stub_fmt mtf_stub_buf mtf_ht mtf_stub_collect \
  mtf_rz_filter mtf_kf mtf_track_sel mtf_out mtf_regs
SYNTH_PARTS_mtf_kf := mtf_kf_engine
SYNTH_PARTS := $(SYNTH_PARTS_$(SYNTH_TOP))
SYNTH_COMMON := rtl/mtf_defs.vh rtl/mtf_ram_1p.v rtl/mtf_ram_1r1w.v $(SYNTH_LIST) \
  syn/config.mk syn/constraint.sdc syn/synth.sh
SYNTH_FILES_mtf_link_rx := rtl/mtf_link_rx.v rtl/mtf_link_lane.v rtl/mtf_crc16_64.v
SYNTH_FILES_mtf_rz_filter := rtl/mtf_rz_filter.v rtl/mtf_rz_seed.v
SYNTH_FILES_mtf_kf := rtl/mtf_kf.v
SYNTH_FILES_mtf_kf_engine := $(filter-out rtl/mtf_kf.v,$(wildcard rtl/mtf_kf*.v rtl/mtf_kf*.vh))

.PHONY: synth synth-parts
synth: $(if $(SYNTH_PARTS),synth-parts)
	@NUM_CORES=$(SYNTH_CORES) SYNTH_BUILD=$(SYNTH_BUILD) SYNTH_PARTS="$(SYNTH_PARTS)" \
	  syn/synth.sh $(SYNTH_TOP) $(SYNTH_LIST)

synth-parts:
	@$(MAKE) --no-print-directory -j $(SYNTH_JOBS) \
	  $(foreach part,$(SYNTH_PARTS),$(SYNTH_BUILD)/$(part)/netlist.v)

# A part that misses timing still gives its netlist, because the run above it
# times every path again. Its FAIL line stays in the output.
define synth_part
$(SYNTH_BUILD)/$(1)/netlist.v: $(or $(SYNTH_FILES_$(1)),$(wildcard rtl/$(1)*.v)) $(SYNTH_COMMON) \
  $(foreach part,$(SYNTH_PARTS_$(1)),$(SYNTH_BUILD)/$(part)/netlist.v)
	@NUM_CORES=1 SYNTH_BUILD=$(SYNTH_BUILD) SYNTH_PARTS="$(SYNTH_PARTS_$(1))" \
	  syn/synth.sh $(1) $(SYNTH_LIST) || test -f $$@
endef
$(foreach part,$(SYNTH_PARTS_mtf_top) $(SYNTH_PARTS_mtf_kf),$(eval $(call synth_part,$(part))))

# PNR
# The OpenROAD flow lays out each unit of PNR_UNITS at the small size
# (MTF_SMALL) with the same config.mk and constraint.sdc as synth, at the slow
# and fast corners. syn/check_layout.py then reads the reports and passes a
# unit when every net is routed, the router leaves no DRC violation and no
# setup or hold slack is negative at either corner. Each unit builds in
# $(PNR_BUILD)/<unit>/. PNR_MEMORY_KB, when set, caps the virtual memory of
# each flow step. Not part of CI.
PNR_UNITS ?= mtf_stub_fmt mtf_link_rx mtf_stub_buf mtf_ht mtf_stub_collect mtf_rz_filter \
  mtf_kf mtf_track_sel mtf_out mtf_regs
PNR_LIST ?= rtl/mtf_top.f
PNR_SIZE ?= small
PNR_BUILD ?= build/pnr
PNR_CORES ?= 4
PNR_MEMORY_KB ?=

.PHONY: pnr
pnr: $(addprefix pnr/,$(PNR_UNITS))

pnr/%:
	@NUM_CORES=$(PNR_CORES) PNR_BUILD=$(PNR_BUILD) PNR_MEMORY_KB=$(PNR_MEMORY_KB) \
	  syn/pnr.sh $* $(PNR_LIST) $(PNR_SIZE)

# GATE
# Icarus runs a netlist of GATE_TOP at the small size from unknown flop values:
# the routed one of make pnr when it exists, otherwise the flow's synthesized
# one, which is built first. Each GATE_BENCHES.<top> entry is a bench module in
# dv/gate/ and must print a PASS line. Not part of CI.
GATE_TOP ?= mtf_top
GATE_LIST ?= rtl/mtf_top.f
GATE_BUILD ?= build/gate
GATE_CASE ?= small_full_load
GATE_LANES := 2
GATE_BENCHES.mtf_top := tb_gate tb_gate_case
GATE_ARGS.tb_gate_case = +vectors=$(GATE_BUILD)/cases/$(GATE_CASE)/bench
GATE_BENCHES.mtf_stub_fmt := tb_gate_stub_fmt
gate_routed = $(PNR_BUILD)/$(GATE_TOP)/results/ihp-sg13g2/$(GATE_TOP)/base/6_final.v
gate_synth = $(GATE_BUILD)/synth/$(GATE_TOP)/results/ihp-sg13g2/$(GATE_TOP)/base/1_2_yosys.v
GATE_NETLIST ?= $(or $(wildcard $(gate_routed)),$(gate_synth))

# The bench of the whole top has not run on a netlist yet (listed in
# README.md).
KNOWN_FAIL += gate/tb_gate

.PHONY: gate gate-none
gate: $(or $(addprefix gate/,$(GATE_BENCHES.$(GATE_TOP))),gate-none)

$(gate_synth):
	@NUM_CORES=$(PNR_CORES) PNR_BUILD=$(GATE_BUILD)/synth PNR_STAGE=synth \
	  syn/pnr.sh $(GATE_TOP) $(GATE_LIST) small

# The case's stimulus and the model's expected beats, at the small size,
# turned into the bench's lane schedule.
$(GATE_BUILD)/cases/%/bench.beats: dv/tests/cases/%.sh $(CASE_INPUTS) dv/gate/vectors.py
	@mkdir -p $(@D); bash $< $(@D) > $(@D)/case.log 2>&1 && \
	$(PYTHON) dv/gate/vectors.py $(@D)/stim.hex $(@D)/stim.exp --lanes $(GATE_LANES) \
	  --out $(@D)/bench >> $(@D)/case.log 2>&1 || \
	{ echo "FAIL gate case $* (stimulus, see $(@D)/case.log)"; rm -f $@; exit 1; }

gate/tb_gate_case: $(GATE_BUILD)/cases/$(GATE_CASE)/bench.beats
gate/%: RUN_TIMEOUT := 3600

gate/%: $(GATE_NETLIST)
	@mkdir -p $(GATE_BUILD)/$(GATE_TOP); echo "  netlist $(GATE_NETLIST)"; \
	$(call run_bench,gate/$*,$(GATE_BUILD)/$(GATE_TOP)/$*.log,dv/gate/run.sh $* $(GATE_NETLIST) $(GATE_BUILD)/$(GATE_TOP) $(GATE_ARGS.$*))

gate-none:
	@echo "FAIL gate (no bench for $(GATE_TOP) in GATE_BENCHES)"; exit 1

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

# MUTANTS
# dv/mutants/run.py plants each row of dv/mutants/table.rst in its own copy of
# rtl/ under build/mutants/<id>/, builds the row's bench there and runs only
# the row's test. An unchanged copy is built and its tests must pass first.
# A row passes when it is killed, has left the table, or survives with an
# eqy proof (dv/mutants/<id>.eqy) or a waiver recorded in the table. The
# benches build through ccache, so a mutant recompiles only its own module,
# or the whole bench when the fault changes the module's header.
MUTANT_JOBS ?= 3
MUTANT_BUILD_JOBS ?= 2
MUTANT_OPT ?= -O1
MUTANT_EQY := $(sort $(basename $(notdir $(wildcard dv/mutants/M*.eqy))))

# The proofs plant their gates in the same directories as the run, so they
# follow it instead of running beside it.
.PHONY: mutants mutants-run
mutants:
	@rc=0; $(MAKE) mutants-run || rc=1; \
	$(MAKE) $(addprefix mutants/eqy/,$(MUTANT_EQY)) || rc=1; exit $$rc

mutants-run:
	@mkdir -p build/mutants; \
	if ! command -v ccache > /dev/null; then echo "FAIL mutants (ccache not on PATH)"; exit 1; fi; \
	export CCACHE_DIR=$${CCACHE_DIR:-$(CURDIR)/build/ccache} CCACHE_BASEDIR=$(CURDIR); \
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --build-jobs $(MUTANT_BUILD_JOBS) \
	  --base-jobs $(VERILATOR_JOBS) --opt=$(MUTANT_OPT) $(MUTANTS) 2>&1 | tee build/mutants/run.log

# The gate of an equivalence proof is the mutant's copy of rtl/, so the
# mutant is planted first.
mutants/eqy/%:
	@mkdir -p build/mutants; log=build/mutants/$*.eqy.log; \
	if ! $(PYTHON) dv/mutants/run.py --plant-only $* > $$log 2>&1; then \
	  echo "FAIL mutants/eqy/$* (mutant not planted, see $$log)"; exit 1; fi; \
	if timeout $(FORMAL_TIMEOUT) eqy -j $(MUTANT_JOBS) -f -d build/mutants/$*/eqy dv/mutants/$*.eqy >> $$log 2>&1 \
	  && grep -q 'Successfully proved designs equivalent' $$log; then \
	  echo "PASS mutants/eqy/$*"; \
	else echo "FAIL mutants/eqy/$* (see $$log)"; tail -n 3 $$log | sed 's/^/  /'; exit 1; fi

clean:
	rm -rf build/lint build/model build/unit build/top build/top_small build/elab build/ci build/cov
