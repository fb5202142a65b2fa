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

# Print the verdict of a check from the reason $$why it failed, empty when it
# passed: $(call verdict,name,log,pattern). A failure shows the first lines
# of the log that match the pattern.
define verdict
if [ -z "$$why" ]; then echo "PASS $(1)"; exit 0; fi; \
if [ -n "$(filter $(1),$(KNOWN_FAIL))" ]; then \
  echo "KNOWN-FAIL $(1) ($$why, see $(2); listed in README.md)"; exit 0; fi; \
echo "FAIL $(1) ($$why, see $(2))"; \
grep -m 5 -E '$(3)' $(2) | sed 's/^/  /'; exit 1
endef

# Run a bench, then print its verdict: $(call run_bench,name,log,command).
# It passes when it exits 0, prints a line starting with PASS, and prints no
# line starting with FAIL and no %Error or %Fatal message.
define run_bench
rc=0; why=; timeout $(RUN_TIMEOUT) $(3) > $(2) 2>&1 || rc=$$?; \
if [ $$rc -eq 124 ]; then why="timeout after $(RUN_TIMEOUT) s"; \
elif [ $$rc -ne 0 ]; then why="exit $$rc"; \
elif grep -q -E '^FAIL|%(Error|Fatal)' $(2); then why="error reported"; \
elif ! grep -q '^PASS' $(2); then why="no verdict"; fi; \
$(call verdict,$(1),$(2),^FAIL|%(Error|Fatal))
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
	elif [ -n "$(filter lint-verilator/$*,$(KNOWN_FAIL))" ]; then \
	  echo "KNOWN-FAIL lint-verilator $(*D) $(*F) (see $$log; listed in README.md)"; \
	else echo "FAIL lint-verilator $(*D) $(*F) (see $$log)"; \
	  grep -m 5 -E '^%' $$log | sed 's/^/  /'; exit 1; fi

lint-slang/%:
	@mkdir -p build/lint; log=build/lint/$(notdir $(*D)).$(*F).slang.log; \
	if $(SLANG) -q -Wextra -Werror --map-keyword-version '1364-2005+.../*.v,.../*.vh' -Irtl \
	  --top $(*F) -f $(*D) > $$log 2>&1; then echo "PASS lint-slang $(*D) $(*F)"; \
	elif [ -n "$(filter lint-slang/$*,$(KNOWN_FAIL))" ]; then \
	  echo "KNOWN-FAIL lint-slang $(*D) $(*F) (see $$log; listed in README.md)"; \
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
# A case with random tready stalls names its seed in "STALL_SEED.<case> :=
# <n>", passed as +stall_seed=<n>, so that each case draws its own pattern.
# "make test CASE=<case> [STIM=<file>]" runs that one case alone.
# Small-size cases: add "SMALL_CASES += <case>" below. The same bench is
# built with -DMTF_SMALL once into build/top_small/ and runs each case as
# "top_small/<case>" on the stimulus that dv/tests/cases/<case>.sh writes,
# which runs the model with MTF_SMALL=1.
# A bench run that breaks an interface rule on purpose is listed in
# "UNIT_FIRES_TESTS += <name>", with the bench in UNIT_BENCH.<name>, its
# plusargs in UNIT_ARGS.<name> and the assertion in UNIT_FIRES.<name>. It
# passes when that assertion fails exactly once, at the time the bench gives
# in a line "EXPECT <assertion> at [<time>]", no other error is reported and
# the bench prints a line starting with END. Its coverage is not merged.
# Benches run from the repository root, start with random flop values and end
# by printing a line that starts with PASS or FAIL. Every bench is built with
# coverage (see COVERAGE), so each run leaves build/cov/<check>.dat.
UNIT_TESTS :=
UNIT_TESTS += kf
UNIT_TESTS += ht
UNIT_TESTS += ht_wide
UNIT_TOP.ht_wide := tb_ht
UNIT_TESTS += regs
UNIT_TESTS += regs_small regs_wide regs_wide_small
UNIT_TOP.regs_small := tb_regs
UNIT_TOP.regs_wide := tb_regs
UNIT_TOP.regs_wide_small := tb_regs
UNIT_TESTS += kf_small
UNIT_TOP.kf_small := tb_kf
UNIT_TESTS += kf_wide
UNIT_TOP.kf_wide := tb_kf
UNIT_TESTS += kf_wide_small
UNIT_TOP.kf_wide_small := tb_kf
UNIT_TESTS += stub_fmt stub_fmt_small stub_fmt_wide stub_fmt_wide_small
UNIT_TOP.stub_fmt_small := tb_stub_fmt
UNIT_TOP.stub_fmt_wide := tb_stub_fmt
UNIT_TOP.stub_fmt_wide_small := tb_stub_fmt
UNIT_TESTS += track_sel
UNIT_TESTS += z0_hist
UNIT_TESTS += z0_hist_small
UNIT_TOP.z0_hist_small := tb_z0_hist
UNIT_FIRES_TESTS :=
UNIT_FIRES_TESTS += track_sel_handoff
UNIT_BENCH.track_sel_handoff := track_sel
UNIT_ARGS.track_sel_handoff := +break_handoff
UNIT_FIRES.track_sel_handoff := a_no_handoff_write

TOP_CASES :=
SMALL_CASES :=
include dv/cases.mk

# The C++ of the benches is compiled file by file through ccache, the
# evaluation code at -O1 and the rest without optimization, because at -O0
# throughout full_rate runs over six times longer. The initial process of
# tb_top is compiled without optimization as well (dv/tb/tb_top.mk). The
# cache is in build/ unless CCACHE_DIR is set, so a run with an empty HOME
# can use it.
SIM_FLAGS = --binary --timing --assert --x-assign unique --x-initial unique \
  --build-jobs $(VERILATOR_JOBS) -Irtl syn/lint.vlt $(COV_FLAGS) \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 -MAKEFLAGS OPT_FAST=-O1
TOP_SIM_FLAGS = $(SIM_FLAGS) -MAKEFLAGS --file=$(CURDIR)/dv/tb/tb_top.mk
SIM_ARGS = +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+coverage+file+$(COV_DIR)/$@.dat
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

MODEL_TESTS := $(sort $(basename $(notdir $(wildcard model/tests/test_*.py))))
MODEL_CHECKS := $(or $(addprefix model/,$(MODEL_TESTS)),model-none)
TOP_CHECKS := $(or $(addprefix top/,$(TOP_CASES)),top-none)
SMALL_CHECKS := $(addprefix top_small/,$(SMALL_CASES))
case_stim = $(if $(and $(STIM),$(filter $(1),$(CASE))),$(STIM),$(STIM.$(1)))

# The builds of the top bench take longest, so they start first.
ifdef CASE
test: top/$(CASE)
else
test: top-build $(if $(SMALL_CASES),top_small-build) $(MODEL_CHECKS) \
  $(addprefix unit/,$(UNIT_TESTS) $(UNIT_FIRES_TESTS)) $(TOP_CHECKS) $(SMALL_CHECKS)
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

# A bench builds once per make run, also when several checks use it.
.NOTINTERMEDIATE: unit-build/%
unit-build/%:
	@dir=build/unit/$*; mkdir -p $$dir $(COV_DIR)/unit; rm -f $$dir/build.ok; \
	if [ ! -f dv/unit/$*/$*.f ]; then echo "%Error: dv/unit/$*/$*.f missing" > $$dir/build.log; \
	elif $(VERILATOR) $(SIM_FLAGS) -Idv/unit/$* -Mdir $$dir/obj --top-module $(or $(UNIT_TOP.$*),tb_$*) \
	  -o Vtb_$* -f dv/unit/$*/$*.f > $$dir/build.log 2>&1; then touch $$dir/build.ok; fi

# $(call unit_built,check,bench)
define unit_built
if [ ! -f build/unit/$(2)/build.ok ]; then echo "FAIL $(1) (build, see build/unit/$(2)/build.log)"; \
  grep -m 5 -E '^%' build/unit/$(2)/build.log | sed 's/^/  /'; exit 1; fi
endef

unit/%: unit-build/%
	@rm -f $(COV_DIR)/$@.dat; $(call unit_built,unit/$*,$*); \
	$(call run_bench,unit/$*,build/unit/$*/run.log,build/unit/$*/obj/Vtb_$* $(SIM_ARGS))

# $(call run_fires,check,log,command,assertion)
define run_fires
rc=0; why=; timeout $(RUN_TIMEOUT) $(3) +verilator+error+limit+100 > $(2) 2>&1 || rc=$$?; \
failed='%Error: .*Assertion failed in [^ ]*\.$(4):'; \
fired=$$(grep -c -E "$$failed" $(2)); \
others=$$(grep -E '^(FAIL|ERROR)|%(Error|Fatal)' $(2) | grep -c -v -E "$$failed"); \
at=$$(sed -n 's/^\[\([0-9]*\)\] %Error: .*Assertion failed in [^ ]*\.$(4):.*/\1/p' $(2)); \
expect=$$(sed -n 's/^EXPECT $(4) at \[\([0-9]*\)\]$$/\1/p' $(2)); \
if [ $$rc -eq 124 ]; then why="timeout after $(RUN_TIMEOUT) s"; \
elif [ $$rc -ne 0 ]; then why="exit $$rc"; \
elif [ $$fired -ne 1 ]; then why="$(4) failed $$fired times, expected once"; \
elif [ $$others -ne 0 ]; then why="$$others other errors"; \
elif [ -z "$$expect" ] || [ "$$at" != "$$expect" ]; then why="$(4) failed at [$$at], expected at [$$expect]"; \
elif ! grep -q '^END' $(2); then why="no end line"; fi; \
$(call verdict,$(1),$(2),^(FAIL|ERROR)|%(Error|Fatal))
endef

define unit_fires
unit/$(1): unit-build/$(UNIT_BENCH.$(1))
	@$$(call unit_built,unit/$(1),$(UNIT_BENCH.$(1))); \
	$$(call run_fires,unit/$(1),build/unit/$(UNIT_BENCH.$(1))/$(1).log, \
	  build/unit/$(UNIT_BENCH.$(1))/obj/Vtb_$(UNIT_BENCH.$(1)) $$(SIM_ARGS) $(UNIT_ARGS.$(1)),$(UNIT_FIRES.$(1)))
endef
$(foreach check,$(UNIT_FIRES_TESTS),$(eval $(call unit_fires,$(check))))

top-build:
	@mkdir -p build/top $(COV_DIR)/top; rm -f build/top/build.ok; \
	if [ -f dv/tb/tb_top.f ]; then \
	  if $(VERILATOR) $(TOP_SIM_FLAGS) -Idv/tb -Mdir build/top/obj --top-module tb_top -o Vtb_top \
	    -f dv/tb/tb_top.f > build/top/build.log 2>&1; then touch build/top/build.ok; \
	  else echo "tb_top build failed (see build/top/build.log)"; \
	    grep -m 5 -E '^%' build/top/build.log | sed 's/^/  /'; fi; fi

top/%: top-build
	@if [ ! -f dv/tb/tb_top.f ]; then echo "FAIL top/$* (dv/tb/tb_top.f missing)"; exit 1; fi; \
	if [ ! -f build/top/build.ok ]; then echo "FAIL top/$* (tb_top build failed)"; exit 1; fi; \
	stim='$(call case_stim,$*)'; seed='$(addprefix +stall_seed=,$(STALL_SEED.$*))'; \
	rm -f $(COV_DIR)/$@.dat; \
	if [ -n "$$stim" ] && [ ! -f "$$stim" ]; then echo "FAIL top/$* (stimulus $$stim missing)"; exit 1; fi; \
	$(call run_bench,top/$*,build/top/$*.log,build/top/obj/Vtb_top $(SIM_ARGS) +case=$* $${stim:++stim=$$stim} $$seed)

top_small-build:
	@mkdir -p build/top_small $(COV_DIR)/top_small; rm -f build/top_small/build.ok; \
	if [ -f dv/tb/tb_top.f ]; then \
	  if $(VERILATOR) $(TOP_SIM_FLAGS) -DMTF_SMALL -Idv/tb -Mdir build/top_small/obj --top-module tb_top \
	    -o Vtb_top -f dv/tb/tb_top.f > build/top_small/build.log 2>&1; then touch build/top_small/build.ok; \
	  else echo "tb_top small build failed (see build/top_small/build.log)"; \
	    grep -m 5 -E '^%' build/top_small/build.log | sed 's/^/  /'; fi; fi

top_small/%: top_small-build
	@if [ ! -f build/top_small/build.ok ]; then echo "FAIL top_small/$* (tb_top small build failed)"; exit 1; fi; \
	$(call run_bench,top_small/$*,build/top_small/$*.log,build/top_small/obj/Vtb_top $(SIM_ARGS) +case=$* +stim=$(CASE_DIR)/$*/stim.hex)

top-none:
	@if [ -f dv/tb/tb_top.f ]; then echo "FAIL top (TOP_CASES is empty)"; \
	else echo "FAIL top (dv/tb/tb_top.f missing)"; fi; exit 1

# WIDE BUILD
# The same bench is built with -DMTF_WIDE into build/top_wide/ and with
# -DMTF_SMALL -DMTF_WIDE into build/top_wide_small/. A case added as
# "WIDE_CASES += <case>" or "WIDE_SMALL_CASES += <case>" in dv/cases.mk runs
# as top_wide/<case> or top_wide_small/<case> on the stimulus, expected beats
# and counts that dv/tests/cases/wide_<case>.sh writes with MTF_WIDE=1. The
# bench checks the intent of its own case of that name, or of the case named
# in "WIDE_BENCH.<case> := <bench case>".
WIDE_CHECKS := $(addprefix top_wide/,$(WIDE_CASES)) $(addprefix top_wide_small/,$(WIDE_SMALL_CASES))
wide_bench_case = $(or $(WIDE_BENCH.$(1)),$(1))


ifndef CASE
test: $(if $(WIDE_CASES),top_wide-build) $(if $(WIDE_SMALL_CASES),top_wide_small-build) $(WIDE_CHECKS)
endif

# $(call wide_bench_build,build name,defines)
define wide_bench_build
mkdir -p build/$(1) $(COV_DIR)/$(1); rm -f build/$(1)/build.ok; \
if [ -f dv/tb/tb_top.f ]; then \
  if $(VERILATOR) $(TOP_SIM_FLAGS) $(2) -Idv/tb -Mdir build/$(1)/obj --top-module tb_top \
    -o Vtb_top -f dv/tb/tb_top.f > build/$(1)/build.log 2>&1; then touch build/$(1)/build.ok; \
  else echo "tb_top $(1) build failed (see build/$(1)/build.log)"; \
    grep -m 5 -E '^%' build/$(1)/build.log | sed 's/^/  /'; fi; fi
endef

# $(call wide_bench_run,build name,case)
define wide_bench_run
if [ ! -f build/$(1)/build.ok ]; then why="tb_top $(1) build failed"; \
  $(call verdict,$(1)/$(2),build/$(1)/build.log,^%); fi; \
rm -f $(COV_DIR)/$(1)/$(2).dat; \
$(call run_bench,$(1)/$(2),build/$(1)/$(2).log,build/$(1)/obj/Vtb_top $(SIM_ARGS) \
  +case=$(call wide_bench_case,$(2)) +stim=$(CASE_DIR)/wide_$(2)/stim.hex)
endef

top_wide-build:
	@$(call wide_bench_build,top_wide,-DMTF_WIDE)

top_wide_small-build:
	@$(call wide_bench_build,top_wide_small,-DMTF_SMALL -DMTF_WIDE)

top_wide/%: top_wide-build
	@$(call wide_bench_run,top_wide,$*)

top_wide_small/%: top_wide_small-build
	@$(call wide_bench_run,top_wide_small,$*)

$(foreach case,$(WIDE_CASES),$(eval top_wide/$(case): $(CASE_DIR)/wide_$(case)/gen.ok))
$(foreach case,$(WIDE_SMALL_CASES),$(eval top_wide_small/$(case): $(CASE_DIR)/wide_$(case)/gen.ok))

# COVERAGE
# Line, branch and cover-point coverage of every bench run by "make test":
# each unit bench and top-level case writes $(COV_DIR)/<check>.dat, also the
# cases of the two wide builds, so the lines of MTF_WIDE count. The target
# first reruns every check whose data file is missing or older than its bench
# or stimulus, then merges the files with verilator_coverage.
# dv/coverage.py prints the table per design file, the lines and branches
# never hit and every cover point of dv/checkers/, and fails below COV_MIN
# percent of lines or branches of rtl/*.v, on a cover point never hit, or on
# a file it cannot parse.
# Exclusions go in dv/coverage.vlt, each with its reason.
COV_DIR := build/cov
COV_MIN ?= 90
VERILATOR_COVERAGE ?= verilator_coverage
COV_FLAGS := --coverage-line --coverage-user dv/coverage.vlt
# Known issues: cover points that no test reaches yet, listed in README.md.
COV_KNOWN_ZERO :=
COV_CHECKS := $(addprefix unit/,$(UNIT_TESTS)) $(addprefix top/,$(TOP_CASES)) $(WIDE_CHECKS)
cov_inputs = $(if $(filter unit/%,$(1)),build/unit/$(notdir $(1))/obj/Vtb_$(notdir $(1)), \
  $(if $(filter top/%,$(1)),build/top/build.ok $(CASE_DIR)/$(notdir $(1))/gen.ok, \
  build/$(patsubst %/,%,$(dir $(1)))/build.ok $(CASE_DIR)/wide_$(notdir $(1))/gen.ok))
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
	  --missed --known-zero $(COV_KNOWN_ZERO) \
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
elif [ -n "$(filter elab/$(1),$(KNOWN_FAIL))" ]; then \
  echo "KNOWN-FAIL elab $(1) (see $$log; listed in README.md)"; \
else echo "FAIL elab $(1) (see $$log)"; \
  grep -E '^(ERROR|Warning)|(^|: )error:' $$log | awk '!seen[$$0]++' | head -n 8 | sed 's/^/  /'; exit 1; fi
endef

.PHONY: elab-small
elab: elab-small
	@$(call run_elab,$(ELAB_TOP),$(ELAB_LIST))

elab-small:
	@$(call run_elab,$(ELAB_TOP)_small,$(ELAB_SMALL_LIST))

# The wide build and the small wide configuration
.PHONY: elab-wide elab-wide-small
elab: elab-wide elab-wide-small
elab-wide:
	@$(call run_elab,$(ELAB_TOP)_wide,rtl/mtf_top_wide.f)

elab-wide-small:
	@$(call run_elab,$(ELAB_TOP)_wide_small,rtl/mtf_top_wide_small.f)

# SYNTH
# The OpenROAD flow in $(FLOW_HOME) synthesizes SYNTH_TOP from the Verilog
# files of SYNTH_LIST for IHP SG13G2, with the RAM wrappers on SRAM macros, and
# times the netlist at the slow corner. It passes when setup slack on
# register-to-register paths is not negative. It builds in
# $(SYNTH_BUILD)/<top>/ and is not part of CI.
#
# A flat run of the whole block, of mtf_ht or of mtf_kf with its eight
# engines needs more memory than we have. These three are built from the
# netlists of their parts (SYNTH_PARTS_<top>, SYNTH_JOBS at a time, one core
# each) and their own glue, and the joined netlist is timed as one design. A
# part's netlist is reused while none of its sources is newer. Parts named in SYNTH_SHELLS are
# linked as their ports only, except in the instances of SYNTH_SHELL_KEEP, so
# that the glue and a few parts can be timed when the whole join does not fit.
# Such a run builds in $(SYNTH_BUILD)/<top>.shells/.
#
# Every run also writes a Liberty timing model of its top at the slow and fast
# corners (OpenSTA's write_timing_model), after a hold repair against the
# minimum input delays. With SYNTH_JOIN=models, the default for mtf_top, a
# design with parts is timed as its glue netlist with each part as its model
# cell, and a part with parts of its own (mtf_ht, mtf_kf) gets its model the
# same way. syn/join.tcl links the models in OpenROAD, repairs the glue as
# the timing step repairs a unit, and reports the worst path between parts at
# the slow corner for setup and at both corners for hold, the paths with
# logic at both ends of the boundary, the worst setup and hold paths into
# each pin group of SYNTH_WATCH, and the reset assertion and release paths.
# It fails on any negative slack at a part or on a reset path.
# SYNTH_SIZE=small builds the MTF_SMALL configuration in build/synth_small/.
#
# WIDE=1 builds the wide configuration instead, from rtl/mtf_top_wide.f, or
# from rtl/mtf_top_wide_small.f with SYNTH_SIZE=small. It builds in
# build/synth_wide/ or build/synth_wide_small/, so a wide run never takes a
# part netlist or model of the default build. syn/config.mk reads MTF_WIDE
# from the list. A run whose list (SYNTH_LIST, PNR_LIST) defines MTF_WIDE
# without WIDE=1, or the reverse, stops before the flow, because its results
# would go into the other build's folder.
WIDE ?=
$(if $(filter-out 0 1,$(WIDE)),$(error WIDE must be 0 or 1, not $(WIDE)))
WIDE_BUILD := $(filter 1,$(WIDE))
wide_list = rtl/mtf_top$(if $(WIDE_BUILD),_wide$(if $(filter small,$(1)),_small)).f
list_includes = $(shell sed -n 's|^-f \(rtl/[A-Za-z0-9_]*\.f\)$$|\1|p' $(1))
list_defines = $(shell sed -n 's|^+define+\([A-Za-z0-9_]*\)$$|-D\1|p' $(1))
list_wide = $(if $(filter -DMTF_WIDE,$(call list_defines,$(1))),1)

# $(call wide_check,run,file list)
wide_mismatch = $(filter-out $(WIDE_BUILD),$(call list_wide,$(1)))$(filter-out $(call list_wide,$(1)),$(WIDE_BUILD))
wide_reason = $(if $(WIDE_BUILD),WIDE=1 but $(1) does not define MTF_WIDE,$(1) defines MTF_WIDE without WIDE=1)
wide_check = $(if $(call wide_mismatch,$(2)),echo "FAIL $(1) ($(call wide_reason,$(2)))"; exit 1;)

SYNTH_TOP ?= mtf_top
SYNTH_LIST ?= $(call wide_list,$(SYNTH_SIZE))
SYNTH_SIZE ?= full
SYNTH_BUILD ?= build/synth$(if $(WIDE_BUILD),_wide)$(if $(filter small,$(SYNTH_SIZE)),_small)
export SYNTH_SIZE
SYNTH_CORES ?= 3
SYNTH_JOBS ?= 3
SYNTH_SHELLS ?=
SYNTH_SHELL_KEEP ?=
SYNTH_JOIN ?= $(if $(filter mtf_top,$(SYNTH_TOP)),models,netlists)
SYNTH_WATCH ?= $(if $(filter mtf_top,$(SYNTH_TOP)),u_kf/s_job_valid* u_kf/s_job_tag* \
  u_ht/cfg_r_nom* u_stub_fmt/geo_wdata*)
synth_out = $(SYNTH_BUILD)/$(1)/$(if $(filter models,$(SYNTH_JOIN)),model_slow.lib,netlist.v)
SYNTH_PARTS_mtf_top := mtf_link_rx mtf_stub_fmt mtf_stub_buf mtf_ht mtf_stub_collect \
  mtf_rz_filter mtf_kf mtf_track_sel mtf_z0_hist mtf_out mtf_regs
SYNTH_PARTS_mtf_kf := mtf_kf_engine
SYNTH_PARTS_mtf_ht := mtf_ht_array mtf_ht_readout
SYNTH_PARTS := $(SYNTH_PARTS_$(SYNTH_TOP))
SYNTH_COMMON := rtl/mtf_defs.vh rtl/mtf_ram_1p.v rtl/mtf_ram_1r1w.v $(SYNTH_LIST) \
  $(call list_includes,$(SYNTH_LIST)) \
  syn/config.mk syn/constraint.sdc syn/synth.sh syn/timing.tcl
SYNTH_FILES_mtf_link_rx := rtl/mtf_link_rx.v rtl/mtf_link_lane.v rtl/mtf_crc16_64.v
SYNTH_FILES_mtf_rz_filter := rtl/mtf_rz_filter.v rtl/mtf_rz_seed.v
SYNTH_FILES_mtf_kf := rtl/mtf_kf.v
SYNTH_FILES_mtf_ht := rtl/mtf_ht.v
SYNTH_FILES_mtf_ht_readout := rtl/mtf_ht_readout.v rtl/mtf_ht_suppress.v rtl/mtf_ht_rank.v \
  rtl/mtf_ht_window.v
SYNTH_FILES_mtf_kf_engine := $(filter-out rtl/mtf_kf.v,$(wildcard rtl/mtf_kf*.v rtl/mtf_kf*.vh))

.PHONY: synth synth-parts
synth: $(if $(SYNTH_PARTS),synth-parts)
	@$(call wide_check,synth $(SYNTH_TOP),$(SYNTH_LIST)) NUM_CORES=$(SYNTH_CORES) \
	  SYNTH_BUILD=$(SYNTH_BUILD) SYNTH_PARTS="$(SYNTH_PARTS)" \
	  SYNTH_SHELLS="$(SYNTH_SHELLS)" SYNTH_SHELL_KEEP="$(SYNTH_SHELL_KEEP)" \
	  SYNTH_JOIN=$(SYNTH_JOIN) MTF_WATCH="$(SYNTH_WATCH)" syn/synth.sh $(SYNTH_TOP) $(SYNTH_LIST)

synth-parts:
	@$(MAKE) --no-print-directory -j $(SYNTH_JOBS) \
	  $(foreach part,$(SYNTH_PARTS),$(call synth_out,$(part)))

# A part that misses timing still gives its netlist, because the run above it
# times every path again. Its FAIL line stays in the output. The shells of the
# top's run do not apply to the parts, which are always built whole.
define synth_part
$(call synth_out,$(1)): $(or $(SYNTH_FILES_$(1)),$(wildcard rtl/$(1)*.v)) $(SYNTH_COMMON) \
  $(foreach part,$(SYNTH_PARTS_$(1)),$(call synth_out,$(part))) $(if $(SYNTH_PARTS_$(1)),syn/join.tcl)
	@$(call wide_check,synth $(1),$(SYNTH_LIST)) NUM_CORES=1 \
	  SYNTH_BUILD=$(SYNTH_BUILD) SYNTH_PARTS="$(SYNTH_PARTS_$(1))" SYNTH_SHELLS= SYNTH_SHELL_KEEP= \
	  SYNTH_JOIN=$(SYNTH_JOIN) MTF_WATCH= syn/synth.sh $(1) $(SYNTH_LIST) || test -f $$@
endef
$(foreach part,$(SYNTH_PARTS_mtf_top) $(SYNTH_PARTS_mtf_kf) $(SYNTH_PARTS_mtf_ht),$(eval $(call synth_part,$(part))))

# AREA
# syn/area.py runs the coarse Yosys pass of the Area notes in
# doc/architecture.rst over one unit (proc, wreduce, alumacc) and prints its
# word-level cells in bits per kind. It builds in build/area/<unit>/ under a
# memory cap of AREA_MEM_KB and is not part of CI.
AREA_MEM_KB ?= 6000000

area/%:
	@ulimit -v $(AREA_MEM_KB); $(PYTHON) syn/area.py $* $(SYNTH_LIST) --yosys $(YOSYS)

# PNR
# The OpenROAD flow lays out each unit of PNR_UNITS at the small size
# (MTF_SMALL) with the same config.mk and constraint.sdc as synth, at the slow
# and fast corners. syn/check_layout.py then reads the reports and passes a
# unit when every net is routed, the router leaves no DRC violation and no
# setup or hold slack is negative at either corner. Each unit builds in
# $(PNR_BUILD)/<unit>/. PNR_MEMORY_KB, when set, caps the virtual memory of
# each flow step. PNR_STAGE=<flow target> (synth, floorplan, place, cts)
# stops each run after that step and prints its cell count after synthesis
# and, from the floorplan on, its instance count there. Not part of CI.
#
# A unit too large to route here is laid out as the pieces of
# PNR_PIECES.<unit>, each one module of its hierarchy with that module as the
# flow's design. The instances of the modules in PNR_SHELLS.<piece> are
# removed by syn/shells.tcl, which turns the nets on their pins into ports of
# the piece, so those paths are timed against the port delays of
# constraint.sdc. A piece is built from the module of its own name unless
# PNR_DESIGN.<piece> names another, with that module's default parameters
# unless PNR_PARAMS.<piece> (NAME=VALUE ...) overrides them, and in
# $(PNR_BUILD)/<piece>/. "make pnr/<piece>" runs one piece and "make pnr"
# runs every unit and piece.
#
# WIDE=1 lays out the wide configuration from rtl/mtf_top_wide_small.f (or
# rtl/mtf_top_wide.f with PNR_SIZE=full) in build/pnr_wide/.
PNR_UNITS ?= mtf_stub_fmt mtf_link_rx mtf_stub_buf mtf_ht mtf_stub_collect mtf_rz_filter \
  mtf_kf mtf_track_sel mtf_z0_hist mtf_out mtf_regs
PNR_LIST ?= $(call wide_list,$(PNR_SIZE))
PNR_SIZE ?= small
PNR_BUILD ?= build/pnr$(if $(WIDE_BUILD),_wide)
PNR_CORES ?= 4
PNR_MEMORY_KB ?=
PNR_STAGE ?=

PNR_PIECES.mtf_rz_filter := mtf_rz_seed mtf_rz_filter
PNR_SHELLS.mtf_rz_filter := mtf_rz_seed
# mtf_kf_view is only wiring between its stages, so it stays in
# mtf_kf_update. The product and numerator stages of the r-z view take
# KF_VAR_SHIFT_RZ and are laid out as pieces of their own. The engine's flop
# RAMs are pieces too, one per instance kind, each with the WIDTH and DEPTH
# that slang elaborates for that instance of mtf_kf_engine at PNR_SIZE.
PNR_KF_STAGES := mtf_kf_view_product mtf_kf_view_numerator mtf_kf_view_residual \
  mtf_kf_view_gain mtf_kf_view_state
PNR_KF_RZ := mtf_kf_view_product_rz mtf_kf_view_numerator_rz
PNR_KF_RAMS := mtf_kf_layer_ram mtf_kf_meta_ram mtf_kf_p_ram mtf_kf_x_ram
PNR_PIECES.mtf_kf := mtf_kf mtf_kf_engine $(PNR_KF_RAMS) mtf_kf_prep mtf_kf_recip mtf_kf_update \
  $(PNR_KF_STAGES) $(PNR_KF_RZ)
PNR_SHELLS.mtf_kf := mtf_kf_engine mtf_kf_prep mtf_kf_recip
PNR_SHELLS.mtf_kf_engine := mtf_kf_update mtf_ram_1r1w
PNR_SHELLS.mtf_kf_update := mtf_kf_recip $(PNR_KF_STAGES)
PNR_VAR_SHIFT_RZ = $(or $(shell sed -n 's/.* KF_VAR_SHIFT_RZ = \([0-9]*\);.*/\1/p' rtl/mtf_defs.vh),\
  $(error KF_VAR_SHIFT_RZ not found in rtl/mtf_defs.vh))
$(foreach piece,$(PNR_KF_RZ),$(eval PNR_DESIGN.$(piece) := $(piece:_rz=)))
$(foreach piece,$(PNR_KF_RZ),$(eval PNR_PARAMS.$(piece) = VAR_SHIFT=$$(PNR_VAR_SHIFT_RZ)))
$(foreach piece,$(PNR_KF_RAMS),$(eval PNR_DESIGN.$(piece) := mtf_ram_1r1w))
PNR_RAM_INSTANCE.mtf_kf_layer_ram := g_layer_ram[1].u_ram
PNR_RAM_INSTANCE.mtf_kf_meta_ram := u_meta_ram
PNR_RAM_INSTANCE.mtf_kf_p_ram := u_p_ram
PNR_RAM_INSTANCE.mtf_kf_x_ram := u_x_ram
pnr_ram_params = $(or $(shell $(SLANG) -q \
  $(sort $(if $(filter small,$(PNR_SIZE)),-DMTF_SMALL) $(call list_defines,$(PNR_LIST))) -Irtl \
  -f rtl/mtf_kf.f --top mtf_kf_engine --ast-json - \
  --ast-json-scope 'mtf_kf_engine.$(PNR_RAM_INSTANCE.$(1))' | $(PYTHON) -c 'import json, sys; \
  members = json.load(sys.stdin)["body"]["members"]; \
  print(" ".join(m["name"] + "=" + m["value"] for m in members if m["kind"] == "Parameter" and m["isPort"]))'), \
  $(error no parameters of $(PNR_RAM_INSTANCE.$(1)) in mtf_kf_engine from slang))
$(foreach piece,$(PNR_KF_RAMS),$(eval PNR_PARAMS.$(piece) = $$(call pnr_ram_params,$(piece))))
PNR_RUNS := $(foreach unit,$(PNR_UNITS),$(or $(PNR_PIECES.$(unit)),$(unit)))

.PHONY: pnr
pnr: $(addprefix pnr/,$(PNR_RUNS))

pnr/%:
	@$(call wide_check,pnr $*,$(PNR_LIST)) NUM_CORES=$(PNR_CORES) \
	  PNR_BUILD=$(PNR_BUILD) PNR_MEMORY_KB=$(PNR_MEMORY_KB) \
	  PNR_STAGE=$(PNR_STAGE) PNR_DESIGN=$(or $(PNR_DESIGN.$*),$*) PNR_PARAMS="$(PNR_PARAMS.$*)" \
	  PNR_SHELLS="$(PNR_SHELLS.$*)" syn/pnr.sh $* $(PNR_LIST) $(PNR_SIZE)

# "make pnr_eco/<unit>" reroutes the nets of the router's last violations in
# a finished layout of $(PNR_BUILD)/<unit>/ (syn/eco_reroute.tcl), runs the
# flow's steps after detailed routing and checks the layout as make pnr does.
# PNR_ECO_MARGIN (um) adds the nets with wires within that distance of a
# violation box on its layer. Not part of CI.
PNR_ECO_MARGIN ?= 0

pnr_eco/%:
	@$(call wide_check,pnr_eco $*,$(PNR_LIST)) NUM_CORES=$(PNR_CORES) \
	  PNR_BUILD=$(PNR_BUILD) PNR_DESIGN=$(or $(PNR_DESIGN.$*),$*) \
	  PNR_ECO_MARGIN=$(PNR_ECO_MARGIN) syn/eco.sh $* $(PNR_LIST) $(PNR_SIZE)

# GATE
# Icarus runs a netlist of GATE_TOP at the small size from unknown flop values:
# the routed one of make pnr when it exists, otherwise a synthesized one, which
# is built first. Each GATE_BENCHES.<top> entry is a bench module in dv/gate/
# and must print a PASS line. make gate-rtl runs the same benches on the RTL of
# GATE_LIST. Not part of CI.
#
# A flat synthesis of the small top does not finish, so a design with
# GATE_PARTS.<design> is joined from its own glue and the netlists of its
# parts, each synthesized alone. A netlist is rebuilt when its sources change,
# not when dv/gate/netlist.sh does. Serial runs keep one synthesis at a time,
# and every synthesis and simulation is held to GATE_MEMORY kB.
GATE_TOP ?= mtf_top
GATE_LIST ?= rtl/mtf_top.f
GATE_BUILD ?= build/gate
GATE_CORES ?= 2
GATE_MEMORY ?= 7000000
GATE_CASE ?= small_full_load
GATE_EVENTS ?= 3
GATE_LANES := 2
GATE_BENCHES.mtf_top := tb_gate tb_gate_case
GATE_ARGS.tb_gate_case = +vectors=$(GATE_BUILD)/cases/$(GATE_CASE)/$(GATE_EVENTS)/bench
GATE_BENCHES.mtf_stub_fmt := tb_gate_stub_fmt
GATE_PARTS.mtf_top := mtf_link_rx mtf_stub_fmt mtf_stub_buf mtf_ht mtf_stub_collect \
  mtf_rz_filter mtf_kf mtf_track_sel mtf_z0_hist mtf_out mtf_regs
GATE_PARTS.mtf_kf := mtf_kf_engine
GATE_UNITS := mtf_top $(GATE_PARTS.mtf_top) $(GATE_PARTS.mtf_kf)
GATE_COMMON := rtl/mtf_defs.vh rtl/mtf_ram_1p.v rtl/mtf_ram_1r1w.v $(GATE_LIST) syn/config.mk
GATE_FILES.mtf_top := rtl/mtf_top.v rtl/mtf_reset_sync.v
GATE_FILES.mtf_link_rx := rtl/mtf_link_rx.v rtl/mtf_link_lane.v rtl/mtf_crc16_64.v
GATE_FILES.mtf_rz_filter := rtl/mtf_rz_filter.v rtl/mtf_rz_seed.v
GATE_FILES.mtf_kf := rtl/mtf_kf.v
GATE_FILES.mtf_kf_engine := $(filter-out rtl/mtf_kf.v,$(wildcard rtl/mtf_kf*.v rtl/mtf_kf*.vh))
gate_netlist = $(GATE_BUILD)/synth/$(1)/netlist.v
gate_routed = $(PNR_BUILD)/$(GATE_TOP)/results/ihp-sg13g2/$(GATE_TOP)/base/6_final.v
GATE_NETLIST ?= $(or $(wildcard $(gate_routed)),$(call gate_netlist,$(GATE_TOP)))

# The benches and dv/gate/run.sh are for the default build alone, so WIDE=1
# stops here.
.PHONY: gate gate-none gate-rtl gate-wide
gate: $(if $(WIDE_BUILD),gate-wide,$(or $(addprefix gate/,$(GATE_BENCHES.$(GATE_TOP))),gate-none))
gate-rtl: $(if $(WIDE_BUILD),gate-wide,$(or $(addprefix gate-rtl/,$(GATE_BENCHES.$(GATE_TOP))),gate-none))

define gate_unit
$(call gate_netlist,$(1)): $(or $(GATE_FILES.$(1)),$(wildcard rtl/$(1)*.v)) $(GATE_COMMON) \
  $(foreach part,$(GATE_PARTS.$(1)),$(call gate_netlist,$(part)))
	@ulimit -v $(GATE_MEMORY); NUM_CORES=$(GATE_CORES) \
	  dv/gate/netlist.sh $(1) $(GATE_LIST) $(GATE_BUILD)/synth $(GATE_PARTS.$(1))
endef
$(foreach unit,$(GATE_UNITS),$(eval $(call gate_unit,$(unit))))

# The case's stimulus is cut after its first GATE_EVENTS events, because a
# netlist runs a few cycles a second. The model gives the expected beats of the
# cut stimulus, and vectors.py turns both into the bench's lane schedule.
$(GATE_BUILD)/cases/%/$(GATE_EVENTS)/bench.beats: dv/tests/cases/%.sh $(CASE_INPUTS) dv/gate/vectors.py
	@mkdir -p $(@D); log=$(@D)/case.log; \
	{ bash $< $(@D) && \
	  awk -v events=$(GATE_EVENTS) '$$1 == "E" { seen++ } seen <= events' $(@D)/stim.hex > $(@D)/cut.hex && \
	  MTF_SMALL=1 $(PYTHON) model/mtf_model.py $(@D)/cut.hex --out $(@D)/cut.exp && \
	  $(PYTHON) dv/gate/vectors.py $(@D)/cut.hex $(@D)/cut.exp --lanes $(GATE_LANES) --out $(@D)/bench; \
	} > $$log 2>&1 || { echo "FAIL gate case $* (stimulus, see $$log)"; rm -f $@; exit 1; }

gate/tb_gate_case gate-rtl/tb_gate_case: $(GATE_BUILD)/cases/$(GATE_CASE)/$(GATE_EVENTS)/bench.beats
gate/% gate-rtl/%: RUN_TIMEOUT := 3600

gate/%: $(GATE_NETLIST)
	@mkdir -p $(GATE_BUILD)/$(GATE_TOP); echo "  netlist $(GATE_NETLIST)"; ulimit -v $(GATE_MEMORY); \
	$(call run_bench,gate/$*,$(GATE_BUILD)/$(GATE_TOP)/$*.log,dv/gate/run.sh $* $(GATE_NETLIST) $(GATE_BUILD)/$(GATE_TOP) $(GATE_ARGS.$*))

gate-rtl/%:
	@mkdir -p $(GATE_BUILD)/rtl; ulimit -v $(GATE_MEMORY); \
	$(call run_bench,gate-rtl/$*,$(GATE_BUILD)/rtl/$*.log,dv/gate/run.sh $* $(GATE_LIST) $(GATE_BUILD)/rtl $(GATE_ARGS.$*))

gate-none:
	@echo "FAIL gate (no bench for $(GATE_TOP) in GATE_BENCHES)"; exit 1

gate-wide:
	@echo "FAIL gate (no gate-level benches for the wide build)"; exit 1

# FORMAL
# Each formal/<proof>.sby runs from the repository root into
# build/formal/<proof>/ (build/formal/<proof>_<task>/ for a file with tasks).
# A proof passes only when every task ends with DONE (PASS). FAIL, UNKNOWN
# (an undecided induction), ERROR and a time-out all fail it. Engine, mode
# and depth are in the .sby file.
SBY ?= sby
FORMAL_TIMEOUT ?= 1200
# The proofs that took longest alone (make formal/<proof>) are listed first,
# so that they start first under make -j.
FORMAL_LONG := link_rx_vote_mismatch_low_49 link_rx_vote_mismatch_low_48 \
  link_rx_vote_mismatch_low_47 link_rx_vote_close_48 link_rx_vote_close_47 \
  link_rx_vote_close_49 out_frames \
  ht_readout_once contract_mtf_ht contract_mtf_ht_wide ht_readout_once_wide \
  kf_retire contract_mtf_stub_collect contract_mtf_link_rx event_once contract_mtf_stub_buf \
  contract_mtf_out
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard formal/*.sby))))
FORMAL_PROOFS := $(filter $(FORMAL_PROOFS),$(FORMAL_LONG)) $(filter-out $(FORMAL_LONG),$(FORMAL_PROOFS))

.PHONY: formal formal-none
formal: $(or $(addprefix formal/,$(FORMAL_PROOFS)),formal-none)

formal/%:
	@mkdir -p build/formal; log=build/formal/$*.log; rc=0; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -j 2 --prefix build/formal/$* formal/$*.sby > $$log 2>&1 || rc=$$?; \
	status=$$(sed -n 's/.*\] DONE (\([A-Z]*\), rc=.*/\1/p' $$log | sort -u | tr '\n' ' '); \
	if [ $$rc -eq 124 ]; then why="timeout after $(FORMAL_TIMEOUT) s"; \
	elif [ $$rc -eq 0 ] && [ "$$status" = "PASS " ]; then echo "PASS formal/$*"; exit 0; \
	elif [ -n "$$status" ]; then why="$${status% }"; else why="exit $$rc"; fi; \
	if [ -n "$(filter formal/$*,$(KNOWN_FAIL))" ]; then \
	  echo "KNOWN-FAIL formal/$* ($$why, see $$log; listed in README.md)"; exit 0; fi; \
	echo "FAIL formal/$* ($$why, see $$log)"; \
	grep -m 5 -E 'failed assertion|ERROR:|error:' $$log | sed 's/^/  /'; exit 1

formal-none:
	@echo "FAIL formal (no formal/*.sby)"; exit 1

# ONE-OFF EQUIVALENCE
# formal/track_sel_fields_once.eqy compares rtl/mtf_track_sel.v with its form
# before the vertex fields became one register per entry (the parent of
# 5e7887b), at the small size. These targets stay out of the formal list and
# of CI because the gold is a past commit's file: any later change of the unit
# would rightly fail the comparison, and a shallow clone lacks the commit.
# The fault target plants a deliberate test bug in a copy of the file (the
# last write port no longer reaches the field copy) and passes only when eqy
# finds a partition not equivalent.
ONCE_RUN := build/formal_once
ONCE_MEMORY ?= 6000000
FIELDS_BASE := 5e7887b^
FIELDS_FAULT := s/port < N_COMB; port = port + 1/port < N_COMB - 1; port = port + 1/

.PHONY: formal-once/track_sel_fields formal-once/track_sel_fields_fault

# $(call fields_eqy,name,command that writes $$run/gate/mtf_track_sel.v)
# leaves the exit code of eqy in rc and its log in $$log.
define fields_eqy
run=$(ONCE_RUN)/$(1); log=$$run/eqy.log; rm -rf $$run; mkdir -p $$run/gold $$run/gate; \
if ! git show $(FIELDS_BASE):rtl/mtf_track_sel.v > $$run/gold/mtf_track_sel.v 2> $$log; then \
  echo "FAIL formal-once/$(1) (no $(FIELDS_BASE) in this clone, see $$log)"; exit 1; fi; \
$(2); \
rc=0; (cd $$run && ulimit -v $(ONCE_MEMORY) && timeout $(FORMAL_TIMEOUT) eqy -j 2 -f -d eqy \
  ../../../formal/track_sel_fields_once.eqy) >> $$log 2>&1 || rc=$$?
endef

formal-once/track_sel_fields:
	@$(call fields_eqy,track_sel_fields,cp rtl/mtf_track_sel.v $$run/gate/); \
	if [ $$rc -eq 0 ] && grep -q 'Successfully proved designs equivalent' $$log; then \
	  echo "PASS formal-once/track_sel_fields ($$(grep -c 'Successfully proved equivalence of partition' $$log) partitions)"; \
	  exit 0; fi; \
	if [ $$rc -eq 124 ]; then why="timeout after $(FORMAL_TIMEOUT) s"; else why="exit $$rc"; fi; \
	echo "FAIL formal-once/track_sel_fields ($$why, see $$log)"; \
	grep -m 5 -E 'Could not prove|ERROR' $$log | sed 's/^/  /'; exit 1

formal-once/track_sel_fields_fault:
	@$(call fields_eqy,track_sel_fields_fault,sed -e '$(FIELDS_FAULT)' rtl/mtf_track_sel.v > $$run/gate/mtf_track_sel.v; \
	  if [ "$$(diff rtl/mtf_track_sel.v $$run/gate/mtf_track_sel.v | grep -c '^>')" != 1 ]; then \
	    echo "FAIL formal-once/track_sel_fields_fault (fault not planted on exactly one line)"; exit 1; fi); \
	caught=$$(sed -n "s/.*Could not prove equivalence of partition '\([^']*\)'.*partitions not equivalent.*/\1/p" $$log | sort -u | grep -c .); \
	if [ $$rc -eq 2 ] && [ "$$caught" -gt 0 ]; then \
	  echo "PASS formal-once/track_sel_fields_fault ($$caught partitions not equivalent, see $$log)"; exit 0; fi; \
	if [ $$rc -eq 124 ]; then why="timeout after $(FORMAL_TIMEOUT) s"; else why="exit $$rc"; fi; \
	echo "FAIL formal-once/track_sel_fields_fault (not caught, $$why, see $$log)"; exit 1

# WIDE BUILD TARGETS
# Outside CI, with MTF_WIDE=1 for the model. accuracy-wide is the model alone
# as above, on muons from 1.5 to 100 GeV/c. fit-accuracy-wide and
# efficiency-wide run the wide bench as top/fit_accuracy runs the default one,
# on 10,000 muons without noise and on 2,000 events of one muon and 300 noise
# stubs, and score its output with model/compare.py --double. throughput-wide
# runs the wide full-rate, full-fit-load and candidate-cap cases and prints
# their worst latencies.
WIDE_RUN := build/wide_targets
.PHONY: accuracy-wide fit-accuracy-wide efficiency-wide throughput-wide
accuracy-wide: export MTF_WIDE := 1
accuracy-wide:
	@mkdir -p build/accuracy_wide
	$(PYTHON) model/toysim.py --events 10000 --seed 11 --muons 1 --noise 0 --pt-min 1.5 --out build/accuracy_wide/mu.hex
	$(PYTHON) model/compare.py build/accuracy_wide/mu.hex - --double
	$(PYTHON) model/toysim.py --events 1000 --seed 12 --muons 1 --noise 300 --pt-min 1.5 --out build/accuracy_wide/noise.hex
	$(PYTHON) model/compare.py build/accuracy_wide/noise.hex - --double

# $(call wide_scored_run,name,toysim arguments)
define wide_scored_run
mkdir -p $(WIDE_RUN)/$(1); base=$(WIDE_RUN)/$(1)/stim; export MTF_WIDE=1; \
if ! { $(PYTHON) model/toysim.py $(2) --out $$base.hex && \
  $(PYTHON) model/mtf_model.py $$base.hex --out $$base.exp && \
  $(PYTHON) model/case_stim.py counts --stim $$base.hex > $$base.cnt; } > $$base.gen.log 2>&1; then \
  echo "FAIL $(1) (stimulus, see $$base.gen.log)"; exit 1; fi; \
if [ ! -f build/top_wide/build.ok ]; then echo "FAIL $(1) (tb_top top_wide build failed)"; exit 1; fi; \
verdict=$$($(call run_bench,$(1)/bench,$$base.log,build/top_wide/obj/Vtb_top $(SIM_ARGS) +case=fit_accuracy +stim=$$base.hex)); \
echo "$$verdict"; case "$$verdict" in PASS*) ;; *) exit 1 ;; esac; \
grep '^SUMMARY' $$base.log; \
if $(PYTHON) model/compare.py $$base.hex $${base}_tracks.out --double --print-misses > $$base.compare.log 2>&1; \
then grep -v '^miss:' $$base.compare.log; echo "PASS $(1)"; \
else grep -v '^miss:' $$base.compare.log | tail -n 12; echo "FAIL $(1) (model/compare.py, see $$base.compare.log)"; exit 1; fi
endef

fit-accuracy-wide efficiency-wide: RUN_TIMEOUT := 14400
fit-accuracy-wide: top_wide-build
	@$(call wide_scored_run,fit-accuracy-wide,--events 10000 --seed 11 --muons 1 --noise 0 --pt-min 1.5)

efficiency-wide: top_wide-build
	@$(call wide_scored_run,efficiency-wide,--events 2000 --seed 12 --muons 1 --noise 300 --pt-min 1.5)

throughput-wide: top_wide/full_rate top_wide/fit_full_load top_wide/cand_cap
	@for case in full_rate fit_full_load cand_cap; do log=build/top_wide/$$case.log; \
	  if grep -q '^PASS' $$log 2>/dev/null && grep '^SUMMARY' $$log; then continue; fi; \
	  echo "FAIL throughput-wide (top_wide/$$case did not pass, see $$log)"; exit 1; done; \
	echo "PASS throughput-wide"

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

# VERTEX FIGURES
# The vertex-mode toy sample at full rate through the bench, checked exactly
# against the model, then the vertex figures of model/compare.py from the
# received trailers: 1,000 events of a hard-scatter vertex with 8 tracks, 8
# pileup tracks and 150 noise stubs. The requirements set no target for them.
VTX_SAMPLE := build/vertex/sample
.PHONY: vertex
vertex: RUN_TIMEOUT := 1800
vertex: top-build
	@mkdir -p build/vertex
	$(PYTHON) model/toysim.py --vertex --events 1000 --seed 31 --vertex-tracks 8 --pileup 8 \
	  --noise 150 --out $(VTX_SAMPLE).hex
	$(PYTHON) model/mtf_model.py $(VTX_SAMPLE).hex --out $(VTX_SAMPLE).exp
	$(PYTHON) model/case_stim.py counts --stim $(VTX_SAMPLE).hex > $(VTX_SAMPLE).cnt
	@if [ ! -f build/top/build.ok ]; then echo "FAIL vertex (tb_top build failed)"; exit 1; fi; \
	verdict=$$($(call run_bench,top/vtx_sample,build/vertex/bench.log,build/top/obj/Vtb_top $(SIM_ARGS) +case=vtx_sample +stim=$(VTX_SAMPLE).hex)); \
	echo "$$verdict"; case "$$verdict" in PASS*) ;; *) exit 1 ;; esac
	$(PYTHON) model/compare.py $(VTX_SAMPLE).hex $(VTX_SAMPLE)_tracks.out --vertex $(VTX_SAMPLE).vtx

# MUTANTS
# dv/mutants/run.py runs the deliberate test bugs of dv/mutants/table.rst.
# Each row is first planted alone in its own copy of rtl/ under
# build/mutants/<id>/ and read by Verilator's front end with the module of its
# file as top (for a header, each module that includes it), from the file list
# of its test's build (rtl/mtf_top_wide.f for a wide bench). A row that the
# front end refuses does not build. The other rows are planted together in one
# more copy (build/mutants/shared/), each behind a select that the bench sets
# with +mutant=<number>, so each bench is built once for all rows. Without the
# plusarg that copy is the product RTL, and the named tests must pass on it.
# A row on a localparam cannot sit behind a select, so its bench is built from
# its own copy instead.
# Then every row runs its own test, MUTANT_JOBS at a time. A row passes when it
# is killed, has left the table, or survives with an eqy or sby proof
# (dv/mutants/<id>.eqy, <id>.sby) or a waiver recorded in the table.
MUTANT_JOBS ?= 3
MUTANT_OPT ?= -O1
MUTANT_EQY := $(sort $(basename $(notdir $(wildcard dv/mutants/M*.eqy))))
MUTANT_SBY := $(sort $(basename $(notdir $(wildcard dv/mutants/M*.sby))))
MUTANT_EQY_MEMORY ?= 6000000

.PHONY: mutants mutants-run mutants-stimulus
mutants: mutants-run $(addprefix mutants/eqy/,$(MUTANT_EQY)) $(addprefix mutants/sby/,$(MUTANT_SBY))

# The stimulus of the rows' top-level tests is written by make before the
# run, so that a make of test beside it (.ci/run) finds it written and does
# not write the same files at the same time.
MUTANT_CASES := $(sort $(shell sed -n 's|^ *M[0-9][0-9]*,.*,top/\([a-z0-9_]*\),.*|\1|p' dv/mutants/table.rst) \
  $(addprefix wide_,$(shell sed -n 's|^ *M[0-9][0-9]*,.*,top_wide[a-z_]*/\([a-z0-9_]*\),.*|\1|p' dv/mutants/table.rst)))
mutants-stimulus: $(foreach case,$(MUTANT_CASES),$(CASE_DIR)/$(case)/gen.ok)

mutants-run: mutants-stimulus
	@mkdir -p build/mutants; \
	export CCACHE_DIR=$${CCACHE_DIR:-$(CURDIR)/build/ccache} CCACHE_BASEDIR=$(CURDIR); \
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --build-jobs $(MUTANT_JOBS) \
	  --opt=$(MUTANT_OPT) --known-fail $(filter mutants/%,$(KNOWN_FAIL)) -- $(MUTANTS) 2>&1 \
	  | tee build/mutants/run.log

# The gate of an equivalence proof is a copy of rtl/ with the mutant planted
# in build/mutants/eqy/<id>/, apart from the copies of the run, so the two
# can run at once. The memory limit (kB) stops a proof that would exhaust the
# machine.
mutants/eqy/%:
	@mkdir -p build/mutants; log=build/mutants/$*.eqy.log; \
	if ! $(PYTHON) dv/mutants/run.py --plant-only --copies build/mutants/eqy $* > $$log 2>&1; then \
	  echo "FAIL mutants/eqy/$* (mutant not planted, see $$log)"; exit 1; fi; \
	if (ulimit -v $(MUTANT_EQY_MEMORY); timeout $(or $(MUTANT_TIMEOUT.$*),$(FORMAL_TIMEOUT)) eqy -j $(MUTANT_JOBS) -f \
	  -d build/mutants/eqy/$*/eqy dv/mutants/$*.eqy) >> $$log 2>&1 \
	  && grep -q 'Successfully proved designs equivalent' $$log; then \
	  echo "PASS mutants/eqy/$*"; \
	elif [ -n "$(filter mutants/eqy/$*,$(KNOWN_FAIL))" ]; then \
	  echo "KNOWN-FAIL mutants/eqy/$* (see $$log; listed in README.md)"; \
	else echo "FAIL mutants/eqy/$* (see $$log)"; tail -n 3 $$log | sed 's/^/  /'; exit 1; fi

# A formal proof about a mutant (dv/mutants/<id>.sby) reads the mutated file
# with its module renamed <module>_gate, so that it can hold the product
# module beside it. A mutated header gives every module that includes it,
# renamed, and a copy of the header in the same gate/ folder. A lemma of a
# row (<id>_<name>.sby) reads the product RTL alone, so nothing is planted
# for it. A proof passes when every task ends with DONE (PASS).
# The 21 tasks of M03 (its full-size proof in a chain of stage proofs) hit
# the 20-minute limit beside the rest of CI with 20 of them done, so that
# target gets 40.
MUTANT_TIMEOUT.M03 := 2400
# M39 took 8 minutes alone, and its pend_job_reg partition was still open
# after 17 beside the rest of CI, so it gets 40 as well.
MUTANT_TIMEOUT.M39 := 2400

mutants/sby/%:
	@mkdir -p build/mutants; log=build/mutants/$*.sby.log; rc=0; : > $$log; \
	if [ "$(firstword $(subst _, ,$*))" = "$*" ] && ! $(PYTHON) dv/mutants/run.py --plant-only \
	  --copies build/mutants/eqy $* > $$log 2>&1; then \
	  echo "FAIL mutants/sby/$* (mutant not planted, see $$log)"; exit 1; fi; \
	(ulimit -v $(MUTANT_EQY_MEMORY); timeout $(or $(MUTANT_TIMEOUT.$*),$(FORMAL_TIMEOUT)) $(SBY) -f \
	  -j $(MUTANT_JOBS) --prefix build/mutants/eqy/$*/sby dv/mutants/$*.sby) >> $$log 2>&1 || rc=$$?; \
	status=$$(sed -n 's/.*\] DONE (\([A-Z]*\), rc=.*/\1/p' $$log | sort -u | tr '\n' ' '); \
	if [ $$rc -eq 0 ] && [ "$$status" = "PASS " ]; then echo "PASS mutants/sby/$*"; exit 0; fi; \
	if [ $$rc -eq 124 ]; then why="timeout after $(or $(MUTANT_TIMEOUT.$*),$(FORMAL_TIMEOUT)) s"; \
	elif [ -n "$$status" ]; then why="$${status% }"; else why="exit $$rc"; fi; \
	echo "FAIL mutants/sby/$* ($$why, see $$log)"; exit 1

clean:
	rm -rf build/lint build/model build/unit build/top build/top_small build/elab build/ci build/cov
	rm -rf build/top_wide build/top_wide_small build/wide_targets build/accuracy_wide
