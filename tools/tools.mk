# ============================================================================
# tools.mk : command lines of the synthesis and sign-off tools
# ============================================================================
# Each function takes the build (m or n), the top, its file list and an output
# folder. Synthesis also takes the name of the reset input, and synthesis and
# equivalence take the top's parameters as NAME=VALUE words. Synthesis then
# takes the modules to leave as black boxes and its effort.

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Refuses latches, combinational loops and undriven or multiply driven nets.
# The fourth argument gives the top's parameters as NAME=VALUE words. With a
# unit as the top, every bit of its output ports counts as read, so an output
# bit that nothing drives is refused too.
elab_check = gatesyn lint --top $(2) --rules chip --no-latches $(foreach param,$(4),-G $(param)) -f $(3)

# ----------------------------------------------------------------------------
# Synthesis at the slow corner, with stages kept for equivalence
# ----------------------------------------------------------------------------
synthesize = JOBS=$(JOBS) tools/synth.sh $(1) $(2) $(3) $(4) $(5) '$(strip $(6))' '$(strip $(7))' $(or $(strip $(8)),medium)

# ----------------------------------------------------------------------------
# Equivalence of the synthesized netlist with the RTL
# ----------------------------------------------------------------------------
# The fifth argument names the routed netlist to prove in place of the
# synthesized one, and is empty for the latter. The seventh, when given, is
# the reset as NAME=VALUE, from which both designs start. On a whole build
# the checker took about 280 s for a synthesized netlist and 610 s for a
# routed one with four jobs, and up to 3,031 s on a loaded machine, so the
# wall budget leaves room for both.
EQUIV_WALL_S ?= 7200
equivalence = JOBS=$(JOBS) EQUIV_WALL_S=$(EQUIV_WALL_S) tools/equiv.sh $(1) $(2) $(3) $(4) '$(strip $(5))' '$(strip $(6))' \
  '$(strip $(7))'

# ----------------------------------------------------------------------------
# Place and route under OpenROAD-flow-scripts
# ----------------------------------------------------------------------------
# Here the third argument is the synthesized netlist, which the flow copies in
# place of its own synthesis.
place_and_route = $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk CAS_BUILD=$(1) DESIGN_NAME=$(2) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(JOBS) \
  SYNTH_NETLIST_FILES=$(abspath $(3)) WORK_HOME=$(abspath $(4))

# ----------------------------------------------------------------------------
# Gate-level simulation of a synthesized netlist, from X
# ----------------------------------------------------------------------------
# Takes the netlist, the bench top, its file list, the log and the defines
# and plusargs of the run.
gate_simulation = tools/gate_sim.sh $(1) $(2) $(3) $(4) $(5)

# ----------------------------------------------------------------------------
# Sign-off verdict of one layout
# ----------------------------------------------------------------------------
# Takes the layout's work folder, the flow's design nickname and the file of
# waived limit violations.
layout_check = $(PYTHON) tools/check_layout.py $(1) $(2) $(3)
