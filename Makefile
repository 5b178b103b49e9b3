# Kullu-AVC build and test targets
NPROC ?= $(shell nproc)
BUILD ?= build
SEED ?= 1

VERILATOR ?= verilator

# Compiler cache for the many testbench builds, when it is installed
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif
# Statement reordering is left out because it takes minutes on the unrolled search array
# of kul_ime_sad and gains nothing measurable in simulation speed
VBASE := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -fno-reorder -j $(NPROC)
# COVERAGE=1 builds the testbenches with line, branch and cover-point counters, and each
# run writes its own data file for make coverage.
COVERAGE ?= 0
# Folders of the two top-level testbenches, so that a build with the counters or at the
# reduced configuration can stand beside a plain one
TOP_DIR ?= $(BUILD)/top
INTRA_DIR ?= $(BUILD)/top_intra
GATE_TB_DIR ?= $(BUILD)/top_gate
# Extra testbench defines, for example +define+KUL_SMALL_CFG for the reduced configuration
TB_DEFINES ?=
ifeq ($(COVERAGE),1)
VBASE += --coverage-line --coverage-user --coverage-per-instance dv/cover/coverage.vlt
COVER_FILES := -f dv/cover/cover.f
endif

# The code that runs once at start-up is compiled without optimization. The rest of a
# top-level testbench is compiled at -O1, because -O2 takes about three times as long to
# build and simulates the cases at most 5% faster. TB_OPT=-O0 suits a testbench that runs
# only short cases.
TB_OPT ?= -O1
VFLAGS := $(VBASE) -MAKEFLAGS OPT_FAST=$(TB_OPT) -MAKEFLAGS OPT_SLOW=-O0
# Unit testbenches run for seconds, while optimizing their generated C++ takes many
# minutes, so they compile without optimization. Their C++ files are not grouped, so that
# the compiler cache reuses every file that a planted fault leaves unchanged.
UNIT_OPT := -CFLAGS "-O0" -MAKEFLAGS OPT_FAST=-O0
# The units below compile their fast C++ at -O1, because their planted faults run the whole
# testbench or hang until its watchdog. That takes minutes a fault at -O0 and runs several
# times faster at -O1, which outweighs the longer compile of the files that a fault changes.
# The other units lose more in compile time than their faults gain.
UNIT_FAST_SIM := kul_rec kul_fme kul_mb_ctrl
ifneq ($(filter $(U),$(UNIT_FAST_SIM)),)
UNIT_OPT := -MAKEFLAGS OPT_FAST=-O1
endif
UNIT_VFLAGS := $(VBASE) $(UNIT_OPT) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
  --output-groups 0
MODEL_SRC := $(wildcard dv/model/*.c)

.PHONY: all lint elab test unit top top_intra top_gate model mutants synth pnr formal clean ci regress \
  coverage gate

all: lint elab test

lint:
	scripts/lint.sh $(BUILD)/lint

elab:
	scripts/elab.sh $(BUILD)/elab

test:
	KUL_JOBS=$(NPROC) KUL_COVERAGE=$(COVERAGE) scripts/run_tests.sh $(BUILD) dv/tests/tests.list

# One unit testbench: make unit U=kul_dma
unit:
	@mkdir -p $(BUILD)/unit/$(U)
	$(VERILATOR) $(UNIT_VFLAGS) -f dv/unit/$(U)/files.f $(COVER_FILES) --top-module tb_$(U) \
	  -Mdir $(BUILD)/unit/$(U) -o Vtb_$(U) $(MODEL_SRC) -CFLAGS "-I$(CURDIR)/dv/model" > $(BUILD)/unit/$(U)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/unit/$(U)/build.log; exit 1)
	@rm -f $(BUILD)/unit/$(U)/coverage.dat
	$(BUILD)/unit/$(U)/Vtb_$(U) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(BUILD)/unit/$(U)/coverage.dat $(ARGS)

# Top-level testbench binary
top:
	@mkdir -p $(TOP_DIR)
	$(VERILATOR) $(VFLAGS) $(TB_DEFINES) -f rtl/kul_enc.f -f dv/tb/files.f $(COVER_FILES) --top-module tb_enc_top \
	  -Mdir $(TOP_DIR) -o Vtb_enc_top $(MODEL_SRC) -CFLAGS "-I$(CURDIR)/dv/model" > $(TOP_DIR)/build.log 2>&1 \
	  || (tail -40 $(TOP_DIR)/build.log; exit 1)

# Intra-only build's testbench binary
top_intra:
	@mkdir -p $(INTRA_DIR)
	$(VERILATOR) $(VFLAGS) $(TB_DEFINES) -f dv/tb_intra/files.f $(COVER_FILES) --top-module tb_enc_intra_top \
	  -Mdir $(INTRA_DIR) -o Vtb_enc_intra_top $(MODEL_SRC) -CFLAGS "-I$(CURDIR)/dv/model" > $(INTRA_DIR)/build.log 2>&1 \
	  || (tail -40 $(INTRA_DIR)/build.log; exit 1)

# The frame encoder's netlist case testbench, built against the RTL so that a netlist
# failure can be told from a testbench fault. The RTL takes the testbench's time unit.
top_gate:
	@mkdir -p $(GATE_TB_DIR)
	$(VERILATOR) $(VFLAGS) $(TB_DEFINES) --timescale 1ns/1ps -f rtl/kul_enc.f +incdir+dv/gate dv/gate/tb_gate_case_enc.v \
	  --top-module tb_gate_case_enc \
	  -Mdir $(GATE_TB_DIR) -o Vtb_gate_case_enc > $(GATE_TB_DIR)/build.log 2>&1 \
	  || (tail -40 $(GATE_TB_DIR)/build.log; exit 1)

# Reference model command-line encoder
model:
	@mkdir -p $(BUILD)/model
	$(MAKE) -C dv/model BUILD=$(abspath $(BUILD))/model

# Line, branch and cover-point report of the data files of the last make test or make ci
coverage:
	scripts/coverage.py $(BUILD)/coverage $(wildcard $(BUILD)/tests/coverage/*.dat)

mutants:
	scripts/mutants.sh $(BUILD)/mutants

synth:
	scripts/synth.sh $(BUILD)/synth

clean:
	rm -rf $(BUILD)

ci:
	scripts/ci.sh $(BUILD)

# CI and the long cases marked "regress" in the test list, before every release
regress:
	scripts/ci.sh $(BUILD) regress

pnr:
	scripts/synth.sh $(BUILD)/pnr $(U) pnr

# Netlists of both builds at the reduced configuration: reset from unknown state and one
# intra-only case
gate:
	scripts/gate.sh $(BUILD)/gate

formal:
	scripts/formal.sh $(BUILD)/formal
