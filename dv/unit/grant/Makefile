# Run from a build folder: make -f <this file> [SIM=verilator]
UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
ROOT     := $(abspath $(UNIT_DIR)/../../..)
RTL      := $(ROOT)/rtl

SIM ?= verilator
TOPLEVEL_LANG = verilog
RAM_SOURCES ?= $(RTL)/rcc_ram_sp.sv $(wildcard $(ROOT)/dv/macros/*.sv)

VERILOG_SOURCES = $(RTL)/rcc_pkg.sv $(RAM_SOURCES) $(RTL)/rcc_fifo.sv $(RTL)/rcc_grant_sched.sv \
                  $(RTL)/rcc_grant_pacer.sv $(UNIT_DIR)/tb_grant.sv
COCOTB_TOPLEVEL = tb_grant
COCOTB_TEST_MODULES = test_grant
export PYTHONPATH := $(UNIT_DIR):$(PYTHONPATH)

ifeq ($(SIM),verilator)
EXTRA_ARGS += --assert -Wno-fatal -Wno-lint -Wno-style -j 2
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
