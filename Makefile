# =============================================================================
# Makefile
# Lint, elaboration, tests and models for Nanning-RDMA
# =============================================================================

SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
UNIT_JOBS   ?= 2
TEST        ?=
SEED        ?= 1
UNITS       ?=
VERILATOR   ?= verilator
export TMPDIR ?= /tmp

RTL_F       := rtl/nr_top.f
RTL_SRCS    := $(shell sed -e 's/\#.*//' $(RTL_F) 2>/dev/null)
ASAP7_F     := rtl/asap7_models.f

VFLAGS      := --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT \
               --x-assign unique --x-initial unique

.PHONY: all lint elab test soak reduced unit top top_asap7 top_reduced top_reduced_asap7 model formal mutants coverage synth gls pnr clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

# slang runs with its default warnings as errors. Its pedantic groups
# (sign-compare, case-type and the like) are not enabled.
lint:
	$(VERILATOR) --lint-only -Wall -Irtl/common $(RTL_SRCS) --top-module nr_top
	$(VERILATOR) --lint-only -Wall -Irtl/common +define+NR_ASAP7 $$(cat $(ASAP7_F)) \
	  $(RTL_SRCS) --top-module nr_top
	slang --top nr_top -Werror $(RTL_SRCS)
	slang --top nr_top -Werror -DNR_ASAP7 $$(cat $(ASAP7_F)) $(RTL_SRCS)

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/nr_elab.tcl

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

# Unit testbenches: dv/unit/<name>/tb.f with top module <name>_tb
UNIT_DIRS   := $(wildcard dv/unit/*/tb.f)
UNIT_NAMES  := $(patsubst dv/unit/%/tb.f,%,$(UNIT_DIRS))

# The top module is named on a "// top:" line of tb.f, or is <name>_tb.
# dv/unit/nr_unit_build.mk compiles the test sequences at -O0.
UNIT_MK     := dv/unit/nr_unit_build.mk

$(BUILD)/unit/%/Vtb: dv/unit/%/tb.f $(RTL_SRCS) $(UNIT_MK) $(shell find dv/unit -name '*.sv' 2>/dev/null)
	@mkdir -p $(@D)
	top=$$(sed -n 's|^// top: *||p' $< | head -1); \
	$(VERILATOR) --binary $(VFLAGS) -j $(UNIT_JOBS) -f $< --top-module $${top:-$*_tb} -Mdir $(@D) -o Vtb \
	  -MAKEFLAGS "-f $(CURDIR)/$(UNIT_MK)" >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Top-level testbench: both engines, link, host models, driver and reference model.
# Verilator would otherwise join its output into JOBS files, which puts the
# test sequences in one file with design code and compiles them optimized.
# top_asap7 is the same testbench on the ASAP7 macro build. top_reduced and
# top_reduced_asap7 build both engines at the layout configuration
# (NR_CFG_REDUCED). They are not part of CI.
# The design code is compiled at -O1, which GCC compiles about three times
# faster than -O2 for a simulation about 13 % slower, to keep CI short on few
# cores. TOP_OPT=-O2 gives the faster simulation for long runs.
TOP_BIN       := $(BUILD)/top/Vnr_tb_top
TOP_ASAP7_BIN := $(BUILD)/top_asap7/Vnr_tb_top
TOP_RED_BIN   := $(BUILD)/top_reduced/Vnr_tb_top
TOP_RED7_BIN  := $(BUILD)/top_reduced_asap7/Vnr_tb_top
TOP_OPT       ?= -O1

$(TOP_ASAP7_BIN): TOP_DEFINES := +define+NR_ASAP7 $(shell cat $(ASAP7_F))
$(TOP_RED_BIN):   TOP_DEFINES := +define+NR_TB_REDUCED
$(TOP_RED7_BIN):  TOP_DEFINES := +define+NR_TB_REDUCED +define+NR_ASAP7 $(shell cat $(ASAP7_F))
$(TOP_ASAP7_BIN) $(TOP_RED7_BIN): $(ASAP7_F) $(shell cat $(ASAP7_F))

$(TOP_BIN) $(TOP_ASAP7_BIN) $(TOP_RED_BIN) $(TOP_RED7_BIN): $(BUILD)/%/Vnr_tb_top: dv/tb/tb.f $(RTL_SRCS) \
    $(shell find dv/tb dv/refmodel -type f 2>/dev/null)
	@mkdir -p $(@D)
	$(VERILATOR) --binary $(VFLAGS) -j $(JOBS) --output-groups 0 -Irtl/common $(TOP_DEFINES) $(RTL_SRCS) \
	  -f dv/tb/tb.f --top-module nr_tb_top \
	  -MAKEFLAGS "OPT_FAST=$(TOP_OPT) -f $(CURDIR)/dv/tb/nr_tb_build.mk" \
	  -Mdir $(@D) -o Vnr_tb_top >$(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

unit: $(foreach u,$(UNIT_NAMES),$(BUILD)/unit/$(u)/Vtb)

top: $(TOP_BIN)

top_asap7: $(TOP_ASAP7_BIN)

top_reduced: $(TOP_RED_BIN)

top_reduced_asap7: $(TOP_RED7_BIN)

# make test runs the whole suite; make test TEST=name SEED=n runs one test.
# A name ending in @asap7, @reduced or @reduced_asap7 runs on that build.
TEST_BUILD  := $(if $(findstring @,$(TEST)),top_$(lastword $(subst @, ,$(TEST))),top)
TEST_TOPS   := $(if $(TEST),$(TEST_BUILD),top top_asap7)

test: unit $(TEST_TOPS)
	dv/scripts/nr_run_suite.sh $(BUILD) "$(TEST)" "$(SEED)"

# Long runs outside CI: the random soak of 50,000 messages over 64 QPs with
# link faults, and the full forms of the suite tests shortened for CI.
# make soak TEST=name SEED=n runs one line. SOAK_MESSAGES sets a shorter
# random soak and leaves the list as it is.
SOAK_TIMEOUT  ?= 36000
SOAK_MESSAGES ?=
soak: top
	sed -e '/^soak /s/$$/ $(if $(SOAK_MESSAGES),+soak_messages=$(SOAK_MESSAGES))/' \
	  dv/tests/cases/soak.txt >$(BUILD)/soak.txt
	NR_SUITE=$(BUILD)/soak.txt NR_UNITS=0 NR_TEST_TIMEOUT=$(SOAK_TIMEOUT) \
	  NR_TEST_CPU_LIMIT=$(SOAK_TIMEOUT) dv/scripts/nr_run_suite.sh $(BUILD) "$(TEST)" "$(SEED)"

# The room case of rx_room_read_resend at the layout configuration with the
# generic RAMs and with the macro models, outside CI. make reduced
# TEST=name@reduced SEED=n runs one line.
reduced: top_reduced top_reduced_asap7
	NR_SUITE=dv/tests/cases/reduced.txt NR_UNITS=0 dv/scripts/nr_run_suite.sh $(BUILD) "$(TEST)" "$(SEED)"

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------

# Rebuilds every testbench with coverage into $(BUILD)/cov, runs the unit
# tests and the top-level tests of dv/tests/cases/coverage.txt, and merges
coverage:
	dv/scripts/nr_coverage.sh $(BUILD) $(JOBS)

# -----------------------------------------------------------------------------
# Models, synthesis and layout (outside CI)
# -----------------------------------------------------------------------------

model:
	dv/murphi/run.sh $(BUILD)/model

formal:
	dv/formal/run.sh $(BUILD)/formal

# MUTANT_LOGS names the log folder of a whole suite run on this build,
# whose passing tests the mutant baseline takes instead of running them again
MUTANT_LOGS ?=
mutants:
	NR_MUTANT_JOBS=$(JOBS) NR_MUTANT_REUSE=$(BUILD) NR_MUTANT_LOGS=$(MUTANT_LOGS) \
	  dv/mutants/nr_mutant_run.sh $(BUILD)/mutants

synth:
	@mkdir -p $(BUILD)/synth
	NR_SYNTH_OUT=$(BUILD)/synth yosys -l $(BUILD)/synth/yosys.log -c syn/nr_synth.tcl

gls:
	NR_SYNTH_OUT=$(BUILD)/synth syn/nr_gls.sh $(BUILD)/gls

pnr:
	syn/nr_pnr.sh $(BUILD)/pnr $(UNITS)

clean:
	rm -rf $(BUILD)
