# Full-size synthesis settings: ASAP7, slow corner, RVT cells

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
ASAP7_LEF_DIR = $(ASAP7_DIR)/lef

# The standard cells come first, because the first library sets the units
# (ps and fF). The macro libraries are in ns and must come after them.
SYNTH_CELL_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS = fakeram7_2048x39 fakeregfile_128x64
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACROS:%=$(ASAP7_LIB_DIR)/%.lib)
SYNTH_LEFS = \
  $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef \
  $(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYNTH_MACROS:%=$(ASAP7_LEF_DIR)/%.lef)

# The same cells are barred as in the layout flow's platform settings
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_SDC = syn/lnt_top.sdc
SYNTH_MACRO_F = syn/lnt_ram_macro.f
SYNTH_MACRO_MODELS = $(SYNTH_MACROS:%=syn/models/%.sv)
SYNTH_DEFINES = LNT_RAM_MACROS
SYNTH_THREADS ?= 4

# The netlist is built for 2,300 ps, which leaves synthesis a margin against
# the 2,500 ps core period of the SDC that every report is timed against
SYNTH_BUILD_PERIOD = 2300

# Arrays up to the flop limit of 4,096 bits are built from flops. The
# synthesis limit is set higher so that the design builds while arrays over
# the flop limit remain, and the summary lists each of them.
SYNTH_FLOP_LIMIT = 4096
SYNTH_MEMORY_LIMIT ?= 65536

# Every core path must keep this much slack at ideal clocks, and the summary
# counts the endpoints under it by unit
SYNTH_SLACK_MARGIN = 100

# Start points whose worst path the summary gives whatever its slack. The NCO
# lanes' read-known flag once fed the whole of stage 1 and failed by 485 ps.
SYNTH_WATCH = u_nco.g_lane?*?.u_lane.read_known_q*/CLK

# The core clock as the README states it: worst slack at ideal clocks (ps),
# failing endpoints, and the worst slack of the layout estimate at the build
# period (ps). A run worse in any of them fails the summary, so a change can't
# make the stated figure worse without the README and these lines saying so.
SYNTH_STATED_CLOCK = clk_core
SYNTH_STATED_SLACK = 78.5
SYNTH_STATED_FAILING = 0
SYNTH_STATED_ESTIMATE = 69.2
