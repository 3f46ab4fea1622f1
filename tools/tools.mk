# Team tool command lines, included by the top Makefile

SIM_NAME := poppy
SYNTH_NAME := gatesyn
SIM_VERSION = poppy --version
SYNTH_VERSION = gatesyn --version
PNR_VERSION = laypnr --version
EQUIV_VERSION = eqcheck --version

# Simulator: compile and run in one step
#   $(call sim_run,SOURCES,TOP,SEED,STATUS_FILE,EXTRA_WORDS)
# SOURCES holds -f lists and SystemVerilog files. SIM_THREADS, when set,
# caps the threads of one run.
sim_run = poppy sim $(1) --top $(2) --seed $(3) --status $(4) --status-ended $(5) \
  $(if $(SIM_THREADS),--threads $(SIM_THREADS))

# Elaboration alone, to tell a build error from a failing test
sim_elab = poppy elab $(1) --top $(2)

# DPI-C shared library, named without its .so
sim_dpi_lib = -sv_lib $(basename $(1))

# Time unit of every design element that sets none
sim_timescale = --timescale $(1)

# Random start state of every register in the instances of module $(2)
sim_random_init = --two-state=random:$(1) --two-state-module $(2)

# A run counts as clean when it reported no error and ended on $$finish.
# The status file has the error count on line 1 and the way the run ended
# on line 2.
sim_clean = test "$$(sed -n 1p $(1))" = "ran 0" && sed -n 2p $(1) | grep -q '^finish '

# A run whose sources the simulator refused to build: its status file then
# reads "refused" on line 1
sim_refused = test "$$(sed -n 1p $(1) 2>/dev/null)" = refused

# Synthesis lint: latches, combinational loops, undriven and multiply
# driven nets are refused. The run record is JSON.
#   $(call synth_lint,TOP,FILE_LIST,RECORD)
synth_lint = gatesyn --run-record $(3) lint --top $(1) --rules chip --no-latches -f $(2)

# Exit 0 only for a complete record that says pass
synth_lint_clean = python3 -c 'import json, sys; r = json.load(open(sys.argv[1])); \
  print("synthesis lint:", r["end"], r["counts"]["errors"], "errors", r["counts"]["warnings"], "warnings"); \
  [print("  " + x["code"] + " " + x["detail"]) for x in r["reasons"]]; \
  sys.exit(0 if r["end"] == "pass" and r["exit_code"] == 0 else 1)' $(1)

# Full-size synthesis by tools/synth.tcl, with the settings of syn/syn.mk.
# The run record, the netlist and the reports go to OUT_DIR.
#   $(call synth_run,TOP,FILE_LISTS,OUT_DIR)
synth_run = gatesyn --run-record $(3)/record.json tools/synth.tcl top=$(1) out=$(3) \
  sdc=$(SYNTH_SDC) threads=$(SYNTH_THREADS) memory_limit=$(SYNTH_MEMORY_LIMIT) \
  "defines=$(SYNTH_DEFINES)" "lists=$(2)" "libs=$(SYNTH_LIBS)" "lefs=$(SYNTH_LEFS)" \
  "dont_use=$(SYNTH_DONT_USE)" "build_period=$(SYNTH_BUILD_PERIOD)" "watch=$(SYNTH_WATCH)"

# Summary of the synthesis reports. It fails on a failed run, on a missing or
# unparsed report and on a watched pattern that matches no pin. With the
# words of synth_stated it also fails on a core clock worse than the stated
# figures of syn/syn.mk.
#   $(call synth_summary,OUT_DIR,EXIT_CODE,TOP[,STATED_WORDS])
synth_summary = python3 -B tools/synth_summary.py $(1) --exit-code $(2) --top $(3) \
  --flop-limit $(SYNTH_FLOP_LIMIT) --margin $(SYNTH_SLACK_MARGIN) $(4)
synth_stated = --stated-clock $(SYNTH_STATED_CLOCK) --stated-slack $(SYNTH_STATED_SLACK) \
  --stated-failing $(SYNTH_STATED_FAILING) --stated-estimate $(SYNTH_STATED_ESTIMATE)

# Synthesis of one unit for its layout, by tools/synth.tcl with the settings
# of syn/syn.mk and the unit's own SDC. The steps that the equivalence check
# reads go to OUT_DIR/stages.
#   $(call synth_unit_run,TOP,SDC,OUT_DIR,THREADS)
synth_unit_run = gatesyn --run-record $(3)/record.json tools/synth.tcl top=$(1) out=$(3) \
  sdc=$(2) threads=$(4) memory_limit=$(SYNTH_MEMORY_LIMIT) stages=$(3)/stages \
  "defines=$(SYNTH_DEFINES)" "lists=$(RTL_F) $(SYNTH_MACRO_F)" "libs=$(SYNTH_LIBS)" \
  "lefs=$(SYNTH_LEFS)" "dont_use=$(SYNTH_DONT_USE)" "build_period=$(SYNTH_BUILD_PERIOD)"

# The router under OpenROAD-flow-scripts: the flow's make variable that names
# its executable
PNR_NAME := laypnr
pnr_flow_exe = OPENROAD_EXE=$$(command -v $(PNR_NAME))

# Equivalence of a routed netlist to the RTL of its unit. tools/equiv.py
# writes the reference and the job, runs the check in DIR and writes one
# result line to DIR/result.txt. It exits 0 only on a proof.
#   $(call equiv_run,TOP,NETLIST,SYNTH_OUT_DIR,DIR,CLOCKS)
equiv_run = python3 -B tools/equiv.py --top $(1) --netlist $(2) --stages $(3)/stages --dir $(4) \
  --clocks "$(5)" --libs "$(SYNTH_LIBS)" --define $(SYNTH_DEFINES) --lists "$(RTL_F) $(SYNTH_MACRO_F)" \
  --threads $(EQUIV_THREADS) --wall $(EQUIV_WALL)
EQUIV_THREADS ?= 2
EQUIV_WALL ?= 1800

# A netlist in the simulator: the cell models' timing checks are left out,
# and the run starts from unknown values
sim_netlist_opts = -nospecify
