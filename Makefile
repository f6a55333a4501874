# ============================================================================
# Makefile : lint, test and elab for both builds
# ============================================================================
BUILD    ?= large
SEED     ?= 1
RAM      ?= array
ifeq ($(RAM),macro)
OUT      ?= build/$(BUILD)-macro
RAMFLAGS := +define+BXM_RAM_MACROS $(sort $(wildcard dv/macro/*.v))
else ifeq ($(RAM),array)
OUT      ?= build/$(BUILD)
else
$(error RAM must be array or macro)
endif
JOBS     ?= $(shell nproc)
PYTHON   ?= python3

# Benches that write their own vectors call python3, so the folder of
# PYTHON goes first on PATH
PYTHON_DIR := $(patsubst %/,%,$(dir $(shell command -v $(PYTHON) 2>/dev/null)))
export PATH := $(if $(PYTHON_DIR),$(PYTHON_DIR):)$(PATH)
TOP      := bxm_top
export TMPDIR ?= /tmp

# Verilator's C++ compiles go through ccache where it is installed
export OBJCACHE   ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(CURDIR)/build/ccache

ifeq ($(BUILD),large)
PARAMS   := LANES=64 AXI_DW=512 LOGN_MAX=14 LMAX=8 MAC_LANES=64
else ifeq ($(BUILD),small)
PARAMS   := LANES=16 AXI_DW=256 LOGN_MAX=13 LMAX=4 MAC_LANES=32
else ifeq ($(BUILD),reduced)
PARAMS   := LANES=16 AXI_DW=256 LOGN_MAX=12 LMAX=2 MAC_LANES=8 SPAD_DEPTH=12288
else
$(error BUILD must be large, small or reduced)
endif

GPARAMS  := $(addprefix -G,$(PARAMS))
SPARAMS  := $(addprefix -G ,$(PARAMS))
VFLAGS   := --binary --timing --assert -j $(JOBS) -Irtl/include -Wno-fatal \
            --x-assign unique --x-initial unique
UNITS    := $(sort $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f)))
# Per-landing cases, plus the full cross with FULL=1, longest first by the
# seconds noted in the lists. A case with no time noted is placed first.
CASE_LISTS := dv/tb/cases_$(BUILD).txt $(if $(FULL),dv/tb/cases_$(BUILD)_full.txt)
CASES    := $(shell awk -F'[\#]' '{ split($$1, name, " "); split($$2, note, " "); \
              if (name[1] != "") print (note[1] ~ /^[0-9.]+$$/ ? note[1] : 1e9), name[1] }' \
              $(CASE_LISTS) | sort -g -r -s -k1,1 | cut -d" " -f2)
RESULTS  := $(OUT)/results.txt

.PHONY: all lint test test_full elab unit case model results ci mutants sksc_full synth synth-all pnr pnr-all \
        stream2000 print-params clean FORCE

all: test

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped top
# ----------------------------------------------------------------------------
# The last line reads the top as synthesis does, with the RAM macros.
lint:
	verilator --lint-only -Wall -Irtl/include $(GPARAMS) -f rtl/bxm.f --top-module $(TOP)
	slang -q -Irtl/include $(SPARAMS) -f rtl/bxm.f --top $(TOP)
	slang -q -D SYNTHESIS -Irtl/include $(SPARAMS) -f rtl/bxm.f $(sort $(wildcard dv/macro/*.v)) --top $(TOP)

# ----------------------------------------------------------------------------
# Elab: Yosys reads the whole design, no latch, loop, undriven or multi-driven net
# ----------------------------------------------------------------------------
# Yosys defines SYNTHESIS, so the RAM wrappers tile macros, which stay black
# boxes with the ports of their models.
MACROS   := $(basename $(notdir $(sort $(wildcard dv/macro/fake*.v))))

elab:
	@mkdir -p $(OUT)
	yosys -q -l $(OUT)/elab.log -p "read_slang -Irtl/include $(SPARAMS) -f rtl/bxm.f \
	  $(sort $(wildcard dv/macro/*.v)) $(addprefix --blackboxed-module ,$(MACROS)) --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr; \
	  check -assert"

# ----------------------------------------------------------------------------
# One unit bench: make unit T=<name>
# ----------------------------------------------------------------------------
unit:
	@test -n "$(T)" || (echo "usage: make unit T=<name>" && exit 2)
	@mkdir -p $(OUT)/unit
	@verilator $(VFLAGS) $(GPARAMS) -f dv/unit/$(T)/files.f --top-module tb_$(T) \
	  -Mdir $(OUT)/unit/$(T) -o sim > $(OUT)/unit-$(T).build.log 2>&1 || \
	  (tail -30 $(OUT)/unit-$(T).build.log; exit 1)
	@cd $(OUT)/unit/$(T) && ./sim +verilator+seed+$(SEED) +verilator+rand+reset+2 +seed=$(SEED) $(UNIT_ARGS) \
	  +outdir=$(CURDIR)/$(OUT)/unit/$(T) +python=$(PYTHON) > ../../unit-$(T).log 2>&1; rc=$$?; \
	  tail -3 ../../unit-$(T).log; grep -q "TEST PASSED" ../../unit-$(T).log && test $$rc -eq 0

# ----------------------------------------------------------------------------
# One top-level case: make case C=<name>, RAM=macro for the macro models
# ----------------------------------------------------------------------------
# Cycle targets of the requirements, doorbell to completion, and the lane-use
# floor during NTT phases. A case name ending in _rb runs the same job with
# reordered responses and backpressure.
TARGET_large_ctmul_n16384_l8    := +max_job_cycles=750000
TARGET_small_ctmul_n8192_l4     := +max_job_cycles=500000
TARGET_large_ctmul_n16384_l8_rb := $(TARGET_large_ctmul_n16384_l8)
TARGET_small_ctmul_n8192_l4_rb  := $(TARGET_small_ctmul_n8192_l4)
LANE_CASES := ptmul_n16384_l8 ptmul_n8192_l4 rotate_n16384_l8 rotate_n8192_l4 ctmul_n4096_l8 \
              ctmul_n16384_l8 ctmul_n4096_l4 ctmul_n8192_l4
LANE_CASES += $(addsuffix _rb,$(LANE_CASES))
LANE_FLOOR := $(if $(filter $(LANE_CASES),$(C)),+min_lane_use=75)

$(OUT)/tb/sim: $(wildcard rtl/*/*.v rtl/include/*.vh dv/tb/*.sv dv/sva/*.sv dv/macro/*.v) rtl/bxm.f dv/tb/files.f
	@mkdir -p $(OUT)/tb $(TIMES)
	$(call TIMED_CHECK,tb_build) verilator $(VFLAGS) $(GPARAMS) $(RAMFLAGS) -f rtl/bxm.f -f dv/tb/files.f --top-module bxm_tb \
	  -Mdir $(OUT)/tb -o sim > $(OUT)/tb.build.log 2>&1 || (tail -30 $(OUT)/tb.build.log; exit 1)

case: $(OUT)/tb/sim
	@test -n "$(C)" || (echo "usage: make case C=<name>" && exit 2)
	@rm -rf $(OUT)/cases/$(C) && mkdir -p $(OUT)/cases/$(C)
	@PYTHONPATH=dv/model $(PYTHON) -m bxm_model.cases $(C) --build $(BUILD) --seed $(SEED) \
	  --out $(OUT)/cases/$(C) > $(OUT)/cases/$(C)/gen.log 2>&1 || (tail -20 $(OUT)/cases/$(C)/gen.log; exit 1)
	@$(OUT)/tb/sim +case=$(CURDIR)/$(OUT)/cases/$(C) +seed=$(SEED) +verilator+seed+$(SEED) \
	  $(TARGET_$(BUILD)_$(C)) $(LANE_FLOOR) \
	  +verilator+rand+reset+2 > $(OUT)/cases/$(C)/sim.log 2>&1; rc=$$?; \
	  tail -3 $(OUT)/cases/$(C)/sim.log; grep -q "TEST PASSED" $(OUT)/cases/$(C)/sim.log && test $$rc -eq 0

# The 2,000-job stream of the build whose case list leaves it out
STREAM_BUILD := small

stream2000:
	$(MAKE) --no-print-directory case C=stream2000 BUILD=$(STREAM_BUILD)

# ----------------------------------------------------------------------------
# Test: model self-test, every unit bench and every listed case
# ----------------------------------------------------------------------------
# Every residue tuple of three primes below 2^10, about 18 minutes
sksc_full:
	$(MAKE) --no-print-directory unit T=sksc UNIT_ARGS=+toy_full

model:
	PYTHONPATH=dv/model $(PYTHON) -m pytest -q dv/model

PAR      ?= $(JOBS)
MUTANT_WORKERS ?= $(shell echo $$(( ($(PAR) + 1) / 2 )))
RESDIR   := $(OUT)/results
VERDICT   = then echo "PASS $(1) $(BUILD)"; else echo "FAIL $(1) $(BUILD)"; fi > $(RESDIR)/$(1)

# Wall-clock and CPU seconds of one check, children included, kept in
# $(OUT)/times and listed costliest first in $(OUT)/times.txt
TIMES    := $(OUT)/times
TIMED_CHECK = mkdir -p $(TIMES) && /usr/bin/time -f "%e %U %S" -o $(TIMES)/$(1)

$(RESDIR)/lint: FORCE
	@mkdir -p $(RESDIR); if $(call TIMED_CHECK,lint) $(MAKE) --no-print-directory lint > $(OUT)/lint.log 2>&1; $(call VERDICT,lint)

$(RESDIR)/elab: FORCE
	@mkdir -p $(RESDIR); if $(call TIMED_CHECK,elab) $(MAKE) --no-print-directory elab > $(OUT)/elab.make.log 2>&1; $(call VERDICT,elab)

$(RESDIR)/model: FORCE
	@mkdir -p $(RESDIR); if $(call TIMED_CHECK,model) env PYTHONPATH=dv/model $(PYTHON) -m pytest -q dv/model > $(OUT)/model.log 2>&1; \
	  $(call VERDICT,model)

# A bench that runs for a few seconds builds at -O0, which halves its compile
# time. sksc and barrett run long enough to keep the default optimization.
UNITS_O0 := $(filter-out sksc barrett,$(UNITS))
O0_FLAGS := OPT_FAST=-O0 OPT_GLOBAL=-O0

$(RESDIR)/unit_%: FORCE
	@mkdir -p $(RESDIR); if $(call TIMED_CHECK,unit_$*) $(MAKE) --no-print-directory unit T=$* JOBS=2 $(if $(filter $*,$(UNITS_O0)),$(O0_FLAGS)) \
	  > $(OUT)/unit-$*.make.log 2>&1; \
	  $(call VERDICT,unit_$*)

$(RESDIR)/top_%: $(OUT)/tb/sim FORCE
	@mkdir -p $(RESDIR); if $(call TIMED_CHECK,top_$*) $(MAKE) --no-print-directory case C=$* > $(OUT)/case-$*.make.log 2>&1; \
	  $(call VERDICT,top_$*)

FORCE:

# Unit benches run with the small build's checks, and test_full adds those
# of the large build. The model's self-test covers both builds and runs
# once, with the small build.
UNIT_CHECKS  := $(if $(FULL)$(filter small,$(BUILD)),$(addprefix $(RESDIR)/unit_,$(UNITS)))
MODEL_CHECK  := $(if $(filter small,$(BUILD)),$(RESDIR)/model)

# Every check of one build, PAR at a time, gathered into one file. The
# testbench build is started first because it is the longest single job.
results:
	@rm -rf $(RESDIR) $(TIMES) && mkdir -p $(RESDIR) $(TIMES)
	@for list in $(CASE_LISTS); do test -f $$list || echo "FAIL $$list $(BUILD)" >> $(RESDIR)/case_lists; done
	@$(MAKE) --no-print-directory -k -j $(PAR) $(OUT)/tb/sim $(RESDIR)/lint $(RESDIR)/elab $(MODEL_CHECK) \
	  $(UNIT_CHECKS) $(addprefix $(RESDIR)/top_,$(CASES)) > /dev/null 2>&1 || true
	@test -f $(RESDIR)/top_$(firstword $(CASES)) || echo "FAIL tb_build $(BUILD)" > $(RESDIR)/tb_build
	@cat $(RESDIR)/* > $(RESULTS)
	@for check in $(TIMES)/*; do tail -1 $$check | awk -v name=$${check##*/} \
	  '{ printf "%-36s %8.1f s wall %8.1f s CPU\n", name, $$1, $$2 + $$3 }'; done | sort -k5 -g -r > $(OUT)/times.txt

test: results
	@$(PYTHON) dv/summary.py dv/known_fail.txt $(RESULTS)

# The per-landing checks plus the full cross of operation sizes
test_full:
	@$(MAKE) --no-print-directory test FULL=1

# ----------------------------------------------------------------------------
# CI: both builds and the mutants, a time line per stage, one closing line
# ----------------------------------------------------------------------------
# Wall-clock and CPU seconds of one stage, its child processes included
TIMED = /usr/bin/time -f "%e %U %S" -o build/stage-$(1).time $(2); rc=$$?; \
  tail -1 build/stage-$(1).time | awk '{ printf "stage $(1): %.0f s wall, %.0f s CPU\n", $$1, $$2 + $$3 }'

ci:
	@mkdir -p build
	@$(call TIMED,large,$(MAKE) --no-print-directory BUILD=large results)
	@$(call TIMED,small,$(MAKE) --no-print-directory BUILD=small results)
	@$(call TIMED,mutants,$(MAKE) --no-print-directory mutants > build/mutants.log 2>&1); \
	  if [ $$rc -eq 0 ]; then echo "PASS mutants small"; else echo "FAIL mutants small"; fi > build/mutants.txt
	@tail -1 build/mutants.log
	@for build in large small; do echo "costliest checks, $$build build:"; \
	  head -5 build/$$build/times.txt 2> /dev/null || echo "no times.txt for the $$build build"; done
	@$(PYTHON) dv/summary.py dv/known_fail.txt build/large/results.txt build/small/results.txt \
	  build/mutants.txt

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run against its test on a copy
# ----------------------------------------------------------------------------
MUTANT_UNITS := regs dma check spad mmul bconv sksc ksw auto ntt cmd

mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_WORKERS) --o0 "$(UNITS_O0)" small $(MUTANT_UNITS)

# ----------------------------------------------------------------------------
# Synthesis: make synth BUILD=large|small, or synth-all for both
# ----------------------------------------------------------------------------
# Each unit is synthesized alone at full size and timed at the slow corner, one
# at a time, so the peak memory is the largest unit's. The lane leaves go
# first, because every unit that holds lanes is timed with their netlists
# stitched in, so a later run of SYN_UNITS=<unit> reuses them. syn/report.py
# prints the table and fails on a missing or unparsed report.
FLOW_HOME  ?= /opt/orfs/flow
SYN_LEAVES ?= ntt_bfly mmul_lane bconv_lane ksw_lane mulred
SYN_UNITS  ?= $(SYN_LEAVES) regs cmd dma check spad ntt mmul bconv sksc ksw auto
SYN_CORES  ?= 4
SYN_OUT    := $(CURDIR)/build/syn/$(BUILD)
SYN_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_OUT) \
              BUILD=$(BUILD) NUM_CORES=$(SYN_CORES) UNIT=$(1) LEAVES="$(SYN_LEAVES)"
SYN_NET     = $(SYN_OUT)/results/asap7/bxm_$(BUILD)_$(1)/base/1_2_yosys.v

synth:
	@mkdir -p $(SYN_OUT)
	@for unit in $(SYN_UNITS); do \
	  echo "synth $(BUILD) $$unit"; \
	  rm -rf $(SYN_OUT)/*/asap7/bxm_$(BUILD)_$$unit $(SYN_OUT)/$$unit.*; \
	  /usr/bin/time -v -o $(SYN_OUT)/$$unit.time $(call SYN_FLOW,$$unit) $(call SYN_NET,$$unit) \
	    > $(SYN_OUT)/$$unit.log 2>&1 && \
	  $(call SYN_FLOW,$$unit) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl \
	    > $(SYN_OUT)/$$unit.sta.log 2>&1 || \
	  { echo "FAIL synth $(BUILD) $$unit, see $(SYN_OUT)/$$unit.log"; tail -5 $(SYN_OUT)/$$unit.log; }; \
	done
	@$(PYTHON) syn/report.py $(SYN_OUT) $(filter $(SYN_LEAVES),$(SYN_UNITS)) -- \
	  $(filter-out $(SYN_LEAVES),$(SYN_UNITS))

synth-all:
	@$(MAKE) --no-print-directory BUILD=small synth
	@$(MAKE) --no-print-directory BUILD=large synth

# ----------------------------------------------------------------------------
# Layout: make pnr UNIT=<unit> BUILD=small|large|reduced, or pnr-all
# ----------------------------------------------------------------------------
# One run of the flow to the final report, in build/pnr/<size>_<unit>. A lane
# leaf has no build parameter, so its size is "full" whatever BUILD says, and
# its LEF and Liberty abstract are written for units that place it as a
# macro. PNR_WRAP goes in front of the flow (a memory cap, for example), and
# syn/layout_report.py fails the run on a missing report or any violation.
PNR_CORES  ?= 5
PNR_WRAP   ?=
PNR_SIZE    = $(if $(filter $(1),$(SYN_LEAVES)),full,$(BUILD))
PNR_DIR     = $(CURDIR)/build/pnr/$(call PNR_SIZE,$(1))_$(1)
PNR_GOALS   = finish $(if $(filter $(1),$(SYN_LEAVES)),generate_abstract)
PNR_RUNS   ?= check:small $(addsuffix :small,$(SYN_LEAVES)) regs:small
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              WORK_HOME=$(call PNR_DIR,$(1)) BUILD=$(call PNR_SIZE,$(1)) UNIT=$(1) LAYOUT=1 NUM_CORES=$(PNR_CORES)
PNR_NET     = $(call PNR_DIR,$(1))/results/asap7/bxm_$(call PNR_SIZE,$(1))_$(1)/base/1_2_yosys.v

# The run folder is cleared only once the wrapper has let the run start, so
# a queued run never deletes the one before it. The netlist is edited between
# synthesis and floorplan, so the flow is called twice in one timed command.
pnr:
	@test -n "$(UNIT)" || (echo "usage: make pnr UNIT=<unit> BUILD=small|large|reduced" && exit 2)
	@echo "pnr $(call PNR_SIZE,$(UNIT)) $(UNIT) queued"
	@$(PNR_WRAP) sh -c "rm -rf $(call PNR_DIR,$(UNIT)) && mkdir -p $(call PNR_DIR,$(UNIT)) && \
	  echo pnr $(call PNR_SIZE,$(UNIT)) $(UNIT) on \$$(git rev-parse --short HEAD)\$$(git diff --quiet HEAD -- rtl syn Makefile || echo ' (modified)') \
	    > $(call PNR_DIR,$(UNIT))/run.txt && \
	  /usr/bin/time -v -o $(call PNR_DIR,$(UNIT))/time.txt sh -c \
	    '$(call PNR_FLOW,$(UNIT)) $(call PNR_NET,$(UNIT)) && \
	     $(PYTHON) syn/layout_netlist.py $(call PNR_NET,$(UNIT)) && \
	     $(call PNR_FLOW,$(UNIT)) $(call PNR_GOALS,$(UNIT))' \
	    > $(call PNR_DIR,$(UNIT))/flow.log 2>&1; echo \$$? > $(call PNR_DIR,$(UNIT))/status"
	@cat $(call PNR_DIR,$(UNIT))/run.txt
	@$(PYTHON) syn/layout_report.py $(call PNR_DIR,$(UNIT))

pnr-all:
	@status=0; for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr UNIT=$${run%%:*} BUILD=$${run##*:} || status=1; \
	done; exit $$status

print-params:
	@echo $(PARAMS)

clean:
	rm -rf build
