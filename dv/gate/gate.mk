# Gate-level simulation of the synthesized cbp_top at a reduced lane count, in Icarus Verilog

GATE_WORK := $(CURDIR)/build/gate
GATE_LANES := 8
GATE_RESULTS := $(GATE_WORK)/results/asap7/cbp/base
GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_FLOW = $(MAKE) -C $(GATE_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(GATE_WORK) \
  VERILOG_DEFINES="-D CBP_LANES=$(GATE_LANES)" \
  SYNTH_HIERARCHICAL=1 NUM_CORES=2

.PHONY: gate gate-synth gate-rtl

gate-synth: synth-check-flow
	mkdir -p $(GATE_WORK)
	$(GATE_FLOW) synth

gate: gate-synth
	python3 dv/gate/gate_case.py --lanes $(GATE_LANES) --out $(GATE_WORK)/case
	iverilog -g2012 -o $(GATE_WORK)/sim -s tb_gate -DCBP_LANES=$(GATE_LANES) \
	  rtl/common/cbp_pkg.sv dv/gate/tb_gate.sv $(GATE_RESULTS)/1_2_yosys.v \
	  $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v \
	  syn/models/fakeregfile_32x46.sv syn/models/fakeregfile_64x64.sv
	cd $(GATE_WORK)/case && vvp -n $(GATE_WORK)/sim | tee $(GATE_WORK)/sim.log
	grep -q "^tb_gate: PASS" $(GATE_WORK)/sim.log

# The same testbench on the RTL at the same lane count, in Verilator, as a reference for the netlist
gate-rtl:
	python3 dv/gate/gate_case.py --lanes $(GATE_LANES) --out $(GATE_WORK)/rtl/case
	verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style +define+CBP_LANES=$(GATE_LANES) \
	  -f rtl/cbp.f dv/gate/tb_gate.sv --top-module tb_gate -Mdir $(GATE_WORK)/rtl/obj -o sim -j 2
	cd $(GATE_WORK)/rtl/case && $(GATE_WORK)/rtl/obj/sim | tee $(GATE_WORK)/rtl/sim.log
	grep -q "^tb_gate: PASS" $(GATE_WORK)/rtl/sim.log
