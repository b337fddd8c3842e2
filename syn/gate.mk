# Gate-level simulation of the 4-port top in Icarus Verilog. The top is
# mapped with the unit synthesis script onto the ASAP7 cells, the RAMs stay
# platform macros, and the simulation reads the PDK's cell models and our
# own macro models. make gate-sim runs the bench on the netlist and
# make gate-rtl runs the same bench on the RTL in Verilator.

GATE_DIR := $(BUILD)/gate
GATE_PORTS := 4
GATE_RTL_FILES = $(filter-out %_chk.sv %_bind.sv,$(sort $(wildcard rtl/*/*.sv)))
GATE_CELL_MODELS = $(filter-out %/dff.v %/empty.v,$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*.v))
GATE_MACRO_MODELS = $(shell cat $(MODELS_F))
GATE_TB := dv/gate/mcq_gate_tb.sv
GATE_DEFINES := MCQ_NUM_PORTS=$(GATE_PORTS)

.PHONY: gate-sim gate-rtl gate-netlist
gate-netlist: $(GATE_DIR)/netlist/netlist.v

$(GATE_DIR)/netlist/netlist.v: $(GATE_RTL_FILES) syn/synth_unit.tcl syn/abc.script \
		$(addprefix $(SYNTH_DIR)/lib/,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS))
	rm -rf $(@D)
	mkdir -p $(@D)
	TMPDIR=/tmp TERM=xterm SYN_TOP=mcq_top SYN_KEEP= SYN_DIRECT= SYN_BUFFER= SYN_OUT=$(@D) \
	  SYN_FILES="$(GATE_RTL_FILES)" SYN_DEFINES="MCQ_NUM_PORTS=$(GATE_PORTS) MCQ_ASAP7_MACROS" \
	  SYN_LIB_DIR=$(SYNTH_DIR)/lib SYN_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" SYN_CLOCK_PS=$(SYNTH_CLOCK_PS) \
	  SYN_ABC_SCRIPT=syn/abc.script \
	  yosys -q -l $(@D)/yosys.log -c syn/synth_unit.tcl || \
	  { echo "FAIL gate: synthesis of mcq_top stopped, log in $(@D)/yosys.log"; exit 1; }

gate-sim: $(GATE_DIR)/netlist/netlist.v $(GATE_TB) $(MODELS_F) $(GATE_MACRO_MODELS)
	@test -n "$(GATE_CELL_MODELS)" || { echo "FAIL gate: no cell models under FLOW_HOME"; exit 1; }
	rm -rf $(GATE_DIR)/sim
	mkdir -p $(GATE_DIR)/sim
	iverilog -g2012 -o $(GATE_DIR)/sim/tb.vvp -s mcq_gate_tb \
	  $(addprefix -D,$(GATE_DEFINES)) $(GATE_TB) $(GATE_DIR)/netlist/netlist.v \
	  $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS) > $(GATE_DIR)/sim/build.log 2>&1 || \
	  { cat $(GATE_DIR)/sim/build.log; echo "FAIL gate: Icarus build"; exit 1; }
	vvp -n $(GATE_DIR)/sim/tb.vvp > $(GATE_DIR)/sim/run.log 2>&1; \
	  tail -n 20 $(GATE_DIR)/sim/run.log; grep -q "^PASS gate_unicast$$" $(GATE_DIR)/sim/run.log

gate-rtl: $(GATE_TB) $(GATE_RTL_FILES)
	mkdir -p $(GATE_DIR)/rtl
	verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique \
	  --x-initial unique -Mdir $(GATE_DIR)/rtl --top-module mcq_gate_tb \
	  $(addprefix +define+,$(GATE_DEFINES)) $(shell cat rtl/mcq.f) $(GATE_TB) \
	  -j $(BUILD_JOBS) > $(GATE_DIR)/rtl/build.log 2>&1 || \
	  { tail -n 30 $(GATE_DIR)/rtl/build.log; echo "FAIL gate: Verilator build"; exit 1; }
	$(GATE_DIR)/rtl/Vmcq_gate_tb > $(GATE_DIR)/rtl/run.log 2>&1; \
	  tail -n 20 $(GATE_DIR)/rtl/run.log; grep -q "^PASS gate_unicast$$" $(GATE_DIR)/rtl/run.log
