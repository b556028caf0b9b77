# Smoke tests of uk_ni_rx in Verilator with the bound checker: make -C dv/unit/ni_rx_smoke
REPO := $(abspath ../../..)
NI_RX_PORTS ?= 64
NI_RX_INDEX ?= 37
export NI_RX_PORTS NI_RX_INDEX

TOPLEVEL_LANG = verilog
SIM = verilator
COCOTB_TOPLEVEL = uk_ni_rx
COCOTB_TEST_MODULES = test_ni_rx_smoke
SIM_BUILD = $(REPO)/build/ni_rx_smoke/ports$(NI_RX_PORTS)
COCOTB_RESULTS_FILE = $(SIM_BUILD)/results.xml

VERILOG_SOURCES = $(REPO)/rtl/uk_pkg.sv \
                  $(REPO)/rtl/uk_fifo.sv \
                  $(REPO)/rtl/uk_ni_rx.sv \
                  $(REPO)/dv/sva/uk_ni_rx_chk.sv

EXTRA_ARGS += --assert --x-assign unique --x-initial unique +define+UK_NUM_PORTS=$(NI_RX_PORTS) -j 2
EXTRA_ARGS += -Wno-fatal -Wno-lint -Wno-style
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+7

include $(shell cocotb-config --makefiles)/Makefile.sim
