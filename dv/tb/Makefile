ROOT ?= $(abspath ../..)
BUILD ?= $(ROOT)/build/tb
TEST ?= smoke
SEED ?= 1
COVERAGE ?= 0
RTL_F ?= rtl/qs.f
SVA_F ?= rtl/qs_sva.f

VERILATOR_FLAGS = --binary --timing --assert -Wall --timescale 1ps/1ps \
  --x-initial unique --x-assign unique -j 0 --top-module tb_top \
  -Idv/tb -CFLAGS -O1 --output-split-cfuncs 3000 $(ROOT)/rtl/lint/verilator.vlt $(ROOT)/dv/tb/tb.vlt

ifeq ($(COVERAGE),1)
VERILATOR_FLAGS += --coverage-user
endif

.PHONY: build run

build: $(BUILD)/Vtb_top

$(BUILD)/Vtb_top: $(wildcard $(ROOT)/rtl/*/*.sv) $(wildcard $(ROOT)/dv/tb/*.sv) $(wildcard $(ROOT)/dv/tb/*.svh)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) --Mdir $(BUILD) -f $(RTL_F) -f $(SVA_F) -f dv/tb/tb.f -o Vtb_top

run: build
	cd $(BUILD) && ./Vtb_top +test=$(TEST) +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)
