SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
CORES := $(shell nproc)
JOBS ?= $(CORES)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
TOP ?= qs_ddrc

RTL_F := rtl/qs.f
SVA_F := rtl/qs_sva.f
WAIVERS := rtl/lint/verilator.vlt
RTL_SRCS := $(shell sed -e 's/\#.*//' $(RTL_F) | grep -v '^\s*$$')
SVA_SRCS := $(shell sed -e 's/\#.*//' $(SVA_F) | grep -v '^\s*$$')

# job counts
# JOBS drives the top-level builds. Unit builds run several at a time under make -j, so each
# gets UNIT_JOBS. Simulations and formal tasks run up to one per core. Mutant rows run beside the
# top-level tests in ci, so they take half the cores, and a row, which mostly verilates and
# simulates on one thread, builds with one compile job. At least two rows run at once, because
# with one row the mutants outlast the top-level tests on two cores and leave a core idle.
UNIT_JOBS ?= 2
TEST_JOBS ?= $(CORES)
FORMAL_JOBS ?= $(CORES)
MUTANT_JOBS ?= $(shell echo $$(( $(CORES) > 3 ? $(CORES) / 2 : 2 )))
MUTANT_BUILD_JOBS ?= 1
MUTANT_BASE ?= $(BUILD)
MUTANT_WAIVED ?= skip
export TEST_JOBS

# object cache
# Verilator's generated makefile prefixes every compile with OBJCACHE. The cache lives in the
# build folder so it works without HOME, and the mutant copies share it through the environment.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_MAXSIZE ?= 20G
export OBJCACHE CCACHE_DIR CCACHE_MAXSIZE

# Each generated file of a unit build compiles on its own, without Verilator's grouping of files
# by job count, so a mutant's rebuild recompiles only the files that its change touches.
UNIT_OUTPUT ?= --output-groups 0

SIM_COMMON = --binary --timing --assert -O2 \
	--x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT
# Unit builds take their optimization levels file by file from dv/unit/unit_opt.mk, which compiles
# the evaluation code at -O1 and the constructors at -O0. The stimulus of the units in
# UNIT_SLOW_STIMULUS is compiled at -O0 as well, because it takes most of their build and little of
# their run time. The other testbenches compute expected values in their stimulus, or were not
# measured, and keep it at -O1 (the qos_admit test ran eight times slower at -O0).
UNIT_OPT_MK := dv/unit/unit_opt.mk
UNIT_SLOW_STIMULUS := cmd_queue ddr5_model host_port ras regs
UNIT_OPT_ARGS = $(if $(filter $(UNIT_SLOW_STIMULUS),$(1)),STIMULUS_LEVEL=slow)
SIM_FLAGS = $(SIM_COMMON) -CFLAGS -std=c++17 -MAKEFLAGS "-f $(abspath $(UNIT_OPT_MK)) $(UNIT_OPT_ARGS)" --Mdir

# The top-level builds take their optimization levels file by file from dv/tb/tb_top_opt.mk, which
# the generated makefile reads after its own. Only the files of the test tasks are compiled at -O0,
# because they take over an hour at -O1, and the model of the controller is compiled at -O1.
TOP_OPT_MK := dv/tb/tb_top_opt.mk
TOP_SIM_FLAGS = $(SIM_COMMON) -CFLAGS -std=c++17 --output-groups 0 --output-split-cfuncs 3000 \
	-MAKEFLAGS "-f $(abspath $(TOP_OPT_MK))" --Mdir

UNITS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f)))))

.PHONY: all ci lint lint-verilator lint-slang test test-unit test-top test-top-id1 test-top-id1-ci regress coverage coverage-units coverage-top coverage-unit-runs coverage-top-runs formal elab model synth pnr gate mutants clean

all: ci

# coverage is the test run of ci. Its top-level build spends long stretches on one thread, in
# Verilator and in the largest test task file, so lint, elab, formal and the unit tests run beside
# it. The mutant rows start once the unit tests have run, because their coverage builds fill the
# object cache and their wall times set the limits of the rows. Every part runs even after another
# fails. The output of each part is printed whole when it ends, with its wall and CPU time, so that
# the time on fewer cores can be estimated from one run. The 1-bit ID build is left to test and
# regress, because as a second top-level build it would take about a fifth of the CPU time of ci
# for its five runs.
CI_LOG = $(BUILD)/ci

ci:
	@mkdir -p $(CI_LOG); \
	part() { \
	  TIMEFORMAT="ci: $$1 took %0R s wall, %0U s user and %0S s system CPU"; \
	  { time $(MAKE) --no-print-directory $$1 > $(CI_LOG)/$$1.log 2>&1; } 2> $(CI_LOG)/$$1.time; \
	  code=$$?; \
	  cat $(CI_LOG)/$$1.log $(CI_LOG)/$$1.time; \
	  [ $$code -eq 0 ] || { echo "ci: $$1 failed"; return 1; }; \
	}; \
	status=0; \
	{ checks=0; part lint || checks=1; part elab || checks=1; part formal || checks=1; exit $$checks; } & \
	checks_pid=$$!; \
	part coverage-top & \
	top_pid=$$!; \
	part coverage-units || status=1; \
	part coverage-unit-runs || status=1; \
	part mutants & \
	mutants_pid=$$!; \
	wait $$top_pid || status=1; \
	part coverage-top-runs || status=1; \
	wait $$mutants_pid || status=1; \
	wait $$checks_pid || status=1; \
	exit $$status

# lint

lint: lint-verilator lint-slang

lint-verilator:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(WAIVERS) -f $(RTL_F) 2>&1 | tee $(BUILD)/lint/verilator.log
	@! grep -q '^%\(Warning\|Error\)' $(BUILD)/lint/verilator.log

lint-slang:
	@mkdir -p $(BUILD)/lint
	$(SLANG) --top $(TOP) -Weverything -Wno-unused -Wno-missing-top -Wno-implicit-net-port \
	  -Wno-unused-but-set-variable -Wno-explicit-static \
	  --error-limit=50 -f $(RTL_F) 2>&1 | tee $(BUILD)/lint/slang.log
	@! grep -q 'warning:\|error:' $(BUILD)/lint/slang.log

# simulation

test: test-unit test-top

define unit_rule
$(BUILD)/unit/$(1)/Vtb_$(1): $(RTL_SRCS) $(SVA_SRCS) $(UNIT_OPT_MK) dv/unit/$(1)/tb.f $$(shell cat dv/unit/$(1)/tb.f)
	@mkdir -p $$(dir $$@)
	$(VERILATOR) -j $(UNIT_JOBS) $(SIM_FLAGS) $$(dir $$@)obj $(UNIT_OUTPUT) --top-module tb_$(1) -o ../Vtb_$(1) \
	  -f $(RTL_F) -f $(SVA_F) -f dv/unit/$(1)/tb.f > $$(dir $$@)build.log 2>&1 || \
	  { tail -n 40 $$(dir $$@)build.log; exit 1; }
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))

test-unit: $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/Vtb_$(u))
	scripts/run_tests.sh unit $(BUILD) $(UNITS)

$(BUILD)/top/Vtb_top: $(RTL_SRCS) $(SVA_SRCS) dv/tb/tb.f $(TOP_OPT_MK) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.cpp)
	@mkdir -p $(dir $@)
	$(VERILATOR) -j $(JOBS) $(TOP_SIM_FLAGS) $(dir $@)obj --top-module tb_top -o ../Vtb_top \
	  -Idv/tb --timescale 1ps/1ps dv/tb/tb.vlt \
	  -f $(RTL_F) -f $(SVA_F) -f dv/tb/tb.f > $(dir $@)build.log 2>&1 || \
	  { tail -n 40 $(dir $@)build.log; exit 1; }

# The 1-bit ID build differs from the plain one only in ID_W. Its list holds the tests whose IDs are drawn
# below 2^ID_W, because the other tests send IDs that the narrow ports would truncate.
$(BUILD)/top_id1/Vtb_top: $(RTL_SRCS) $(SVA_SRCS) dv/tb/tb.f $(TOP_OPT_MK) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.cpp)
	@mkdir -p $(dir $@)
	$(VERILATOR) -j $(JOBS) $(TOP_SIM_FLAGS) $(dir $@)obj --top-module tb_top -GID_W=1 -o ../Vtb_top \
	  -Idv/tb --timescale 1ps/1ps dv/tb/tb.vlt \
	  -f $(RTL_F) -f $(SVA_F) -f dv/tb/tb.f > $(dir $@)build.log 2>&1 || \
	  { tail -n 40 $(dir $@)build.log; exit 1; }

test-top: $(BUILD)/top/Vtb_top $(BUILD)/top_id1/Vtb_top
	status=0; \
	scripts/run_tests.sh top $(BUILD) dv/tests/cases/top_tests.txt dv/tests/known_failures.txt || status=1; \
	scripts/run_tests.sh top $(BUILD) dv/tests/cases/top_tests_id1.txt dv/tests/known_failures.txt all top_id1 || status=1; \
	exit $$status

test-top-id1: $(BUILD)/top_id1/Vtb_top
	scripts/run_tests.sh top $(BUILD) dv/tests/cases/top_tests_id1.txt dv/tests/known_failures.txt all top_id1

# the lowest seed of each test of the 1-bit ID list, without coverage
test-top-id1-ci: $(BUILD)/top_id1/Vtb_top
	scripts/run_tests.sh top $(BUILD) dv/tests/cases/top_tests_id1.txt dv/tests/known_failures.txt ci top_id1

# the seeds of each top-level test after its lowest, which ci leaves out
regress: $(BUILD)/top/Vtb_top $(BUILD)/top_id1/Vtb_top
	status=0; \
	scripts/run_tests.sh top $(BUILD) dv/tests/cases/top_tests.txt dv/tests/known_failures.txt regress || status=1; \
	scripts/run_tests.sh top $(BUILD) dv/tests/cases/top_tests_id1.txt dv/tests/known_failures.txt regress top_id1 || status=1; \
	exit $$status

# coverage

COV_BUILD := $(BUILD)/cov
COV_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt

# The coverage builds of the scheduler and timing-engine testbenches split their functions. Unsplit,
# one initialization file of each took over half an hour at -O1.
COV_UNIT_FLAGS = $(if $(filter scheduler timing_engine,$(1)),--output-split-cfuncs 3000)

# The simulator is built as .bin beside a link to the wrapper that names its data file. Make dates a
# link by the wrapper it points to, so the build is keyed on the .bin and the link is remade each time.
define cov_unit_rule
$(COV_BUILD)/unit/$(1)/Vtb_$(1).bin: $(RTL_SRCS) $(SVA_SRCS) $(UNIT_OPT_MK) dv/coverage/coverage.vlt dv/unit/$(1)/tb.f $$(shell cat dv/unit/$(1)/tb.f)
	@mkdir -p $$(dir $$@)
	$(VERILATOR) -j $(UNIT_JOBS) $(SIM_FLAGS) $$(dir $$@)obj $(UNIT_OUTPUT) $(COV_FLAGS) $(COV_UNIT_FLAGS) --top-module tb_$(1) -o ../Vtb_$(1).bin \
	  -f $(RTL_F) -f $(SVA_F) -f dv/unit/$(1)/tb.f > $$(dir $$@)build.log 2>&1 || \
	  { tail -n 40 $$(dir $$@)build.log; exit 1; }

$(COV_BUILD)/unit/$(1)/Vtb_$(1): $(COV_BUILD)/unit/$(1)/Vtb_$(1).bin
	ln -sf $$(shell realpath -m --relative-to=$$(dir $$@) scripts/coverage_exec.sh) $$@
endef
$(foreach u,$(UNITS),$(eval $(call cov_unit_rule,$(u))))

$(COV_BUILD)/top/Vtb_top.bin: $(RTL_SRCS) $(SVA_SRCS) dv/coverage/coverage.vlt dv/tb/tb.f $(TOP_OPT_MK) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.cpp)
	@mkdir -p $(dir $@)
	$(VERILATOR) -j $(JOBS) $(TOP_SIM_FLAGS) $(dir $@)obj $(COV_FLAGS) --top-module tb_top -o ../Vtb_top.bin \
	  -Idv/tb --timescale 1ps/1ps dv/tb/tb.vlt \
	  -f $(RTL_F) -f $(SVA_F) -f dv/tb/tb.f > $(dir $@)build.log 2>&1 || \
	  { tail -n 40 $(dir $@)build.log; exit 1; }

$(COV_BUILD)/top/Vtb_top: $(COV_BUILD)/top/Vtb_top.bin
	ln -sf $(shell realpath -m --relative-to=$(dir $@) scripts/coverage_exec.sh) $@

coverage-units: $(foreach u,$(UNITS),$(COV_BUILD)/unit/$(u)/Vtb_$(u))

coverage-top: $(COV_BUILD)/top/Vtb_top

# the test run of ci: every unit test on its seeds, then the lowest seed of each top-level test and
# the report over both
coverage: coverage-units coverage-top
	status=0; \
	$(MAKE) --no-print-directory coverage-unit-runs || status=1; \
	$(MAKE) --no-print-directory coverage-top-runs || status=1; \
	exit $$status

coverage-unit-runs: coverage-units
	rm -f $(COV_BUILD)/unit/*/coverage/*.dat
	scripts/run_tests.sh unit $(COV_BUILD) $(UNITS)

coverage-top-runs: coverage-top
	rm -f $(COV_BUILD)/top/coverage/*.dat
	status=0; \
	scripts/run_tests.sh top $(COV_BUILD) dv/tests/cases/top_tests.txt dv/tests/known_failures.txt ci || status=1; \
	scripts/coverage_report.py $(COV_BUILD) $(RTL_F) dv/coverage/exclusions.txt || status=1; \
	exit $$status

# formal

formal:
	TMPDIR=/tmp FORMAL_JOBS=$(FORMAL_JOBS) scripts/run_formal.sh $(BUILD)/formal dv/formal

# elaboration checks

elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# outside ci

model:
	dv/model/run_models.sh $(BUILD)/model

# UNIT=qs_ddrc synthesizes every unit and parameter set, reusing a netlist whose sources
# are unchanged, then the top level with the units as black boxes, and times them linked
synth:
	syn/run_flow.sh synth $(BUILD)/syn

# layout runs unit by unit, and a unit past 40,000 cells at the reduced size that
# its PNR_PARAMS_<unit> gives
PNR_UNITS ?= qs_init_power qs_qos_admit qs_regs qs_host_port qs_read_return qs_ras qs_ecc_dec qs_cmd_queue qs_timing_engine qs_scheduler qs_refresh_rh qs_phy_if qs_issue_loop
PNR_PARAMS_qs_cmd_queue ?= READ_DEPTH 8 WRITE_DEPTH 8
PNR_PARAMS_qs_read_return ?= BANK_ENTRIES 32
PNR_PARAMS_qs_scheduler ?= READ_DEPTH 8 WRITE_DEPTH 8
PNR_PARAMS_qs_ras ?= RECORD_DEVS 3
PNR_PARAMS_qs_refresh_rh ?= HAMMER_BANKS 16
PNR_PARAMS_qs_phy_if ?= WR_DEPTH 16 TAG_DEPTH 16 DATA_DEVS 5
PNR_PARAMS_qs_issue_loop ?= BUILT_BG 4

pnr:
	@mkdir -p $(BUILD)/pnr
	@status=0; \
	$(foreach unit,$(PNR_UNITS),UNIT_PARAMS="$(PNR_PARAMS_$(unit))" \
	  syn/run_flow.sh pnr $(BUILD)/pnr $(unit) > $(BUILD)/pnr/$(unit).log 2>&1 || status=1; \
	  grep -h '^\(PNR\|RESET\|CLOCK\) ' $(BUILD)/pnr/$(unit)/pnr_report.rpt 2>/dev/null || \
	  echo "PNR $(unit) failed, see $(BUILD)/pnr/$(unit).log";) \
	exit $$status

# needs the netlists of make synth UNIT=qs_ddrc in the same BUILD
gate:
	scripts/gate_sim.sh $(BUILD)

mutants:
	UNIT_JOBS=$(MUTANT_BUILD_JOBS) BASE_BUILD=$(MUTANT_BASE) WAIVED=$(MUTANT_WAIVED) scripts/run_mutants.sh $(BUILD)/mutants dv/mutants/mutants.tsv $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
