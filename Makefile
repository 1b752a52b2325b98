# ============================================================================
# Makefile : lint, test, elab, synth and pnr targets
# ============================================================================

export MVP_ROOT := $(abspath .)
BUILD    ?= $(MVP_ROOT)/build
RTL_F    := $(MVP_ROOT)/rtl/mvp_pcu.f
JOBS     ?= $(shell nproc)

# The four shipped builds of the top-level tests
BUILDS         := default minimal two odd
PARAMS_default := -GNUM_CORES=16 -GCURRENT_LIMIT_EN=1 -GRESIDENCY_EN=1 -GCORE_RAIL_EN=1
PARAMS_minimal := -GNUM_CORES=4 -GCURRENT_LIMIT_EN=0 -GRESIDENCY_EN=0 -GCORE_RAIL_EN=0
PARAMS_two     := -GNUM_CORES=2 -GCURRENT_LIMIT_EN=1 -GRESIDENCY_EN=0 -GCORE_RAIL_EN=0
PARAMS_odd     := -GNUM_CORES=7 -GCURRENT_LIMIT_EN=0 -GRESIDENCY_EN=1 -GCORE_RAIL_EN=1

VERILATOR       ?= verilator
CCACHE          ?= $(shell command -v ccache 2>/dev/null)

# C++ build of every Verilator model. The evaluation code and the runtime
# library are built at -O1 and the set-up code at -O0, which is run once and
# is most of the compile time of a coverage build. The model is split into a
# fixed number of files whatever JOBS is, so that a mutant copy built with
# one job compiles the same files as the main build and hits its object cache.
VERILATOR_GROUPS ?= 8
VERILATOR_BUILD  := -j $(JOBS) --output-groups $(VERILATOR_GROUPS) \
                    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# ccache through the generated makefile's OBJCACHE, with its cache in the
# build folder. Paths below MVP_ROOT are hashed relative to the build folder,
# so the mutant copies hit the objects of the main build. Verilator writes the
# model headers just before the compile starts, and ccache would take such a
# header as too new to hash by content and fall back to the preprocessed
# text, which holds the absolute header paths of each copy. The include file
# times are therefore left out, and so is the locale, because Python sets
# LC_CTYPE for the mutant builds when it starts in the C locale. Verilator's
# own pch_defines and time_macros stay.
ifneq ($(CCACHE),)
VERILATOR_BUILD          += -MAKEFLAGS OBJCACHE=$(CCACHE)
export CCACHE_DIR        ?= $(BUILD)/ccache
export CCACHE_BASEDIR    ?= $(MVP_ROOT)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime,locale
endif

VERILATOR_FLAGS := --binary --timing --assert $(VERILATOR_BUILD) -Wall -Wno-fatal \
                   -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
                   --x-assign unique --x-initial unique
# Every run starts from random initial state
SIM_PLUSARGS    := +verilator+rand+reset+2

.PHONY: all lint format test elab synth synth-hier gates pnr port-budgets gls gls-top clean

all: lint test elab formal

# Unit and top-level test fragments add to TEST_TARGETS
TEST_TARGETS :=
include $(sort $(wildcard dv/*/unit.mk))

# SymbiYosys proofs, with their assertions run in Verilator as a test
include dv/formal/formal.mk

# Line and branch coverage of the top-level tests
include dv/coverage/coverage.mk

# Murphi protocol models, run outside CI
include dv/model/model.mk

# The top-level tests run longest, so under make -j they are started first
test: $(filter test-top-%,$(TEST_TARGETS)) $(filter-out test-top-%,$(TEST_TARGETS))

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each build
# ----------------------------------------------------------------------------
CHECK_TOPS         := $(BUILDS)
TOP_default        := mvp_pcu
TOP_minimal        := mvp_pcu
TOP_two            := mvp_pcu
TOP_odd            := mvp_pcu
LINT_WAIVERS       := $(MVP_ROOT)/syn/lint_waivers.vlt

lint: $(addprefix lint-,$(CHECK_TOPS))

lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP_$*) $(PARAMS_$*) \
	  $(LINT_WAIVERS) -f $(RTL_F)
	slang --top $(TOP_$*) $(subst -G,-G ,$(PARAMS_$*)) -f $(RTL_F) --error-limit 50

# ----------------------------------------------------------------------------
# Formatting: Verible with the aligned-column options of syn/verible.flags
# ----------------------------------------------------------------------------
format:
	verible-verilog-format --flagfile=$(MVP_ROOT)/syn/verible.flags --inplace \
	  $(wildcard $(MVP_ROOT)/rtl/*.sv) $(MVP_ROOT)/rtl/mvp_assert.svh

# ----------------------------------------------------------------------------
# Elaboration checks in Yosys
# ----------------------------------------------------------------------------
# elab.tcl logs one elab-check line per check, so a check that was skipped
# fails here as well
ELAB_CHECKS := 4

elab: $(addprefix elab-,$(CHECK_TOPS))

elab-%:
	mkdir -p $(BUILD)/elab
	rm -f $(BUILD)/elab/elab-$*.log
	cd $(BUILD)/elab && ELAB_TOP=$(TOP_$*) ELAB_PARAMS="$(PARAMS_$*)" \
	  yosys -q -l elab-$*.log -c $(MVP_ROOT)/syn/elab.tcl \
	  || { grep -A4 -E ': (error|warning): ' elab-$*.log; exit 1; }
	@test "$$(grep -c '^elab-check: ' $(BUILD)/elab/elab-$*.log)" = $(ELAB_CHECKS) \
	  && grep -q '^elab-pass: ' $(BUILD)/elab/elab-$*.log \
	  || { echo "elab-$*: checks missing from $(BUILD)/elab/elab-$*.log"; exit 1; }

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------
synth:
	$(MAKE) -C syn synth BUILD=$(BUILD)

pnr:
	$(MAKE) -C syn pnr BUILD=$(BUILD)

port-budgets:
	$(MAKE) -C syn port-budgets BUILD=$(BUILD)

gls:
	$(MAKE) -C syn gls BUILD=$(BUILD)

gates:
	$(MAKE) -C syn gates BUILD=$(BUILD)

synth-hier:
	$(MAKE) -C syn synth-hier BUILD=$(BUILD)

gls-top:
	$(MAKE) -C syn gls-top BUILD=$(BUILD)

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Mutants: each row of dv/mutants/mutants.tsv on its own copy
# ----------------------------------------------------------------------------
MUTANT_RUN := python3 $(MVP_ROOT)/dv/mutants/run.py

# Rows in start order, read only when mutants are asked for
ifneq ($(filter mutants mutant-%,$(MAKECMDGOALS)),)
MUTANT_ROWS := $(shell $(MUTANT_RUN) --list)
endif
MUTANT_TARGETS := $(addprefix mutant-,$(MUTANT_ROWS))

.PHONY: mutants $(MUTANT_TARGETS)

# The default top-level build goes first and fills the object cache that the
# top-level rows build from. Under make -j every row is a target of its own
# and takes a job slot from make. Make starts a target in its first pass over
# the goals after the target's prerequisites are done, so the rows also wait
# for the targets in MUTANTS_AFTER, which keeps the slots for those targets'
# own runs first. Without -j the rows run in run.py's own pool of JOBS workers.
MUTANTS_AFTER ?=

ifneq ($(filter-out -j1,$(filter -j%,$(MAKEFLAGS))),)
mutants: $(MUTANT_TARGETS)
	$(MUTANT_RUN) --report
else
mutants: top-build-default
	$(MUTANT_RUN) -j $(JOBS)
endif

$(MUTANT_TARGETS): mutant-%: top-build-default | $(MUTANTS_AFTER)
	$(MUTANT_RUN) --row $*
