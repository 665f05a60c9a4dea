# Place and route of the units on ASAP7, one flow run per unit at a reduced lane count

PNR_WORK := $(CURDIR)/build/pnr
PNR_UNITS := csr bank_mgr ingress msg_store cn_array vn_array iter_ctrl relay_sel egress
PNR_CORES ?= 2

# Lanes per run, passed as CBP_LANES; units without lane-parallel logic keep the full 64
PNR_LANES_csr := 64
PNR_LANES_bank_mgr := 2
PNR_LANES_ingress := 8
PNR_LANES_msg_store := 4
PNR_LANES_cn_array := 2
PNR_LANES_vn_array := 2
PNR_LANES_iter_ctrl := 64
PNR_LANES_relay_sel := 8
PNR_LANES_egress := 8

# Floorplan per run where the default of syn/config.mk does not fit
PNR_FLOOR_csr :=
PNR_FLOOR_bank_mgr :=
PNR_FLOOR_ingress :=
PNR_FLOOR_msg_store :=
PNR_FLOOR_cn_array :=
PNR_FLOOR_vn_array :=
PNR_FLOOR_iter_ctrl :=
PNR_FLOOR_relay_sel :=
PNR_FLOOR_egress :=

PNR_RTL_FILES = $(addprefix $(CURDIR)/,$(filter %.sv %.v,$(file < $(CURDIR)/rtl/cbp.f)))
PNR_FLOW = $(MAKE) -C $(PNR_WORK)/$* -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK)/$* \
  DESIGN_NAME=cbp_$*_flat \
  VERILOG_FILES="$(PNR_RTL_FILES) $(PNR_WORK)/$*/cbp_$*_flat.sv" \
  VERILOG_DEFINES="-D CBP_LANES=$(PNR_LANES_$*)" \
  NUM_CORES=$(PNR_CORES) $(PNR_FLOOR_$*)

# A run at another lane count starts from scratch, because the flow does not see the define change
PNR_PREPARE = \
  test "$$(cat $(PNR_WORK)/$*/lanes.txt 2>/dev/null)" = "$(PNR_LANES_$*)" || rm -rf $(PNR_WORK)/$*; \
  python3 syn/pnr_wrap.py cbp_$* $(PNR_WORK)/$*/cbp_$*_flat.sv && \
  echo $(PNR_LANES_$*) > $(PNR_WORK)/$*/lanes.txt

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	python3 syn/pnr_report.py $(addprefix $(PNR_WORK)/,$(PNR_UNITS))

pnr-report:
	python3 syn/pnr_report.py $(addprefix $(PNR_WORK)/,$(PNR_UNITS))

# Synthesis only, for sizing a run
$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%: synth-check-flow
	$(PNR_PREPARE)
	$(PNR_FLOW) synth

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: synth-check-flow
	$(PNR_PREPARE)
	$(PNR_FLOW) finish
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=cbp_pnr_sta
