# commands of the synthesis tool used by the top-level Makefile

.PHONY: elab-gates synth synth-unit pnr gate

elab-gates:
	@bash tools/elab.sh $(UNITS)

# the full switch, with every unit built once and the top around them, or
# one unit at its top (UNIT_TOP names another module of the unit, such as a
# part of common, and SYNTH_PARAMS sets parameters of that top, such as
# PORT=0 for the upstream egress, which then writes to a folder of its own)
SYNTH_UNITS := cs_dll cs_ing cs_voq cs_egr cs_xbar cs_sbuf cs_credit cs_ort cs_cfg cs_cont \
	cs_fover cs_err cs_hp cs_apb

synth:
	@SYNTH_KEEP="$(SYNTH_UNITS)" bash tools/synth.sh cs_switch rtl/cs_switch.f

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=name"; exit 1; }
	@SYNTH_PARAMS="$(SYNTH_PARAMS)" \
		SYNTH_RUN="$(or $(UNIT_TOP),cs_$(UNIT))$(foreach p,$(SYNTH_PARAMS),_$(subst =,,$(p)))" \
		bash tools/synth.sh $(or $(UNIT_TOP),cs_$(UNIT)) rtl/$(UNIT)/$(UNIT).f

# release layout of the four-slot build, unit by unit (PNR_RUNS names runs
# of layout/units.txt, all of them by default)
pnr:
	@bash tools/pnr.sh $(PNR_RUNS)

# gate-level runs of the release: the routed netlists from unknown state
# and the unit tests on synthesized netlists (GATE_RUNS names runs of
# layout/units.txt and leaves the unit tests out, GATE_UNITS names runs of
# dv/gate/units.txt and dv/gate/benches.txt and leaves the routed netlists
# out, and GATE_TOP names top-level tests to run alone on the four-slot
# netlist, such as top_tests.main_path)
gate:
	@GATE_UNITS="$(GATE_UNITS)" GATE_TOP="$(GATE_TOP)" GATE_KEEP="$(SYNTH_UNITS)" bash tools/gate.sh $(GATE_RUNS)

include tools/formal.mk
