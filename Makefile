# Lenticular-GNSS baseband: lint, tests, elaboration and mutants

include tools/tools.mk
include syn/syn.mk

BUILD ?= build
SEED ?= 1
RANDOM_INIT_SEED ?= 5
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 600
# A top-level run took as long on eight threads as on one, using about 1.7 cores either way
SIM_THREADS ?= 1
PYTHON ?= python3 -B
CXX := g++

# Every target runs on JOBS cores unless -j is given, so that one call such
# as the one in .ci/run schedules all of its jobs in one graph.
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

TOP := lnt_top
TB_TOP := lnt_tb
RTL_F := rtl/lnt.f
CHK_F := rtl/chk/lnt_chk.f
TB_F := dv/lnt_tb.f
TEST_LIST := dv/tb/tests.txt
KNOWN_ISSUES := dv/known_issues.txt
# A test marked long in the list runs in test-long instead of test. Those are
# the closed-loop runs to PLL lock, which take tens of millions of core cycles.
# A test marked one runs in the simulator only in test, and in Verilator too
# in test-full: those run a million core cycles or more, which Verilator takes
# minutes for.
TESTS = $(shell sed -e 's/#.*//' $(TEST_LIST) 2>/dev/null | awk 'NF && $$2 != "long" { print $$1 }')
ONE_SIM_TESTS = $(shell sed -e 's/#.*//' $(TEST_LIST) 2>/dev/null | awk '$$2 == "one" { print $$1 }')
BOTH_SIM_TESTS = $(if $(FULL),$(TESTS),$(filter-out $(ONE_SIM_TESTS),$(TESTS)))
LONG_TESTS = $(shell sed -e 's/#.*//' $(TEST_LIST) 2>/dev/null | awk '$$2 == "long" { print $$1 }')
LONG_TEST_TIMEOUT ?= 5400

# Unit testbenches: test NAME_unit lives in dv/unit/NAME/ with the file list
# NAME.f, the top module lnt_NAME_tb and its own C++ files.
UNIT_TESTS := code_mem_unit loop_unit pullin_unit seq_unit handoff_unit acq_unit fll_unit

# Unit benches of 15 million cycles or more run in Verilator only in test,
# and in the simulator too in test-full
UNIT_ONE_SIM := acq_unit
UNIT_SIM_TESTS = $(if $(FULL),$(UNIT_TESTS),$(filter-out $(UNIT_ONE_SIM),$(UNIT_TESTS)))

# acq_unit takes about 180 s of CPU alone, and twice the usual limit under a
# fully parallel make test. So do the two top-level tests of over 8 million
# core cycles, about five minutes of CPU each.
$(BUILD)/test/unit-verilator/acq_unit.result $(BUILD)/test/unit-sim/acq_unit.result: TEST_TIMEOUT = 1200
$(BUILD)/test/sim/epochs_change_queued.result $(BUILD)/test/sim/restart_in_flight.result: TEST_TIMEOUT = 1200

# The CI runs of targets 1 and 2 and of PLL lock, at twice their longest time
# in the simulator on a loaded machine: full_load_ci 2.9 million core cycles
# in 450 s, loop_b1c_lock_ci 5.6 million in 280 to 420 s
$(BUILD)/test/sim/full_load_ci.result $(BUILD)/test/sim/loop_b1c_lock_ci.result: TEST_TIMEOUT = 900

# The joint run to COHERENT of make test: joint_coherent_fast, 5.7 million core
# cycles in 344 s of CPU
$(BUILD)/test/sim/joint_coherent_fast.result: TEST_TIMEOUT = 1200

# Unit benches that also link the C++ model
UNIT_MODEL_TESTS := loop_unit pullin_unit acq_unit target3_unit target4_unit loopends_unit

# pullin_unit runs the loop-path bench with its C++ files
UNIT_CPP_DIR_pullin_unit := dv/unit/loop
UNIT_CPP_DIR_target3_unit := dv/unit/loop
UNIT_CPP_DIR_target4_unit := dv/unit/loop
UNIT_CPP_DIR_loopends_unit := dv/unit/loop

# Units whose mutants run in CI
MUTANT_UNITS := lnt_smp_in lnt_regs lnt_code_mem lnt_nco lnt_corr lnt_dump lnt_disc lnt_loop lnt_chan_seq \
  lnt_meas lnt_dma lnt_acq
# A row may run its test to the end before it is reported killed, as M026
# does on dma_rings (1.3 million core cycles of failing assertions), so a row
# gets the 600 s of a test run
MUTANT_TIMEOUT ?= 600

# M015 sits on the partial-sum loss path, which only psum_loss reaches. The
# first loss needs a whole B1C data symbol, so the run takes 6.8 million core
# cycles with the loss 5.3 million cycles in. The mutant run takes 7.6 million,
# about 410 s of CPU, because its checker fails on every cycle of the loss.
# Both get the limit of the runs of over 8 million core cycles.
$(BUILD)/mutants/M015.outcome: MUTANT_TIMEOUT = 1200
$(BUILD)/test/sim/psum_loss.result: TEST_TIMEOUT = 1200

VERILATOR := verilator
SLANG := slang

# C++ model and the C++ half of the testbench
MODEL_TESTS = $(sort $(wildcard dv/model/test_*.cpp))
MODEL_SRC = $(sort $(filter-out dv/model/test_%,$(wildcard dv/model/*.cpp)))
TB_CPP = $(sort $(wildcard dv/tb/*.cpp))
SVDPI_INCLUDE := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
C_INCLUDE := include dv/model dv/tb
CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -ffp-contract=off -fPIC

# The simulator loads the C++ side as one shared library, built once for all
# tests. The mutant runs point DPI_BUILD at the library of the unchanged tree,
# which is then used as it is.
DPI_BUILD ?= $(BUILD)/dpi
DPI_OBJ = $(patsubst %.cpp,$(DPI_BUILD)/%.o,$(MODEL_SRC) $(TB_CPP))
DPI_LIB = $(DPI_BUILD)/liblnt_tb.so
MODEL_TEST_BINS = $(patsubst dv/model/%.cpp,$(DPI_BUILD)/%,$(MODEL_TESTS))
SIM_RTL = -f $(RTL_F) -f $(CHK_F) -f $(TB_F)

# The testbench sets its own time unit and the RTL sets none.
TIMESCALE := 1ps/1ps
SIM_ARGS = $(SIM_RTL) $(call sim_dpi_lib,$(DPI_LIB)) $(call sim_timescale,$(TIMESCALE))
RANDOM_INIT_ARGS = $(call sim_random_init,$(RANDOM_INIT_SEED),$(TOP))

# Verilator simulation builds. Verilator writes the C++ and its makefile, and
# the C++ is compiled by a sub-make, so that its jobs count against JOBS.
VL_DIR := $(BUILD)/verilator
VL_BIN := $(VL_DIR)/V$(TB_TOP)
VL_CFLAGS := -std=c++17 -O1 -ffp-contract=off $(addprefix -I,$(abspath $(C_INCLUDE)))
VL_COMMON := --main --exe --timing --assert --x-initial unique --timescale $(TIMESCALE) \
  -Wno-fatal -CFLAGS "$(VL_CFLAGS)" lint/verilator.vlt
VL_FLAGS := $(VL_COMMON) --top-module $(TB_TOP) -Mdir $(VL_DIR)

# Verilator's C++ in DIR to the binary of TOP
#   $(call vl_compile,DIR,TOP)
vl_compile = $(MAKE) --no-print-directory -C $(1) -f V$(2).mk

# Per-run results, one line each
TEST_RESULTS = $(if $(MODEL_TESTS),$(MODEL_TESTS:dv/model/%.cpp=$(BUILD)/test/model/%.result),\
  $(BUILD)/test/model/none.result) \
  $(if $(strip $(TESTS)),$(TESTS:%=$(BUILD)/test/sim/%.result) \
  $(BOTH_SIM_TESTS:%=$(BUILD)/test/verilator/%.result),$(BUILD)/test/list.result) \
  $(UNIT_SIM_TESTS:%=$(BUILD)/test/unit-sim/%.result) $(UNIT_TESTS:%=$(BUILD)/test/unit-verilator/%.result)

# The testbench prints this line at the end of a passing test
tb_passed = grep -q 'PASS: test $(1),' $(2)

# Result line from the shell variables ok and why
#   $(call verdict,SIMULATOR,TEST)
verdict = if [ "$$ok" = 1 ]; then \
    if grep -qs '^$(2)[[:space:]]' $(KNOWN_ISSUES); then \
      echo "PASS  $(1) $(2) (listed as a known issue)"; \
    else echo "PASS  $(1) $(2)"; fi; \
  elif grep -qs '^$(2)[[:space:]]' $(KNOWN_ISSUES); then \
    echo "KNOWN $(1) $(2) $$why"; \
  else echo "FAIL  $(1) $(2) $$why"; fi

# Exit code, time-out and log to ok and why
#   $(call outcome,LOG)
outcome = ok=0; \
  if [ $$rc = 124 ]; then why="(time-out after $(TEST_TIMEOUT) s)"; \
  elif [ $$rc != 0 ]; then why="(exit $$rc, see $(1))"; \
  else ok=1; fi

.PHONY: all lint lint-rtl lint-sim test test-full test-long test-long-full synth pnr gate-sim ram-views target3 target4 target4-model loop-ends full-load carrier-study reacq-study test-results elab mutants mutants-draw mutants-prove \
  dpi-lib model-tests sim-elab unit-elab sim-one tool-names tool-versions clean coverage coverage-order formal FORCE

all: lint test elab

# Lint

lint: lint-rtl lint-sim

lint-rtl:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt -f $(RTL_F) --top-module $(TOP)
	$(SLANG) -f lint/slang.f -f $(RTL_F) --top $(TOP)
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt -D$(SYNTH_DEFINES) -f $(RTL_F) -f $(SYNTH_MACRO_F) \
	  $(SYNTH_MACRO_MODELS) --top-module $(TOP)
	$(SLANG) -f lint/slang.f -D$(SYNTH_DEFINES) -f $(RTL_F) -f $(SYNTH_MACRO_F) $(SYNTH_MACRO_MODELS) --top $(TOP)

lint-sim:
	$(VERILATOR) --lint-only -Wall --timing --timescale $(TIMESCALE) lint/verilator.vlt \
	  $(SIM_RTL) --top-module $(TB_TOP)
	$(SLANG) -f lint/slang.f --timescale $(TIMESCALE) $(SIM_RTL) --top $(TB_TOP)

# Requirement targets 3 and 4 on the loop-path bench, in Verilator, outside CI
TARGET_TIMEOUT ?= 5400

target3 target4:
	@rm -f $(BUILD)/test/unit-verilator/$@_unit.result
	@$(MAKE) --no-print-directory TEST_TIMEOUT=$(TARGET_TIMEOUT) $(BUILD)/test/unit-verilator/$@_unit.result
	@cat $(BUILD)/test/unit-verilator/$@_unit.result
	@grep -q '^PASS' $(BUILD)/test/unit-verilator/$@_unit.result

# Loop bandwidths at the ends of their ranges: the coefficient formats at the
# smallest bandwidths over a 20-minute run, then the loop-end rows on the
# loop-path bench in Verilator, outside CI
LOOP_COEF := $(DPI_BUILD)/loop_coef

$(LOOP_COEF): $(DPI_BUILD)/dv/unit/loopends/loop_coef.o $(filter $(DPI_BUILD)/dv/model/%,$(DPI_OBJ))
	$(CXX) -o $@ $^

loop-ends: $(LOOP_COEF)
	@rm -f $(BUILD)/test/unit-verilator/loopends_unit.result
	@rc=0; $(LOOP_COEF) || rc=1; \
	$(MAKE) --no-print-directory TEST_TIMEOUT=$(TARGET_TIMEOUT) $(BUILD)/test/unit-verilator/loopends_unit.result; \
	grep -h 'loopends_unit\] .*row\|loop ends' $(BUILD)/test/unit-verilator/loopends_unit.log; \
	cat $(BUILD)/test/unit-verilator/loopends_unit.result; \
	grep -q '^PASS' $(BUILD)/test/unit-verilator/loopends_unit.result || rc=1; exit $$rc

# Requirement targets 1 and 2 at the top level, in both simulators, outside CI:
# about 9 million core cycles each
FULL_LOAD_RESULTS = $(BUILD)/test/sim/full_load.result $(BUILD)/test/verilator/full_load.result

full-load:
	@$(MAKE) --no-print-directory TEST_TIMEOUT=$(LONG_TEST_TIMEOUT) $(FULL_LOAD_RESULTS)
	@cat $(FULL_LOAD_RESULTS)
	@grep -h 'full_load summary' $(FULL_LOAD_RESULTS:.result=.log)
	@! grep -qv '^PASS' $(FULL_LOAD_RESULTS)

# Target 4 in the floating-point loop model with the lock sequence: 200
# trials in mode 5 and the same trials in modes 1 to 4 (outside CI)
TARGET4_MODEL := $(DPI_BUILD)/target4_model

$(TARGET4_MODEL): $(DPI_BUILD)/dv/unit/target4/target4_model.o $(filter $(DPI_BUILD)/dv/model/%,$(DPI_OBJ))
	$(CXX) -o $@ $^

target4-model: $(TARGET4_MODEL)
	@$(TARGET4_MODEL)

# Carrier table study: parked-carrier bias of each candidate table and dither,
# and the 0 Hz rows of target 3 (long, outside CI)
CARRIER_STUDY := $(DPI_BUILD)/carrier_study

CARRIER_SEARCH := $(DPI_BUILD)/carrier_search

$(CARRIER_STUDY): $(DPI_BUILD)/dv/unit/carrier/carrier_study.o $(filter $(DPI_BUILD)/dv/model/%,$(DPI_OBJ))
	$(CXX) -pthread -o $@ $^

$(CARRIER_SEARCH): $(DPI_BUILD)/dv/unit/carrier/carrier_search.o
	$(CXX) -pthread -o $@ $^

# The search runs first: the best 3-bit tables of each dither shape, and the
# phase correction of the specified table under each shape. The 5 and 20 ms
# rows run shorter, and the 20 ms rows on target 3's coherent profile, because
# a 30 Hz PLL at 20 ms loses lock in both paths.
carrier-study: $(CARRIER_STUDY) $(CARRIER_SEARCH)
	@rc=0; $(CARRIER_SEARCH) --mirror --window 35 --min-magnitude 1.9 --bound 0.004 --max-loss 0.45 --keep 2 \
	  --correct 64 || rc=1; \
	$(CARRIER_STUDY) bias || rc=1; \
	for cn0 in 40 50; do $(CARRIER_STUDY) loop --cn0 $$cn0 || rc=1; done; \
	for cn0 in 40 50; do \
	  $(CARRIER_STUDY) loop --cn0 $$cn0 --epochs 5 --settle 100 --measure 500 || rc=1; \
	  $(CARRIER_STUDY) loop --cn0 $$cn0 --epochs 20 --settle 50 --measure 150 --pll 10 --dll 1 --sc 5 || rc=1; \
	done; exit $$rc

# Mode 1 reacquisition handoffs through the acquisition model: the handoff
# of the acq_reacq run at seed 1 rebuilt from its stimulus, and a sweep of
# trials over code and NH phases in the same search window (outside CI)
REACQ_STUDY := $(DPI_BUILD)/reacq_study

$(REACQ_STUDY): $(DPI_BUILD)/dv/unit/reacq/reacq_study.o $(filter $(DPI_BUILD)/dv/model/%,$(DPI_OBJ))
	$(CXX) -pthread -o $@ $^

reacq-study: $(REACQ_STUDY)
	@rc=0; $(REACQ_STUDY) case || rc=1; $(REACQ_STUDY) sweep --trials 40 || rc=1; exit $$rc

# Full-size synthesis for ASAP7 at the slow corner, reports in $(BUILD)/synth
synth:
	@mkdir -p $(BUILD)/synth
	@rm -f $(BUILD)/synth/record.json $(BUILD)/synth/summary.txt
	@echo "synthesis: $(TOP)"
	@rc=0; $(call synth_run,$(TOP),$(RTL_F) $(SYNTH_MACRO_F),$(BUILD)/synth) \
	  > $(BUILD)/synth/synth.log 2>&1 || rc=$$?; \
	$(call synth_summary,$(BUILD)/synth,$$rc,$(TOP),$(synth_stated))

# Layout of the units, summary in $(BUILD)/pnr/summary.txt
include syn/pnr/pnr.mk

# The synthesized netlist of make synth in the simulator, from unknown values:
# out of reset every control output must be known, and a short AXI4-Lite test
# must pass. The same testbench runs first on the RTL, so that a fault of the
# testbench is told apart from one of the netlist.
GATE_TB := syn/gate/lnt_gate_tb.sv
GATE_TB_TOP := lnt_gate_tb
GATE_PKG := rtl/lnt_pkg.sv
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_TIMEOUT ?= 3600

gate-sim:
	@mkdir -p $(BUILD)/gate_sim
	@rm -f $(BUILD)/gate_sim/*.status
	@if [ ! -f $(GATE_NETLIST) ]; then \
	  echo "FAIL  gate-sim: no netlist $(GATE_NETLIST) (make synth writes it)"; exit 1; fi
	@echo "simulator: gate_axil on the RTL"
	@rc=0; timeout $(TEST_TIMEOUT) $(call sim_run,-f $(RTL_F) $(GATE_TB) $(call sim_timescale,$(TIMESCALE)),\
	  $(GATE_TB_TOP),$(SEED),$(BUILD)/gate_sim/rtl.status,) > $(BUILD)/gate_sim/rtl.log 2>&1 || rc=$$?; \
	if [ $$rc = 0 ] && $(call sim_clean,$(BUILD)/gate_sim/rtl.status) && \
	    $(call tb_passed,gate_axil,$(BUILD)/gate_sim/rtl.log); then echo "PASS  gate-sim gate_axil on the RTL"; \
	else echo "FAIL  gate-sim gate_axil on the RTL (exit $$rc, see $(BUILD)/gate_sim/rtl.log)"; exit 1; fi
	@echo "simulator: gate_axil on $(GATE_NETLIST)"
	@rc=0; start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(call sim_run,$(GATE_PKG) $(GATE_NETLIST) $(GATE_CELL_MODELS) $(SYNTH_MACRO_MODELS) \
	  $(GATE_TB) $(call sim_timescale,$(TIMESCALE)) $(sim_netlist_opts),$(GATE_TB_TOP),$(SEED),\
	  $(BUILD)/gate_sim/netlist.status,) > $(BUILD)/gate_sim/netlist.log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc = 0 ] && $(call sim_clean,$(BUILD)/gate_sim/netlist.status) && \
	    $(call tb_passed,gate_axil,$(BUILD)/gate_sim/netlist.log); then \
	  echo "PASS  gate-sim gate_axil on the netlist ($$seconds s)"; \
	else echo "FAIL  gate-sim gate_axil on the netlist (exit $$rc after $$seconds s, see $(BUILD)/gate_sim/netlist.log)"; \
	  exit 1; fi

# The macro view of the RAM wrappers against their flop model, in both
# simulators
RAM_VIEW_F := syn/test/ram_view.f
RAM_VIEW_TOP := lnt_ram_view_tb

ram-views:
	@mkdir -p $(BUILD)/ram_views
	$(VERILATOR) --binary --timing --assert -Wno-fatal --timescale $(TIMESCALE) -j $(JOBS) \
	  --top-module $(RAM_VIEW_TOP) -Mdir $(BUILD)/ram_views/verilator -f $(RAM_VIEW_F) \
	  > $(BUILD)/ram_views/build.log 2>&1
	$(BUILD)/ram_views/verilator/V$(RAM_VIEW_TOP) > $(BUILD)/ram_views/verilator.log 2>&1
	$(call tb_passed,ram_views,$(BUILD)/ram_views/verilator.log)
	$(call sim_run,-f $(RAM_VIEW_F) $(call sim_timescale,$(TIMESCALE)),$(RAM_VIEW_TOP),$(SEED),\
	  $(BUILD)/ram_views/sim.status,) > $(BUILD)/ram_views/sim.log 2>&1
	$(call sim_clean,$(BUILD)/ram_views/sim.status)
	$(call tb_passed,ram_views,$(BUILD)/ram_views/sim.log)
	@echo "PASS  ram-views"

# Tests

# Every result is remade on each call, so the old ones need no removal
test: test-results
	@echo
	@cat $(TEST_RESULTS)
	@awk '$$1 == "PASS" { p++ } $$1 == "FAIL" { f++ } $$1 == "KNOWN" { k++ } \
	  END { if (k) print k " known"; print p + 0 " passed, " f + 0 " failed"; exit (f > 0) }' \
	  $(TEST_RESULTS)

# Every test of make test, each in both simulators
test-full:
	@$(MAKE) --no-print-directory FULL=1 test

test-long-full:
	@$(MAKE) --no-print-directory FULL=1 test-long

# The long tests, in the simulator. Verilator takes about two and a half times
# as long on the top-level runs, so their Verilator runs (over two hours for
# the longest) are in test-long-full.
LONG_RESULTS = $(LONG_TESTS:%=$(BUILD)/test/sim/%.result) \
  $(if $(FULL),$(LONG_TESTS:%=$(BUILD)/test/verilator/%.result))

test-long:
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -j $(JOBS) TEST_TIMEOUT=$(LONG_TEST_TIMEOUT) \
	  $(if $(FULL),$(VL_DIR)/build.ok) $(LONG_RESULTS)
	@echo
	@cat $(LONG_RESULTS)
	@awk '$$1 == "PASS" { p++ } $$1 == "FAIL" { f++ } $$1 == "KNOWN" { k++ } \
	  END { if (k) print k " known"; print p + 0 " passed, " f + 0 " failed"; exit (f > 0) }' \
	  $(LONG_RESULTS)

# Make starts jobs in the order of the prerequisites, so the longest go first:
# the C++ library that every simulator run waits for, the top-level Verilator
# build, the long unit bench, and the simulator runs of the long tests.
LONG_FIRST = $(DPI_BUILD)/dpi-lib.ok $(VL_DIR)/build.ok \
  $(UNIT_ONE_SIM:%=$(BUILD)/unit/%/verilator/build.ok) $(UNIT_ONE_SIM:%=$(BUILD)/test/unit-verilator/%.result) \
  $(filter $(ONE_SIM_TESTS:%=$(BUILD)/test/sim/%.result),$(TEST_RESULTS))

test-results: $(LONG_FIRST) $(UNIT_TESTS:%=$(BUILD)/unit/%/verilator/build.ok) $(TEST_RESULTS)

# The short benches' Verilator builds wait for the C++ library, so that the
# simulator runs, which wait for it too, start ahead of them
$(patsubst %,$(BUILD)/unit/%/verilator/build.ok,$(filter-out $(UNIT_ONE_SIM),$(UNIT_TESTS))): | $(DPI_BUILD)/dpi-lib.ok

$(BUILD)/test/list.result:
	@mkdir -p $(@D)
	@echo "FAIL  list $(TEST_LIST) (missing or empty)" > $@

$(BUILD)/test/model/none.result:
	@mkdir -p $(@D)
	@echo "FAIL  model dv/model/test_*.cpp (no model self-test)" > $@

# C++ objects and the two things linked from them

$(DPI_BUILD)/%.o: %.cpp
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) -MMD -MP $(addprefix -I,$(C_INCLUDE) $(SVDPI_INCLUDE)) -c $< -o $@

$(DPI_LIB): $(DPI_OBJ)
	$(CXX) -shared -o $@ $^

$(DPI_BUILD)/test_%: $(DPI_BUILD)/dv/model/test_%.o $(filter $(DPI_BUILD)/dv/model/%,$(DPI_OBJ))
	$(CXX) -o $@ $^

-include $(wildcard $(DPI_BUILD)/dv/*/*.d $(DPI_BUILD)/dv/unit/*/*.d)

dpi-lib: $(DPI_LIB)

model-tests: $(MODEL_TEST_BINS)

# A failed build is not a make error here, so that every test still reports.
# The stamp stays in place while the build is good, because mutant runs read
# it in parallel.
$(BUILD)/dpi/%.ok: FORCE
	@mkdir -p $(DPI_BUILD)
	@echo "c++: $*"
	@if $(MAKE) --no-print-directory $* > $(DPI_BUILD)/$*.log 2>&1; \
	  then touch $@; else rm -f $@; fi

# The self-tests link objects of the library, so they are built after it
# rather than beside it, which would compile those objects twice at once
$(BUILD)/dpi/model-tests.ok: | $(BUILD)/dpi/dpi-lib.ok

$(BUILD)/test/model/%.result: $(DPI_BUILD)/model-tests.ok
	@mkdir -p $(@D)
	@rc=0; ok=0; why="(build error, see $(DPI_BUILD)/model-tests.log)"; \
	if [ -f $< ]; then \
	  timeout $(TEST_TIMEOUT) $(DPI_BUILD)/$* > $(@:.result=.log) 2>&1 || rc=$$?; \
	  echo "model $* ($$(tail -n 1 $(@:.result=.log)))"; \
	  $(call outcome,$(@:.result=.log)); \
	fi; \
	$(call verdict,model,$*) > $@

$(BUILD)/test/sim/%.result: $(DPI_BUILD)/dpi-lib.ok FORCE
	@mkdir -p $(@D)
	@rm -f $(@:.result=.status)
	@echo "simulator: $*"
	@rc=0; ok=0; why="(build error, see $(DPI_BUILD)/dpi-lib.log)"; \
	if [ -f $< ]; then \
	  timeout $(TEST_TIMEOUT) \
	    $(call sim_run,$(SIM_ARGS),$(TB_TOP),$(SEED),$(@:.result=.status),\
	    +test=$* +seed=$(SEED) $(if $(filter random_init,$*),$(RANDOM_INIT_ARGS))) \
	    > $(@:.result=.log) 2>&1 || rc=$$?; \
	  $(call outcome,$(@:.result=.log)); \
	  if $(call sim_refused,$(@:.result=.status)); then why="(build error, see $(@:.result=.log))"; fi; \
	  if [ $$ok = 1 ] && ! { $(call sim_clean,$(@:.result=.status)) && \
	      $(call tb_passed,$*,$(@:.result=.log)); }; then \
	    ok=0; why="(no clean finish, see $(@:.result=.log))"; fi; \
	fi; \
	$(call verdict,sim,$*) > $@

$(VL_DIR)/build.ok: FORCE
	@mkdir -p $(VL_DIR)
	@echo "verilator: build"
	@if { $(VERILATOR) $(VL_FLAGS) $(SIM_RTL) $(abspath $(MODEL_SRC) $(TB_CPP)) && \
	    $(call vl_compile,$(VL_DIR),$(TB_TOP)); } > $(VL_DIR)/build.log 2>&1; \
	  then touch $@; else rm -f $@; fi

# Verilator prints "Verilog $finish" when the testbench calls it, and
# nothing of the kind when the run merely runs out of events.
$(BUILD)/test/verilator/%.result: $(VL_DIR)/build.ok
	@mkdir -p $(@D)
	@echo "verilator: $*"
	@rc=0; ok=0; why="(build error, see $(VL_DIR)/build.log)"; \
	if [ -f $< ]; then \
	  timeout $(TEST_TIMEOUT) $(VL_BIN) +test=$* +seed=$(SEED) \
	    $(if $(filter random_init,$*),+verilator+rand+reset+2 +verilator+seed+$(RANDOM_INIT_SEED)) \
	    > $(@:.result=.log) 2>&1 || rc=$$?; \
	  $(call outcome,$(@:.result=.log)); \
	  if [ $$ok = 1 ] && ! { grep -q 'Verilog \$$finish' $(@:.result=.log) && \
	      $(call tb_passed,$*,$(@:.result=.log)); }; then \
	    ok=0; why="(no clean finish, see $(@:.result=.log))"; fi; \
	fi; \
	$(call verdict,verilator,$*) > $@

# Unit testbenches, in both simulators

# The mutant runs point UNIT_LIB_BUILD at the libraries of the unchanged tree,
# which are then used as they are
UNIT_LIB_BUILD ?= $(BUILD)/unit

unit_dir = dv/unit/$(patsubst %_unit,%,$(1))
unit_top = lnt_$(patsubst %_unit,%,$(1))_tb
unit_cpp = $(abspath $(wildcard $(or $(UNIT_CPP_DIR_$(1)),$(call unit_dir,$(1)))/*.cpp) \
  $(if $(filter $(1),$(UNIT_MODEL_TESTS)),$(MODEL_SRC)))

$(BUILD)/unit/%/lib.ok: FORCE
	@mkdir -p $(@D)
	@echo "c++: $*"
	@if $(CXX) $(CXXFLAGS) -shared $(addprefix -I,$(C_INCLUDE) $(SVDPI_INCLUDE)) \
	    $(call unit_cpp,$*) -o $(@D)/lib$*.so > $(@D)/lib.log 2>&1; \
	  then touch $@; else rm -f $@; fi

$(BUILD)/test/unit-sim/%_unit.result: $(UNIT_LIB_BUILD)/%_unit/lib.ok
	@mkdir -p $(@D)
	@rm -f $(@:.result=.status)
	@echo "simulator: $*_unit"
	@rc=0; ok=0; why="(build error, see $(UNIT_LIB_BUILD)/$*_unit/lib.log)"; \
	if [ -f $< ]; then \
	  timeout $(TEST_TIMEOUT) \
	    $(call sim_run,-f $(call unit_dir,$*_unit)/$*.f $(call sim_dpi_lib,$(UNIT_LIB_BUILD)/$*_unit/lib$*_unit.so) \
	    $(call sim_timescale,$(TIMESCALE)),$(call unit_top,$*_unit),$(SEED),$(@:.result=.status),+seed=$(SEED)) \
	    > $(@:.result=.log) 2>&1 || rc=$$?; \
	  $(call outcome,$(@:.result=.log)); \
	  if $(call sim_refused,$(@:.result=.status)); then why="(build error, see $(@:.result=.log))"; fi; \
	  if [ $$ok = 1 ] && ! { $(call sim_clean,$(@:.result=.status)) && \
	      $(call tb_passed,$*_unit,$(@:.result=.log)); }; then \
	    ok=0; why="(no clean finish, see $(@:.result=.log))"; fi; \
	fi; \
	$(call verdict,sim,$*_unit) > $@

$(BUILD)/unit/%/verilator/build.ok: FORCE
	@mkdir -p $(@D)
	@echo "verilator: build $*"
	@if { $(VERILATOR) $(VL_COMMON) --top-module $(call unit_top,$*) -Mdir $(@D) \
	    -f $(call unit_dir,$*)/$(patsubst %_unit,%,$*).f $(call unit_cpp,$*) && \
	    $(call vl_compile,$(@D),$(call unit_top,$*)); } > $(@D)/build.log 2>&1; \
	  then touch $@; else rm -f $@; fi

$(BUILD)/test/unit-verilator/%_unit.result: $(BUILD)/unit/%_unit/verilator/build.ok
	@mkdir -p $(@D)
	@echo "verilator: $*_unit"
	@rc=0; ok=0; why="(build error, see $(BUILD)/unit/$*_unit/verilator/build.log)"; \
	if [ -f $< ]; then \
	  timeout $(TEST_TIMEOUT) $(BUILD)/unit/$*_unit/verilator/V$(call unit_top,$*_unit) +seed=$(SEED) \
	    > $(@:.result=.log) 2>&1 || rc=$$?; \
	  $(call outcome,$(@:.result=.log)); \
	  if [ $$ok = 1 ] && ! { grep -q 'Verilog \$$finish' $(@:.result=.log) && \
	      $(call tb_passed,$*_unit,$(@:.result=.log)); }; then \
	    ok=0; why="(no clean finish, see $(@:.result=.log))"; fi; \
	fi; \
	$(call verdict,verilator,$*_unit) > $@

# Coverage

# Line and branch coverage of the RTL, with the checkers' covergroups, over the
# Verilator tests of make test and the unit benches. The long tests are not run
# here. Every run writes its own data file, and a failed or missing run fails
# the target.
COV_DIR := $(BUILD)/coverage
# A wall-clock limit for each run, which the testbench's cycle watchdog stays
# within. The coverage build simulates about 5,600 core cycles per second of
# CPU, and a run on a shared machine may get a quarter of a core, so a run of
# eight million core cycles can take 100 minutes.
COV_TIMEOUT ?= 10800
COV_FLAGS := --coverage-line --coverage-user dv/cov/coverage.vlt
COV_TOP_TESTS = $(TESTS)
COV_UNIT_TESTS = $(UNIT_TESTS)
COV_RUNS = $(COV_TOP_TESTS) $(COV_UNIT_TESTS)
# Runs start longest first, in the order of dv/cov/order.txt, so that the
# longest run does not start last. A run missing from the list starts after
# the listed ones.
COV_ORDER = $(shell sed -e 's/#.*//' dv/cov/order.txt 2>/dev/null | awk 'NF { print $$1 }')
COV_SORTED = $(filter $(COV_RUNS),$(COV_ORDER)) $(filter-out $(COV_ORDER),$(COV_RUNS))
COV_DATS = $(COV_SORTED:%=$(COV_DIR)/dat/%.dat)
COV_UNITS := lnt_smp_in lnt_regs lnt_nco lnt_code_mem lnt_corr lnt_dump lnt_disc lnt_loop lnt_chan_seq \
  lnt_meas lnt_dma lnt_acq
cov_build = $(if $(filter %_unit,$(1)),$(COV_DIR)/unit/$(1),$(COV_DIR)/top)
cov_bin = $(if $(filter %_unit,$(1)),$(COV_DIR)/unit/$(1)/V$(call unit_top,$(1)),$(COV_DIR)/top/V$(TB_TOP))

coverage: $(COV_DIR)/top/build.ok $(COV_UNIT_TESTS:%=$(COV_DIR)/unit/%/build.ok) $(COV_DATS)
	@$(PYTHON) dv/cov/report.py merge --runs "$(COV_RUNS)" --dir $(COV_DIR)
	@$(PYTHON) dv/cov/report.py check --units "$(COV_UNITS)" --dir $(COV_DIR) \
	  --exclusions dv/cov/exclusions.txt --covergroups dv/cov/covergroups.txt --known $(KNOWN_ISSUES) \
	  --runs "$(COV_RUNS)" --all-runs "$(TESTS) $(UNIT_TESTS)"

# Rewrites dv/cov/order.txt from the run times of the last make coverage
coverage-order:
	@$(PYTHON) dv/cov/report.py order --dir $(COV_DIR) --output dv/cov/order.txt \
	  --note "tree $$(git rev-parse --short HEAD), JOBS=$(JOBS)"

$(COV_DIR)/top/build.ok: FORCE
	@mkdir -p $(@D)
	@echo "coverage: build"
	@if { $(VERILATOR) $(VL_COMMON) $(COV_FLAGS) --top-module $(TB_TOP) -Mdir $(@D) $(SIM_RTL) \
	    $(abspath $(MODEL_SRC) $(TB_CPP)) && $(call vl_compile,$(@D),$(TB_TOP)); } > $(@D)/build.log 2>&1; \
	  then touch -r $(@D)/V$(TB_TOP) $@; else rm -f $@; fi

$(COV_DIR)/unit/%/build.ok: FORCE
	@mkdir -p $(@D)
	@echo "coverage: build $*"
	@if { $(VERILATOR) $(VL_COMMON) $(COV_FLAGS) --top-module $(call unit_top,$*) -Mdir $(@D) \
	    -f $(call unit_dir,$*)/$(patsubst %_unit,%,$*).f $(call unit_cpp,$*) && \
	    $(call vl_compile,$(@D),$(call unit_top,$*)); } > $(@D)/build.log 2>&1; \
	  then touch -r $(@D)/V$(call unit_top,$*) $@; else rm -f $@; fi

# build.ok takes the time of its binary, so a data file stays valid until the
# binary is rebuilt, and a make coverage that was stopped goes on with the
# runs it had not finished. A failed run that wrote its data file is not run
# again until the binary changes or the data file is removed.
$(foreach run,$(COV_RUNS),$(eval $(COV_DIR)/dat/$(run).dat: $(call cov_build,$(run))/build.ok))

# A run that does not pass leaves a .fail file beside its log. Its data file
# is kept if it was written, and the report accepts it only for a test of the
# known issues list.
$(COV_DIR)/dat/%.dat:
	@mkdir -p $(@D)
	@rm -f $@ $@.part $(@:.dat=.fail)
	@echo "coverage: $*"
	@rc=0; start=$$(date +%s); timeout $(COV_TIMEOUT) $(call cov_bin,$*) $(if $(filter %_unit,$*),,+test=$*) +seed=$(SEED) \
	    $(if $(filter random_init,$*),+verilator+rand+reset+2 +verilator+seed+$(RANDOM_INIT_SEED)) \
	    +verilator+coverage+file+$@.part > $(@:.dat=.log) 2>&1 || rc=$$?; \
	  echo $$(( $$(date +%s) - start )) > $(@:.dat=.seconds); \
	  if [ -s $@.part ]; then mv $@.part $@; fi; \
	  if ! { [ $$rc = 0 ] && grep -q 'Verilog \$$finish' $(@:.dat=.log) && \
	      $(call tb_passed,$*,$(@:.dat=.log)); }; then echo "exit $$rc" > $(@:.dat=.fail); fi


# Formal

# SymbiYosys proofs in dv/formal, one task of each .sby file. The target
# passes only when every proof ends in PASS.
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 1800
FORMAL_PROOFS := nco_once:writes nco_once:delivery

formal:
	@mkdir -p $(FORMAL_DIR)
	@rc=0; for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; task=$${proof##*:}; \
	  start=$$(date +%s); \
	  ( cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_DIR))/$$file-$$task \
	    $$file.sby $$task ) > $(FORMAL_DIR)/$$file-$$task.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ -f $(FORMAL_DIR)/$$file-$$task/PASS ]; then echo "PASS  formal $$file $$task ($$seconds s)"; \
	  else echo "FAIL  formal $$file $$task ($$seconds s, see $(FORMAL_DIR)/$$file-$$task.log)"; rc=1; fi; \
	done; exit $$rc

# Synthesis lint of the shipped RTL

elab:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/record.json
	@rc=0; $(call synth_lint,$(TOP),$(RTL_F),$(BUILD)/elab/record.json) \
	  > $(BUILD)/elab/lint.log 2>&1 || rc=$$?; \
	cat $(BUILD)/elab/lint.log; \
	if [ ! -s $(BUILD)/elab/record.json ]; then \
	  echo "FAIL  elab: no result record (exit $$rc)"; exit 1; fi; \
	if $(call synth_lint_clean,$(BUILD)/elab/record.json) && [ $$rc = 0 ]; then \
	  echo "PASS  elab $(TOP)"; \
	else echo "FAIL  elab $(TOP) (exit $$rc)"; exit 1; fi

# Mutants

# One job for each row of the active units, beside the run of its test on the
# unchanged RTL in the same call. The report counts a row only if that run
# passed. A row waits only for the C++ library it loads, so that make starts
# it as early as it can.
MUTANT_DIR := $(BUILD)/mutants
MUTANT_ROWS := $(shell $(PYTHON) dv/mutants/run.py rows --units "$(MUTANT_UNITS)")
mutant_id = $(word 1,$(subst :, ,$(1)))
mutant_test = $(word 2,$(subst :, ,$(1)))
mutant_result = $(BUILD)/test/$(if $(filter %_unit,$(1)),unit-sim,sim)/$(1).result
mutant_library = $(if $(filter %_unit,$(1)),$(UNIT_LIB_BUILD)/$(1)/lib.ok,$(DPI_BUILD)/dpi-lib.ok)

$(foreach row,$(MUTANT_ROWS),$(eval \
  $(MUTANT_DIR)/$(call mutant_id,$(row)).outcome: $(call mutant_library,$(call mutant_test,$(row)))))

# The longest mutant row (M015 on psum_loss, 6.8 million core cycles) and its
# test start first. When one call makes both the mutants and the tests, the
# four longest runs of make test follow at once, so that none of them ends the
# call late: full_load_ci (2.9 million core cycles, but up to 450 s with 24
# busy channels), epochs_change_queued (8.6 million), restart_in_flight (8.1
# million) and joint_coherent_fast (5.7 million).
MUTANTS_AFTER = $(MUTANT_DIR)/M015.outcome $(BUILD)/test/sim/psum_loss.result \
  $(if $(filter test,$(MAKECMDGOALS)),$(BUILD)/test/sim/full_load_ci.result \
  $(BUILD)/test/sim/epochs_change_queued.result $(BUILD)/test/sim/restart_in_flight.result \
  $(BUILD)/test/sim/joint_coherent_fast.result)

mutants: $(MUTANTS_AFTER) $(foreach row,$(MUTANT_ROWS),$(MUTANT_DIR)/$(call mutant_id,$(row)).outcome \
  $(call mutant_result,$(call mutant_test,$(row))))
	@$(PYTHON) dv/mutants/run.py report --units "$(MUTANT_UNITS)" --build $(MUTANT_DIR) \
	  --results $(BUILD)/test

$(MUTANT_DIR)/%.outcome: FORCE
	@$(PYTHON) dv/mutants/run.py row $* --build $(MUTANT_DIR) --library $(DPI_BUILD) \
	  --unit-libraries $(UNIT_LIB_BUILD) --timeout $(MUTANT_TIMEOUT)

mutants-draw:
	$(PYTHON) dv/mutants/draw.py --units "$(MUTANT_UNITS)" --build $(BUILD)/mutants-draw

# Equivalence proofs behind the waivers that start with "Proved equivalent"
mutants-prove:
	$(PYTHON) dv/mutants/prove.py --waived --build $(BUILD)/prove

# One test on the simulator, as the mutant runs use it, and the elaboration
# alone, with which the mutant draw checks that a row builds

sim-elab:
	$(call sim_elab,$(SIM_RTL) $(call sim_timescale,$(TIMESCALE)),$(TB_TOP))

unit-elab:
	$(call sim_elab,-f $(call unit_dir,$(TEST))/$(patsubst %_unit,%,$(TEST)).f \
	  $(call sim_timescale,$(TIMESCALE)),$(call unit_top,$(TEST)))

sim-one: $(BUILD)/test/$(if $(filter %_unit,$(TEST)),unit-sim,sim)/$(TEST).result
	@cat $<
	@grep -q '^PASS' $<

tool-names:
	@echo $(SIM_NAME) $(SYNTH_NAME)

tool-versions:
	@$(SIM_VERSION)
	@$(SYNTH_VERSION)
	@$(PNR_VERSION)
	@$(EQUIV_VERSION)
	@$(VERILATOR) --version
	@$(SLANG) --version

clean:
	rm -rf $(BUILD)

.PRECIOUS: $(BUILD)/unit/%/lib.ok $(BUILD)/unit/%/verilator/build.ok

FORCE:
