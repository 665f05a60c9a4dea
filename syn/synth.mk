# Synthesis and slow-corner timing of cbp_top on ASAP7 (OpenROAD flow in FLOW_HOME)

SYN_WORK := $(CURDIR)/build/syn
SYN_REPORTS := $(SYN_WORK)/reports/asap7/cbp/base
SYN_FLOW = $(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK)
SYN_MODEL_FILES := syn/models/fakeregfile_32x46.sv syn/models/fakeregfile_64x64.sv \
  rtl/common/cbp_ram_1p.sv rtl/common/cbp_ram_1r1w.sv \
  syn/models/cbp_ram_map_check.sv syn/models/cbp_ram_map_tb.sv

.PHONY: synth synth-unit synth-check-flow ram-map

synth-check-flow:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }

synth: synth-check-flow
	mkdir -p $(SYN_WORK)
	rm -f $(SYN_REPORTS)/cbp_sta_summary.txt $(SYN_REPORTS)/cbp_sta_paths.txt
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=cbp_sta
	python3 syn/report.py $(SYN_REPORTS) cbp_top

# One unit in its wrapper of syn/units, for example make synth-unit UNIT=cn_array
UNIT ?=
SYN_UNIT_FLOW = $(SYN_FLOW) CBP_UNIT=$(UNIT)
SYN_UNIT_REPORTS = $(SYN_WORK)/reports/asap7/cbp_$(UNIT)/base

synth-unit: synth-check-flow
	@test -f syn/units/cbp_unit_$(UNIT).sv || { echo "synth-unit: no wrapper syn/units/cbp_unit_$(UNIT).sv" >&2; exit 1; }
	mkdir -p $(SYN_WORK)
	rm -f $(SYN_UNIT_REPORTS)/cbp_sta_summary.txt $(SYN_UNIT_REPORTS)/cbp_sta_paths.txt
	$(SYN_UNIT_FLOW) synth
	$(SYN_UNIT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=cbp_sta
	python3 syn/report.py $(SYN_UNIT_REPORTS) cbp_unit_$(UNIT)

# Mapped RAM wrappers on the macro models, against plain arrays
ram-map:
	mkdir -p $(SYN_WORK)/models
	verilator --binary --timing -Wall --top-module cbp_ram_map_tb +define+SYNTHESIS \
	  -Mdir $(SYN_WORK)/models/obj_mapped -o sim $(SYN_MODEL_FILES)
	$(SYN_WORK)/models/obj_mapped/sim
